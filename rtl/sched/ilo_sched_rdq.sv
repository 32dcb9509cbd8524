// Read queue of one pseudo-channel. Each entry holds an AXI read or the
// internal read of a merge entry, follows its bank's open row from the slot
// registers, and registers in stage one whether it could take a column
// command, an activate or a precharge. Stage two masks those bits with the
// bank conditions of the current cycle and picks the oldest of each kind.
`include "ilo_assert.svh"

module ilo_sched_rdq
  import ilo_pkg::*;
#(
    parameter int unsigned N         = 99,
    parameter int unsigned NUM_BANKS = 64
) (
    input logic clk_i,
    input logic rst_ni,

    // Allocation
    input logic             alloc_i,
    input rd_tag_t          alloc_idx_i,
    input dram_addr_t       alloc_addr_i,
    input rd_dest_e         alloc_dest_i,
    input rob_tag_t         alloc_rob_i,
    input wr_tag_t          alloc_wr_entry_i,
    input logic             alloc_open_i,
    input logic             alloc_hit_i,
    input logic       [9:0] age_limit_i,

    // Read data path result
    input rd_done_t done_i,

    // Row commands on the PHY this cycle
    input logic       close_all_i,
    input logic       close_i,
    input bank_addr_t close_bank_i,
    input logic       open_i,
    input bank_addr_t open_bank_i,
    input row_t       open_row_i,

    input logic [N-1:0] blocked_i,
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
    output logic                 axi_ready_o,
    output logic                 merge_ready_o,
    output logic                 axi_able_o,
    output logic                 merge_able_o,
    output logic [        N-1:0] valid_o,

    // Picks
    output col_pick_t col_pick_o,
    output logic      col_aged_o,
    output act_pick_t act_pick_o,
    output pre_pick_t pre_pick_o,
    input  logic      col_gnt_i
);

  localparam int unsigned PickCol = 0;
  localparam int unsigned PickAct = 1;
  localparam int unsigned PickPre = 2;

  typedef enum logic {
    RD_PENDING = 1'b0,
    RD_ISSUED  = 1'b1
  } rd_state_e;

  typedef logic [1:0] try_t;
  localparam try_t LastTry = 2'd3;

  typedef struct packed {
    rd_state_e  state;
    dram_addr_t addr;
    rd_dest_e   dest;
    rob_tag_t   rob;
    wr_tag_t    wr_entry;
    try_t       tries;
    logic       open;
    logic       hit;
    logic [9:0] wait_count;
  } rd_entry_t;

  rd_entry_t                        entry_q   [N];
  rd_entry_t                        entry_d   [N];
  logic      [N-1:0]                valid_q;
  logic      [N-1:0]                valid_d;

  logic      [N-1:0]                alloc_hot;
  logic      [N-1:0]                done_hot;
  logic      [N-1:0]                open_now;
  logic      [N-1:0]                hit_now;
  logic      [N-1:0]                pending;
  logic      [N-1:0]                ready;
  logic      [N-1:0]                merge;
  logic      [N-1:0]                aged;
  logic      [N-1:0]                aged_now;
  logic      [N-1:0]                hit_ready;
  logic      [N-1:0]                aged_miss;
  logic      [N-1:0]                first;
  logic      [N-1:0]                own;
  logic      [N-1:0]                held;
  logic      [N-1:0]                first_q;
  logic      [N-1:0]                last_try;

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

    assign alloc_hot[e] = alloc_i && (alloc_idx_i == rd_tag_t'(e));
    assign done_hot[e] = done_i.valid && (done_i.entry == rd_tag_t'(e));

    // Row tracking
    assign closing = close_all_i || (close_i && (entry_q[e].addr.bank == close_bank_i));
    assign opening = open_i && (entry_q[e].addr.bank == open_bank_i);
    assign open_now[e] = opening || (entry_q[e].open && !closing);
    assign hit_now[e] = opening ? (entry_q[e].addr.row == open_row_i) : (entry_q[e].hit && !closing);

    assign pending[e] = valid_q[e] && (entry_q[e].state == RD_PENDING);
    assign ready[e] = pending[e] && !blocked_i[e];
    assign merge[e] = (entry_q[e].dest != DEST_AXI);
    assign aged[e] = (entry_q[e].wait_count == '0);
    assign last_try[e] = (entry_q[e].tries == LastTry);

    // Merge reads belong to write mode. Only entries of the class that holds
    // the drain or read turn use their age to claim a bank: an entry of the
    // other class could not take its column command, and its row would only
    // stand in the way. Claims outlast a lend of the bus to the other class.
    assign first[e] = (merge[e] == write_mode_i);
    assign own[e] = (merge[e] == write_own_i);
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
    assign pend_bank_o[b] = |(pending & here);
  end

  assign col_aged_o    = |(win[PickCol] & aged);
  assign axi_ready_o   = |(ready & ~merge);
  assign merge_ready_o = |(ready & merge);
  assign axi_able_o    = |(ready & ~merge & ~held);
  assign merge_able_o  = |(ready & merge & ~held);
  assign act_first_o   = |(act_d & first);
  assign pre_first_o   = |(pre_d & first);
  assign valid_o       = valid_q;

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

      if (col_gnt_i && win[PickCol][e]) entry_d[e].state = RD_ISSUED;

      // A link failure sends the read round again
      if (done_hot[e]) begin
        if (done_i.status == RD_LINK_FAIL) begin
          entry_d[e].state = RD_PENDING;
          entry_d[e].tries = entry_q[e].tries + 1'b1;
        end else begin
          valid_d[e] = 1'b0;
        end
      end

      if (alloc_hot[e]) begin
        valid_d[e] = 1'b1;
        entry_d[e] = '{
            state: RD_PENDING,
            addr: alloc_addr_i,
            dest: alloc_dest_i,
            rob: alloc_rob_i,
            wr_entry: alloc_wr_entry_i,
            tries: '0,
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
        entry_q[e] <= '{state: RD_PENDING, dest: DEST_AXI, default: '0};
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
    rd_dest_e   dest;
    rob_tag_t   rob;
    wr_tag_t    wr_entry;
    try_t       tries;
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
  logic      [       N-1:0][RD_TAG_W-1:0] idx_all;
  logic      [ColInfoW-1:0]               col_sel;
  logic      [ActInfoW-1:0]               act_sel;
  logic      [  BANK_W-1:0]               pre_sel;
  rd_tag_t                                col_idx;
  col_info_t                              col_info;
  act_info_t                              act_info;

  for (genvar e = 0; e < N; e++) begin : g_info
    assign col_all[e] = {
      entry_q[e].addr, entry_q[e].dest, entry_q[e].rob, entry_q[e].wr_entry, entry_q[e].tries
    };
    assign act_all[e] = {entry_q[e].addr.bank, entry_q[e].addr.row};
    assign pre_all[e] = entry_q[e].addr.bank;
    assign idx_all[e] = rd_tag_t'(e);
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
      .W(RD_TAG_W)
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
    col_pick_o             = '0;
    col_pick_o.valid       = |win[PickCol];
    col_pick_o.bank        = col_info.addr.bank;
    col_pick_o.row         = col_info.addr.row;
    col_pick_o.col         = col_info.addr.col;
    col_pick_o.rd.entry    = col_idx;
    col_pick_o.rd.dest     = col_info.dest;
    col_pick_o.rd.rob      = col_info.rob;
    col_pick_o.rd.wr_entry = col_info.wr_entry;
    col_pick_o.rd.last_try = (col_info.tries == LastTry);

    act_pick_o             = '0;
    act_pick_o.valid       = |win[PickAct];
    act_pick_o.bank        = act_info.bank;
    act_pick_o.row         = act_info.row;

    pre_pick_o             = '0;
    pre_pick_o.valid       = |win[PickPre];
    pre_pick_o.bank        = pre_sel;
  end

  // Assertions
  `ILO_ASSERT(rdq_alloc_free, (alloc_hot & valid_q) == '0)
  `ILO_ASSERT(rdq_done_issued, !done_i.valid || |(done_hot & valid_q & ~pending))
  `ILO_ASSERT(rdq_no_fail_after_last,
              !(done_i.valid && done_i.status == RD_LINK_FAIL) || |(done_hot & ~last_try))
  `ILO_ASSERT(rdq_col_gnt_hits, !col_gnt_i || |(win[PickCol] & open_now & hit_now))
  `ILO_ASSERT(rdq_act_to_closed, !act_pick_o.valid || |(win[PickAct] & ~open_now))
  `ILO_ASSERT(rdq_pre_to_open, !pre_pick_o.valid || |(win[PickPre] & open_now))
  `ILO_ASSERT_KNOWN(rdq_valid_known, valid_q)

endmodule
