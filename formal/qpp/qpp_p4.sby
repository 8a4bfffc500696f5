# 4 engines at K = 32, 64, with f1, f2 and the pair of positions free.
# Tasks l8 and l16 also leave the read spacing free, and l16 leaves out the polynomial
# check for solver time, which l16f makes at full rate. The depth covers reset, setup and
# the L reads of the segment at full rate.
[tasks]
l8_bmc l8 bmc
l8_cover l8 cover
l16_bmc l16 bmc
l16_cover l16 cover
l16f_bmc l16f bmc
l16f_cover l16f cover

[options]
timeout 900
bmc: mode bmc
cover: mode cover
l8: depth 37
l16: depth 45
l16f: depth 45

[engines]
smtbmc bitwuzla

[script]
l8: read_slang --top hk_qpp_formal -G NUM_MAP=4 -G SEG=8 -G CHECK_REF=1 -G ANY_PACE=1 hk_pkg.sv hk_addr_if.sv hk_ram_macro_pkg.sv hk_ram_1r1w.sv hk_qpp_add.sv hk_qpp_mod_add.sv hk_qpp_setup.sv hk_qpp_wrbuf.sv hk_qpp.sv hk_qpp_formal.sv
l16: read_slang --top hk_qpp_formal -G NUM_MAP=4 -G SEG=16 -G CHECK_REF=0 -G ANY_PACE=1 hk_pkg.sv hk_addr_if.sv hk_ram_macro_pkg.sv hk_ram_1r1w.sv hk_qpp_add.sv hk_qpp_mod_add.sv hk_qpp_setup.sv hk_qpp_wrbuf.sv hk_qpp.sv hk_qpp_formal.sv
l16f: read_slang --top hk_qpp_formal -G NUM_MAP=4 -G SEG=16 -G CHECK_REF=1 -G ANY_PACE=0 hk_pkg.sv hk_addr_if.sv hk_ram_macro_pkg.sv hk_ram_1r1w.sv hk_qpp_add.sv hk_qpp_mod_add.sv hk_qpp_setup.sv hk_qpp_wrbuf.sv hk_qpp.sv hk_qpp_formal.sv
prep -top hk_qpp_formal
memory_map
opt -fast

[files]
rtl/pkg/hk_pkg.sv
rtl/if/hk_addr_if.sv
rtl/common/hk_ram_macro_pkg.sv
rtl/common/hk_ram_1r1w.sv
rtl/qpp/hk_qpp_add.sv
rtl/qpp/hk_qpp_mod_add.sv
rtl/qpp/hk_qpp_setup.sv
rtl/qpp/hk_qpp_wrbuf.sv
rtl/qpp/hk_qpp.sv
formal/qpp/hk_qpp_formal.sv
