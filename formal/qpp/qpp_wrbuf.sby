# window address buffer with free data and free read and write spacing, at a window of four
# steps so that a short run passes through every slot; the depth covers every read and every
# replayed write at full rate
[tasks]
l3_bmc l3 bmc
l3_cover l3 cover
l10_bmc l10 bmc
l10_cover l10 cover
l13_bmc l13 bmc
l13_cover l13 cover

[options]
timeout 900
bmc: mode bmc
cover: mode cover
l3: depth 14
l10: depth 26
l13: depth 28

[engines]
smtbmc bitwuzla

[script]
l3: read_slang --top hk_qpp_wrbuf_formal -G SEG=3 -G WIN=4 hk_pkg.sv hk_ram_macro_pkg.sv hk_ram_1r1w.sv hk_qpp_wrbuf.sv hk_qpp_wrbuf_formal.sv
l10: read_slang --top hk_qpp_wrbuf_formal -G SEG=10 -G WIN=4 hk_pkg.sv hk_ram_macro_pkg.sv hk_ram_1r1w.sv hk_qpp_wrbuf.sv hk_qpp_wrbuf_formal.sv
l13: read_slang --top hk_qpp_wrbuf_formal -G SEG=13 -G WIN=4 hk_pkg.sv hk_ram_macro_pkg.sv hk_ram_1r1w.sv hk_qpp_wrbuf.sv hk_qpp_wrbuf_formal.sv
prep -top hk_qpp_wrbuf_formal
memory_map
opt -fast

[files]
rtl/pkg/hk_pkg.sv
rtl/common/hk_ram_macro_pkg.sv
rtl/common/hk_ram_1r1w.sv
rtl/qpp/hk_qpp_wrbuf.sv
formal/qpp/hk_qpp_wrbuf_formal.sv
