#!/usr/bin/env bash
# usage: eqv_map.sh RELEASE LLR_W WORK
# Proves hk_map_lint at RADIX = 2 sequentially equivalent to hk_map_lint on commit RELEASE,
# with abc's dprove on a miter of the two. Exits 0 only on a proof.
set -euo pipefail

release=$1
width=$2
mkdir -p "$3"
work=$(cd "$3" && pwd)
root=$(pwd)
yosys=${YOSYS:-yosys}
abc=${YOSYS_ABC:-yosys-abc}

rm -rf "$work/released"
mkdir -p "$work/released"
git archive "$release" rtl dv/unit/map | tar -x -C "$work/released"

# Each side is flattened with its macros as black boxes. Their ports then become ports of the
# top named by instance, so the miter feeds both sides the same macro read data and compares
# what each side drives into the macros.
read_side() {
  local name=$1 source=$2 tie=$3
  shift 3
  (
    cd "$source"
    "$yosys" -q -l "$work/$name.log" -p "
      read_verilog -sv -lib $(grep '^rtl/macros/fake' rtl/macros/macros.f | tr '\n' ' ')
      read_slang --top hk_map_lint $* -f rtl/pkg/pkg.f -f rtl/if/if.f -f rtl/common/common.f \
        -f rtl/map/map.f -f dv/unit/map/lint.f
      hierarchy -check -top hk_map_lint
      $tie
      proc
      flatten
      expose -evert t:fake*
      memory
      opt_clean
      rename hk_map_lint $name
      write_rtlil $work/$name.il"
  )
}

# The released engine has no double-binary ports. On the present one they stop being ports and,
# left undriven, read as zero in the miter.
db_ports=""
for port in cfg_db cfg_fb2 cfg_fy cfg_fw step_la_third out_le_third; do
  db_ports+=" hk_map_lint/w:$port"
done
read_side gold "$work/released" "" -GLLR_W="$width"
read_side gate "$root" "delete -port$db_ports" -GLLR_W="$width" -GRADIX=2

# write_aiger reports each input port bit as undriven, so those lines go to the log only
cd "$work"
"$yosys" -q -w 'like \$anyseq' -l miter.log -s "$root/formal/eqv_map/miter.ys"
"$abc" -c "read_aiger miter.aig; print_stats; dprove -v" >dprove.log 2>&1
tail -n 1 dprove.log
grep -q '^Networks are equivalent' dprove.log
