-f rtl/pkg/pkg.f
-f rtl/if/if.f
-f rtl/common/common.f
-f rtl/dma/dma.f
-f dv/tb/axi/axi.f
dv/sva/hk_dma_chk.sv
dv/sva/hk_dma_intake_chk.sv
dv/unit/dma/hk_dma_tb_if.sv
dv/unit/dma/hk_dma_env_pkg.sv
dv/unit/dma/hk_dma_tests_pkg.sv
dv/unit/dma/hk_dma_tb.sv
