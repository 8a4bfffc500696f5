interface hk_tag_if;
  import hk_pkg::*;

  logic    lookup_valid;
  logic    lookup_ready;
  tag_t    lookup_tag;
  logic    rsp_valid;
  logic    rsp_hit;
  handle_t rsp_handle;
  logic    dropped;

  modport demap(output lookup_valid, output lookup_tag, input lookup_ready, input rsp_valid, input rsp_hit,
                input rsp_handle, output dropped);
  modport jobq(input lookup_valid, input lookup_tag, output lookup_ready, output rsp_valid, output rsp_hit,
               output rsp_handle, input dropped);
endinterface
