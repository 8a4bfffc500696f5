interface hk_csr_if;
  import hk_pkg::*;

  // settings from the register block
  logic [15:0]          dma_timeout;
  ecc_mem_e             ecc_inject_mem;
  logic                 ecc_inject_double;
  logic                 ecc_inject_arm;

  // status into the register block
  logic                 sb_ecc_injected;
  logic                 ext_ecc_injected;
  logic                 sb_ecc_corr;
  logic                 sb_ecc_uncorr;
  logic                 ext_ecc_corr;
  logic                 ext_ecc_uncorr;
  logic                 rd_ids_exhausted;
  logic                 wr_ids_exhausted;
  logic [JOB_SLOTS-1:0] job_wr_pending;

  modport jobq(output dma_timeout, output ecc_inject_mem, output ecc_inject_double, output ecc_inject_arm,
               input sb_ecc_injected, input ext_ecc_injected, input sb_ecc_corr, input sb_ecc_uncorr, input ext_ecc_corr,
               input ext_ecc_uncorr, input rd_ids_exhausted, input wr_ids_exhausted, input job_wr_pending);
  modport dma(input dma_timeout, output rd_ids_exhausted, output wr_ids_exhausted, output job_wr_pending);
  modport softbuf(input ecc_inject_mem, input ecc_inject_double, input ecc_inject_arm, output sb_ecc_injected,
                  output sb_ecc_corr, output sb_ecc_uncorr);
  modport iter(input ecc_inject_mem, input ecc_inject_double, input ecc_inject_arm, output ext_ecc_injected,
               output ext_ecc_corr, output ext_ecc_uncorr);
endinterface
