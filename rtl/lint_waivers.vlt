`verilator_config

// hk_pkg serves every unit, and a unit's own lint build reads only part of it
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/hk_pkg.sv"

// the abort signal of the load interface is renamed in the generated C++ model, so the name is harmless
lint_off -rule SYMRSVDWORD -file "*rtl/if/hk_load_if.sv" -match "*'abort'*"

// addresses are 16-byte aligned, so hk_dma never reads the low four address bits
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/hk_dma_rd_if.sv" -match "*'req_addr'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/hk_dma_wr_if.sv" -match "*'req_addr'*"

// hk_dma counts write beats from req_beats and does not read data_last
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/hk_dma_wr_if.sv" -match "*'data_last'*"
