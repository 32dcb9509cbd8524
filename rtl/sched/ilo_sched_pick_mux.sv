// One-hot select of N words, an AND-OR tree per output bit
`include "ilo_assert.svh"

module ilo_sched_pick_mux #(
    parameter int unsigned N = 8,
    parameter int unsigned W = 8
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic [N-1:0]        sel_i,
    input  logic [N-1:0][W-1:0] data_i,
    output logic [W-1:0]        data_o
);

  for (genvar k = 0; k < W; k++) begin : g_bit
    logic [N-1:0] column;

    for (genvar e = 0; e < N; e++) begin : g_entry
      assign column[e] = data_i[e][k];
    end

    assign data_o[k] = |(sel_i & column);
  end

  `ILO_ASSERT_ONEHOT0(pick_mux_sel_onehot, sel_i)

endmodule
