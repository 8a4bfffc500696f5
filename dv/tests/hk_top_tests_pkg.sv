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
  import hk_pkg::ncb_max;
  import hk_pkg::floor_log2;
  import hk_model_pkg::*;
  import hk_axi_pkg::*;
  import hk_tb_pkg::*;


  // decoded bits per clock of target 1
  localparam real THROUGHPUT_TARGET = 0.58;

  // target 3, cycles from a failure to its error record
  localparam int RECOVERY_LIMIT = 2000;

  // ECC_INJECT fields, and the order in which the four ECC counters are read
  localparam int ECC_MEM_SOFT_BUFFER = 0;
  localparam int ECC_MEM_EXTRINSIC_A = 1;
  localparam int ECC_MEM_EXTRINSIC_B = 2;
  localparam int ECC_INJECT_DOUBLE = 32'h4;
  localparam int ECC_INJECT_ARM = 32'h100;
  localparam int COUNT_SB_CORR = 0;
  localparam int COUNT_SB_UNCORR = 1;
  localparam int COUNT_EXT_CORR = 2;
  localparam int COUNT_EXT_UNCORR = 3;

  // fields that the random descriptors break
  localparam int RANDOM_BREAK_FIELDS = 25;

  // DMA_TIMEOUT reads at least this
  localparam int DMA_TIMEOUT_LEAST = 16;

  // injection re-arm cases
  localparam int INJECT_K = 256;
  localparam int INJECT_REARMS = 8;
  localparam int INJECT_MARGIN = 200;
  localparam int INJECT_SPREAD = 6;
  localparam int INJECT_WRITE_LEAD = 4;
  localparam int INJECT_FAR = 128;
  localparam int INJECT_SERIES = 3;

  typedef class hk_ring_feeder;
  typedef class hk_write_watch;
  typedef class hk_spill_bench;
  typedef class hk_spill_area;
  typedef class hk_codeword;
  typedef class hk_post_watch;
  typedef class hk_idle_watch;
  typedef class hk_inject_sample;
  typedef class hk_kill_watch;
  typedef class hk_abort_crc_watch;
  typedef class hk_abort_crc_case;
  typedef class hk_read_kill_watch;
  typedef class hk_enc_watch;
  typedef class hk_slow_watch;
  typedef class hk_ring_watch;
  typedef class hk_reset_watch;
  typedef class hk_meet_watch;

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
        "global_regs": global_regs();
        "invalid": invalid();
        "qpp": qpp_check();
        "qpp_cases": qpp_cases();
        "job_errors": job_errors();
        "cq_full": cq_full();
        "abort_reuse": abort_reuse();
        "silent": silent();
        "reverse": reverse();
        "short_b2b": short_b2b();
        "cap_bound": cap_bound();
        "throughput": throughput();
        "encode": encode_loop();
        "enc_abort": enc_abort();
        "ecc": ecc();
        "recover_read_slverr": recover("read_slverr");
        "recover_read_decerr": recover("read_decerr");
        "recover_write_timeout": recover("write_timeout");
        "recover_ecc_sb": recover("ecc_sb");
        "recover_ecc_ext": recover("ecc_ext");
        "recover_tag_mismatch": recover("tag_mismatch");
        "recover_abort": recover("abort");
        "recover_expiry_burst": expiry_burst();
        "accuracy": accuracy();
        "short": short_blocks();
        "crc_first": crc_first();
        "puncture": puncture();
        "saturate": saturate();
        "abort_writes": abort_writes();
        "kmax": kmax_blocks();
        "retx": retx_combining();
        "spill": spill_refill();
        "spill_width": spill_width();
        "spill_race": spill_race();
        "refill_ecc": refill_ecc();
        "spill_err": spill_error();
        "refill_err": refill_error();
        "spill_abort": spill_abort();
        "refill_kill": refill_kill();
        "refill_expire": refill_expire();
        "refill_window": refill_window();
        "refill_post_window": refill_post_window();
        "abort_burst_window": abort_burst_window(1'b0);
        "abort_retx_window": abort_burst_window(1'b1);
        "expiry_burst_window": expiry_burst_window();
        "abort_dup_window": abort_dup_window();
        "abort_post_window": abort_post_window();
        "kill_ctx_read": kill_ctx_read();
        "abort_crc_pass": abort_crc_pass();
        "enc_kill_slots": enc_kill_slots();
        "enc_kill_take": enc_kill_take();
        "abort_held_slots": abort_held_slots();
        "abort_slow_burst": abort_slow_burst();
        "rings": rings();
        "reset_rings": reset_rings();
        "reset_spill_write": reset_spill_transfer(1'b0);
        "reset_refill": reset_spill_transfer(1'b1);
        "idle": idle_status();
        "inject": inject_rearm();
        "stop_rules": stop_rules();
        "stop_mirror": stop_mirror();
        "stop_limit": stop_limit();
        "crc_cost": crc_cost();
        "radix_throughput": radix_throughput();
        "half_iter": half_iter();
        "db_encode": db_encode();
        "db_invalid": db_invalid();
        "db_directed": db_directed();
        "db_random": db_random();
        "db_loopback": db_loopback();
        "db_mixed": db_mixed();
        "db_config": db_config();
        "db_short": db_short();
        "db_crc_first": db_crc_first();
        "db_puncture": db_puncture();
        "db_saturate": db_saturate();
        "db_abort_writes": db_abort_writes();
        "db_refill_ecc": db_refill_ecc();
        "db_ecc": db_ecc();
        "db_throughput": db_throughput();
        "db_half_iter": db_half_iter();
        "db_accuracy": db_accuracy();
        "enc_kill_read": enc_kill_read();
        "ecc_corr_kill": ecc_corr_kill();
        "binary_couple": binary_couple();
        "short_reset": short_reset();
        "timeout_raise": timeout_raise();
        "enc_ring_abort": enc_ring_abort();
        "enc_ring_error": enc_ring_error();
        "enc_ring_reuse": enc_ring_reuse();
        "reset_ports": reset_ports();
        "meet_w1c": meet_w1c();
        "meet_count": meet_count();
        "meet_tlast": meet_tlast();
        "meet_round_robin": meet_round_robin();
        "meet_tail_abort": meet_tail_abort();
        "meet_abort_expiry": meet_abort_expiry();
        "soak": soak();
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
    extern task global_regs();
    extern task invalid();
    extern task qpp_check();
    extern task qpp_cases();
    extern task job_errors();
    extern task cq_full();
    extern task abort_reuse();
    extern task silent();
    extern task reverse();
    extern task short_b2b();
    extern task cap_bound();
    extern task throughput();
    extern task encode_loop();
    extern task enc_abort();
    extern task ecc();
    extern task recover(string event_name);
    extern task accuracy();
    extern task short_blocks();
    extern task crc_first();
    extern task puncture();
    extern task saturate();
    extern task abort_writes();
    extern task kmax_blocks();
    extern task retx_combining();
    extern task spill_refill();
    extern task spill_width();
    extern task spill_race();
    extern task refill_ecc();
    extern task spill_error();
    extern task refill_error();
    extern task spill_abort();
    extern task refill_kill();
    extern task refill_expire();
    extern task refill_window();
    extern task refill_post_window();

    // kills against the header of a burst
    extern task header_in_cycle(hk_kill_watch watch, hk_tb_burst burst, longint unsigned cycle);
    extern task abort_in_cycle(hk_kill_watch watch, hk_tb_ring ring, longint unsigned cycle,
                               int port_delay, bit at_negedge = 1'b0);
    extern function hk_tb_job kill_side_job(real ebn0_db);
    extern task kill_follow_up(hk_tb_job killed, int ring, string what, output bit hung);
    extern task abort_burst_window(bit retx);
    extern task expiry_burst_window();
    extern task kill_ctx_read();

    // postings against an abort write
    extern task submit_timed(hk_kill_watch watch, hk_tb_job job, int ring,
                             output longint unsigned read_done);
    extern task abort_reenable(hk_tb_ring ring, string what);
    extern task abort_dup_window();
    extern task abort_post_window();
    extern task own_post_pass(hk_kill_watch watch, bit failing, ref int port_delay,
                              ref longint worst, output bit hung);

    // an abort against a late CRC pass
    extern function hk_tb_job late_crc_job(hk_job_cfg base, hk_tb_burst symbols, hk_cpl_rec rec,
                                           byte_q bytes);
    extern task late_crc_abort(hk_abort_crc_watch watch, hk_tb_ring ring, longint unsigned cycle,
                               int port_delay);
    extern task abort_crc_pass();

    // killed encode jobs and their slots
    extern function hk_tb_job slot_job(int k, int e);
    extern function hk_tb_job killed_slot_job(int k, int e);
    extern task abort_at_cycle(hk_enc_watch watch, hk_tb_ring ring, longint unsigned cycle,
                               int port_delay);
    extern task slots_released(hk_enc_watch watch, hk_tb_ring ring, int killed, string what,
                               bit follow = 1'b1, int record_limit = RECOVERY_LIMIT);
    extern task slots_follow(hk_enc_watch watch, int rings[$], string what,
                             bit judge = 1'b1);
    extern function void slots_judge(hk_enc_watch watch);
    extern task enc_kill_queued(hk_enc_watch watch);
    extern task enc_kill_fill(hk_enc_watch watch);
    extern task enc_kill_slots();
    extern task take_pass(hk_enc_watch watch, bit own_ring, bit fast_bus, int first, int last,
                          ref int port_delay, ref int release_lead, ref longint worst,
                          output bit hung);
    extern task enc_kill_take();
    extern task abort_held_slots();
    // kills of a job whose burst arrives slowly
    extern function hk_tb_job slow_job(int k);
    extern function hk_tb_job slow_next_job(int k);
    extern task slow_release(hk_tb_ring ring, hk_tb_job job, longint unsigned kill, bit aborted,
                             longint unsigned stop_cycle, inout longint unsigned seen[]);
    extern function void slow_judge(string what, hk_tb_job job, longint unsigned kill,
                                    longint unsigned seen, int bound);
    extern function void slow_report(string what, hk_tb_job job, longint unsigned kill, int symbol,
                                     longint unsigned seen[]);
    extern task slow_abort_pass(hk_slow_watch watch, int k, bit stalled);
    extern task slow_length_pass(hk_slow_watch watch, int tail);
    extern task slow_refill_pass(hk_slow_watch watch);
    extern task abort_slow_burst();

    extern task rings();
    extern task reset_rings();
    extern task reset_spill_transfer(bit refill);
    extern task first_cycle_after_reset();
    extern task first_cycle_read(int addr, bit [31:0] expected, string name);

    extern function int invalid_case(hk_job_cfg cfg, int index);
    extern function void break_field(hk_job_cfg cfg, int field);
    extern function int random_descriptor(output hk_job_cfg cfg, input int kmax_used);
    extern function bit permutes(hk_job_cfg cfg);
    extern function int qpp_engines(int k, bit most);
    extern function int multiple_without(int step, int q, int k);
    extern function bit mapped(int addr);
    extern task check_reset_values();
    extern task ring_registers(int ring);
    extern function int nonnull_in_stream(hk_job_cfg cfg, int stream);
    extern function int segment_limit();
    extern function int largest_segment(int parts);
    extern function int fewest_engines(int k);
    extern function hk_job_cfg retransmission(hk_job_cfg first);
    extern function void check_metric_range(hk_tb_job job);
    extern task run_jobs(hk_job_cfg cfgs[$], real ebn0[$], int limit, string what);

    // ECC and recovery
    longint unsigned first_event;
    extern function string ecc_mem_name(int mem);
    extern function hk_job_cfg ecc_cfg(int k);
    extern function hk_tb_job coded_job(hk_job_cfg cfg, bit payload[$], real ebn0_db);
    extern function void random_payload(hk_job_cfg cfg, output bit payload[$]);
    extern task read_ecc_counts(output longint unsigned counts[4]);
    extern task arm_ecc(int mem, bit double_bit);
    extern task wait_quiet(hk_ring_feeder feeder, int limit = 200000);
    extern task held_record(hk_tb_job job, int limit, output hk_cpl_rec rec);
    extern task ecc_single(int mem);
    extern task ecc_double(int mem, hk_ring_feeder feeder);
    extern function void recovery_measure(string what, longint unsigned event_cycle, hk_tb_job job,
                                          ref longint worst);
    extern task recover_read(region_kind_e kind, ref longint worst);
    extern task recover_write_timeout(ref longint worst);
    extern task recover_ecc(int mem, hk_ring_feeder feeder, ref longint worst);
    extern task recover_tag_mismatch(hk_ring_feeder feeder, ref longint worst);
    extern task header_at(hk_post_watch watch, hk_tb_burst burst, longint unsigned cycle);
    extern function void expiry_measure(string what, hk_tb_job job, longint unsigned limit,
                                        ref longint worst, ref longint earliest_seen);
    extern function hk_tb_burst own_tag_burst(hk_tb_job job);
    extern task expiry_burst();
    extern function string job_stage(hk_tb_job job);
    extern task recover_abort(ref longint worst);
    extern function hk_job_cfg target2_cfg();
    extern function hk_tb_job label_job(int k);
    extern task enc_kill(int k, bit on_last, ref longint worst);

    // STATUS.IDLE against what the bus shows
    extern task idle_status();
    extern task idle_late_read(hk_idle_watch watch, int delay);
    extern task idle_held_spill(hk_idle_watch watch);

    // ECC_INJECT re-arming
    extern function bit [31:0] inject_value(bit double_bit);
    extern task arm_idle(bit double_bit);
    extern task read_inject(output hk_inject_sample sample);
    extern function hk_tb_job inject_job(int k);
    extern task start_burst(hk_tb_job job);
    extern task release_record(hk_tb_job job);
    extern task inject_rearm_single();
    extern task inject_calibrate(output int last_armed, output int first_clear);
    extern task inject_at(int delay, output hk_cpl_rec rec, output bit [31:0] after);
    extern task inject_sweep();
    extern task inject_double_series();
    extern task inject_rearm();

    // stop rules and decode time across radices
    extern function int build_radix();
    extern function hk_tb_burst coded_burst(hk_job_cfg cfg, real ebn0_db);
    extern function hk_tb_job burst_job(hk_job_cfg cfg, hk_tb_burst symbols);
    extern function void stop_trace(hk_job_cfg cfg, hk_tb_burst symbols, output bit crc_at[$],
                                    output bit stable_at[$]);
    extern function int first_stop(bit crc_at[$], bit stable_at[$]);
    extern task stop_pairs(hk_job_cfg cfg, hk_tb_burst symbols, int n, bit crc_first);
    extern task stop_rules();
    extern task stop_mirror();
    extern task limit_jobs(hk_job_cfg cfg, hk_tb_burst symbols, int n);
    extern task stop_limit();
    extern function void steady_bus();
    extern task timed_job(hk_tb_job job, output longint cycles);
    extern task crc_cost();
    extern task radix_throughput();
    extern task half_iter();

    // double-binary jobs
    extern function void db_code(hk_job_cfg cfg, int nu, bit swap);
    extern function void encode_length(hk_job_cfg cfg, int longest_pct);
    extern function hk_tb_job db_encode_job(int k, int nu, bit db, bit term, bit swap,
                                            int modulation, int longest_pct);
    extern task db_encode();
    extern function int db_invalid_case(hk_job_cfg cfg, int index);
    extern task db_invalid();

    // double-binary decode jobs
    extern task db_start();
    extern function void db_good_code(hk_job_cfg cfg, int nu, bit swap);
    extern function hk_job_cfg db_cfg(int k, int p, int nu, int modulation, real rate,
                                      bit swap = 1'b1);
    extern function hk_job_cfg db_random_cfg(int p, int kmax_used);
    extern function hk_tb_burst db_clean_burst(hk_job_cfg cfg, bit payload[$], int nv);
    extern function int db_peak_llr(hk_job_cfg cfg, hk_tb_burst burst);
    extern function hk_tb_job db_clean_job(hk_job_cfg cfg, bit payload[$], int nv);
    extern function void db_expect_block(hk_tb_job job, bit payload[$], string what);
    extern task db_directed();
    extern task db_random();
    extern function void db_random_goals(hk_job_cfg cfgs[$], int big);
    extern task db_loopback();
    extern task db_mixed();
    extern task db_config();
    extern function void db_metric_range(hk_tb_job job);
    extern function void db_saturated_couples(hk_job_cfg cfg, output int count[4]);
    extern function hk_tb_job db_flipped_job(hk_job_cfg cfg, bit payload[$], int flips);
    extern task db_short();
    extern task db_crc_first();
    extern task db_puncture();
    extern task db_saturate();
    extern task db_abort_writes();
    extern task db_refill_ecc();
    extern task db_ecc();
    extern function hk_job_cfg db_ecc_cfg();
    extern task db_ecc_single(int mem);
    extern task db_ecc_double(int mem, hk_ring_feeder feeder);
    extern task db_throughput();
    extern task db_half_iter();
    extern function hk_job_cfg db_accuracy_cfg();
    extern task db_accuracy();

    // killed jobs against their open reads and queued corrections
    extern task kill_jobs_poll(hk_read_kill_watch watch, hk_tb_ring ring);
    extern function void kill_read_checks(hk_read_kill_watch watch, hk_tb_job job, string what);
    extern function hk_tb_job kill_read_job(int k, longint unsigned addr, int status);
    extern task kill_read_error(hk_read_kill_watch watch, int late_min, int late_max, int timeout,
                                string what);
    extern task kill_read_abort(hk_read_kill_watch watch, int offset, ref int port_delay,
                                output int seen);
    extern task enc_kill_read();
    extern function hk_job_cfg ecc_kill_cfg();
    extern task ecc_kill_run(hk_read_kill_watch watch, int mem, int proc, int offset,
                             ref int port_delay, output int seen, output longint corrected);
    extern task ecc_kill_sweep(hk_read_kill_watch watch, int mem, int first, int last);
    extern task ecc_corr_kill();
    // legal input at the bound checkers
    extern task binary_couple();
    extern function hk_job_cfg fixed_decode_cfg();
    extern task short_reset();
    extern task timeout_raise();

    // encode jobs of one ring against a killed payload read of another
    extern task enc_ring_start(output hk_ring_watch watch);
    extern task enc_ring_post(hk_ring_watch watch, hk_tb_job job, output longint unsigned posted,
                              output longint unsigned recorded);
    extern task enc_ring_reference(hk_ring_watch watch, output longint span,
                                   output longint read_lead);
    extern function void enc_ring_judge(string what, longint unsigned posted,
                                        longint unsigned recorded, longint idle_span);
    extern function void enc_ring_record_late(hk_ring_watch watch, string what,
                                              longint unsigned event_cycle,
                                              longint unsigned reads[$]);
    extern task enc_ring_kill(hk_ring_watch watch, int answer_delay, output hk_tb_job killed,
                              output longint unsigned issued);
    extern task enc_ring_abort();
    extern task enc_ring_error();
    extern task enc_ring_reuse();

    // handshake ports and first accesses around resets
    extern task reset_first_cycle(hk_reset_watch watch, int n, bit write, string what);
    extern task reset_jobs(string what);
    extern task reset_in_traffic(hk_reset_watch watch, int cycles, int round);
    extern task reset_ports();

    // register writes against hardware updates of the same register
    extern function hk_axi_region meet_region(int ring, region_kind_e kind);
    extern task meet_record_out(hk_meet_watch watch, int ring, int addresses, string what);
    extern task meet_timed_write(hk_meet_watch watch, hk_axi_region region, int ring, int offset,
                                 int addr, bit [31:0] data, output longint unsigned b,
                                 output longint unsigned w);
    extern task meet_drain(hk_tb_ring ring);
    extern task meet_w1c();
    extern function void meet_step(string what, int offsets[$], int values[$], int count);
    extern task meet_count();
    extern task meet_tlast();
    extern function void meet_rounds(string what, int order[$], int per_ring);
    extern task meet_round_robin();
    extern task meet_tail_abort();
    extern task meet_abort_expiry();

    // rings traffic with aborts, failing transfers, expiry and resets
    extern task soak();

  endclass

  `include "hk_test_basic.svh"
  `include "hk_test_regs.svh"
  `include "hk_test_global.svh"
  `include "hk_test_checks.svh"
  `include "hk_test_reset.svh"
  `include "hk_test_queues.svh"
  `include "hk_test_recovery.svh"
  `include "hk_test_throughput.svh"
  `include "hk_test_encode.svh"
  `include "hk_test_ecc.svh"
  `include "hk_test_accuracy.svh"
  `include "hk_test_corners.svh"
  `include "hk_test_spill.svh"
  `include "hk_test_rings.svh"
  `include "hk_test_idle.svh"
  `include "hk_test_inject.svh"
  `include "hk_test_radix.svh"
  `include "hk_test_qpp.svh"
  `include "hk_test_refill.svh"
  `include "hk_test_kill_burst.svh"
  `include "hk_test_kill_ctx.svh"
  `include "hk_test_abort_post.svh"
  `include "hk_test_abort_crc.svh"
  `include "hk_test_abort_slow.svh"
  `include "hk_test_db.svh"
  `include "hk_test_db_checks.svh"
  `include "hk_test_db_decode.svh"
  `include "hk_test_db_corners.svh"
  `include "hk_test_db_targets.svh"
  `include "hk_test_kill_reads.svh"
  `include "hk_test_legal.svh"
  `include "hk_test_enc_kill.svh"
  `include "hk_test_enc_ring.svh"
  `include "hk_test_reset_ports.svh"
  `include "hk_test_meet.svh"
  `include "hk_test_soak.svh"

endpackage
