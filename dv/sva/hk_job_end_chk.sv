module hk_job_end_chk #(
    parameter int SOURCES = 8,
    parameter int SLOT_W  = 6,
    parameter int BANKS   = 8,
    parameter int BANK_W  = 3
) (
    input logic               clk,
    input logic               rst_n,
    input logic [SOURCES-1:0] staged,
    input logic [ SLOT_W-1:0] slot_addr[SOURCES]
);

  logic shared_bank;

  // two ends of one cycle on one queue bank
  always_comb begin
    shared_bank = 1'b0;
    for (int i = 0; i < SOURCES; i++) begin
      for (int j = 0; j < i; j++) begin
        if (staged[i] && staged[j]
            && (BANKS == 1 || BANK_W'(slot_addr[i]) == BANK_W'(slot_addr[j]))) begin
          shared_bank = 1'b1;
        end
      end
    end
  end

  a_one_end_per_bank :
  assert property (@(posedge clk) disable iff (!rst_n) !shared_bank);

  c_two_ends :
  cover property (@(posedge clk) disable iff (!rst_n) $countones(staged) > 1);

endmodule

bind hk_job_end hk_job_end_chk #(
    .SOURCES(SOURCES),
    .SLOT_W (SLOT_W),
    .BANKS  (BANKS),
    .BANK_W (BANK_W)
) u_hk_job_end_chk (
    .clk(clk),
    .rst_n(rst_n),
    .staged(staged_q),
    .slot_addr(slot_addr)
);
