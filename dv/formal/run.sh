#!/usr/bin/env bash
# usage: run.sh <build> <units> <seeds> <cycles>
set -u -o pipefail

build=$1
units=$2
seeds=$3
cycles=$4
out=$build/formal
here=$(cd "$(dirname "$0")" && pwd)
failed=0
mkdir -p "$out"

printf '%-24s %-8s %s\n' check result seconds
for unit in $units; do
  for seed in $seeds; do
    log=$out/sim_${unit}_$seed.log
    start=$SECONDS
    "$build/sim/fv_$unit/sim" +verilator+seed+"$seed" +verilator+rand+reset+2 +cycles="$cycles" \
      > "$log" 2>&1
    if grep -q '^TEST PASSED' "$log"; then result=pass; else result=FAIL; failed=1; fi
    printf '%-24s %-8s %d\n' "sim $unit seed $seed" "$result" $((SECONDS - start))
  done
done

# every task of a unit must end in PASS; a failure, an unknown and a time-out all fail
for unit in $units; do
  file=bhm_$unit.sby
  start=$SECONDS
  (cd "$here" && timeout "${FV_TIMEOUT:-1200}" "${SBY:-sby}" -f --prefix "$out/bhm_$unit" -j 2 "$file") \
    > "$out/bhm_$unit.log" 2>&1
  rc=$?
  for status in "$out"/bhm_"$unit"_*/status; do
    task=$(basename "$(dirname "$status")")
    printf '%-24s %-8s %s\n' "${task#bhm_}" "$(cut -d " " -f 1 "$status")" \
      "$(sed -n 's/.*Elapsed clock time.*(\([0-9]*\)).*/\1/p' "$out/$task/logfile.txt")"
  done
  if [ $rc -ne 0 ]; then
    echo "bhm_$unit: sby returned $rc after $((SECONDS - start)) s, see $out/bhm_$unit.log"
    failed=1
  fi
done

exit $failed
