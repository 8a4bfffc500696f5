#!/bin/bash
# Builds every module instantiated by the netlist top into a Verilator library of its own, and
# gives each library wrapper the name of the module that it replaces.
# usage: build_units.sh <netlist folder> <build folder> <verilator> <verilator arguments>...
set -euo pipefail
library=$1
build=$2
verilator=$3
shift 3

# modules instantiated by one netlist module, whose names all carry the instance path
children() {
  awk '/^  \\[^ ]*\$hk_tdec\./ { print substr($1, 2) }' "$library/$1.v" | sort -u
}

# Verilator shortens long module names with a hash before it searches a library folder, so
# every file below a unit is named on the command line instead, and not in a -f file, which
# would expand the $ in the names.
subtree() {
  local queue=("$1")
  local module
  while [ ${#queue[@]} -gt 0 ]; do
    module=${queue[0]}
    queue=("${queue[@]:1}")
    echo "$library/$module.v"
    mapfile -t -O ${#queue[@]} queue < <(children "$module")
  done | sort -u
}

mkdir -p "$build/wrappers"
: > "$build/libraries.f"
index=0

mapfile -t units < <(children hk_tdec)
for module in "${units[@]}"; do
  index=$((index + 1))
  name=hk_gate_unit$index
  echo "$name: $module"
  mapfile -t files < <(subtree "$module")
  /usr/bin/time -f "$name: %e s, %M KB" "$verilator" "$@" --cc --build --lib-create "$name" \
    --top-module "$module" --Mdir "$build/$name" "${files[@]}"

  # The netlist names the module, and the ports that were interfaces, with escaped
  # identifiers, which the wrapper writes without the escape.
  sed -e 's/\b\([a-z_][][A-Za-z0-9_]*\.[][A-Za-z0-9_.]*\)/\\\1 /g' \
    -e "s/^module $name (/module \\\\$module (/" -e "s/-module \"$name\"/-module \"$module\"/" \
    "$build/$name/$name.sv" > "$build/wrappers/$name.sv"
  realpath "$build/$name/lib$name.a" >> "$build/libraries.f"
done

test "$index" -gt 0 || { echo "FAIL gate: the netlist top instantiates no module"; exit 1; }
