// Write queue of one pseudo-channel. An entry is the write buffer entry of
// the same index. A partial or scrub write waits for its merge read to come
// back through merge_done and then behaves as a full write, or retires there
// without a write when merge_done cancels it. Eligibility and picking follow
// the read queue, with column commands in write mode only.
`include "ilo_assert.svh"

module ilo_sched_wrq
  import ilo_pkg::*;
#(
    parameter int unsigned N         = 49,
    parameter int unsigned NUM_BANKS = 64
) (
    input logic clk_i,
    input logic rst_ni,

    // Allocation
    input logic             alloc_i,
    input wr_tag_t          alloc_idx_i,
    input dram_addr_t       alloc_addr_i,
    input logic             alloc_merge_i,
    input logic             alloc_open_i,
    input logic             alloc_hit_i,
    input logic       [9:0] age_limit_i,

    // Merge and confirmation
    input merge_done_t merge_done_i,
    input wr_confirm_t confirm_i,

    // Row commands on the PHY this cycle
    input logic       close_all_i,
    input logic       close_i,
    input bank_addr_t close_bank_i,
    input logic       open_i,
    input bank_addr_t open_bank_i,
    input row_t       open_row_i,

    input logic [N-1:0] blocked_i,
    input logic [N-1:0] waited_i,
    input logic         write_mode_i,
    input logic         write_own_i,

    // Stage one bank conditions: column for a hit, and activate or
    // precharge for a miss, whichever the bank's state asks for
    input logic [NUM_BANKS-1:0] col_ok_i,
    input logic [NUM_BANKS-1:0] miss_ok_i,
    input logic [NUM_BANKS-1:0] miss_aged_ok_i,
    // Banks whose next command waits for a refresh
    input logic [NUM_BANKS-1:0] ref_wait_i,

    // Stage two check, and whether the current mode's class had activate or
    // precharge candidates in stage one
    input logic    act_first_i,
    input logic    pre_first_i,
    input stage2_t stage2_i,

    // Per-bank summaries for the shared stage-one terms
    output logic [NUM_BANKS-1:0] hit_bank_o,
    output logic [NUM_BANKS-1:0] aged_miss_bank_o,
    output logic [NUM_BANKS-1:0] pend_bank_o,
    output logic                 act_first_o,
    output logic                 pre_first_o,
    output logic                 ready_o,
    output logic                 able_o,
    output logic                 urgent_o,
    output logic [        N-1:0] valid_o,

    // Picks
    output col_pick_t col_pick_o,
    output act_pick_t act_pick_o,
    output pre_pick_t pre_pick_o,
    input  logic      col_gnt_i
);

  localparam int unsigned PickCol = 0;
  localparam int unsigned PickAct = 1;
  localparam int unsigned PickPre = 2;

  typedef enum logic [1:0] {
    WR_MERGE   = 2'd0,
    WR_PENDING = 2'd1,
    WR_ISSUED  = 2'd2
  } wr_state_e;

  typedef struct packed {
    wr_state_e  state;
    dram_addr_t addr;
    logic       poison;
    logic       open;
    logic       hit;
    logic [9:0] wait_count;
  } wr_entry_t;

  wr_entry_t                        entry_q     [N];
  wr_entry_t                        entry_d     [N];
  logic      [N-1:0]                valid_q;
  logic      [N-1:0]                valid_d;

  logic      [N-1:0]                alloc_hot;
  logic      [N-1:0]                merge_hot;
  logic      [N-1:0]                confirm_hot;
  logic      [N-1:0]                open_now;
  logic      [N-1:0]                hit_now;
  logic      [N-1:0]                queued;
  logic      [N-1:0]                pending;
  logic      [N-1:0]                ready;
  logic      [N-1:0]                aged;
  logic      [N-1:0]                aged_now;
  logic      [N-1:0]                urgent;
  logic      [N-1:0]                hit_ready;
  logic      [N-1:0]                aged_miss;
  logic      [N-1:0]                first;
  logic      [N-1:0]                own;
  logic      [N-1:0]                held;
  logic      [N-1:0]                first_q;

  logic      [N-1:0]                col_d;
  logic      [N-1:0]                act_d;
  logic      [N-1:0]                pre_d;
  logic      [N-1:0]                col_q;
  logic      [N-1:0]                act_q;
  logic      [N-1:0]                pre_q;

  logic      [  2:0][        N-1:0] cand;
  logic      [  2:0][        N-1:0] win;

  logic      [N-1:0][NUM_BANKS-1:0] bank_hot;

  // Per-entry terms
  for (genvar e = 0; e < N; e++) begin : g_entry
    logic       closing;
    logic       opening;
    logic       col_ok;
    logic       miss_ok;
    logic       miss_aged_ok;
    logic       miss;
    stage2_ok_t now_ok;

    ilo_sched_bank_decode #(
        .NUM_BANKS(NUM_BANKS)
    ) u_decode (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .bank_i(entry_q[e].addr.bank),
        .hot_o (bank_hot[e])
    );

    assign alloc_hot[e] = alloc_i && (alloc_idx_i == wr_tag_t'(e));
    assign merge_hot[e] = merge_done_i.valid && (merge_done_i.entry == wr_tag_t'(e));
    assign confirm_hot[e] = confirm_i.valid && (confirm_i.entry == wr_tag_t'(e));

    // Row tracking
    assign closing = close_all_i || (close_i && (entry_q[e].addr.bank == close_bank_i));
    assign opening = open_i && (entry_q[e].addr.bank == open_bank_i);
    assign open_now[e] = opening || (entry_q[e].open && !closing);
    assign hit_now[e] = opening ? (entry_q[e].addr.row == open_row_i) : (entry_q[e].hit && !closing);

    // Queued means not yet issued, merging or not
    assign queued[e] = valid_q[e] && (entry_q[e].state != WR_ISSUED);
    assign pending[e] = valid_q[e] && (entry_q[e].state == WR_PENDING);
    assign ready[e] = pending[e] && !blocked_i[e];
    assign aged[e] = (entry_q[e].wait_count == '0);
    assign urgent[e] = queued[e] && !blocked_i[e] && (aged[e] || waited_i[e]);

    // Only in a drain does a write use its age to claim a bank: in read mode
    // it could not take its column command, and its row would only stand in
    // the way of the read turn under way. Its age still makes it urgent. A
    // drain that has lent the bus to reads keeps its claims, so the reads
    // cannot take the bank that a refresh is about to hand back.
    assign first[e] = write_mode_i;
    assign own[e] = write_own_i;
    assign hit_ready[e] = ready[e] && hit_now[e] && first[e];
    assign aged_now[e] = aged[e] && own[e];
    assign aged_miss[e] = ready[e] && !hit_now[e] && aged_now[e];

    // Stage one
    assign col_ok = |(bank_hot[e] & col_ok_i);
    assign miss_ok = |(bank_hot[e] & miss_ok_i);
    assign miss_aged_ok = |(bank_hot[e] & miss_aged_ok_i);
    assign held[e] = |(bank_hot[e] & ref_wait_i);
    assign miss = ready[e] && !hit_now[e] && (miss_ok || (aged_now[e] && miss_aged_ok));
    assign col_d[e] = hit_ready[e] && col_ok;
    assign act_d[e] = miss && !open_now[e];
    assign pre_d[e] = miss && open_now[e];

    // Stage two
    assign now_ok = stage2_check(entry_q[e].addr.bank, stage2_i);
    assign cand[PickCol][e] = col_q[e] && pending[e] && now_ok.col;
    assign cand[PickAct][e] = act_q[e] && pending[e] && now_ok.act && (first_q[e] || !act_first_i);
    assign cand[PickPre][e] = pre_q[e] && pending[e] && now_ok.pre && (first_q[e] || !pre_first_i);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      col_q   <= '0;
      act_q   <= '0;
      pre_q   <= '0;
      first_q <= '0;
    end else begin
      col_q   <= col_d;
      act_q   <= act_d;
      pre_q   <= pre_d;
      first_q <= first;
    end
  end

  // Per-bank summaries
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    logic [N-1:0] here;

    for (genvar e = 0; e < N; e++) begin : g_match
      assign here[e] = bank_hot[e][b];
    end

    assign hit_bank_o[b] = |(hit_ready & here);
    assign aged_miss_bank_o[b] = |(aged_miss & here);
    assign pend_bank_o[b] = |(queued & here);
  end

  assign ready_o = |ready;
  assign able_o = |(ready & ~held);
  assign urgent_o = |urgent;
  assign act_first_o = |(act_d & first);
  assign pre_first_o = |(pre_d & first);
  assign valid_o = valid_q;

  ilo_sched_age #(
      .N       (N),
      .NUM_PICK(3)
  ) u_age (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .alloc_i(alloc_hot),
      .cand_i (cand),
      .win_o  (win)
  );

  // Entry updates
  always_comb begin
    valid_d = valid_q;
    for (int unsigned e = 0; e < N; e++) begin
      entry_d[e]      = entry_q[e];
      entry_d[e].open = open_now[e];
      entry_d[e].hit  = hit_now[e];
      if (entry_q[e].wait_count != '0) entry_d[e].wait_count = entry_q[e].wait_count - 1'b1;

      if (col_gnt_i && win[PickCol][e]) entry_d[e].state = WR_ISSUED;

      if (merge_hot[e]) begin
        entry_d[e].state  = WR_PENDING;
        entry_d[e].poison = merge_done_i.poison;
      end

      if (confirm_hot[e] || (merge_hot[e] && merge_done_i.cancel)) valid_d[e] = 1'b0;

      if (alloc_hot[e]) begin
        valid_d[e] = 1'b1;
        entry_d[e] = '{
            state: alloc_merge_i ? WR_MERGE : WR_PENDING,
            addr: alloc_addr_i,
            poison: 1'b0,
            open: alloc_open_i,
            hit: alloc_hit_i,
            wait_count: age_limit_i
        };
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      for (int unsigned e = 0; e < N; e++) begin
        entry_q[e] <= '{state: WR_MERGE, default: '0};
      end
    end else begin
      valid_q <= valid_d;
      for (int unsigned e = 0; e < N; e++) begin
        entry_q[e] <= entry_d[e];
      end
    end
  end

  // Winner payloads
  typedef struct packed {
    dram_addr_t addr;
    logic       poison;
  } col_info_t;

  typedef struct packed {
    bank_addr_t bank;
    row_t       row;
  } act_info_t;

  localparam int unsigned ColInfoW = $bits(col_info_t);
  localparam int unsigned ActInfoW = $bits(act_info_t);

  logic      [       N-1:0][ColInfoW-1:0] col_all;
  logic      [       N-1:0][ActInfoW-1:0] act_all;
  logic      [       N-1:0][  BANK_W-1:0] pre_all;
  logic      [       N-1:0][WR_TAG_W-1:0] idx_all;
  logic      [ColInfoW-1:0]               col_sel;
  logic      [ActInfoW-1:0]               act_sel;
  logic      [  BANK_W-1:0]               pre_sel;
  wr_tag_t                                col_idx;
  col_info_t                              col_info;
  act_info_t                              act_info;

  for (genvar e = 0; e < N; e++) begin : g_info
    assign col_all[e] = {entry_q[e].addr, entry_q[e].poison};
    assign act_all[e] = {entry_q[e].addr.bank, entry_q[e].addr.row};
    assign pre_all[e] = entry_q[e].addr.bank;
    assign idx_all[e] = wr_tag_t'(e);
  end

  ilo_sched_pick_mux #(
      .N(N),
      .W(ColInfoW)
  ) u_col_mux (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .sel_i (win[PickCol]),
      .data_i(col_all),
      .data_o(col_sel)
  );

  ilo_sched_pick_mux #(
      .N(N),
      .W(WR_TAG_W)
  ) u_idx_mux (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .sel_i (win[PickCol]),
      .data_i(idx_all),
      .data_o(col_idx)
  );

  ilo_sched_pick_mux #(
      .N(N),
      .W(ActInfoW)
  ) u_act_mux (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .sel_i (win[PickAct]),
      .data_i(act_all),
      .data_o(act_sel)
  );

  ilo_sched_pick_mux #(
      .N(N),
      .W(BANK_W)
  ) u_pre_mux (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .sel_i (win[PickPre]),
      .data_i(pre_all),
      .data_o(pre_sel)
  );

  assign col_info = col_info_t'(col_sel);
  assign act_info = act_info_t'(act_sel);

  always_comb begin
    col_pick_o        = '0;
    col_pick_o.valid  = |win[PickCol];
    col_pick_o.write  = 1'b1;
    col_pick_o.bank   = col_info.addr.bank;
    col_pick_o.row    = col_info.addr.row;
    col_pick_o.col    = col_info.addr.col;
    col_pick_o.wr     = col_idx;
    col_pick_o.poison = col_info.poison;

    act_pick_o        = '0;
    act_pick_o.valid  = |win[PickAct];
    act_pick_o.bank   = act_info.bank;
    act_pick_o.row    = act_info.row;

    pre_pick_o        = '0;
    pre_pick_o.valid  = |win[PickPre];
    pre_pick_o.bank   = pre_sel;
  end

  // Assertions
  `ILO_ASSERT(wrq_alloc_free, (alloc_hot & valid_q) == '0)
  `ILO_ASSERT(wrq_merge_waiting, !merge_done_i.valid || |(merge_hot & valid_q & queued & ~pending))
  `ILO_ASSERT(wrq_confirm_issued, !confirm_i.valid || |(confirm_hot & valid_q & ~queued))
  `ILO_ASSERT(wrq_col_gnt_hits, !col_gnt_i || |(win[PickCol] & open_now & hit_now))
  `ILO_ASSERT(wrq_act_to_closed, !act_pick_o.valid || |(win[PickAct] & ~open_now))
  `ILO_ASSERT(wrq_pre_to_open, !pre_pick_o.valid || |(win[PickPre] & open_now))
  `ILO_ASSERT_KNOWN(wrq_valid_known, valid_q)

endmodule
