// Same-line chains of one pseudo-channel. At enqueue the line is compared
// with every valid read and write entry in parallel. Only the youngest entry
// of a line carries the tail bit, so the match is one-hot, and the new entry
// records it as its predecessor and stays blocked until that entry retires.
`include "ilo_assert.svh"

module ilo_hazard
  import ilo_pkg::*;
#(
    parameter int unsigned RD_QUEUE = 99,
    parameter int unsigned WR_QUEUE = 49
) (
    input logic clk_i,
    input logic rst_ni,

    // Enqueue: an AXI read, a write, or a write with its merge read
    input line_addr_t line_i,
    input logic       rd_alloc_i,
    input rd_tag_t    rd_idx_i,
    input logic       rd_tail_i,
    input logic       wr_alloc_i,
    input wr_tag_t    wr_idx_i,

    input logic [RD_QUEUE-1:0] rd_valid_i,
    input logic [WR_QUEUE-1:0] wr_valid_i,

    // Retirement
    input logic    rd_retire_i,
    input rd_tag_t rd_retire_idx_i,
    input logic    wr_retire_i,
    input wr_tag_t wr_retire_idx_i,
    input logic    wr_cancel_i,
    input wr_tag_t wr_cancel_idx_i,

    output logic [RD_QUEUE-1:0] rd_blocked_o,
    output logic [WR_QUEUE-1:0] wr_blocked_o,
    output logic [WR_QUEUE-1:0] wr_waited_o,

    // Line of a read entry, for the error log
    input  rd_tag_t    rd_lookup_i,
    output line_addr_t rd_lookup_line_o,
    input  wr_tag_t    wr_lookup_i,
    output line_addr_t wr_lookup_line_o
);

  // Predecessor of an entry. Read tags are the wider, so they hold write tags too
  typedef struct packed {
    logic    write;
    rd_tag_t idx;
  } link_t;

  line_addr_t                rd_line_q     [RD_QUEUE];
  link_t                     rd_link_q     [RD_QUEUE];
  logic       [RD_QUEUE-1:0] rd_tail_q;
  logic       [RD_QUEUE-1:0] rd_blocked_q;

  line_addr_t                wr_line_q     [WR_QUEUE];
  link_t                     wr_link_q     [WR_QUEUE];
  logic       [WR_QUEUE-1:0] wr_tail_q;
  logic       [WR_QUEUE-1:0] wr_blocked_q;
  logic       [WR_QUEUE-1:0] wr_waited_q;

  logic                      enq;
  logic       [RD_QUEUE-1:0] rd_match;
  logic       [WR_QUEUE-1:0] wr_match;
  logic       [RD_QUEUE-1:0] rd_alloc_hot;
  logic       [WR_QUEUE-1:0] wr_alloc_hot;
  logic       [RD_QUEUE-1:0] rd_retire_hot;
  logic       [WR_QUEUE-1:0] wr_retire_hot;
  logic       [RD_QUEUE-1:0] rd_release;
  logic       [WR_QUEUE-1:0] wr_release;
  link_t                     new_link;
  logic                      new_blocked;

  assign enq = rd_alloc_i || wr_alloc_i;

  // A write leaves the chain when it is confirmed or when its merge cancels
  // it, and both can happen in one cycle to different entries
  function automatic logic link_retires(link_t link, logic rd_retire, rd_tag_t rd_idx,
                                        logic wr_retire, wr_tag_t wr_idx, logic wr_cancel,
                                        wr_tag_t cancel_idx);
    return link.write ? ((wr_retire && (link.idx == rd_tag_t'(wr_idx))) ||
                         (wr_cancel && (link.idx == rd_tag_t'(cancel_idx))))
                      : (rd_retire && (link.idx == rd_idx));
  endfunction

  // Line compare against the tails
  for (genvar e = 0; e < RD_QUEUE; e++) begin : g_rd
    assign rd_match[e] = rd_valid_i[e] && rd_tail_q[e] && (rd_line_q[e] == line_i);
    assign rd_alloc_hot[e] = rd_alloc_i && (rd_idx_i == rd_tag_t'(e));
    assign rd_retire_hot[e] = rd_retire_i && (rd_retire_idx_i == rd_tag_t'(e));
    assign rd_release[e] = rd_blocked_q[e] && link_retires(
        rd_link_q[e],
        rd_retire_i,
        rd_retire_idx_i,
        wr_retire_i,
        wr_retire_idx_i,
        wr_cancel_i,
        wr_cancel_idx_i
    );
  end

  for (genvar e = 0; e < WR_QUEUE; e++) begin : g_wr
    assign wr_match[e] = wr_valid_i[e] && wr_tail_q[e] && (wr_line_q[e] == line_i);
    assign wr_alloc_hot[e] = wr_alloc_i && (wr_idx_i == wr_tag_t'(e));
    assign wr_retire_hot[e] = (wr_retire_i && (wr_retire_idx_i == wr_tag_t'(e))) ||
        (wr_cancel_i && (wr_cancel_idx_i == wr_tag_t'(e)));
    assign wr_release[e] = wr_blocked_q[e] && link_retires(
        wr_link_q[e],
        rd_retire_i,
        rd_retire_idx_i,
        wr_retire_i,
        wr_retire_idx_i,
        wr_cancel_i,
        wr_cancel_idx_i
    );
  end

  // One-hot match to the predecessor's index
  logic    [RD_QUEUE-1:0][RD_TAG_W-1:0] rd_index;
  logic    [WR_QUEUE-1:0][RD_TAG_W-1:0] wr_index;
  rd_tag_t                              rd_link_idx;
  rd_tag_t                              wr_link_idx;

  for (genvar e = 0; e < RD_QUEUE; e++) begin : g_rd_index
    assign rd_index[e] = rd_tag_t'(e);
  end

  for (genvar e = 0; e < WR_QUEUE; e++) begin : g_wr_index
    assign wr_index[e] = rd_tag_t'(e);
  end

  ilo_sched_pick_mux #(
      .N(RD_QUEUE),
      .W(RD_TAG_W)
  ) u_rd_link (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .sel_i (rd_match),
      .data_i(rd_index),
      .data_o(rd_link_idx)
  );

  ilo_sched_pick_mux #(
      .N(WR_QUEUE),
      .W(RD_TAG_W)
  ) u_wr_link (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .sel_i (wr_match),
      .data_i(wr_index),
      .data_o(wr_link_idx)
  );

  assign new_link.write = |wr_match;
  assign new_link.idx = rd_link_idx | wr_link_idx;

  // A predecessor that retires in the enqueue cycle leaves nothing to wait for
  assign new_blocked = |(rd_match & ~rd_retire_hot) || |(wr_match & ~wr_retire_hot);

  // Lines and links are not reset. They are read only for a valid entry, or
  // under a tail or blocked bit, and those bits are reset.
  always_ff @(posedge clk_i) begin
    for (int unsigned e = 0; e < RD_QUEUE; e++) begin
      if (rd_alloc_hot[e]) begin
        rd_line_q[e] <= line_i;
        rd_link_q[e] <= new_link;
      end
    end
    for (int unsigned e = 0; e < WR_QUEUE; e++) begin
      if (wr_alloc_hot[e]) begin
        wr_line_q[e] <= line_i;
        wr_link_q[e] <= new_link;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_tail_q    <= '0;
      rd_blocked_q <= '0;
    end else begin
      for (int unsigned e = 0; e < RD_QUEUE; e++) begin
        if (rd_alloc_hot[e]) begin
          rd_tail_q[e]    <= rd_tail_i;
          rd_blocked_q[e] <= new_blocked;
        end else begin
          if (enq && rd_match[e]) rd_tail_q[e] <= 1'b0;
          if (rd_release[e]) rd_blocked_q[e] <= 1'b0;
        end
      end
    end
  end

  localparam int unsigned RdIdxW = $clog2(RD_QUEUE);

  assign rd_lookup_line_o = (32'(rd_lookup_i) < RD_QUEUE) ? rd_line_q[rd_lookup_i[RdIdxW-1:0]] : '0;

  localparam int unsigned WrIdxW = $clog2(WR_QUEUE);

  assign wr_lookup_line_o = (32'(wr_lookup_i) < WR_QUEUE) ? wr_line_q[wr_lookup_i[WrIdxW-1:0]] : '0;

  // A write that an AXI read waits on raises the drain priority
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_tail_q    <= '0;
      wr_blocked_q <= '0;
      wr_waited_q  <= '0;
    end else begin
      for (int unsigned e = 0; e < WR_QUEUE; e++) begin
        if (wr_alloc_hot[e]) begin
          wr_tail_q[e]    <= 1'b1;
          wr_blocked_q[e] <= new_blocked;
          wr_waited_q[e]  <= 1'b0;
        end else begin
          if (enq && wr_match[e]) wr_tail_q[e] <= 1'b0;
          if (wr_release[e]) wr_blocked_q[e] <= 1'b0;
          if (rd_alloc_i && rd_tail_i && wr_match[e]) wr_waited_q[e] <= 1'b1;
        end
      end
    end
  end

  assign rd_blocked_o = rd_blocked_q;
  assign wr_blocked_o = wr_blocked_q;
  assign wr_waited_o  = wr_waited_q;

  // Assertions
  `ILO_ASSERT_ONEHOT0(hazard_match_onehot, {rd_match, wr_match})
  `ILO_ASSERT(hazard_merge_with_write, !rd_alloc_i || rd_tail_i || wr_alloc_i)
  `ILO_ASSERT(hazard_rd_alloc_free, (rd_alloc_hot & rd_valid_i) == '0)
  `ILO_ASSERT(hazard_wr_alloc_free, (wr_alloc_hot & wr_valid_i) == '0)

`ifndef SYNTHESIS
  // Allocation order, to check that links point back in time
  int unsigned                stamp_q;
  int unsigned                rd_stamp_q  [RD_QUEUE];
  int unsigned                wr_stamp_q  [WR_QUEUE];
  logic        [RD_QUEUE-1:0] rd_link_bad;
  logic        [WR_QUEUE-1:0] wr_link_bad;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stamp_q <= 0;
      for (int unsigned e = 0; e < RD_QUEUE; e++) rd_stamp_q[e] <= 0;
      for (int unsigned e = 0; e < WR_QUEUE; e++) wr_stamp_q[e] <= 0;
    end else begin
      if (enq) stamp_q <= stamp_q + 1;
      for (int unsigned e = 0; e < RD_QUEUE; e++) if (rd_alloc_hot[e]) rd_stamp_q[e] <= stamp_q;
      for (int unsigned e = 0; e < WR_QUEUE; e++) if (wr_alloc_hot[e]) wr_stamp_q[e] <= stamp_q;
    end
  end

  function automatic logic link_ok(link_t link, line_addr_t line, int unsigned stamp);
    int unsigned target;
    target = 32'(link.idx);
    if (link.write) begin
      return (target < WR_QUEUE) && wr_valid_i[target] && (wr_line_q[target] == line) &&
          (wr_stamp_q[target] < stamp);
    end
    return (target < RD_QUEUE) && rd_valid_i[target] && (rd_line_q[target] == line) &&
        (rd_stamp_q[target] < stamp);
  endfunction

  always_comb begin
    for (int unsigned e = 0; e < RD_QUEUE; e++) begin
      rd_link_bad[e] = rd_valid_i[e] && rd_blocked_q[e] &&
          !link_ok(rd_link_q[e], rd_line_q[e], rd_stamp_q[e]);
    end
    for (int unsigned e = 0; e < WR_QUEUE; e++) begin
      wr_link_bad[e] = wr_valid_i[e] && wr_blocked_q[e] &&
          !link_ok(wr_link_q[e], wr_line_q[e], wr_stamp_q[e]);
    end
  end

  `ILO_ASSERT(hazard_rd_links, rd_link_bad == '0)
  `ILO_ASSERT(hazard_wr_links, wr_link_bad == '0)
`endif

endmodule
