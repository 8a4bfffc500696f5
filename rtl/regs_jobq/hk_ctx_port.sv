module hk_ctx_port
  import hk_pkg::*;
#(
    parameter  int PORTS  = NUM_UNITS,
    localparam int PORT_W = $clog2(PORTS)
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 live,
    // context written at validation
    input  logic                 write_valid,
    input  handle_t              write_handle,
    input  job_ctx_t             write_ctx,
    // unit read ports
    input  logic     [PORTS-1:0] req_valid,
    input  handle_t              req_handle  [PORTS],
    output logic     [PORTS-1:0] req_ready,
    output logic     [PORTS-1:0] rsp_valid,
    output job_ctx_t             rsp_ctx
);

  logic [ PORTS-1:0] grant;
  logic [PORT_W-1:0] grant_index;
  logic [PORT_W-1:0] last_q;
  logic [ PORTS-1:0] rsp_valid_q;
  logic              read;

  // round robin from the port after the last grant
  always_comb begin
    grant = '0;
    grant_index = '0;
    for (int step = PORTS; step >= 1; step--) begin
      logic [PORT_W:0] port;
      port = {1'b0, last_q} + (PORT_W + 1)'(step);
      if (port >= (PORT_W + 1)'(PORTS)) begin
        port = port - (PORT_W + 1)'(PORTS);
      end
      if (live && req_valid[port[PORT_W-1:0]]) begin
        grant = '0;
        grant[port[PORT_W-1:0]] = 1'b1;
        grant_index = port[PORT_W-1:0];
      end
    end
  end

  assign read = grant != '0;
  assign req_ready = grant;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_q <= PORT_W'(PORTS - 1);
      rsp_valid_q <= '0;
    end else begin
      if (read) begin
        last_q <= grant_index;
      end
      rsp_valid_q <= grant;
    end
  end

  // one read per cycle with a fixed latency keeps every port in request order
  hk_ram_1r1w #(
      .DEPTH(JOB_SLOTS),
      .WIDTH($bits(job_ctx_t))
  ) u_ctx_ram (
      .clk(clk),
      .rst_n(rst_n),
      .re(rst_n && read),
      .raddr(req_handle[grant_index]),
      .rdata(rsp_ctx),
      .we(rst_n && write_valid),
      .waddr(write_handle),
      .wdata(write_ctx)
  );

  assign rsp_valid = rsp_valid_q;

endmodule
