#!/usr/bin/env bash
# usage: vl_build.sh VERILATOR ARGUMENT...
# Runs one Verilator build and, once it has linked its executable, deletes from its --Mdir the
# precompiled headers, objects and archives that only its C++ compile reads. The two precompiled
# headers of a build take over 200 MB, and make ci makes about 60 builds and 36 mutant copies:
# kept, they filled 24 GB. The next build of the same folder compiles again, through ccache
# where it is installed. A failed build keeps its files.
set -euo pipefail

verilator=$1
shift
mdir=
args=("$@")
for ((i = 0; i + 1 < ${#args[@]}; i++)); do
  if [ "${args[$i]}" = --Mdir ]; then
    mdir=${args[$((i + 1))]}
  fi
done

"$verilator" "$@"

if [ -n "$mdir" ] && [ -d "$mdir" ]; then
  rm -f "$mdir"/*.gch "$mdir"/*.o "$mdir"/*.a
fi
