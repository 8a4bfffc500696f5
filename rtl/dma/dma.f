rtl/dma/hk_dma_pkg.sv
rtl/dma/hk_dma_timer.sv
rtl/dma/hk_dma_ids.sv
rtl/dma/hk_dma_ctx.sv
rtl/dma/hk_dma_slots.sv
rtl/dma/hk_dma_rd.sv
rtl/dma/hk_dma_wr_intake.sv
rtl/dma/hk_dma_wr.sv
rtl/dma/hk_dma.sv
