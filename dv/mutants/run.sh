#!/usr/bin/env bash
# Plant the mutants of mutants.tsv in copies of the repository and run the test each row names
set -uo pipefail
cd "$(dirname "$0")/../.."
root=$PWD
table=dv/mutants/mutants.tsv
python=${PYTHON:-python3}
build_jobs=${MUTANT_BUILD_JOBS:-2}
margin=${MUTANT_MARGIN:-10}
floor=${MUTANT_FLOOR:-300}
build_allowance=${MUTANT_BUILD_ALLOWANCE:-1800}

usage() {
  cat >&2 <<EOF
usage: $0 id...            run each row's own test
       $0 --ci             run the rows marked ci
       $0 --find id        run the mutant against its module's tests, cheapest first, until one fails
       $0 --where          report where the old text of every row stands now
EOF
  exit 2
}

rows() {
  awk -F'\t' '$1 !~ /^#/ && NF >= 7' "$table"
}

# Same normalisation as draw.sh: no indent, no trailing comment
strip() {
  sed -E 's/^\s+//; s/\s*\/\/.*$//'
}

# Line of the file now that held the given line when the table was last committed, from git diff.
# Prints nothing when that line itself was changed or git has no history here.
tracked_line() {
  local file=$1 line=$2 base
  base=$(git log -1 --format=%H -- "$table" 2> /dev/null) || return 0
  [ -n "$base" ] || return 0
  git diff -U0 "$base" -- "$file" 2> /dev/null | awk -v line="$line" '
    /^@@/ {
      split(substr($2, 2), old, ","); split(substr($3, 2), new, ",")
      start = old[1]; count = (2 in old) ? old[2] : 1; added = (2 in new) ? new[2] : 1
      if (count == 0) { if (line > start) shift += added; next }
      if (line < start) exit
      if (line < start + count) { changed = 1; exit }
      shift += added - count
    }
    END { if (!changed) print line + shift }'
}

# Rows whose text has moved are only reported. The table is edited by hand.
where() {
  local id file line old status=0 current matches count nearest tracked
  while IFS=$'\t' read -r id file line old _; do
    if [ ! -f "$file" ]; then
      printf '%-9s %s  %s is gone\n' GONE "$id" "$file"
      status=1
      continue
    fi
    current=$(sed -n "${line}p" "$file" | strip)
    if [ "$current" = "$old" ]; then
      printf '%-9s %s  %s:%s\n' OK "$id" "$file" "$line"
      continue
    fi
    status=1
    matches=$(strip < "$file" | awk -v old="$old" '$0 == old {print NR}' | paste -sd' ')
    count=$(wc -w <<< "$matches")
    if [ "$count" -eq 1 ]; then
      printf '%-9s %s  %s:%s now at line %s\n' MOVED "$id" "$file" "$line" "$matches"
    elif [ "$count" -gt 1 ]; then
      nearest=$(tr ' ' '\n' <<< "$matches" | awk -v line="$line" '{ d = $1 - line; if (d < 0) d = -d } NR == 1 || d < best { best = d; at = $1 } END { print at }')
      tracked=$(tracked_line "$file" "$line")
      [ -n "$tracked" ] && nearest="$nearest, git diff since the table's last commit gives $tracked"
      printf '%-9s %s  %s:%s text found at lines %s, nearest %s\n' AMBIGUOUS "$id" "$file" "$line" "$matches" "$nearest"
    else
      # A reformat can change the spacing inside a line, so the text is also looked up without blanks
      matches=$(strip < "$file" | awk -v old="$old" '{ text = $0; gsub(/[ \t]/, "", text); squeezed = old; gsub(/[ \t]/, "", squeezed) }
        text == squeezed { print NR }' | paste -sd' ')
      if [ "$(wc -w <<< "$matches")" -eq 1 ]; then
        printf '%-9s %s  %s:%s now at line %s with other spacing: %s\n' RESPACED "$id" "$file" "$line" "$matches" \
          "$(sed -n "${matches}p" "$file" | strip)"
      else
        printf '%-9s %s  %s:%s text not found: %s\n' GONE "$id" "$file" "$line" "$old"
      fi
    fi
  done < <(rows)
  return $status
}

# Copy of the repository with the row's line replaced, in build/mutants/<id>
plant() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 copy=build/mutants/$1 current
  rm -rf "$copy"
  mkdir -p "$copy"
  rsync -a --exclude /build --exclude /.git "$root/" "$copy/"
  current=$(sed -n "${line}p" "$file" | strip)
  if [ "$current" != "$old" ]; then
    printf '%-9s %s  %s:%s no longer reads: %s\n' GONE "$id" "$file" "$line" "$old"
    return 1
  fi
  MUTANT_TEXT=$new awk -v target="$line" 'NR == target { match($0, /^[ \t]*/); print substr($0, 1, RLENGTH) ENVIRON["MUTANT_TEXT"]; next } { print }' \
    "$file" > "$copy/$file"
}

# Test column: run.py filter, optionally prefixed by a build (small:cal/test_cal_sequencer::register_variants)
filter_arguments() {
  case $1 in
    small:* | large:*) arguments=(--build "${1%%:*}" --filter "${1#*:}") ;;
    *) arguments=(--filter "$1") ;;
  esac
}

# Verdict of one run.py log: exactly one test must have run, and a kill is a failure of that test.
# A time-out, a crash or a missing model is never a kill.
judge() {
  local log=$1 code=$2 results count
  results=$(grep -E '^(PASS|FAIL|KNOWN|XPASS|SKIP) ' "$log")
  count=$(grep -c . <<< "$results")
  if [ "$code" -eq 124 ] || [ "$code" -eq 137 ] || grep -qE '^FAIL .*\.timeout ' <<< "$results"; then
    echo TIMEOUT
  elif grep -qE '^FAIL .*\.build ' <<< "$results"; then
    echo NOBUILD
  elif grep -qE '^FAIL .*\.crash ' <<< "$results"; then
    echo ERROR
  elif [ "$count" -ne 1 ]; then
    echo ERROR
  elif grep -qE '^FAIL ' <<< "$results"; then
    echo KILLED
  elif grep -qE '^PASS ' <<< "$results" && [ "$code" -eq 0 ]; then
    echo SURVIVED
  else
    echo ERROR
  fi
}

test_seconds() {
  grep -E '^(PASS|FAIL|KNOWN|XPASS|SKIP) ' "$1" | head -1 | grep -oE '  [0-9.]+ s' | tr -d ' s'
}

# The limit is a guard against a hang that the testbench's own cycle watchdog misses. It lies far
# above the test's time in dv/test_times.txt, so that a slow or loaded machine cannot turn a kill
# into a failure. A test that the file does not list gets the floor.
guard() {
  local build=small test=$1 module name seconds
  case $test in small:* | large:*) build=${test%%:*}; test=${test#*:} ;; esac
  module=${test%%::*}
  name=${test#*::}
  seconds=$(TEST_NAME=$name awk -v build="$build" -v module="$module" '
    { split($2, labels, ","); hit = 0; for (i in labels) if (labels[i] == build) hit = 1 }
    hit && index($3, module) == 1 {
      rest = substr($3, length(module) + 1)
      sub(/^\[[^]]*\]/, "", rest)
      if (rest ~ /^\./ && rest ~ ENVIRON["TEST_NAME"] && $1 > most) most = $1
    }
    END { print most + 0 }' dv/test_times.txt)
  awk -v s="$seconds" -v m="$margin" -v f="$floor" 'BEGIN { t = s * m; if (t < f) t = f; printf "%d", t }'
}

run_row() {
  local id=$1 row file line old new test limit log code verdict started
  row=$(rows | awk -F'\t' -v id="$id" '$1 == id')
  if [ -z "$row" ]; then
    echo "mutants: no row $id"
    return 1
  fi
  IFS=$'\t' read -r _ file line old new test _ <<< "$row"
  started=$SECONDS
  plant "$id" "$file" "$line" "$old" "$new" || return 1
  if [ "$test" = "-" ]; then
    printf '%-9s %s  %s:%s has no test\n' ERROR "$id" "$file" "$line"
    return 1
  fi

  filter_arguments "$test"
  limit=$(guard "$test")
  log=build/mutants/$id/mutant.log
  (cd "build/mutants/$id" && timeout --kill-after=10 $((limit + build_allowance)) "$python" dv/run.py --no-split \
    --parallel "$build_jobs" --jobs "$build_jobs" --timeout "$limit" "${arguments[@]}" > mutant.log 2>&1)
  code=$?
  verdict=$(judge "$log" "$code")
  printf '%-9s %s  %s  test %s s, row %d s\n' "$verdict" "$id" "$test" "$(test_seconds "$log")" $((SECONDS - started))
  [ "$verdict" = KILLED ]
}

# Candidates cheapest first by dv/test_times.txt. A test that the file does not list counts as 20 s,
# like the scheduling estimate of run.py.
candidates() {
  local build=$1 module=$2 source
  source=$(ls dv/unit/"$module".py dv/tests/"$module".py 2> /dev/null | head -1)
  {
    awk -v build="$build" -v module="$module" '
      { split($2, labels, ","); hit = 0; for (i in labels) if (labels[i] == build) hit = 1 }
      hit && index($3, module) == 1 {
        rest = substr($3, length(module) + 1)
        sub(/^\[[^]]*\]/, "", rest)
        if (substr(rest, 1, 1) == ".") print $1 "\t" substr(rest, 2)
      }' dv/test_times.txt
    [ -n "$source" ] && awk '/^@cocotb\.test/ { wanted = 1; next }
      wanted && /^async def/ { sub(/^async def /, ""); sub(/\(.*/, ""); print "20\t" $0; wanted = 0 }' "$source"
  } | awk -F'\t' '!seen[$2]++' | sort -g | cut -f2
}

find_killer() {
  local id=$1 row file line old new test build module name filter limit code verdict log
  row=$(rows | awk -F'\t' -v id="$id" '$1 == id')
  [ -n "$row" ] || { echo "mutants: no row $id"; return 1; }
  IFS=$'\t' read -r _ file line old new test _ <<< "$row"
  [ "$test" != "-" ] || { echo "mutants: row $id names no module to search"; return 1; }
  build=small
  case $test in small:* | large:*) build=${test%%:*}; test=${test#*:} ;; esac
  module=${test%%::*}
  plant "$id" "$file" "$line" "$old" "$new" || return 1

  log=build/mutants/$id/find.log
  while read -r name; do
    filter="$module::\\.$(sed -E 's/[][\\.*^$+?(){}|]/\\&/g' <<< "$name")\$"
    limit=$(guard "$build:$filter")
    (cd "build/mutants/$id" && timeout --kill-after=10 $((limit + build_allowance)) "$python" dv/run.py --no-split \
      --parallel "$build_jobs" --jobs "$build_jobs" --timeout "$limit" --build "$build" --filter "$filter" > find.log 2>&1)
    code=$?
    verdict=$(judge "$log" "$code")
    printf '%-9s %s  %s:%s  test %s s\n' "$verdict" "$id" "$build" "$filter" "$(test_seconds "$log")"
    [ "$verdict" = KILLED ] && return 0
  done < <(candidates "$build" "$module")
  return 1
}

case ${1:-} in
  --where)
    where
    exit
    ;;
  --find)
    [ $# -eq 2 ] || usage
    find_killer "$2"
    exit
    ;;
  --ci)
    [ -f "$table" ] || { echo "mutants: there is no table ($table)"; exit 1; }
    mapfile -t ids < <(rows | awk -F'\t' '$7 == "ci" {print $1}')
    [ ${#ids[@]} -gt 0 ] || { echo "mutants: $table has no rows marked ci"; exit 1; }
    ;;
  -* | "") usage ;;
  *) ids=("$@") ;;
esac

# Several rows side by side, each in its own copy. A child runs a single row and prints its verdict.
jobs=${MUTANT_JOBS:-$(( $(nproc) / 2 > 0 ? $(nproc) / 2 : 1 ))}
started=$SECONDS
if [ ${#ids[@]} -eq 1 ]; then
  run_row "${ids[0]}"
  exit
fi
mkdir -p build/mutants
summary=build/mutants/summary.$$.txt
if [ "$jobs" -gt 1 ]; then
  printf '%s\n' "${ids[@]}" | xargs -P "$jobs" -I{} "$0" {} | tee "$summary"
else
  for id in "${ids[@]}"; do run_row "$id"; done | tee "$summary"
fi
killed=$(grep -c '^KILLED ' "$summary")
rm -f "$summary"
echo "mutants: ${#ids[@]} run, $killed killed, $((SECONDS - started)) s"
[ "$killed" -eq ${#ids[@]} ]
