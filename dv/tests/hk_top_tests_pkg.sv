package hk_top_tests_pkg;

  // hk_pkg shares names with the model, so only these come from it
  import hk_pkg::NUM_RINGS;
  import hk_pkg::CAP_MAX;
  import hk_pkg::SB_SLOTS;
  import hk_pkg::NUM_PROC;
  import hk_pkg::DESC_BYTES;
  import hk_pkg::DESC_BEATS;
  import hk_pkg::CPL_BYTES;
  import hk_pkg::AXI_RD_LIVE;
  import hk_pkg::AXI_WR_LIVE;
  import hk_pkg::AXI_WR_IDS;
  import hk_pkg::AXI_STRB_W;
  import hk_pkg::APB_ADDR_W;
  import hk_pkg::SYM_TDATA_W;
  import hk_pkg::LBL_TDATA_W;
  import hk_pkg::RING_REGS_BASE;
  import hk_pkg::RING_REGS_STRIDE;
  import hk_pkg::STAT_REGS_BASE;
  import hk_pkg::STAT_REGS_STRIDE;
  import hk_pkg::RING_BASE_LO;
  import hk_pkg::RING_BASE_HI;
  import hk_pkg::RING_SIZE;
  import hk_pkg::RING_HEAD;
  import hk_pkg::RING_TAIL;
  import hk_pkg::RING_CQ_BASE_LO;
  import hk_pkg::RING_CQ_BASE_HI;
  import hk_pkg::RING_CQ_SIZE;
  import hk_pkg::RING_CQ_HEAD;
  import hk_pkg::RING_CQ_TAIL;
  import hk_pkg::RING_CTRL;
  import hk_pkg::RING_STATUS;
  import hk_pkg::RING_IRQ_STATUS;
  import hk_pkg::RING_IRQ_ENABLE;
  import hk_pkg::STAT_JOBS_OK;
  import hk_pkg::STAT_CLEAR;
  import hk_pkg::REG_ID;
  import hk_pkg::REG_CONFIG;
  import hk_pkg::REG_STATUS;
  import hk_pkg::REG_DROPPED;
  import hk_pkg::REG_DMA_TIMEOUT;
  import hk_pkg::REG_POST_TIMEOUT;
  import hk_pkg::REG_ECC_INJECT;
  import hk_pkg::REG_ECC_SB_CORR;
  import hk_pkg::REG_ECC_SB_UNCORR;
  import hk_pkg::REG_ECC_EXT_CORR;
  import hk_pkg::REG_ECC_EXT_UNCORR;
  import hk_pkg::REG_IRQ_PENDING;
  import hk_pkg::BLOCK_ID;
  import hk_pkg::DMA_TIMEOUT_DEFAULT;
  import hk_pkg::POST_TIMEOUT_DEFAULT;
  import hk_pkg::ncb_max;
  import hk_pkg::floor_log2;
  import hk_model_pkg::*;
  import hk_axi_pkg::*;
  import hk_tb_pkg::*;


  // decoded bits per clock of target 1
  localparam real THROUGHPUT_TARGET = 0.58;

  class hk_top_tests;

    hk_tb_env env;

    function new(hk_tb_env env);
      this.env = env;
    endfunction

    task run(string name);
      case (name)
        "directed": directed();
        "random": random();
        "reset": reset_traffic();
        "regs": regs();
        "invalid": invalid();
        "job_errors": job_errors();
        "cq_full": cq_full();
        "abort_reuse": abort_reuse();
        "silent": silent();
        "reverse": reverse();
        "short_b2b": short_b2b();
        "throughput": throughput();
        "encode": encode_loop();
        "rings": rings();
        "reset_rings": reset_rings();
        default: $fatal(1, "no top test named %s", name);
      endcase
    endtask

    // largest engine count that divides a power-of-two block
    function int engines();
      return 1 << floor_log2(env.num_map);
    endfunction

    function real uniform(real low, real high);
      return low + (high - low) * real'($urandom_range(1000)) / 1000.0;
    endfunction

    extern task directed();
    extern task random();
    extern task reset_traffic();
    extern task regs();
    extern task invalid();
    extern task job_errors();
    extern task cq_full();
    extern task abort_reuse();
    extern task silent();
    extern task reverse();
    extern task short_b2b();
    extern task throughput();
    extern task encode_loop();
    extern task rings();
    extern task reset_rings();

    extern function int invalid_case(hk_job_cfg cfg, int index);
    extern function bit mapped(int addr);
    extern task check_reset_values();
    extern task ring_registers(int ring);

  endclass

  `include "hk_test_basic.svh"
  `include "hk_test_regs.svh"
  `include "hk_test_checks.svh"
  `include "hk_test_reset.svh"
  `include "hk_test_queues.svh"
  `include "hk_test_recovery.svh"
  `include "hk_test_throughput.svh"
  `include "hk_test_encode.svh"
  `include "hk_test_rings.svh"

endpackage
