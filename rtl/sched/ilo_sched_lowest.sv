// Index of the lowest set bit, by a prefix OR and an OR tree per index bit
`include "ilo_assert.svh"

module ilo_sched_lowest #(
    parameter int unsigned N    = 8,
    parameter int unsigned IDXW = 3
) (
    input  logic            clk_i,
    input  logic            rst_ni,
    input  logic [   N-1:0] vec_i,
    output logic            found_o,
    output logic [IDXW-1:0] idx_o
);

  localparam logic [N-1:0] One = 1;

  logic [N-1:0] below;
  logic [N-1:0] lowest;

  // below[e] is set when some bit under e is set
  always_comb begin
    below = vec_i << 1;
    for (int unsigned shift = 1; shift < N; shift = shift * 2) begin
      below = below | (below << shift);
    end
  end

  assign lowest  = vec_i & ~below;
  assign found_o = |vec_i;

  for (genvar k = 0; k < IDXW; k++) begin : g_bit
    logic [N-1:0] has_bit;

    for (genvar e = 0; e < N; e++) begin : g_entry
      assign has_bit[e] = ((e >> k) & 1) == 1;
    end

    assign idx_o[k] = |(lowest & has_bit);
  end

  `ILO_ASSERT_ONEHOT0(lowest_onehot, lowest)
  `ILO_ASSERT(lowest_is_set, !found_o || (((vec_i >> idx_o) & One) != '0))
  `ILO_ASSERT(lowest_none_below, (vec_i & ((One << idx_o) - One)) == '0)

endmodule
