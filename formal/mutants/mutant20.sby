# mutant 20 against the original, in two unbounded proofs: in hk_crc_out the output lane
# hears a context response exactly while it waits for one, and under that rule the mutated
# lane gives the outputs of the original (k-induction at depth 4); each proof has a cover
# that a block goes out
[tasks]
lemma_prove lemma prove
lemma_cover lemma cover
lane_prove lane prove
lane_cover lane cover

[options]
timeout 900
prove: mode prove
cover: mode cover
cover: depth 20

lane_prove: depth 4

[engines]
lemma_prove: abc pdr
lane_prove: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
lemma: read_slang --top hk_mutant20_formal hk_pkg.sv hk_ram_macro_pkg.sv hk_ram_1r1w_macro.sv hk_ram_1r1w.sv hk_fifo.sv hk_hd_if.sv hk_ctx_if.sv hk_evt_if.sv hk_kill_if.sv hk_dma_wr_if.sv hk_stat_if.sv hk_crc_engine.sv hk_crc_lane.sv hk_out_pack.sv hk_out_lane.sv hk_stats.sv hk_crc_out.sv hk_mutant20_formal.sv
lane: read_slang --top hk_mutant20_lane_formal hk_pkg.sv hk_crc_engine.sv hk_out_lane.sv hk_out_lane_mutant.sv hk_mutant20_side.sv hk_mutant20_side_mutant.sv hk_mutant20_lane_formal.sv
lemma: prep -top hk_mutant20_formal
lane: prep -top hk_mutant20_lane_formal
memory_map
opt -fast

[files]
rtl/pkg/hk_pkg.sv
rtl/common/hk_ram_macro_pkg.sv
rtl/common/hk_ram_1r1w_macro.sv
rtl/common/hk_ram_1r1w.sv
rtl/common/hk_fifo.sv
rtl/if/hk_hd_if.sv
rtl/if/hk_ctx_if.sv
rtl/if/hk_evt_if.sv
rtl/if/hk_kill_if.sv
rtl/if/hk_dma_wr_if.sv
rtl/if/hk_stat_if.sv
rtl/crc_out/hk_crc_engine.sv
rtl/crc_out/hk_crc_lane.sv
rtl/crc_out/hk_out_pack.sv
rtl/crc_out/hk_out_lane.sv
rtl/crc_out/hk_stats.sv
rtl/crc_out/hk_crc_out.sv
formal/mutants/hk_mutant20_formal.sv
formal/mutants/hk_mutant20_side.sv
formal/mutants/hk_mutant20_lane_formal.sv
$MUTANT_WORK/hk_out_lane_mutant.sv
$MUTANT_WORK/hk_mutant20_side_mutant.sv
