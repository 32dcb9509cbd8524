// Formal harness of ilo_hazard: blocked bits against a model of the
// same-line chains, with a scheduler that retires only released entries
module ilo_hazard_fv
  import ilo_pkg::*;
#(
    parameter int unsigned RD_QUEUE = 2,
    parameter int unsigned WR_QUEUE = 2
) (
    input logic       clk_i,
    input logic       rst_ni,
    input line_addr_t line_i,
    input logic       rd_alloc_i,
    input rd_tag_t    rd_idx_i,
    input logic       rd_tail_i,
    input logic       wr_alloc_i,
    input wr_tag_t    wr_idx_i,
    input logic       rd_retire_i,
    input rd_tag_t    rd_retire_idx_i,
    input logic       wr_retire_i,
    input wr_tag_t    wr_retire_idx_i,
    input logic       wr_cancel_i,
    input wr_tag_t    wr_cancel_idx_i,
    input rd_tag_t    rd_lookup_i,
    input wr_tag_t    wr_lookup_i
);

  // Formal runs start in reset
`ifdef FORMAL
  logic started_q = 1'b0;
  always_ff @(posedge clk_i) started_q <= 1'b1;
  always_comb if (!started_q) assume (!rst_ni);
`endif

  // Model entries: reads first, then writes
  localparam int unsigned N = RD_QUEUE + WR_QUEUE;
  localparam int unsigned IdxW = $clog2(N);

  logic [RD_QUEUE-1:0] rd_valid;
  logic [WR_QUEUE-1:0] wr_valid;
  logic [RD_QUEUE-1:0] rd_blocked;
  logic [WR_QUEUE-1:0] wr_blocked;
  logic [WR_QUEUE-1:0] wr_waited;
  line_addr_t          rd_lookup_line;
  line_addr_t          wr_lookup_line;

  ilo_hazard #(
      .RD_QUEUE(RD_QUEUE),
      .WR_QUEUE(WR_QUEUE)
  ) u_dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .line_i          (line_i),
      .rd_alloc_i      (rd_alloc_i),
      .rd_idx_i        (rd_idx_i),
      .rd_tail_i       (rd_tail_i),
      .wr_alloc_i      (wr_alloc_i),
      .wr_idx_i        (wr_idx_i),
      .rd_valid_i      (rd_valid),
      .wr_valid_i      (wr_valid),
      .rd_retire_i     (rd_retire_i),
      .rd_retire_idx_i (rd_retire_idx_i),
      .wr_retire_i     (wr_retire_i),
      .wr_retire_idx_i (wr_retire_idx_i),
      .wr_cancel_i     (wr_cancel_i),
      .wr_cancel_idx_i (wr_cancel_idx_i),
      .rd_blocked_o    (rd_blocked),
      .wr_blocked_o    (wr_blocked),
      .wr_waited_o     (wr_waited),
      .rd_lookup_i     (rd_lookup_i),
      .rd_lookup_line_o(rd_lookup_line),
      .wr_lookup_i     (wr_lookup_i),
      .wr_lookup_line_o(wr_lookup_line)
  );

  // Model state per entry
  logic [N-1:0]                  valid_q;
  logic [N-1:0]                  tail_q;
  logic [N-1:0]                  wait_q;
  logic [N-1:0][IdxW-1:0]        pred_q;
  line_addr_t [N-1:0]            line_q;
  logic [N-1:0]                  waited_q;
  // A write whose merge read has not retired, and that read
  logic [N-1:0]                  merging_q;
  logic [N-1:0][IdxW-1:0]        merge_q;

  assign rd_valid = valid_q[RD_QUEUE-1:0];
  assign wr_valid = valid_q[N-1:RD_QUEUE];

  // Requests of this cycle in model numbering
  logic [IdxW-1:0] rd_new;
  logic [IdxW-1:0] wr_new;
  logic [IdxW-1:0] rd_done;
  logic [IdxW-1:0] wr_done;
  logic [IdxW-1:0] wr_gone;
  logic [N-1:0]    retire;

  assign rd_new  = IdxW'(rd_idx_i);
  assign wr_new  = IdxW'(RD_QUEUE + 32'(wr_idx_i));
  assign rd_done = IdxW'(rd_retire_idx_i);
  assign wr_done = IdxW'(RD_QUEUE + 32'(wr_retire_idx_i));
  assign wr_gone = IdxW'(RD_QUEUE + 32'(wr_cancel_idx_i));

  always_comb begin
    retire = '0;
    if (rd_retire_i) retire[rd_done] = 1'b1;
    if (wr_retire_i) retire[wr_done] = 1'b1;
    if (wr_cancel_i) retire[wr_gone] = 1'b1;
  end

  // Tail of the new line: the youngest read or write of the line that stays
  logic [N-1:0]    match;
  logic            linked;
  logic [IdxW-1:0] link;

  always_comb begin
    match  = '0;
    linked = 1'b0;
    link   = '0;
    for (int unsigned i = 0; i < N; i++) begin
      match[i] = valid_q[i] && tail_q[i] && line_q[i] == line_i;
      if (match[i] && !retire[i]) begin
        linked = 1'b1;
        link   = IdxW'(i);
      end
    end
  end

  logic enq;
  assign enq = rd_alloc_i || wr_alloc_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q   <= '0;
      tail_q    <= '0;
      wait_q    <= '0;
      pred_q    <= '0;
      line_q    <= '0;
      waited_q  <= '0;
      merging_q <= '0;
      merge_q   <= '0;
    end else begin
      for (int unsigned i = 0; i < N; i++) begin
        // Release and retirement
        if (wait_q[i] && retire[pred_q[i]]) wait_q[i] <= 1'b0;
        if (retire[i]) begin
          valid_q[i] <= 1'b0;
          tail_q[i]  <= 1'b0;
        end
        if (merging_q[i] && rd_retire_i && merge_q[i] == rd_done) merging_q[i] <= 1'b0;
        if (enq && match[i]) tail_q[i] <= 1'b0;
      end

      // A read that links to a write marks it waited on
      if (rd_alloc_i && rd_tail_i && linked && 32'(link) >= RD_QUEUE) waited_q[link] <= 1'b1;

      if (rd_alloc_i) begin
        valid_q[rd_new]  <= 1'b1;
        tail_q[rd_new]   <= rd_tail_i;
        wait_q[rd_new]   <= linked;
        pred_q[rd_new]   <= link;
        line_q[rd_new]   <= line_i;
        waited_q[rd_new] <= 1'b0;
      end
      if (wr_alloc_i) begin
        valid_q[wr_new]   <= 1'b1;
        tail_q[wr_new]    <= 1'b1;
        wait_q[wr_new]    <= linked;
        pred_q[wr_new]    <= link;
        line_q[wr_new]    <= line_i;
        waited_q[wr_new]  <= 1'b0;
        merging_q[wr_new] <= rd_alloc_i;
        merge_q[wr_new]   <= rd_new;
      end
    end
  end

  // Environment: an AXI read alone, a write alone, or a write with its merge
  // read; allocation into free entries; retirement only of released entries,
  // a write after its merge read
  logic [N-1:0] blocked;
  assign blocked = {wr_blocked, rd_blocked};

  haz_env_line: assume property (@(posedge clk_i) disable iff (!rst_ni)
                                (line_i[LINE_ADDR_W-1:1] == '0));
  haz_env_kind: assume property (@(posedge clk_i) disable iff (!rst_ni)
                                (!rd_alloc_i || (rd_tail_i ? !wr_alloc_i : wr_alloc_i)));
  haz_env_rd_free: assume property (@(posedge clk_i) disable iff (!rst_ni)
                                   (!rd_alloc_i || (32'(rd_idx_i) < RD_QUEUE && !valid_q[rd_new])));
  haz_env_wr_free: assume property (@(posedge clk_i) disable iff (!rst_ni)
                                   (!wr_alloc_i || (32'(wr_idx_i) < WR_QUEUE && !valid_q[wr_new])));
  haz_env_rd_retire: assume property (@(posedge clk_i) disable iff (!rst_ni)
                                     (!rd_retire_i || (32'(rd_retire_idx_i) < RD_QUEUE
                                                       && valid_q[rd_done] && !wait_q[rd_done]
                                                       && !blocked[rd_done])));
  haz_env_wr_retire: assume property (@(posedge clk_i) disable iff (!rst_ni)
                                     (!wr_retire_i || (32'(wr_retire_idx_i) < WR_QUEUE
                                                       && valid_q[wr_done] && !wait_q[wr_done]
                                                       && !blocked[wr_done] && !merging_q[wr_done])));
  haz_env_wr_cancel: assume property (@(posedge clk_i) disable iff (!rst_ni)
                                     (!wr_cancel_i || (32'(wr_cancel_idx_i) < WR_QUEUE
                                                       && valid_q[wr_gone] && !wait_q[wr_gone]
                                                       && !blocked[wr_gone]
                                                       && (!merging_q[wr_gone]
                                                           || (rd_retire_i && merge_q[wr_gone] == rd_done))
                                                       && !(wr_retire_i && wr_done == wr_gone))));
  haz_env_lookup: assume property (@(posedge clk_i) disable iff (!rst_ni)
                                  (32'(rd_lookup_i) < RD_QUEUE && 32'(wr_lookup_i) < WR_QUEUE));

  // Per entry: held while its predecessor is valid, released once it is gone
  for (genvar i = 0; i < N; i++) begin : g_entry
    haz_hold: assert property (@(posedge clk_i) disable iff (!rst_ni)
                               (!(valid_q[i] && wait_q[i]) || blocked[i]));
    haz_release: assert property (@(posedge clk_i) disable iff (!rst_ni)
                                  (!(valid_q[i] && !wait_q[i]) || !blocked[i]));
  end

  for (genvar w = 0; w < WR_QUEUE; w++) begin : g_write
    haz_waited: assert property (@(posedge clk_i) disable iff (!rst_ni)
                                 (!valid_q[RD_QUEUE+w] || wr_waited[w] == waited_q[RD_QUEUE+w]));
  end

  // Line lookup of a valid entry
  haz_rd_line: assert property (@(posedge clk_i) disable iff (!rst_ni)
                                (!valid_q[IdxW'(rd_lookup_i)]
                                 || rd_lookup_line == line_q[IdxW'(rd_lookup_i)]));
  haz_wr_line: assert property (@(posedge clk_i) disable iff (!rst_ni)
                                (!valid_q[IdxW'(RD_QUEUE + 32'(wr_lookup_i))]
                                 || wr_lookup_line == line_q[IdxW'(RD_QUEUE + 32'(wr_lookup_i))]));

endmodule
