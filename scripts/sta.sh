#!/usr/bin/env bash
set -uo pipefail

name=$1
work=$(realpath -m "$2")
stage=$3
report=$(realpath -m "$4")
root=$(pwd)
flow=${FLOW_HOME:?FLOW_HOME is not set}
results=$work/results/asap7/smp_$name/base
logs=$work/logs/asap7/smp_$name/base
mkdir -p "$(dirname "$report")"
rm -f "$report"

# A build has its own config, and a unit of the small build takes the shared
# unit config.
if [ -f "$root/syn/$name/config.mk" ]; then
  config=$root/syn/$name/config.mk
  unit=
else
  config=$root/syn/unit/config.mk
  unit=$name
fi

case $stage in
  synth) odb=1_synth.odb ;;
  floorplan) odb=2_floorplan.odb ;;
  route) odb=5_route.odb ;;
  final) odb=6_final.odb ;;
  *) echo "sta: FAIL unknown stage $stage"; exit 1 ;;
esac
if [ ! -f "$results/$odb" ]; then
  echo "sta $name: FAIL $results/$odb missing"
  exit 1
fi
routed=0
if [ "$stage" = route ] || [ "$stage" = final ]; then
  routed=1
fi

# The ORFS open step loads the database, both corners, the stage SDC and, for
# the final database, the extracted parasitics, then takes our reports on
# standard input.
echo "source $root/syn/sta.tcl" | SMP_STA_REPORT=$report SMP_STA_STAGE=$stage \
  make -C "$flow" DESIGN_CONFIG="$config" WORK_HOME="$work" \
  SMP_ROOT="$root" SMP_UNIT="$unit" GUI_TIMING=1 "open_$odb" > "${report%.txt}-paths.txt" 2>&1
status=$?

if [ $status -ne 0 ] || [ "$(grep -c '^[WB]C .* wns ' "$report" 2> /dev/null)" != 4 ] ||
  [ "$(grep -c '^design ' "$report" 2> /dev/null)" != 3 ]; then
  echo "sta $name: FAIL no slack report (see ${report%.txt}-paths.txt)"
  exit 1
fi
if [ $routed = 1 ] && [ "$stage" = final ] && ! grep -q 'read_spef' "${report%.txt}-paths.txt"; then
  echo "sta $name: FAIL the final database was timed without extracted parasitics"
  exit 1
fi

failed=0
while read -r corner check _ wns _ tns; do
  # Hold is repaired after clock tree synthesis, so before it hold is only reported.
  if [ $routed = 0 ] && [ "$check" = hold ]; then
    echo "sta $name $stage $corner $check: INFO wns $wns ps, tns $tns ps (not checked before CTS)"
  elif awk "BEGIN { exit !($wns < 0) }"; then
    echo "sta $name $stage $corner $check: FAIL wns $wns ps, tns $tns ps"
    failed=1
  else
    echo "sta $name $stage $corner $check: PASS wns $wns ps, tns $tns ps"
  fi
done < <(grep '^[WB]C .* wns ' "$report")

# A count that must be zero: $1 step, $2 count, $3 what it counts, $4 where it comes from.
check_zero() {
  if [ -z "$2" ]; then
    echo "sta $name $1: FAIL no count of $3 in $4"
    failed=1
  elif [ "$2" -ne 0 ]; then
    echo "sta $name $1: FAIL $2 $3"
    failed=1
  else
    echo "sta $name $1: PASS 0 $3"
  fi
}

# LIMITED CROSSINGS
# The whole builds and the link units carry the four max-delay crossings of
# the SDC. Each must be timed as a max delay at both corners.
crossings=
case $name in
  large | small | link_*) crossings="slot pulse config hold" ;;
esac
for corner in WC BC; do
  for crossing in $crossings; do
    line=$(awk -v c="$corner" -v x="$crossing" '$1 == "cdc" && $2 == c && $3 == x' "$report")
    read -r _ _ _ _ paths _ other _ wns <<< "$line"
    if [ -z "$line" ] || [ -z "$wns" ]; then
      echo "sta $name $stage $corner cdc $crossing: FAIL no report line"
      failed=1
    elif [ "$paths" -eq 0 ]; then
      echo "sta $name $stage $corner cdc $crossing: FAIL no timed path"
      failed=1
    elif [ "$other" -ne 0 ]; then
      echo "sta $name $stage $corner cdc $crossing: FAIL $other of $paths paths without the max delay"
      failed=1
    elif awk "BEGIN { exit !($wns < 0) }"; then
      echo "sta $name $stage $corner cdc $crossing: FAIL wns $wns ps over $paths paths"
      failed=1
    else
      echo "sta $name $stage $corner cdc $crossing: PASS wns $wns ps over $paths paths"
    fi
  done
done

unconstrained=$(awk '$1 == "unconstrained" { print $2 }' "$report")
check_zero "$stage" "$unconstrained" "unconstrained endpoints" "$report"

# ROUTING
if [ $routed = 1 ]; then
  drc=$(grep -hoE 'Number of violations = [0-9]+' "$logs"/5_2_route.log 2> /dev/null | tail -1 | grep -oE '[0-9]+$')
  unrouted=$(awk '$1 == "route" && $2 == "unrouted" { print $3 }' "$report")
  check_zero route "$drc" "DRC violations" "$logs/5_2_route.log"
  check_zero route "$unrouted" "unrouted nets" "$report"
  echo "route drc $drc" >> "$report"
fi

exit $failed
