#!/usr/bin/env bash
set -uo pipefail

build=$1
work=$(realpath -m "$2")
stage=$3
report=$(realpath -m "$4")
root=$(pwd)
config=${SMP_CONFIG:-$root/syn/$build/config.mk}
flow=${FLOW_HOME:?FLOW_HOME is not set}
results=$work/results/asap7/smp_$build/base
logs=$work/logs/asap7/smp_$build/base
mkdir -p "$(dirname "$report")"
rm -f "$report"

case $stage in
  synth) odb=1_synth.odb ;;
  floorplan) odb=2_floorplan.odb ;;
  route) odb=5_route.odb ;;
  *) echo "sta: FAIL unknown stage $stage"; exit 1 ;;
esac
if [ ! -f "$results/$odb" ]; then
  echo "sta $build: FAIL $results/$odb missing"
  exit 1
fi

# The ORFS open step loads the database, both corners and the stage SDC, then
# takes our reports on standard input.
echo "source $root/syn/sta.tcl" | SMP_STA_REPORT=$report SMP_STA_STAGE=$stage \
  make -C "$flow" DESIGN_CONFIG="$config" WORK_HOME="$work" \
  SMP_ROOT="$root" GUI_TIMING=1 "open_$odb" > "${report%.txt}-paths.txt" 2>&1
status=$?

if [ $status -ne 0 ] || [ "$(grep -c ' wns ' "$report" 2> /dev/null)" != 4 ]; then
  echo "sta $build: FAIL no slack report (see ${report%.txt}-paths.txt)"
  exit 1
fi
failed=0
while read -r corner check _ wns _ tns; do
  # Hold is repaired after clock tree synthesis, so before it hold is only reported.
  if [ "$stage" != route ] && [ "$check" = hold ]; then
    echo "sta $build $stage $corner $check: INFO wns $wns ps, tns $tns ps (not checked before CTS)"
  elif awk "BEGIN { exit !($wns < 0) }"; then
    echo "sta $build $stage $corner $check: FAIL wns $wns ps, tns $tns ps"
    failed=1
  else
    echo "sta $build $stage $corner $check: PASS wns $wns ps, tns $tns ps"
  fi
done < "$report"

# ROUTING
if [ "$stage" = route ]; then
  drc=$(grep -hoE 'Number of violations = [0-9]+' "$logs"/5_2_route.log 2> /dev/null | tail -1 | grep -oE '[0-9]+$')
  if [ -z "$drc" ]; then
    echo "sta $build route: FAIL no DRC count in $logs/5_2_route.log"
    failed=1
  elif [ "$drc" -ne 0 ]; then
    echo "sta $build route: FAIL $drc DRC violations"
    failed=1
  else
    echo "sta $build route: PASS 0 DRC violations"
  fi
  echo "route DRC $drc" >> "$report"
fi

exit $failed
