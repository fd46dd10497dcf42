#!/usr/bin/env bash
# Run one proof's prove task and then its cover task under a wall-clock limit
#
# usage: formal_run.sh SBY SBY_FILE OUT_DIR PROOF LIMIT LOG
#
# Both tasks run in a session of their own, outside any make job server: the
# make job that runs this script holds one slot, and sby runs one process at
# a time in it (-j 1). When the limit passes, the state, processor time and
# command line of every process still running, and the log's last lines, are
# written to the log and printed, and the whole session is killed. The exit
# status is that of the tasks, or 124 after the limit.
set -u

sby=$1
sby_file=$2
out_dir=$3
proof=$4
limit=$5
log=$6

setsid env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL bash -c \
  '"$1" -j 1 -f -d "$2/$3_prove" "$4" prove && "$1" -j 1 -f -d "$2/$3_cover" "$4" cover' \
  formal_run "$sby" "$out_dir" "$proof" "$sby_file" > "$log" 2>&1 &
pid=$!

deadline=$(($(date +%s) + limit))
while kill -0 "$pid" 2> /dev/null; do
  if [ "$(date +%s)" -ge "$deadline" ]; then
    {
      echo "formal_run: $proof passed its limit of $limit s, processes still running:"
      ps -o pid,stat,etime,time,rss,args -s "$pid" --forest
      echo "formal_run: last lines of the log before the limit:"
    } > "$log.limit" 2>&1
    tail -n 20 "$log" >> "$log.limit"
    kill -TERM -- "-$pid" 2> /dev/null
    sleep 5
    kill -KILL -- "-$pid" 2> /dev/null
    wait "$pid" 2> /dev/null
    cat "$log.limit" >> "$log"
    sed 's/^/  /' "$log.limit"
    rm -f "$log.limit"
    exit 124
  fi
  sleep 2
done
wait "$pid"
