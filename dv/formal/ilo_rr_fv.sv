// Formal harness of ilo_rr_arb: a request held while others are served is
// granted within N accepted grants
module ilo_rr_fv #(
    parameter int unsigned N = 4
) (
    input logic         clk_i,
    input logic         rst_ni,
    input logic [N-1:0] req_i,
    input logic         accept_i
);

  // Formal runs start in reset
`ifdef FORMAL
  logic started_q = 1'b0;
  always_ff @(posedge clk_i) started_q <= 1'b1;
  always_comb if (!started_q) assume (!rst_ni);
`endif

  localparam int unsigned IdxW = (N > 1) ? $clog2(N) : 1;
  localparam int unsigned WaitW = $clog2(N + 1);

  logic [N-1:0] gnt;
  logic [IdxW-1:0] gnt_idx;
  logic gnt_valid;

  ilo_rr_arb #(
      .N(N)
  ) u_dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (req_i),
      .accept_i   (accept_i),
      .gnt_o      (gnt),
      .gnt_idx_o  (gnt_idx),
      .gnt_valid_o(gnt_valid)
  );

  // Grants to others while a request waits
  logic [N-1:0][WaitW-1:0] passed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      passed_q <= '0;
    end else begin
      for (int unsigned k = 0; k < N; k++) begin
        if (!req_i[k] || (gnt[k] && accept_i)) passed_q[k] <= '0;
        else if (accept_i && gnt_valid && passed_q[k] != WaitW'(N)) passed_q[k] <= passed_q[k] + 1'b1;
      end
    end
  end

  for (genvar k = 0; k < N; k++) begin : g_req
    rr_bound: assert property (@(posedge clk_i) disable iff (!rst_ni)
                               (passed_q[k] < WaitW'(N)));
  end

  rr_onehot: assert property (@(posedge clk_i) disable iff (!rst_ni) ((gnt & (gnt - 1'b1)) == '0));
  rr_subset: assert property (@(posedge clk_i) disable iff (!rst_ni) ((gnt & ~req_i) == '0));
  rr_index: assert property (@(posedge clk_i) disable iff (!rst_ni)
                             (!gnt_valid || gnt[gnt_idx]));

endmodule
