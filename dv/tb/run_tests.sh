#!/usr/bin/env bash
# Run the top-level tests of one build and summarize them
set -u

binary=$1
list=$2
known=$3
build=$4
jobs=${5:-4}
first=${6:-}
dir=$(dirname "$binary")

# Pick the tests of this build
jobs_file="$dir/tests.txt"
grep -v '^#' "$list" | awk -v build="$build" 'NF >= 3 { for (i = 3; i <= NF; i++) if ($i == build) print $1, $2 }' > "$jobs_file"
echo "top ($build): running $(wc -l < "$jobs_file") tests, $jobs at a time"

# Clear the results and coverage data of an earlier run, so a test that does not run cannot
# pass on them
while read -r name seed; do
  rm -f "$dir/$name.$seed.log" "$dir/$name.$seed.log.rc" "$dir/$name.$seed.log.times" \
    "$dir/$name.$seed.dat"
done < "$jobs_file"

# Start the tests named in the first list ahead of the rest, longest first, so that no long
# test starts last and runs alone at the end
order_file="$dir/tests_order.txt"
awk -v first="$first" 'BEGIN { n = split(first, names, " "); for (i = 1; i <= n; i++) rank[names[i]] = i }
  { print ($1 in rank ? rank[$1] : n + 1), NR, $0 }' "$jobs_file" | sort -k1,1n -k2,2n |
  cut -d " " -f 3- > "$order_file"

# Run them in parallel, one log per test. Under a make job server each worker holds one of
# its slots until the list is done (scripts/run_slot.py).
slot_runner="$(cd "$(dirname "$0")/../.." && pwd)/scripts/run_slot.py"
run_one() {
  local log="$dir/$1.$2.log"
  local start=$SECONDS
  "$binary" +test="$1" +seed="$2" +verilator+seed+"$2" +verilator+rand+reset+2 \
    +verilator+coverage+file+"$dir/$1.$2.dat" > "$log" 2>&1
  echo $? > "$log.rc"

  # Report the processor time of the test with its wall time
  times > "$log.times"
  local cpu
  cpu=$(awk 'NR == 2 {
    total = 0
    for (i = 1; i <= 2; i++) { split($i, part, /[ms]/); total += part[1] * 60 + part[2] }
    printf "%d", total + 0.5
  }' "$log.times")
  echo "top ($build): $1 seed $2 finished in $((SECONDS - start)) s, processor $cpu s"
}
export -f run_one
export binary dir build
python3 "$slot_runner" "$jobs" bash -c 'run_one "$0" "$1"' < "$order_file"

# Summarize; a test whose unit the build leaves out reports itself as not applicable
status=0
skipped=0
while read -r name seed; do
  log="$dir/$name.$seed.log"
  rc=$(cat "$log.rc" 2>/dev/null || echo missing)
  summary=$(grep -E "^$name: [0-9]+ passed, [0-9]+ failed" "$log" | tail -1)
  [ -n "$summary" ] || summary="$name: no summary line"
  if [ "$rc" = 0 ] && [ -z "$(grep -E "^$name: [0-9]+ passed" "$log")" ] &&
     grep -q -E "^$name: not applicable" "$log"; then
    echo "SKIP  $(grep -m 1 -E "^$name: not applicable" "$log")"
    skipped=$((skipped + 1))
    continue
  fi
  if [ "$rc" = 0 ] && ! grep -q -E "^$name: [0-9]+ passed, 0 failed" "$log"; then rc=bad; fi
  if [ "$rc" = 0 ]; then
    echo "PASS  $summary"
  elif grep -q -E "^$name $seed( |$)|^$name( [^0-9]|$)" "$known" 2>/dev/null; then
    echo "KNOWN $summary (exit $rc, see $log)"
  else
    echo "FAIL  $summary (exit $rc, see $log)"
    grep -m 5 -E "ERROR|%Error|%Fatal|Assertion" "$log" | sed 's/^/      /'
    status=1
  fi
done < "$jobs_file"
[ "$skipped" = 0 ] || echo "top ($build): $skipped tests not applicable to this build"
exit $status
