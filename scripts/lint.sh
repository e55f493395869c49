#!/usr/bin/env bash
set -uo pipefail

top=${TOP:-smp_top}
out=build/lint
mkdir -p "$out"
passed=0
failed=0

report() {
  if [ "$2" -eq 0 ]; then
    echo "lint $1: PASS"
    passed=$((passed + 1))
  else
    echo "lint $1: FAIL $3"
    failed=$((failed + 1))
  fi
}

for arg in "$@"; do
  build=${arg%%:*}
  filelist=${FILELIST_DIR:-rtl}/smp_$build.f
  vlt_params=()
  slang_params=()
  for p in ${arg#*:}; do
    vlt_params+=("-G$p")
    slang_params+=(-G "$p")
  done

  # Missing inputs fail both tools of the build.
  missing=""
  for f in "$filelist" rtl/lint/verilator.vlt rtl/lint/slang.f; do
    [ -f "$f" ] || missing="$missing $f"
  done
  if [ -z "$missing" ] && ! grep -q "/$top\.v\$" "$filelist"; then
    missing=" $top.v (not in $filelist)"
  fi
  if [ -n "$missing" ]; then
    report "verilator $build" 1 "missing$missing"
    report "slang $build" 1 "missing$missing"
    continue
  fi

  # VERILATOR
  log=$out/verilator-$build.log
  verilator --lint-only -Wall --top-module "$top" "${vlt_params[@]}" \
    rtl/lint/verilator.vlt -f "$filelist" \
    -v dv/models/fakeram7_256x256.v -v dv/models/fakeram7_64x256.v \
    -v dv/models/fakeram_256x64.v -v dv/models/fakeram7_64x28.v > "$log" 2>&1
  status=$?
  report "verilator $build" $status "($(grep -c '^%' "$log") messages, see $log)"
  [ $status -eq 0 ] || grep '^%' "$log" | head -20

  # SLANG
  log=$out/slang-$build.log
  slang -f rtl/lint/slang.f -f "$filelist" --top "$top" "${slang_params[@]}" \
    -v dv/models/fakeram7_256x256.v -v dv/models/fakeram7_64x256.v \
    -v dv/models/fakeram_256x64.v -v dv/models/fakeram7_64x28.v > "$log" 2>&1
  status=$?
  report "slang $build" $status "($(grep -cE ': (error|warning):' "$log") messages, see $log)"
  [ $status -eq 0 ] || grep -E ': (error|warning):' "$log" | head -20
done

echo "lint: $passed passed, $failed failed"
[ $failed -eq 0 ] && [ $passed -gt 0 ]
