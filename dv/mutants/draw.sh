#!/usr/bin/env bash
# Draw mutant lines for the named units and print table rows
# usage: dv/mutants/draw.sh [-n count] [-s seed] unit...   (unit: ingress, or a file path)
set -euo pipefail
cd "$(dirname "$0")/../.."

count=30
seed=1
while getopts "n:s:" option; do
  case $option in
    n) count=$OPTARG ;;
    s) seed=$OPTARG ;;
    *) exit 2 ;;
  esac
done
shift $((OPTIND - 1))
[ $# -gt 0 ] || { echo "usage: $0 [-n count] [-s seed] unit..." >&2; exit 2; }

files=()
for unit in "$@"; do
  if [ -f "$unit" ]; then
    files+=("$unit")
  else
    matches=(rtl/core/rsl_"$unit"*.sv rtl/lib/rsl_"$unit"*.sv)
    for file in "${matches[@]}"; do [ -f "$file" ] && files+=("$file"); done
  fi
done
[ ${#files[@]} -gt 0 ] || { echo "no RTL files for: $*" >&2; exit 1; }

mapfile -t operators < <(grep -v '^#' dv/mutants/operators.txt | grep -v '^$')

# Apply the first operator (in list order, starting at a per-line offset) that changes the line
mutate() {
  local text=$1 where=$2 total=${#operators[@]} start index name find replace result number
  start=$(( $(printf '%s' "$where" | cksum | cut -d' ' -f1) % total ))
  for ((step = 0; step < total; step++)); do
    index=$(( (start + step) % total ))
    IFS=$'\t' read -r name find replace <<< "${operators[$index]}"
    if [ "$replace" = "+1" ]; then
      number=$(printf '%s' "$text" | grep -oE "$find" | head -1 | grep -oE '[0-9]+' | head -1) || continue
      [ -n "$number" ] || continue
      result=$(printf '%s' "$text" | sed -E "s/$find/\\1$((number + 1))\\3/")
    else
      result=$(printf '%s' "$text" | sed -E "s"$'\x01'"$find"$'\x01'"$replace"$'\x01')
    fi
    if [ "$result" != "$text" ]; then
      printf '%s\t%s' "$name" "$result"
      return 0
    fi
  done
  return 1
}

# Candidate lines: statements only, no comments, declarations or bare begin/end
control='\<(if|case|unique|priority)\>|state|valid|ready|flush|release|restart|lock|arm|_en\>|==|!='
skip='^\s*($|//|`|(logic|bit|int|input|output|inout|parameter|localparam|typedef|module|endmodule|import|genvar|function|endfunction|end|begin|else|default:|endcase|always_ff|always_comb)\b)'
pool=$(mktemp -d)
trap 'rm -rf "$pool"' EXIT
for file in "${files[@]}"; do
  grep -nvE "$skip" "$file" | while IFS= read -r entry; do
    line=${entry%%:*}
    text=$(printf '%s' "${entry#*:}" | sed -E 's/^\s+//; s/\s*\/\/.*$//')
    mutant=$(mutate "$text" "$file:$line") || continue
    row=$(printf '%s-%s\t%s\t%s\t%s\t%s\t-\tnew' "$(basename "$file" .sv)" "$line" "$file" "$line" "$text" "${mutant#*$'\t'}")
    if printf '%s' "$text" | grep -qE "$control"; then
      echo "$row" >> "$pool/control"
    else
      echo "$row" >> "$pool/data"
    fi
  done
done
touch "$pool/control" "$pool/data"

half=$((count / 2))
shuf -n "$half" --random-source=<(yes "rsl-mutants-$seed") "$pool/control"
shuf -n $((count - half)) --random-source=<(yes "rsl-mutants-$seed") "$pool/data"
