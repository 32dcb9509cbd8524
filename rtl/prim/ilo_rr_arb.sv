// Round-robin arbiter, pointer moves past the winner on accept
`include "ilo_assert.svh"

module ilo_rr_arb #(
    parameter int unsigned N = 4,
    localparam int unsigned IdxW = (N > 1) ? $clog2(N) : 1
) (
    input  logic            clk_i,
    input  logic            rst_ni,
    input  logic [N-1:0]    req_i,
    input  logic            accept_i,
    output logic [N-1:0]    gnt_o,
    output logic [IdxW-1:0] gnt_idx_o,
    output logic            gnt_valid_o
);

  logic [N-1:0] mask_q;
  logic [N-1:0] masked_req;
  logic [N-1:0] pick_masked;
  logic [N-1:0] pick_plain;

  assign masked_req = req_i & mask_q;

  // lowest set bit
  assign pick_masked = masked_req & (~masked_req + 1'b1);
  assign pick_plain = req_i & (~req_i + 1'b1);
  assign gnt_o = (masked_req != '0) ? pick_masked : pick_plain;
  assign gnt_valid_o = (req_i != '0);

  always_comb begin
    gnt_idx_o = '0;
    for (int unsigned i = 0; i < N; i++) begin
      if (gnt_o[i]) gnt_idx_o |= IdxW'(i);
    end
  end

  // Next mask has every bit above the winner set
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) mask_q <= '1;
    else if (accept_i && gnt_valid_o) mask_q <= ~((gnt_o << 1) - 1'b1) & ~gnt_o;
  end

  `ILO_ASSERT_ONEHOT0(rr_gnt_onehot, gnt_o)
  `ILO_ASSERT(rr_gnt_subset, (gnt_o & ~req_i) == '0)

endmodule
