#!/usr/bin/env python3
"""Exhaustive check of the SYNC edge placement rule over the fraction space."""

import argparse
import math
import sys

import numpy as np

STEP = 30  # fine step in 2^-8 ns
HALF = 15
TICK_NS = 1.875
TRIM_LSB_NS = 2.0**-32


def decide(err_prev, phase_units):
    """Rule of the specification: floor unless err + q > 15."""
    return (err_prev + phase_units) > HALF


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--slew", type=float, default=2000,
                        help="slew limit per servo update, trim LSB (default 2000)")
    parser.add_argument("--cycle", type=float, default=125000,
                        help="SYNC0 cycle in ns (default 125000)")
    parser.add_argument("--updates", type=int, default=1,
                        help="servo updates per SYNC0 period (default 1)")
    parser.add_argument("--sub", type=int, default=8,
                        help="lattice points per 2^-8 ns for the true phase (default 8)")
    parser.add_argument("--sigma", type=float, default=None,
                        help="slew term in 2^-8 ns, overrides --slew and --cycle")
    args = parser.parse_args()

    sub = args.sub
    span = STEP * sub
    if args.sigma is None:
        sigma_units = args.slew * TRIM_LSB_NS * (args.cycle / TICK_NS) * 256.0
    else:
        sigma_units = args.sigma
    sigma_units *= args.updates
    sigma_sub = int(math.ceil(sigma_units * sub - 1e-9))
    bound_req = sigma_sub + span
    print(f"slew term {sigma_units:.3f} x 2^-8 ns ({args.updates} update(s) per period), "
          f"lattice 1/{sub} of 2^-8 ns, slew term plus one step {bound_req / sub:.2f} x 2^-8 ns")

    # Period changes by residue modulo one step, with their extremes
    deltas = np.arange(-sigma_sub, sigma_sub + 1)
    residues = np.unique(deltas % span)
    delta_hi = np.array([deltas[deltas % span == r].max() for r in residues])
    delta_lo = np.array([deltas[deltas % span == r].min() for r in residues])
    print(f"checking {len(residues)} residues of the period change")

    # State: phase of edge n-1, choice n-1, choice n, ideal period mod one step.
    # The phase of edge n follows from the first and the last.
    def encode(ph1, c1, c0, per):
        return ((ph1 * 2 + c1) * 2 + c0) * span + per

    nstates = span * 2 * 2 * span
    ph1, c1, c0, per = np.unravel_index(np.arange(nstates), (span, 2, 2, span))
    ph0 = (ph1 + per) % span
    err1 = np.where(c1 == 1, span - ph1, -ph1)
    err0 = np.where(c0 == 1, span - ph0, -ph0)
    stored0 = np.where(c0 == 1, STEP - ph0 // sub, -(ph0 // sub))

    # Initial states: activation clears the stored error, then two edges
    reach = np.zeros(nstates, dtype=bool)
    for p_first in range(span):
        for per_first in range(span):
            c_first = int(decide(0, p_first // sub))
            stored = STEP - p_first // sub if c_first else -(p_first // sub)
            p_second = (p_first + per_first) % span
            c_second = int(decide(stored, p_second // sub))
            reach[encode(p_first, c_first, c_second, per_first)] = True

    # Breadth-first search over every reachable state
    worst = 0
    worst_err = 0
    frontier = np.flatnonzero(reach)
    rounds = 0
    while frontier.size:
        rounds += 1
        new_states = []
        for index, resid in enumerate(residues):
            f = frontier
            per_n = (per[f] + resid) % span
            ph_n = (ph0[f] + per_n) % span
            up = decide(stored0[f], ph_n // sub)
            err_n = np.where(up, span - ph_n, -ph_n)
            curve = (err_n - err0[f]) - (err0[f] - err1[f])
            diff = np.maximum(np.abs(delta_hi[index] + curve), np.abs(delta_lo[index] + curve))
            worst = max(worst, int(diff.max()))
            worst_err = max(worst_err, int(np.abs(err_n).max()))
            new_states.append(encode(ph0[f], c0[f], up.astype(int), per_n))
        cand = np.unique(np.concatenate(new_states))
        cand = cand[~reach[cand]]
        reach[cand] = True
        frontier = cand
        print(f"round {rounds}: {int(reach.sum())} states reached, "
              f"worst period difference so far {worst / sub:.2f} x 2^-8 ns")

    whole_steps = 1 + max(0, -((14 * sub - sigma_sub) // span))
    print(f"reachable states: {int(reach.sum())} of {nstates}")
    print(f"largest placement error: {worst_err / sub:.2f} x 2^-8 ns (limit {STEP})")
    print(f"largest difference of consecutive periods: {worst / sub:.2f} x 2^-8 ns")
    print(f"stated bound, {whole_steps} step(s): {whole_steps * STEP} x 2^-8 ns")
    ok_err = worst_err <= span
    ok_stated = worst <= whole_steps * span
    ok_req = worst <= bound_req
    print(f"within one step of ideal: {'yes' if ok_err else 'NO'}")
    print(f"within the stated bound: {'yes' if ok_stated else 'NO'}")
    print(f"within slew term plus one step: {'yes' if ok_req else 'NO'}")
    passed = int(ok_err) + int(ok_stated) + int(ok_req)
    print(f"{passed} passed, {3 - passed} failed")
    return 0 if passed == 3 else 1


if __name__ == "__main__":
    sys.exit(main())
