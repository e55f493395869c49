#!/usr/bin/env bash
# Runs Verilator with the arguments given, then deletes the intermediate files
# of its -Mdir folder (precompiled headers, objects, archives, generated C++
# and dependency files), which are about nine tenths of a testbench build on
# disk. The executable and the logs stay, and make rebuilds from the sources
# when they change. VLT_KEEP=1 keeps the intermediates.
set -euo pipefail

mdir=""
args=("$@")
for ((i = 0; i < ${#args[@]}; i++)); do
  if [ "${args[i]}" = "-Mdir" ] && [ $((i + 1)) -lt ${#args[@]} ]; then
    mdir=${args[i + 1]}
  fi
done

"${VERILATOR_BIN:-verilator}" "$@"

if [ -n "$mdir" ] && [ "${VLT_KEEP:-0}" != 1 ]; then
  find "$mdir" -maxdepth 1 -type f \( -name '*.gch' -o -name '*.o' -o -name '*.a' \
    -o -name '*.cpp' -o -name '*.h' -o -name '*.d' \) -delete
fi
