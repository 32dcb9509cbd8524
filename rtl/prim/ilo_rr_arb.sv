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

  // Bit i is set when any bit below i is set. The OR prefix takes log2(N)
  // levels, where the usual x & (~x + 1) ripples through N bits of carry
  // unless the flow maps the increment to a fast adder.
  function automatic logic [N-1:0] any_below(logic [N-1:0] bits);
    logic [N-1:0] prefix;
    prefix = bits << 1;
    for (int unsigned step = 1; step < N; step = step * 2) begin
      prefix = prefix | (prefix << step);
    end
    return prefix;
  endfunction

  logic [N-1:0] mask_q;
  logic [N-1:0] masked_req;
  logic [N-1:0] pick_masked;
  logic [N-1:0] pick_plain;

  assign masked_req = req_i & mask_q;

  // lowest set bit
  assign pick_masked = masked_req & ~any_below(masked_req);
  assign pick_plain = req_i & ~any_below(req_i);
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
    else if (accept_i && gnt_valid_o) mask_q <= any_below(gnt_o);
  end

  `ILO_ASSERT_ONEHOT0(rr_gnt_onehot, gnt_o)
  `ILO_ASSERT(rr_gnt_subset, (gnt_o & ~req_i) == '0)

endmodule
