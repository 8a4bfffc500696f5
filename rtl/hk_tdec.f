-f rtl/pkg/pkg.f
-f rtl/if/if.f
-f rtl/common/common.f
-f rtl/regs_jobq/regs_jobq.f
-f rtl/dma/dma.f
-f rtl/demap/demap.f
-f rtl/ratematch/ratematch.f
-f rtl/softbuf/softbuf.f
-f rtl/qpp/qpp.f
-f rtl/map/map.f
-f rtl/iter/iter.f
-f rtl/crc_out/crc_out.f
-f rtl/enc/enc.f
rtl/top/hk_tdec.sv
