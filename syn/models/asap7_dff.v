// ASAP7 flip-flops of the synthesized netlist, for the Verilator run

// The PDK models are UDP tables, which Verilator turns into blocking updates at
// the clock edge, so a flop whose D is a buffered or inverted copy of another
// flop can take that flop's new value in the same edge. These models update
// with nonblocking assignments instead.
module DFFHQx4_ASAP7_75t_R (
    output reg Q,
    input      D,
    input      CLK
);

  always @(posedge CLK) Q <= D;

endmodule

// SETN wins over RESETN, as in the PDK table
module DFFASRHQNx1_ASAP7_75t_R (
    output reg QN,
    input      D,
    input      RESETN,
    input      SETN,
    input      CLK
);

  always @(posedge CLK or negedge RESETN or negedge SETN) begin
    if (!SETN) QN <= 1'b0;
    else if (!RESETN) QN <= 1'b1;
    else QN <= ~D;
  end

endmodule
