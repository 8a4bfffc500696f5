`verilator_config

// hk_pkg serves every unit, and a unit's own lint build reads only part of it
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/hk_pkg.sv"

// the abort signal of the load interface is renamed in the generated C++ model, so the name is harmless
lint_off -rule SYMRSVDWORD -file "*rtl/if/hk_load_if.sv" -match "*'abort'*"
