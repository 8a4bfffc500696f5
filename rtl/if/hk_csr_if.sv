interface hk_csr_if;
  import hk_pkg::*;

  // settings from the register block
  logic [15:0]          dma_timeout;
  ecc_mem_e             ecc_inject_mem;
  logic                 ecc_inject_double;
  logic                 ecc_inject_arm;
  logic                 ecc_inject_write;

  // status into the register block
  logic                 sb_ecc_armed;
  logic                 ext_ecc_armed;
  logic                 sb_ecc_corr;
  logic                 sb_ecc_uncorr;
  logic                 ext_ecc_corr;
  logic                 ext_ecc_uncorr;
  logic                 rd_ids_exhausted;
  logic                 wr_ids_exhausted;
  logic [JOB_SLOTS-1:0] job_rd_pending;
  logic [JOB_SLOTS-1:0] job_wr_pending;
  logic                 dma_idle;

  modport jobq(output dma_timeout, output ecc_inject_mem, output ecc_inject_double, output ecc_inject_arm,
               output ecc_inject_write, input sb_ecc_armed, input ext_ecc_armed, input sb_ecc_corr,
               input sb_ecc_uncorr, input ext_ecc_corr, input ext_ecc_uncorr, input rd_ids_exhausted,
               input wr_ids_exhausted, input job_rd_pending, input job_wr_pending, input dma_idle);
  modport dma(input dma_timeout, output rd_ids_exhausted, output wr_ids_exhausted, output job_rd_pending,
              output job_wr_pending, output dma_idle);
  modport softbuf(input ecc_inject_mem, input ecc_inject_double, input ecc_inject_arm, input ecc_inject_write,
                  output sb_ecc_armed, output sb_ecc_corr, output sb_ecc_uncorr);
  modport iter(input ecc_inject_mem, input ecc_inject_double, input ecc_inject_arm, input ecc_inject_write,
               output ext_ecc_armed, output ext_ecc_corr, output ext_ecc_uncorr);
endinterface
