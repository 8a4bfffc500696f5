rtl/if/hk_ctx_if.sv
rtl/if/hk_evt_if.sv
rtl/if/hk_kill_if.sv
rtl/if/hk_job_if.sv
rtl/if/hk_tag_if.sv
rtl/if/hk_post_if.sv
rtl/if/hk_dma_rd_if.sv
rtl/if/hk_dma_wr_if.sv
rtl/if/hk_csr_if.sv
rtl/if/hk_stat_if.sv
rtl/if/hk_load_if.sv
rtl/if/hk_engine_if.sv
rtl/if/hk_addr_if.sv
rtl/if/hk_hd_if.sv
rtl/if/hk_llr_if.sv
rtl/if/hk_bind_if.sv
rtl/if/hk_cmb_if.sv
rtl/if/hk_sbrd_if.sv
