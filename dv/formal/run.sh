#!/usr/bin/env bash
# usage: run.sh <formal build folder> <unit.task list> <seeds>
set -u -o pipefail

out=$1
proofs=$2
seeds=$3
failed=0

printf '%-30s %-8s %s\n' check result seconds

# every sby task must end in PASS; a failure, an unknown, an error and a time-out all fail
for proof in $proofs; do
  unit=${proof%%.*}
  task=${proof#*.}
  dir=$out/bhm_${unit}_$task
  result=$(cut -d ' ' -f 1 "$dir/status" 2>/dev/null)
  seconds=$(sed -n 's/.*summary: Elapsed clock time.*(\([0-9]*\)).*/\1/p' "$dir/logfile.txt" 2>/dev/null)
  if [ "$result" != PASS ]; then
    failed=1
    result=${result:-NONE}
    [ -n "$seconds" ] || seconds="no result, see $out/bhm_${unit}_$task.log"
  fi
  printf '%-30s %-8s %s\n' "$unit $task" "$result" "$seconds"
done

# a run passes when it reaches its end with no error
for seed in $seeds; do
  log=$out/sim_$seed.log
  if grep -q '^TEST PASSED' "$log" 2>/dev/null && ! grep -q '%Error' "$log"; then
    result=pass
  else
    result=FAIL
    failed=1
  fi
  printf '%-30s %-8s\n' "simulation seed $seed" "$result"
done

exit $failed
