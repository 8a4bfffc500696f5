package hk_enc_tb_pkg;

  import hk_model_pkg::*;

  typedef enum int {
    KILL_NONE,
    KILL_TIME,
    KILL_FETCH,
    KILL_BEATS,
    KILL_DONE
  } kill_mode_e;

  typedef enum int {
    FAULT_NONE,
    FAULT_SLVERR,
    FAULT_TIMEOUT
  } fault_e;

  typedef class dma_request;

  // one encode job and what the bench has seen of it
  class enc_job;
    int id;
    hk_job_cfg cfg;
    int handle;
    byte unsigned payload[$];
    int labels[$];
    fault_e fault;
    kill_mode_e kill_mode;
    int kill_after;
    int hold_ready;
    int error_delay;
    enc_job after;
    bit slow_dma;
    int answer_after[$];
    int fault_burst;
    bit slverr_first;
    dma_request request;

    longint present_cycle;
    longint taken_cycle;
    longint request_cycle;
    longint kill_cycle;
    longint error_cycle;
    longint first_beat_cycle;
    longint last_taken_cycle;
    longint release_cycle;
    bit taken;
    bit killed;
    bit error_seen;
    bit ended;
    bit done_seen;
    bit stream_done;
    int presented;
    int accepted;
    bit closing_owed;

    function new(int ident);
      id = ident;
      cfg = new();
      handle = -1;
      fault = FAULT_NONE;
      kill_mode = KILL_NONE;
      kill_after = 0;
      hold_ready = 0;
      error_delay = 0;
      slow_dma = 0;
      fault_burst = -1;
      slverr_first = 0;
      request = null;
      after = null;
      present_cycle = -1;
      taken_cycle = -1;
      request_cycle = -1;
      first_beat_cycle = -1;
      kill_cycle = -1;
      error_cycle = -1;
      release_cycle = -1;
    endfunction

    function string describe();
      return $sformatf("job %0d (handle %0d, %s)", id, handle, cfg.sprint());
    endfunction
  endclass

  // one burst of a payload read, issued on the bus at issue_cycle and answered from start_cycle
  class dma_burst;
    int request;
    int job_id;
    int handle;
    int tag;
    longint addr;
    int first_beat;
    int beats;
    int sent;
    bit slverr;
    bit slverr_first;
    bit timeout;
    longint issue_cycle;
    longint start_cycle;
    longint gap_until;
  endclass

  // one payload read request
  class dma_request;
    int id;
    int handle;
    int tag;
    dma_burst bursts[$];
    int open_bursts;
    bit failed;
    bit closed;
    longint last_beat_cycle = -1;
    longint done_cycle = -1;
  endclass

endpackage
