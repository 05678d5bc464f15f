#!/usr/bin/env bash
# Apply mutants from mutants.tsv to copies of the repository and run their tests
# usage: dv/mutants/run.sh id...  |  dv/mutants/run.sh --ci
# Table columns (tab separated): id, file, line, old, new, test, status. Rows with status ci run in CI.
set -uo pipefail
cd "$(dirname "$0")/../.."
root=$PWD
table=dv/mutants/mutants.tsv
limit=${MUTANT_TIMEOUT:-600}
python=${PYTHON:-python3}

if [ "${1:-}" = "--ci" ]; then
  if [ ! -f "$table" ]; then
    echo "mutants: there is no table ($table) yet, so no rows are marked ci. Nothing was run."
    exit 0
  fi
  mapfile -t ids < <(awk -F'\t' '$1 !~ /^#/ && $7 == "ci" {print $1}' "$table")
  if [ ${#ids[@]} -eq 0 ]; then
    echo "mutants: $table has no rows marked ci yet. Nothing was run."
    exit 0
  fi
else
  ids=("$@")
fi
[ ${#ids[@]} -gt 0 ] || { echo "usage: $0 id... | --ci" >&2; exit 2; }

# Several mutants run side by side, each in its own copy; every child runs one row
jobs=${MUTANT_JOBS:-$(( $(nproc) / 2 > 0 ? $(nproc) / 2 : 1 ))}
if [ ${#ids[@]} -gt 1 ] && [ "$jobs" -gt 1 ]; then
  results=$(printf '%s\n' "${ids[@]}" | MUTANT_JOBS=1 xargs -P "$jobs" -n 1 "$0")
  printf '%s\n' "$results"
  killed=$(printf '%s\n' "$results" | grep -c '^KILLED ')
  echo "mutants: ${#ids[@]} run, $killed killed"
  [ "$killed" -eq ${#ids[@]} ]
  exit
fi

survivors=0
for id in "${ids[@]}"; do
  row=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
  [ -n "$row" ] || { echo "mutants: no row $id"; survivors=$((survivors + 1)); continue; }
  IFS=$'\t' read -r _ file line old new test _ <<< "$row"

  # Fresh copy with the one line replaced
  copy=build/mutants/$id
  rm -rf "$copy"
  mkdir -p "$copy"
  rsync -a --exclude /build --exclude /.git "$root/" "$copy/"
  current=$(sed -n "${line}p" "$file" | sed -E 's/^\s+//; s/\s*\/\/.*$//')
  if [ "$current" != "$old" ]; then
    printf '%-9s %s  %s:%s no longer reads: %s\n' GONE "$id" "$file" "$line" "$old"
    survivors=$((survivors + 1))
    continue
  fi
  MUTANT_TEXT=$new awk -v target="$line" 'NR == target { match($0, /^[ \t]*/); print substr($0, 1, RLENGTH) ENVIRON["MUTANT_TEXT"]; next } { print }' \
    "$file" > "$copy/$file"

  # Test column: run.py filter, optionally prefixed by a build (small:test_ingress::test_overflow).
  # The module runs in one process, so that a killed mutant stops at its first failed assertion.
  case $test in
    small:* | large:*) arguments=(--no-split --build "${test%%:*}" --filter "${test#*:}") ;;
    *) arguments=(--no-split --filter "$test") ;;
  esac
  (cd "$copy" && timeout --kill-after=10 "$limit" "$python" dv/run.py "${arguments[@]}" > mutant.log 2>&1)
  code=$?
  if [ $code -eq 124 ] || [ $code -eq 137 ] || grep -qE '^FAIL .*\.(timeout)\b' "$copy/mutant.log"; then
    verdict="TIMEOUT"
  elif grep -qE '^FAIL .*\.build\b' "$copy/mutant.log"; then
    verdict="NOBUILD"
  elif [ $code -ne 0 ] && grep -qE '^FAIL ' "$copy/mutant.log"; then
    verdict="KILLED"
  elif [ $code -eq 0 ]; then
    verdict="SURVIVED"
  else
    verdict="ERROR"
  fi
  printf '%-9s %s  %s:%s  %s\n' "$verdict" "$id" "$file" "$line" "$test"
  [ "$verdict" = "KILLED" ] || survivors=$((survivors + 1))
done

[ ${#ids[@]} -gt 1 ] || [ "${MUTANT_JOBS:-}" != 1 ] && echo "mutants: ${#ids[@]} run, $((${#ids[@]} - survivors)) killed"
[ $survivors -eq 0 ]
