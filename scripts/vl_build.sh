#!/usr/bin/env bash
# usage: vl_build.sh VERILATOR ARGUMENT...
# Runs one Verilator build and, once it has linked its executable, deletes from its --Mdir the
# precompiled headers, objects and archives that only its C++ compile reads. A precompiled
# header takes over 100 MB, and make ci makes about 60 builds and 43 mutant copies: kept, they
# filled 24 GB. The next build of the same folder compiles again, through ccache
# where it is installed. A failed build keeps its files.
set -euo pipefail

verilator=$1
shift
mdir=
top=
prefix=
grouped=0
args=("$@")
for ((i = 0; i < ${#args[@]}; i++)); do
  case ${args[$i]} in
    --Mdir) mdir=${args[$((i + 1))]:-} ;;
    --top-module) top=${args[$((i + 1))]:-} ;;
    --prefix) prefix=${args[$((i + 1))]:-} ;;
    --output-groups) grouped=1 ;;
  esac
done
[ -n "$prefix" ] || prefix=V$top

# Without --output-groups the fast-path C++ is joined into about one file per build job, and
# making its precompiled header took more CPU time than it saved on so few files. Those files
# include the plain header instead, and make is told that the precompiled one is up to date.
pch_flags=()
if [ "$grouped" -eq 0 ] && [ "$prefix" != V ]; then
  pch_flags=(-MAKEFLAGS "VK_PCH_I_FAST=-include${prefix}__pch.h"
    -MAKEFLAGS "--assume-old=${prefix}__pch.h.fast.gch")
fi

"$verilator" "$@" "${pch_flags[@]}"

if [ -n "$mdir" ] && [ -d "$mdir" ]; then
  rm -f "$mdir"/*.gch "$mdir"/*.o "$mdir"/*.a
fi
