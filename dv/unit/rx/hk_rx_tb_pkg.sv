package hk_rx_tb_pkg;

  import hk_model_pkg::*;

  // one decode job as the testbench follows it through bind, combine and load
  class rx_job;
    hk_job_cfg cfg;
    int id;
    int handle = -1;
    int slot = -1;

    // received LLR of every transmitted bit, in order
    int llr[$];

    // decoder inputs expected and received
    int exp_ls[$];
    int exp_lp1[$];
    int exp_lp2[$];
    int exp_lt[$];
    int next_image[$];
    int got[3][$];
    int got_lt[$];

    // progress
    bit binding;
    bit bound;
    bit acked;
    bit ack_err;
    bit ack_dropped;
    bit demap_done;
    bit loaded;
    bit finished;
    bit killed;
    bit rm_holds;
    bit sb_holds;
    bit rm_passed;
    bit sb_passed;
    bit rm_released;
    bit sb_released;
    bit rm_held_at_kill;
    bit sb_held_at_kill;
    longint kill_time;
    int status;
    int ecc_corr;
    bit refilled;
    bit refill_err;
    longint refill_base;
    int refill_bad_beat = -1;
    bit refill_beats[$];
    int refill_beats_read;
    int symbols_sent;
    int words_loaded;
    longint first_beat_time = -1;
    longint last_beat_time = -1;
    longint start_time = -1;
    longint end_time = -1;

    // planned kills
    int kill_at_symbol = -1;
    int kill_at_word = -1;
    bit kill_at_bind;
    int kill_after_bind = -1;

    function new(int id, hk_job_cfg cfg);
      this.id  = id;
      this.cfg = cfg;
    endfunction

    function int symbols();
      return cfg.e / cfg.qm();
    endfunction

  endclass

  // one read of a refill as the dma takes it
  class refill_read;
    rx_job job;
    int handle;
    longint base;
    int ofs;
    int beats;
    int sent;
    bit failed;
    bit dropped;
    longint due;
  endclass

endpackage
