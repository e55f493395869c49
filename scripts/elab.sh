#!/usr/bin/env bash
set -uo pipefail

top=${TOP:-smp_top}
out=build/elab
mkdir -p "$out"
passed=0
failed=0

for arg in "$@"; do
  build=${arg%%:*}
  filelist=${FILELIST_DIR:-rtl}/smp_$build.f
  params=""
  for p in ${arg#*:}; do
    params="$params -G $p"
  done
  if [ ! -f "$filelist" ] || ! grep -q "/$top\.v\$" "$filelist"; then
    echo "elab $build: FAIL $top.v missing or not in $filelist"
    failed=$((failed + 1))
    continue
  fi

  # The macro model only supplies the ports of the blackbox.
  log=$out/$build.log
  yosys -l "$log" -q -p "
    read_slang -f $filelist --top $top $params --blackboxed-module fakeram7_256x256 --blackboxed-module fakeram7_64x256 \
      --blackboxed-module fakeram_256x64 --blackboxed-module fakeram7_64x28 \
      dv/models/fakeram7_256x256.v dv/models/fakeram7_64x256.v dv/models/fakeram_256x64.v dv/models/fakeram7_64x28.v
    hierarchy -check -top $top
    proc
    flatten
    opt_clean
    select -set latches t:\$dlatch t:\$adlatch t:\$dlatchsr
    tee -o $out/$build-latches.txt select -list @latches
    tee -o $out/$build-latch-nets.txt select -list @latches %x:+[Q] @latches %d
    tee -o $out/$build-loops.txt scc
    tee -o $out/$build-check.txt check
  " > /dev/null 2>&1
  status=$?

  latches=$(grep -c . "$out/$build-latches.txt" 2> /dev/null || true)
  loops=$(grep -oE "Found [0-9]+ SCCs\.$" "$out/$build-loops.txt" 2> /dev/null | grep -oE "[0-9]+" | tail -1 || true)
  problems=$(grep -cE '^Warning' "$out/$build-check.txt" 2> /dev/null || true)
  if [ $status -ne 0 ] || [ -z "$loops" ] || [ ! -f "$out/$build-check.txt" ]; then
    echo "elab $build: FAIL yosys did not finish (see $log)"
    grep -E 'ERROR|error:' "$log" | head -10
    failed=$((failed + 1))
  elif [ "$latches" -ne 0 ] || [ "$loops" -ne 0 ] || [ "$problems" -ne 0 ]; then
    echo "elab $build: FAIL $latches latches, $loops loops, $problems check warnings"
    sed 's/^/  latch /' "$out/$build-latch-nets.txt" | head -20
    grep 'Found an SCC' "$out/$build-loops.txt" | head -20
    grep -E '^Warning' "$out/$build-check.txt" | head -20
    failed=$((failed + 1))
  else
    echo "elab $build: PASS no latches, loops, undriven or multiply driven nets"
    passed=$((passed + 1))
  fi
done

echo "elab: $passed passed, $failed failed"
[ $failed -eq 0 ] && [ $passed -gt 0 ]
