interface hk_stat_if;
  import hk_pkg::*;

  // one record per completion written
  logic              upd_valid;
  ring_t             upd_ring;
  logic              upd_ok;
  logic              upd_decode;
  logic              upd_crc_fail;
  logic              upd_nonconv;
  logic [ITER_W-1:0] upd_half_iters;
  logic [K_W-1:0]    upd_bits;

  // register reads and the clear strobe
  logic              rd_en;
  ring_t             rd_ring;
  logic [2:0]        rd_index;
  logic [31:0]       rd_data;
  logic              clear;
  ring_t             clear_ring;

  modport jobq(output upd_valid, output upd_ring, output upd_ok, output upd_decode, output upd_crc_fail,
               output upd_nonconv, output upd_half_iters, output upd_bits, output rd_en, output rd_ring,
               output rd_index, input rd_data, output clear, output clear_ring);
  modport stats(input upd_valid, input upd_ring, input upd_ok, input upd_decode, input upd_crc_fail,
                input upd_nonconv, input upd_half_iters, input upd_bits, input rd_en, input rd_ring,
                input rd_index, output rd_data, input clear, input clear_ring);
endinterface
