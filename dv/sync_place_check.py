#!/usr/bin/env python3
"""Exhaustive check of the SYNC edge placement rule over the fraction space."""

import argparse
import math
import sys

import numpy as np

STEP = 30  # fine step in 2^-8 ns
HALF = 15
TARGET_RESIDUE = 13  # slew terms whose remainder is at most this meet the target
TICK_NS = 1.875
TRIM_LSB_NS = 2.0**-32
TRIM_CLAMP = 4026531
LATE_UNITS = TRIM_CLAMP * TRIM_LSB_NS * 256.0


def decide(err_prev, phase_units):
    """Rule of the specification: floor unless e + q > 15."""
    return (np.asarray(err_prev) + phase_units) > HALF


class Lattice:
    """States of the last two edges on a lattice of 1/sub of 2^-8 ns.

    A state is the phase of edge n-1 within its step, the choices (floor or
    floor plus one) of edges n-1 and n, and the ideal period modulo one step.
    """

    def __init__(self, sub):
        self.sub = sub
        self.span = STEP * sub
        self.shape = (self.span, 2, 2, self.span)
        self.count = int(np.prod(self.shape))
        ph1, c1, c0, per = np.unravel_index(np.arange(self.count), self.shape)
        self.ph1, self.c1, self.c0, self.per = ph1, c1, c0, per
        self.ph0 = (ph1 + per) % self.span
        self.err1 = np.where(c1 == 1, self.span - ph1, -ph1)
        self.err0 = np.where(c0 == 1, self.span - self.ph0, -self.ph0)
        self.stored0 = np.where(c0 == 1, STEP - self.ph0 // sub, -(self.ph0 // sub))

    def encode(self, ph1, c1, c0, per):
        return np.ravel_multi_index((ph1, c1, c0, per), self.shape)


def moves(slew_sub, span):
    """Period changes grouped by residue modulo one step, with their extremes."""
    deltas = np.arange(-slew_sub, slew_sub + 1)
    residues = np.unique(deltas % span)
    high = np.array([deltas[deltas % span == r].max() for r in residues])
    low = np.array([deltas[deltas % span == r].min() for r in residues])
    return residues, low, high


def stated_steps(slew_units):
    """Bound of the specification in whole steps for one slew term."""
    whole = int(math.floor(slew_units / STEP + 1e-12))
    rest = slew_units - whole * STEP
    return whole + (1 if rest <= TARGET_RESIDUE + 1e-9 else 2)


def check_rule(lat, slew_units, late_sub):
    """Visit every state reachable under the rule and return the worst cases."""
    sub, span = lat.sub, lat.span
    slew_sub = int(math.ceil(slew_units * sub - 1e-9))
    residues, low, high = moves(slew_sub, span)

    # A hit in the last clock possible leaves no floor point for a phase in
    # the top late_sub lattice points, so the step up is forced there.
    def choices(stored, phase):
        rule = decide(stored, phase // sub)
        forced = phase >= span - late_sub
        return [rule, rule | forced]

    # Activation clears the stored error, then two edges without a bound
    reach = np.zeros(lat.count, dtype=bool)
    first = np.arange(span)
    for c_first in choices(np.zeros(span, dtype=int), first):
        stored = np.where(c_first, STEP - first // sub, -(first // sub))
        for per_first in range(span):
            second = (first + per_first) % span
            for c_second in choices(stored, second):
                reach[lat.encode(first, c_first.astype(int), c_second.astype(int),
                                 np.full(span, per_first))] = True

    worst = 0
    worst_err = 0
    frontier = np.flatnonzero(reach)
    rounds = 0
    while frontier.size:
        rounds += 1
        found = []
        f = frontier
        for index, resid in enumerate(residues):
            per_n = (lat.per[f] + resid) % span
            ph_n = (lat.ph0[f] + per_n) % span
            for up in choices(lat.stored0[f], ph_n):
                err_n = np.where(up, span - ph_n, -ph_n)
                curve = err_n - 2 * lat.err0[f] + lat.err1[f]
                diff = np.maximum(np.abs(high[index] + curve), np.abs(low[index] + curve))
                worst = max(worst, int(diff.max()))
                worst_err = max(worst_err, int(np.abs(err_n).max()))
                found.append(lat.encode(lat.ph0[f], lat.c0[f], up.astype(int), per_n))
        cand = np.unique(np.concatenate(found))
        cand = cand[~reach[cand]]
        reach[cand] = True
        frontier = cand
    return worst / sub, worst_err / sub, int(reach.sum()), rounds


def solve_game(lat, slew_units):
    """Largest set of states from which some rule keeps both bounds forever.

    The rule sees the exact period change here, so a loss holds for every
    placement rule, whatever it stores.
    """
    sub, span = lat.sub, lat.span
    slew_sub = int(math.ceil(slew_units * sub - 1e-9))
    bound = (slew_sub + span) // span * span
    win = np.ones(lat.count, dtype=bool)
    level = np.full(lat.count, -1)
    rounds = 0
    while True:
        rounds += 1
        safe = np.ones(lat.count, dtype=bool)
        for delta in range(-slew_sub, slew_sub + 1):
            per_n = (lat.per + delta) % span
            ph_n = (lat.ph0 + per_n) % span
            good = np.zeros(lat.count, dtype=bool)
            for choice in (0, 1):
                err_n = span - ph_n if choice else -ph_n
                curve = delta + err_n - 2 * lat.err0 + lat.err1
                nxt = lat.encode(lat.ph0, lat.c0, np.full(lat.count, choice), per_n)
                good |= (np.abs(curve) <= bound) & win[nxt]
            safe &= good
        lost = win & ~safe
        level[lost] = rounds
        if not lost.any():
            break
        win &= safe
    return win, level, bound


def show_loss(lat, slew_units, level, bound):
    """Print a strategy of ideal edges that defeats every choice sequence."""
    sub, span = lat.sub, lat.span
    slew_sub = int(math.ceil(slew_units * sub - 1e-9))

    def attack(state):
        for delta in range(-slew_sub, slew_sub + 1):
            per_n = (lat.per[state] + delta) % span
            ph_n = (lat.ph0[state] + per_n) % span
            outcome = []
            for choice in (0, 1):
                err_n = span - ph_n if choice else -ph_n
                curve = delta + err_n - 2 * lat.err0[state] + lat.err1[state]
                nxt = int(lat.encode(lat.ph0[state], lat.c0[state], choice, per_n))
                if abs(curve) > bound:
                    outcome.append(("breaks", curve))
                elif level[nxt] >= 0 and level[nxt] < level[state]:
                    outcome.append(("next", nxt))
                else:
                    break
            else:
                return delta, ph_n, outcome
        raise RuntimeError("no winning move found")

    printed = [0]

    def walk(state, depth, edge):
        delta, ph_n, outcome = attack(state)
        pad = "  " * depth
        printed[0] += 1
        if printed[0] > 400:
            if printed[0] == 401:
                print(f"{pad}(further branches not printed)")
            return
        print(f"{pad}edge {edge}: period change {delta / sub:+.3f}, "
              f"ideal phase {ph_n / sub:.3f} x 2^-8 ns in its step")
        for choice, (kind, value) in zip(("floor", "floor plus one"), outcome):
            if kind == "breaks":
                print(f"{pad}  {choice}: periods differ by {abs(value) // span} steps")
            else:
                print(f"{pad}  {choice}:")
                walk(value, depth + 2, edge + 1)

    lost = np.flatnonzero(level >= 0)
    start = int(lost[np.argmax(level[lost])])
    print(f"from edge 0 at phase {lat.ph1[start] / sub:.3f}, "
          f"period modulo one step {lat.per[start] / sub:.3f}, "
          f"edges 0 and 1 placed {'up' if lat.c1[start] else 'floor'} and "
          f"{'up' if lat.c0[start] else 'floor'}; every other start loses too")
    walk(start, 0, 2)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--sub", type=int, default=8,
                        help="lattice points per 2^-8 ns for the true phase (default 8)")
    parser.add_argument("--slew", type=float, default=None,
                        help="slew limit per servo update, trim LSB")
    parser.add_argument("--cycle", type=float, default=125000,
                        help="SYNC0 cycle in ns (default 125000)")
    parser.add_argument("--updates", type=int, default=1,
                        help="servo updates per SYNC0 period (default 1)")
    parser.add_argument("--sigma", type=float, nargs="*", default=None,
                        help="slew terms in 2^-8 ns, instead of --slew and --cycle")
    parser.add_argument("--game", type=float, nargs="*", default=[20.0, 21.0],
                        help="slew terms in 2^-8 ns for which to decide whether any rule exists")
    parser.add_argument("--game-sub", type=int, default=1,
                        help="lattice points per 2^-8 ns for the game (default 1)")
    args = parser.parse_args()

    failed = 0
    passed = 0

    # Check the rule against its stated bound and the target
    if args.slew is not None:
        terms = [args.slew * TRIM_LSB_NS * (args.cycle / TICK_NS) * 256.0 * args.updates]
    elif args.sigma is not None:
        terms = args.sigma
    else:
        # Within one band of a whole step the largest term is the hardest, and
        # every band past the second checks the same constraints.
        last = (STEP * args.sub - 1) / args.sub
        terms = [TARGET_RESIDUE, last, STEP + TARGET_RESIDUE, STEP + last,
                 2 * STEP + TARGET_RESIDUE, 2 * STEP + last]
    lat = Lattice(args.sub)
    late_sub = int(math.ceil(LATE_UNITS * args.sub - 1e-9))
    print(f"rule: floor unless e + q > {HALF}, lattice 1/{args.sub} of 2^-8 ns, "
          f"forced step up in the top {late_sub} lattice points of a step")
    for term in terms:
        print(f"checking slew term {term:.3f} x 2^-8 ns")
        worst, worst_err, states, rounds = check_rule(lat, term, late_sub)
        steps = stated_steps(term)
        target = term + STEP
        ok_err = worst_err <= STEP
        ok_stated = worst <= steps * STEP
        meets = worst <= target
        ok_target = meets or (term % STEP) > TARGET_RESIDUE
        print(f"  {states} states in {rounds} rounds, largest error {worst_err:.3f}, "
              f"largest period difference {worst:.2f} x 2^-8 ns")
        for label, ok in (("within one step of ideal", ok_err),
                          (f"within the stated bound of {steps} step(s)", ok_stated),
                          (f"slew term plus one step {'met' if meets else 'missed'} as stated",
                           ok_target)):
            print(f"  {'PASS' if ok else 'FAIL'} {label}")
            passed += int(ok)
            failed += int(not ok)

    # Decide existence of any rule by solving the safety game
    for term in args.game:
        game = Lattice(args.game_sub)
        print(f"solving the game for slew term {term:.3f} x 2^-8 ns on a lattice of "
              f"1/{args.game_sub} of 2^-8 ns")
        win, level, bound = solve_game(game, term)
        span = game.span
        rows = win.reshape(game.shape)
        # Start: any first phase, the rule picks its choice, any first period,
        # the rule picks again, and the state must be winning.
        startable = all(
            any(all(rows[p, c, :, q].any() for q in range(span)) for c in (0, 1))
            for p in range(span))
        print(f"  {int(win.sum())} of {game.count} states winning, "
              f"a rule {'exists' if startable else 'does not exist'} "
              f"for a bound of {bound // span} step(s)")
        if not startable:
            show_loss(game, term, level, bound)
        expected = (term % STEP) <= 20.0
        ok = startable == expected
        print(f"  {'PASS' if ok else 'FAIL'} {'a rule exists' if startable else 'no rule exists'}, "
              f"as stated for this slew term")
        passed += int(ok)
        failed += int(not ok)

    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 and passed > 0 else 1


if __name__ == "__main__":
    sys.exit(main())
