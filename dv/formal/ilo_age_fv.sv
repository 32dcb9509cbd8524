// Formal harness of ilo_sched_age: every winner is the oldest candidate,
// judged by an ordered list of the live entries kept beside the matrix
module ilo_age_fv #(
    parameter int unsigned N        = 4,
    parameter int unsigned NUM_PICK = 2
) (
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic [       N-1:0]        alloc_i,
    input logic [       N-1:0]        free_i,
    input logic [NUM_PICK-1:0][N-1:0] cand_i
);

  // Formal runs start in reset
`ifdef FORMAL
  logic started_q = 1'b0;
  always_ff @(posedge clk_i) started_q <= 1'b1;
  always_comb if (!started_q) assume (!rst_ni);
`endif

  logic [NUM_PICK-1:0][N-1:0] win;

  ilo_sched_age #(
      .N       (N),
      .NUM_PICK(NUM_PICK)
  ) u_dut (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .alloc_i(alloc_i),
      .cand_i (cand_i),
      .win_o  (win)
  );

  // Entries in use and their place in allocation order among live entries
  localparam int unsigned RankW = $clog2(N + 1);

  logic [N-1:0] live_q;
  logic [N-1:0][RankW-1:0] rank_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= '0;
      rank_q <= '0;
    end else begin
      logic [N-1:0] kept;
      logic [RankW-1:0] survivors;
      kept = live_q & ~free_i;
      survivors = '0;
      for (int unsigned i = 0; i < N; i++) begin
        if (kept[i]) survivors = survivors + 1'b1;
      end
      for (int unsigned i = 0; i < N; i++) begin
        logic [RankW-1:0] gone_before;
        gone_before = '0;
        for (int unsigned k = 0; k < N; k++) begin
          if (live_q[k] && free_i[k] && rank_q[k] < rank_q[i]) gone_before = gone_before + 1'b1;
        end
        if (alloc_i[i]) rank_q[i] <= survivors;
        else if (kept[i]) rank_q[i] <= rank_q[i] - gone_before;
      end
      live_q <= kept | alloc_i;
    end
  end

  // One allocation per cycle into a free entry, candidates only among live
  // entries, no free of an entry allocated in the same cycle
  age_alloc_one: assume property (@(posedge clk_i) disable iff (!rst_ni)
                                 ((alloc_i & (alloc_i - 1'b1)) == '0));
  age_alloc_free: assume property (@(posedge clk_i) disable iff (!rst_ni)
                                  ((alloc_i & live_q) == '0));
  age_free_live: assume property (@(posedge clk_i) disable iff (!rst_ni)
                                 ((free_i & ~live_q) == '0));
  age_cand_live: assume property (@(posedge clk_i) disable iff (!rst_ni)
                                 ((cand_i & ~{NUM_PICK{live_q}}) == '0));

  for (genvar p = 0; p < NUM_PICK; p++) begin : g_pick
    logic oldest_ok;

    always_comb begin
      oldest_ok = 1'b1;
      for (int unsigned i = 0; i < N; i++) begin
        for (int unsigned j = 0; j < N; j++) begin
          if (win[p][i] && cand_i[p][j] && i != j && !(rank_q[i] < rank_q[j])) oldest_ok = 1'b0;
        end
      end
    end

    age_oldest: assert property (@(posedge clk_i) disable iff (!rst_ni) (oldest_ok));
    age_one: assert property (@(posedge clk_i) disable iff (!rst_ni) ((win[p] & (win[p] - 1'b1)) == '0));
    age_progress: assert property (@(posedge clk_i) disable iff (!rst_ni)
                                   ((cand_i[p] == '0) || (win[p] != '0)));
  end

endmodule
