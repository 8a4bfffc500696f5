module hk_qpp_add #(
    parameter int BANK_W = 4,
    parameter int OFS_W  = 13
) (
    input  logic [BANK_W-1:0] a_bank,
    input  logic [ OFS_W-1:0] a_ofs,
    input  logic [BANK_W-1:0] b_bank,
    input  logic [ OFS_W-1:0] b_ofs,
    input  logic [  BANK_W:0] banks,
    input  logic [   OFS_W:0] seg_len,
    output logic [BANK_W-1:0] sum_bank,
    output logic [ OFS_W-1:0] sum_ofs
);

  logic [ OFS_W-1:0] ofs_plain;
  logic [ OFS_W+1:0] ofs_wrap;
  logic              carry;
  logic [  BANK_W:0] bank_plain;
  logic [  BANK_W:0] bank_plus;
  logic [BANK_W+1:0] bank_plain_wrap;
  logic [BANK_W+1:0] bank_plus_wrap;
  logic [BANK_W-1:0] bank_no_carry;
  logic [BANK_W-1:0] bank_carry;

  // offset digit, both candidates at once
  assign ofs_plain = a_ofs + b_ofs;
  assign ofs_wrap = {2'b00, a_ofs} + {2'b00, b_ofs} - {1'b0, seg_len};
  assign carry = !ofs_wrap[OFS_W+1];
  assign sum_ofs = carry ? ofs_wrap[OFS_W-1:0] : ofs_plain;

  // bank digit for either carry, selected late
  assign bank_plain = {1'b0, a_bank} + {1'b0, b_bank};
  assign bank_plus = {1'b0, a_bank} + {1'b0, b_bank} + 1'b1;
  assign bank_plain_wrap = {1'b0, bank_plain} - {1'b0, banks};
  assign bank_plus_wrap = {1'b0, bank_plus} - {1'b0, banks};
  assign bank_no_carry = bank_plain_wrap[BANK_W+1] ? bank_plain[BANK_W-1:0] :
      bank_plain_wrap[BANK_W-1:0];
  assign bank_carry = bank_plus_wrap[BANK_W+1] ? bank_plus[BANK_W-1:0] : bank_plus_wrap[BANK_W-1:0];
  assign sum_bank = carry ? bank_carry : bank_no_carry;

endmodule
