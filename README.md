# Hawkshead-TDEC

Hawkshead-TDEC is a turbo codec subsystem in SystemVerilog. It decodes turbo-coded
return-link bursts with up to eight parallel max-log-MAP engines and encodes
forward-link blocks, driven by descriptor rings in memory. The ports and
registers are specified in `doc/interface.rst`, and the register header for
software is `sw/include/hk_tdec_regs.h`.

## Build and test

Every command runs from the repository root. The checks that CI runs are

    make lint test elab

| Target | Runs |
| --- | --- |
| `lint` | Verilator `-Wall` and slang on every lint configuration |
| `test` | every unit test, with one PASS or FAIL line per test |
| `elab` | Yosys elaboration of every lint configuration, failing on a latch, a combinational loop, or an undriven or multiply driven net |
| `clean` | removes `build/` |

The tools are Verilator 5.052, slang, Yosys with `read_slang`, Python 3 and gcc.
