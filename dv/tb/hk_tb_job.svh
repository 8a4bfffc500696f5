class hk_tb_burst;

  int tag;
  int nv = 16;
  int sym_i[$];
  int sym_q[$];
  bit header_user = 1'b1;

  // filled by the source
  int symbols_sent;
  bit started;
  bit done;
  bit cut;
  longint unsigned header_cycle;
  longint unsigned end_cycle;

  function int beats();
    return 1 + sym_i.size();
  endfunction

endclass

class hk_tb_job;

  static int count = 0;

  int id;
  hk_job_cfg cfg;
  int ring = -1;
  int slot = -1;

  // stimulus
  hk_tb_burst burst;
  bit auto_burst = 1'b1;
  byte unsigned payload[$];

  // expectation
  hk_cpl_rec expected;
  int alternatives[$];
  byte unsigned out_bytes[$];
  int labels[$];
  bit expect_labels;

  // progress
  bit posted;
  bit fetch_issued;
  bit fetched;
  bit fetch_failed;
  bit burst_queued;
  bit done;
  longint unsigned post_cycle;
  longint unsigned fetch_cycle;
  longint unsigned done_cycle;
  longint unsigned first_write_cycle;
  hk_cpl_rec seen;
  int labels_seen[$];
  bit labels_done;
  bit labels_closed;

  // the block's own buffer, closed when the record arrives
  hk_tb_window window;

  function new(hk_job_cfg cfg);
    id = count++;
    this.cfg = cfg;
    expected = new();
  endfunction

  function bit is_decode();
    return cfg.job_type == JOB_DECODE;
  endfunction

  function string name();
    return $sformatf("job %0d (ring %0d slot %0d tag %04h)", id, ring, slot, cfg.tag & 'hffff);
  endfunction

  function hk_tb_window data_window();
    return window;
  endfunction

  function void add_window(hk_tb_axi_monitor monitor);
    window = new(
        hk_tb_window::WIN_DATA,
        longint'(cfg.data_addr),
        longint'((cfg.k - cfg.filler) / 8),
        -1,
        this
    );
    monitor.add(window);
  endfunction

endclass

// an address range the block may touch, with its owner
class hk_tb_window;

  typedef enum int {
    WIN_DESC,
    WIN_CQ,
    WIN_DATA,
    WIN_SPILL
  } kind_e;

  kind_e kind;
  longint unsigned base;
  longint unsigned size;
  int ring;
  hk_tb_job job;
  bit open = 1'b1;
  int writes;
  longint unsigned first_write_cycle;
  longint unsigned last_write_cycle;

  function new(kind_e kind, longint unsigned base, longint unsigned size, int ring = -1,
               hk_tb_job job = null);
    this.kind = kind;
    this.base = base;
    this.size = size;
    this.ring = ring;
    this.job  = job;
  endfunction

  function bit holds(longint unsigned addr);
    return addr >= base && addr < base + size;
  endfunction

  // reads move whole beats, so a read may run on to the end of the last beat
  function bit holds_beat(longint unsigned addr);
    return addr >= base && addr < ((base + size + 15) & ~longint'(15));
  endfunction

  function string name();
    case (kind)
      WIN_DESC: return $sformatf("descriptor ring %0d", ring);
      WIN_CQ:   return $sformatf("completion queue %0d", ring);
      WIN_DATA: return $sformatf("data of %s", job == null ? "no job" : job.name());
      default:  return $sformatf("spill area at %h", base);
    endcase
  endfunction

endclass
