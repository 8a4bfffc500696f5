package hk_demap_tb_pkg;

  import hk_model_pkg::*;

  // how the burst of a job is framed
  typedef enum int {
    SHAPE_NORMAL,
    SHAPE_SHORT,
    SHAPE_LONG,
    SHAPE_MISS,
    SHAPE_NO_USER
  } shape_e;

  // when the job is killed
  typedef enum int {
    KILL_NONE,
    KILL_SETUP,
    KILL_SYMBOL,
    KILL_TAIL,
    KILL_LAST
  } kill_e;

  // where the symbols come from
  typedef enum int {
    SOURCE_CODED,
    SOURCE_UNIFORM,
    SOURCE_POINTS,
    SOURCE_SMALL
  } source_e;

  class demap_job;
    int id;
    hk_job_cfg cfg;
    int handle = -1;
    int nv;
    shape_e shape = SHAPE_NORMAL;
    kill_e kill_mode = KILL_NONE;
    int kill_after;
    bit ack_err;

    // stimulus and expected values; bits[] holds the transmitted bits of coded and point sources
    int i_in[$];
    int q_in[$];
    int bits[$];
    int llr[$];

    // progress seen at the ports
    bit bound;
    bit held;
    bit burst_sent;
    bit killed;
    longint kill_edge = -1;
    longint hit_edge = -1;
    bit slot_asked;
    longint slot_answer_edge = -1;
    bit expect_release;
    bit passed;
    bit errored;
    bit released;
    bit done;
    int slot = -1;
    int beats;
    bit last_seen;
    longint header_cycle = -1;
    longint first_symbol_cycle = -1;
    longint last_symbol_cycle = -1;
    longint length_cycle = -1;

    function new(int job_id);
      id  = job_id;
      cfg = new();
    endfunction

    function int symbols();
      return cfg.e / cfg.qm();
    endfunction

    // symbol beats sent after the header
    function int sent();
      return i_in.size();
    endfunction

    function string describe();
      return $sformatf(
          "job %0d handle %0d mod %0d E %0d amp %0d rr %0d frac %0d nv %0d shape %s kill %s",
          id,
          handle,
          cfg.modulation,
          cfg.e,
          cfg.amp,
          cfg.rr,
          cfg.frac,
          nv,
          shape.name(),
          kill_mode.name()
      );
    endfunction
  endclass

endpackage
