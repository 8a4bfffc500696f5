# 2 engines at K = 16, 32, 48, 64, with f1, f2 and the pair of positions free.
# Task l8 also leaves the read spacing free, the others read at full rate for solver time.
# The depth covers reset, setup and the L reads of the segment at full rate.
[tasks]
l8_bmc l8 bmc
l8_cover l8 cover
l16_bmc l16 bmc
l16_cover l16 cover
l24_bmc l24 bmc
l24_cover l24 cover
l32_bmc l32 bmc
l32_cover l32 cover

[options]
timeout 900
bmc: mode bmc
cover: mode cover
l8: depth 34
l16: depth 42
l24: depth 50
l32: depth 58

[engines]
smtbmc bitwuzla

[script]
l8: read_slang --top hk_qpp_formal -G NUM_MAP=2 -G SEG=8 -G CHECK_REF=1 -G ANY_PACE=1 hk_pkg.sv hk_addr_if.sv hk_ram_macro_pkg.sv hk_ram_1r1w.sv hk_qpp_add.sv hk_qpp_mod_add.sv hk_qpp_setup.sv hk_qpp_wrbuf.sv hk_qpp.sv hk_qpp_formal.sv
l16: read_slang --top hk_qpp_formal -G NUM_MAP=2 -G SEG=16 -G CHECK_REF=1 -G ANY_PACE=0 hk_pkg.sv hk_addr_if.sv hk_ram_macro_pkg.sv hk_ram_1r1w.sv hk_qpp_add.sv hk_qpp_mod_add.sv hk_qpp_setup.sv hk_qpp_wrbuf.sv hk_qpp.sv hk_qpp_formal.sv
l24: read_slang --top hk_qpp_formal -G NUM_MAP=2 -G SEG=24 -G CHECK_REF=1 -G ANY_PACE=0 hk_pkg.sv hk_addr_if.sv hk_ram_macro_pkg.sv hk_ram_1r1w.sv hk_qpp_add.sv hk_qpp_mod_add.sv hk_qpp_setup.sv hk_qpp_wrbuf.sv hk_qpp.sv hk_qpp_formal.sv
l32: read_slang --top hk_qpp_formal -G NUM_MAP=2 -G SEG=32 -G CHECK_REF=1 -G ANY_PACE=0 hk_pkg.sv hk_addr_if.sv hk_ram_macro_pkg.sv hk_ram_1r1w.sv hk_qpp_add.sv hk_qpp_mod_add.sv hk_qpp_setup.sv hk_qpp_wrbuf.sv hk_qpp.sv hk_qpp_formal.sv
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
