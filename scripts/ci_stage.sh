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

# Record the time for the summary
if [ $status -eq 0 ]; then
  echo "stage $name: $elapsed s"
  echo "$name $elapsed ok" >> "$log_dir/times.txt"
else
  echo "stage $name: $elapsed s, failed with status $status"
  echo "$name $elapsed failed" >> "$log_dir/times.txt"
fi
exit $status
