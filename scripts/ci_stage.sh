#!/usr/bin/env bash
# Timed CI stage
set -o pipefail

name=$1
log_dir=$2
shift 2
mkdir -p "$log_dir"

# Run the stage with its lines tagged, so stages running side by side stay readable
echo "stage $name: started"
start=$(date +%s)
"$@" 2>&1 | sed -u "s/^/[$name] /"
status=$?
elapsed=$(($(date +%s) - start))

# Sum the processor time of every process the stage waited for
times > "$log_dir/$name.times"
cpu=$(awk 'NR == 2 {
  total = 0
  for (i = 1; i <= 2; i++) { split($i, part, /[ms]/); total += part[1] * 60 + part[2] }
  printf "%d", total + 0.5
}' "$log_dir/$name.times")

# Report the stage as it ends, and record its times for the summary
at=""
if [ -n "${CI_START:-}" ]; then at=", ended $(($(date +%s) - CI_START)) s into the run"; fi
if [ $status -eq 0 ]; then
  echo "stage $name: passed in $elapsed s (processor $cpu s$at)"
  echo "$name $elapsed ok $cpu" >> "$log_dir/times.txt"
else
  echo "stage $name: FAILED with status $status in $elapsed s (processor $cpu s$at)"
  echo "$name $elapsed failed $cpu" >> "$log_dir/times.txt"
fi
exit $status
