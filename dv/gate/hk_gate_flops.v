// Plain models of the PDK's positive-edge D flip-flops, for Verilator only. The PDK models them
// as table primitives, which Verilator 5.052 turns into blocking updates with a trigger of their
// own per instance. A flop fed straight from another flop could then take the new value at the
// same edge, and the netlist ran at about 50 cycles per second. Verilator is two-state, so the X
// rows of the tables do not apply there. Icarus keeps the PDK models.

module DFFHQNx1_ASAP7_75t_R (
    output reg  QN,
    input  wire D,
    input  wire CLK
);
  always @(posedge CLK) QN <= !D;
endmodule

module DFFHQNx2_ASAP7_75t_R (
    output reg  QN,
    input  wire D,
    input  wire CLK
);
  always @(posedge CLK) QN <= !D;
endmodule

module DFFHQNx3_ASAP7_75t_R (
    output reg  QN,
    input  wire D,
    input  wire CLK
);
  always @(posedge CLK) QN <= !D;
endmodule

module DFFHQx4_ASAP7_75t_R (
    output reg  Q,
    input  wire D,
    input  wire CLK
);
  always @(posedge CLK) Q <= D;
endmodule
