#!/usr/bin/env bash
# Otley-DC mutant draw
#
# Draws lines of the unit RTL with shuf and picks each line's fault from a fixed operator list.
# Usage: draw.sh SEED COUNT FILE... > rows.tsv
# With DRAW_SINCE set to a git revision, only lines added or changed since that revision are eligible.
# Rows are appended to the table by hand; earlier rows are never redrawn.
# The random bytes of shuf come from SHA-256 of the whole seed and a block counter, so every byte of the
# stream depends on every character of the seed.
set -eu
seed=${1:?seed}
count=${2:?count}
shift 2

# Fixed operators, tried in this order on a drawn line
operators=(
  "==@!="
  "!=@=="
  "&&@||"
  "||@&&"
  " + @ - "
  " - @ + "
  "1'b1@1'b0"
  "1'b0@1'b1"
  " & @ | "
  " | @ & "
  " ^ @ & "
  ">= @ > "
  " < @ <= "
  "'0@'1"
  "~@"
)

# Eligible lines: logic before the assertions, no comments or declarations
candidates=$(mktemp)
for file in "$@"; do
  awk -v file="$file" '
    /ifndef SYNTHESIS/ { stop = 1 }
    stop { next }
    /^[[:space:]]*\/\// { next }
    /^[[:space:]]*(logic|input|output|parameter|localparam|typedef|module|import|function|endfunction|return)/ { next }
    /^[[:space:]]*(`|end|begin|default:|always|for |assign [a-z_]+ = [a-z_0-9]+;$)/ { next }
    { print file "\t" NR "\t" $0 }
  ' "$file"
done > "$candidates"

# Keep the lines added or changed since DRAW_SINCE
if [ -n "${DRAW_SINCE:-}" ]; then
  changed=$(mktemp)
  for file in "$@"; do
    git diff -U0 "$DRAW_SINCE" -- "$file" | awk -v file="$file" '
      /^@@/ {
        split($3, range, ",")
        first = substr(range[1], 2)
        count = (range[2] == "") ? 1 : range[2]
        for (n = first; n < first + count; n++) print file "\t" n
      }'
  done > "$changed"
  awk -F '\t' 'NR == FNR { keep[$1 "\t" $2] = 1; next } ($1 "\t" $2) in keep' "$changed" "$candidates" > "$candidates.new"
  mv "$candidates.new" "$candidates"
  rm -f "$changed"
fi

# Random bytes for shuf: SHA-256 of the seed and a block counter, repeated until shuf stops reading
seeded_bytes() {
  python3 -c '
import hashlib, sys
seed = sys.argv[1].encode()
out = sys.stdout.buffer
block = 0
try:
    while True:
        out.write(hashlib.sha256(seed + b"/" + str(block).encode()).digest())
        block += 1
except BrokenPipeError:
    pass
' "$1" 2> /dev/null
}

classify() {
  if [[ $1 =~ (if\ \(|==|!=|\&\&|\|\||\?|case|state|valid|_req|_gnt|_busy|_pending|(^|[^0-9])1\'b) ]]; then
    echo control
  else
    echo data
  fi
}

mutate() {
  local text=$1 op from to
  for op in "${operators[@]}"; do
    from=${op%%@*}
    to=${op#*@}
    if [[ $text == *"$from"* ]]; then
      printf '%s\t%s\n' "$from" "${text/"$from"/"$to"}"
      return 0
    fi
  done
  return 1
}

half=$((count / 2))
for class in control data; do
  want=$half
  [ "$class" = data ] && want=$((count - half))
  [ "$want" -gt 0 ] || continue
  got=0
  while IFS=$'\t' read -r file line text; do
    [ "$(classify "$text")" = "$class" ] || continue
    if fault=$(mutate "$text"); then
      printf '%s\t%s\t%s\t%s\t%s\n' "$file" "$line" "$class" "$text" "${fault#*$'\t'}"
      got=$((got + 1))
      [ $got -ge "$want" ] && break
    fi
  done < <(shuf --random-source=<(seeded_bytes "$seed") "$candidates")
done
rm -f "$candidates"
