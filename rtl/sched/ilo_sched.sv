// Scheduler of one pseudo-channel: read and write queues with same-line
// chains, FR-FCFS picking in two register stages, and read/write modes.
// Stage one registers per-entry eligibility from the bank state and the ok
// vectors of this cycle. Stage two masks it with the *_ok_now vectors and the
// row commands in the slot registers, and the oldest entry of each kind wins.
`include "ilo_assert.svh"

module ilo_sched
  import ilo_pkg::*;
#(
    parameter  int unsigned NUM_SID    = 4,
    parameter  int unsigned RD_ENTRIES = 96,
    parameter  int unsigned WR_ENTRIES = 48,
    localparam int unsigned NumBanks   = NUM_SID * BANKS_PER_SID,
    localparam int unsigned RdQueue    = RD_ENTRIES + RD_RESERVED,
    localparam int unsigned WrQueue    = WR_ENTRIES + WR_RESERVED
) (
    input logic clk_i,
    input logic rst_ni,

    // Only the watermarks, age and drain limits are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input sched_cfg_t cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input timing_cfg_t timing_i,
    input logic       hold_i,

    // Enqueue port
    input  enq_grant_t enq_grant_i,
    input  enq_req_t   enq_i,
    output logic       enq_rd_ready_o,
    output logic       enq_wr_ready_o,
    output logic       enq_scrub_ready_o,
    output wr_tag_t    wr_free_entry_o,

    // Bank state, timing and refresh
    input  logic       [NumBanks-1:0] bank_open_i,
    input  row_t       [NumBanks-1:0] bank_row_i,
    input  logic       [NumBanks-1:0] idle_expired_i,
    input  logic       [NumBanks-1:0] act_ok_i,
    input  logic       [NumBanks-1:0] pre_ok_i,
    input  logic       [NumBanks-1:0] rd_ok_i,
    input  logic       [NumBanks-1:0] wr_ok_i,
    input  slot_hold_t                slot_hold_i,
    input  logic       [NumBanks-1:0] ref_block_i,
    input  logic       [NumBanks-1:0] ref_claim_i,
    output logic       [NumBanks-1:0] bank_pending_o,

    // What the issue stage keeps for sources ahead of the pickers this cycle
    input pick_block_t block_i,

    // Picks and same-cycle grants
    output col_pick_t col_pick_o,
    input  logic      col_gnt_i,
    output act_pick_t act_pick_o,
    input  logic      act_gnt_i,
    output pre_pick_t pre_pick_o,
    input  logic      pre_gnt_i,

    // Slot registers, of which only the command, bank and row fields are read
    /* verilator lint_off UNUSEDSIGNAL */
    input phy_cmd_slots_t slots_i,
    input col_issue_t     col_issue_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Completions
    input rd_done_t    rd_done_i,
    input merge_done_t merge_done_i,
    input wr_confirm_t wr_confirm_i,
    input logic        wr_pick_hold_i,

    // Line of the read in rd_done, for the error log
    output line_addr_t rd_done_line_o,
    // Line of a write entry, for the error log
    input  wr_tag_t    wr_lookup_i,
    output line_addr_t wr_lookup_line_o,

    // Status
    output logic [7:0] rd_pending_o,
    output logic [6:0] wr_pending_o,
    output logic       idle_o
);

  localparam int unsigned BankIdxW = $clog2(NumBanks);

  if (RdQueue > (1 << RD_TAG_W)) begin : g_rd_tag_check
    $error("read queue of %0d entries does not fit rd_tag_t", RdQueue);
  end
  if (WrQueue > WBUF_DEPTH) begin : g_wr_tag_check
    $error("write queue of %0d entries does not fit the write buffer", WrQueue);
  end

  // Row commands on the PHY this cycle
  bank_addr_t                pre_bank;
  bank_addr_t                act_bank;
  row_t                      act_row;
  bank_addr_t                mnt_bank;
  logic                      close_all;
  logic                      close_one;
  logic                      open_one;
  logic                      mnt_all;
  logic                      mnt_one;
  logic       [NumBanks-1:0] closing;
  logic       [NumBanks-1:0] opening;
  logic       [NumBanks-1:0] accessed;
  logic       [NumBanks-1:0] open_eff;

  assign pre_bank = slots_i[SLOT_PRE].bank;
  assign act_bank = slots_i[SLOT_ACT].bank;
  assign act_row = slots_i[SLOT_ACT].row;
  assign mnt_bank = slots_i[SLOT_MNT].bank;
  assign close_all = slots_i[SLOT_PRE].valid && (slots_i[SLOT_PRE].cmd == CMD_PREA);
  assign close_one = slots_i[SLOT_PRE].valid && (slots_i[SLOT_PRE].cmd == CMD_PRE);
  assign open_one = slots_i[SLOT_ACT].valid && (slots_i[SLOT_ACT].cmd == CMD_ACT);
  assign mnt_all   = slots_i[SLOT_MNT].valid &&
      ((slots_i[SLOT_MNT].cmd == CMD_REFAB) || (slots_i[SLOT_MNT].cmd == CMD_MRW));
  assign mnt_one = slots_i[SLOT_MNT].valid && (slots_i[SLOT_MNT].cmd == CMD_REFPB);

  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    assign closing[b]  = close_all || (close_one && (pre_bank == bank_addr_t'(b)));
    assign opening[b]  = open_one && (act_bank == bank_addr_t'(b));
    assign accessed[b] = slots_i[SLOT_COL].valid && (slots_i[SLOT_COL].bank == bank_addr_t'(b));

    // Bank state after this cycle's slots, whether or not bank_open_i has them yet
    assign open_eff[b] = opening[b] || (bank_open_i[b] && !closing[b]);
  end

  // Mode
  logic                    write_mode;
  logic                    write_own;

  // Queue state
  logic     [ RdQueue-1:0] rd_valid;
  logic     [ WrQueue-1:0] wr_valid;
  logic     [ RdQueue-1:0] rd_blocked;
  logic     [ WrQueue-1:0] wr_blocked;
  logic     [ WrQueue-1:0] wr_waited;
  logic     [         7:0] rd_count_q;
  logic     [         7:0] rd_count_d;
  logic     [         6:0] wr_count_q;
  logic     [         6:0] wr_count_d;
  logic     [         6:0] wr_queued_q;
  logic     [         6:0] wr_queued_d;
  rd_tag_t                 rd_free_q;
  rd_tag_t                 rd_free_d;
  wr_tag_t                 wr_free_q;
  wr_tag_t                 wr_free_d;
  logic                    rd_ready_q;
  logic                    wr_ready_q;
  logic                    scrub_ready_q;

  // Enqueue. A request is taken by the grant alone, which settles the counts,
  // the readies and the write entry, and it waits one cycle in the stage
  // while its payload goes through the front end's register. The queues, the
  // hazard chains and the row-hit check see it in the next cycle.
  logic                    fire_rd;
  logic                    fire_wr;
  logic                    fire_scrub;
  logic                    rd_take;
  logic                    wr_take;
  enq_grant_t              stage_d;
  enq_grant_t              stage_q;
  wr_tag_t                 stage_wr_entry_q;
  logic                    rd_alloc;
  logic                    wr_alloc;
  logic                    merge_alloc;
  rd_dest_e                rd_alloc_dest;
  logic     [BankIdxW-1:0] enq_bank;
  row_t                    enq_open_row;
  logic                    enq_open;
  logic                    enq_hit;

  assign fire_rd = enq_grant_i.rd && rd_ready_q;
  assign fire_wr = enq_grant_i.wr && wr_ready_q;
  assign fire_scrub = enq_grant_i.scrub && scrub_ready_q;

  // A partial write or a scrub brings its merge read along
  assign wr_take = fire_wr || fire_scrub;
  assign rd_take = fire_rd || fire_scrub || (fire_wr && enq_grant_i.partial);

  always_comb begin
    stage_d         = '0;
    stage_d.rd      = fire_rd;
    stage_d.wr      = fire_wr;
    stage_d.partial = fire_wr && enq_grant_i.partial;
    stage_d.scrub   = fire_scrub;
  end

  // The payload of a granted request arrives from the front end's register
  // in the next cycle, with the stage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q          <= '0;
      stage_wr_entry_q <= '0;
    end else begin
      stage_q          <= stage_d;
      stage_wr_entry_q <= wr_free_q;
    end
  end

  assign wr_alloc = stage_q.wr || stage_q.scrub;
  assign merge_alloc = stage_q.scrub || stage_q.partial;
  assign rd_alloc = stage_q.rd || merge_alloc;

  always_comb begin
    rd_alloc_dest = DEST_MERGE;
    if (stage_q.rd) rd_alloc_dest = DEST_AXI;
    else if (stage_q.scrub) rd_alloc_dest = DEST_SCRUB;
  end

  assign enq_bank = enq_i.addr.bank[BankIdxW-1:0];
  assign enq_open = open_eff[enq_bank];
  assign enq_open_row = opening[enq_bank] ? act_row : bank_row_i[enq_bank];
  assign enq_hit = enq_open && (enq_open_row == enq_i.addr.row);

  // Retirement. A write retires at confirmation, or without a write when its
  // merge is cancelled, and the two can meet in one cycle.
  logic rd_retire;
  logic wr_retire;
  logic wr_cancel;
  logic wr_issue_q;

  assign rd_retire = rd_done_i.valid && (rd_done_i.status != RD_LINK_FAIL);
  assign wr_retire = wr_confirm_i.valid;
  assign wr_cancel = merge_done_i.valid && merge_done_i.cancel;

  ilo_hazard #(
      .RD_QUEUE(RdQueue),
      .WR_QUEUE(WrQueue)
  ) u_hazard (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .line_i          (enq_i.line),
      .rd_alloc_i      (rd_alloc),
      .rd_idx_i        (rd_free_q),
      .rd_tail_i       (stage_q.rd),
      .wr_alloc_i      (wr_alloc),
      .wr_idx_i        (stage_wr_entry_q),
      .rd_valid_i      (rd_valid),
      .wr_valid_i      (wr_valid),
      .rd_retire_i     (rd_retire),
      .rd_retire_idx_i (rd_done_i.entry),
      .wr_retire_i     (wr_retire),
      .wr_retire_idx_i (wr_confirm_i.entry),
      .wr_cancel_i     (wr_cancel),
      .wr_cancel_idx_i (merge_done_i.entry),
      .rd_blocked_o    (rd_blocked),
      .wr_blocked_o    (wr_blocked),
      .wr_waited_o     (wr_waited),
      .rd_lookup_i     (rd_done_i.entry),
      .rd_lookup_line_o(rd_done_line_o),
      .wr_lookup_i     (wr_lookup_i),
      .wr_lookup_line_o(wr_lookup_line_o)
  );

  // Shared stage-one terms per bank
  logic [NumBanks-1:0] rd_hit_bank;
  logic [NumBanks-1:0] wr_hit_bank;
  logic [NumBanks-1:0] rd_aged_miss_bank;
  logic [NumBanks-1:0] wr_aged_miss_bank;
  logic [NumBanks-1:0] rd_pend_bank;
  logic [NumBanks-1:0] wr_pend_bank;
  logic [NumBanks-1:0] pend_now;
  logic [NumBanks-1:0] claim_q;
  logic [NumBanks-1:0] drop;
  logic [NumBanks-1:0] col_ok_rd;
  logic [NumBanks-1:0] col_ok_wr;
  logic [NumBanks-1:0] act_ok;
  logic [NumBanks-1:0] act_aged_ok;
  logic [NumBanks-1:0] pre_ok;
  logic [NumBanks-1:0] pre_aged_ok;
  logic [NumBanks-1:0] miss_ok;
  logic [NumBanks-1:0] miss_aged_ok;
  logic [NumBanks-1:0] idle_d;
  logic [NumBanks-1:0] bank_pending_q;

  assign pend_now = rd_pend_bank | wr_pend_bank;

  // An aged miss claims its bank one cycle before it may precharge and keeps
  // the claim until it hits. The claim drops every other candidate of the
  // bank, so the precharge never meets a column command picked from an older
  // eligibility, and only aged entries may activate the bank. A row opened
  // under a claim holds further claims off until its first column command,
  // so the oldest aged entry gets its access and two aged entries to
  // different rows cannot close each other's row forever.
  //
  // The claim register still reads set in the cycle the claimed activate is
  // on the PHY, so aged precharges ignore the claim of a bank that is opening.
  // With t_ras below t_rcd the other aged entry could otherwise close the new
  // row before the activating entry's column command is legal, and the pair
  // would take turns at the bank forever.
  assign drop = claim_q | ref_claim_i;
  assign col_ok_rd = rd_ok_i & ~drop;
  assign col_ok_wr = wr_ok_i & ~drop;
  assign act_ok = act_ok_i & ~ref_block_i & ~drop;
  assign act_aged_ok = act_ok_i & ~ref_block_i & ~ref_claim_i & claim_q;
  assign pre_ok = pre_ok_i & ~ref_claim_i & ~claim_q & ~(rd_hit_bank | wr_hit_bank);
  assign pre_aged_ok = pre_ok_i & ~ref_claim_i & claim_q & ~opening;

  // A miss needs an activate or a precharge, whichever its bank's state asks
  // for, so each entry selects one term per bank instead of two
  assign miss_ok = (open_eff & pre_ok) | (~open_eff & act_ok);
  assign miss_aged_ok = (open_eff & pre_aged_ok) | (~open_eff & act_aged_ok);

  // Idle-close candidates
  assign idle_d = idle_expired_i & open_eff & ~pend_now & pre_ok_i & ~ref_claim_i & ~claim_q;

  // Refresh waits. A bank waits for a refresh that goes ahead on its own when
  // the refresh manager has claimed it, or when it is closed and owes a
  // per-bank refresh or is still inside t_rfc_pb of its REFPB. An owed
  // all-bank refresh waits for every bank to close, which queued entries can
  // put off, so it does not count here.
  logic                per_bank;
  logic [NumBanks-1:0] ref_busy_q;
  logic [NumBanks-1:0] ref_busy_d;
  logic [NumBanks-1:0] ref_wait_q;

  assign per_bank = (cfg_i.ref_mode == REF_PER_BANK);

  for (genvar b = 0; b < NumBanks; b++) begin : g_ref_busy
    assign ref_busy_d[b] = (mnt_one && (mnt_bank == bank_addr_t'(b))) || (ref_busy_q[b] && !act_ok_i[b]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_busy_q <= '0;
      ref_wait_q <= '0;
    end else begin
      ref_busy_q <= ref_busy_d;
      ref_wait_q <= ref_claim_i | (~open_eff & ((ref_block_i & {NumBanks{per_bank}}) | ref_busy_q));
    end
  end

  // Rows opened under a claim
  logic [NumBanks-1:0] aged_open_q;
  logic [NumBanks-1:0] aged_open;

  assign aged_open = aged_open_q | (opening & claim_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) aged_open_q <= '0;
    else aged_open_q <= aged_open & ~accessed & ~closing;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      claim_q        <= '0;
      bank_pending_q <= '0;
    end else begin
      claim_q        <= (rd_aged_miss_bank | wr_aged_miss_bank) & ~aged_open;
      bank_pending_q <= pend_now;
    end
  end

  assign bank_pending_o = bank_pending_q;

  // Stage two. Each entry compares its own bank with the banks of the slot
  // registers, and its stack ID with the activate block of the issue stage,
  // which are all registers, so no per-bank vector is selected on the pick
  // path. Rules of the whole channel and the blocks of the issue stage clear a
  // picker's output rather than enter every entry. The banks of urgent
  // refreshes and their precharges need no compare here, because the issue
  // stage grants them only to banks whose ref_claim stage one saw.
  stage2_t rd_stage2;
  stage2_t wr_stage2;
  logic    col_rd_kill;
  logic    col_wr_kill;
  logic    act_kill;
  logic    pre_kill;

  always_comb begin
    rd_stage2               = '0;
    rd_stage2.busy_all      = close_all || mnt_all;
    rd_stage2.busy_valid[0] = close_one;
    rd_stage2.busy_bank[0]  = pre_bank;
    rd_stage2.busy_valid[1] = open_one;
    rd_stage2.busy_bank[1]  = act_bank;
    rd_stage2.busy_valid[2] = mnt_one;
    rd_stage2.busy_bank[2]  = mnt_bank;
    rd_stage2.col_group     = slot_hold_i.rd_group;
    rd_stage2.pre_col       = slot_hold_i.pre_col_bank;
    rd_stage2.col_bank      = slots_i[SLOT_COL].bank;
    rd_stage2.act_group     = slot_hold_i.act_group;
    rd_stage2.act_sid       = slot_hold_i.act_sid;
    rd_stage2.act_bank      = act_bank;
    rd_stage2.ref_sid       = slot_hold_i.ref_sid;
    rd_stage2.ref_bank_sid  = mnt_bank.sid;
    rd_stage2.sid_block     = block_i.act_sid;

    wr_stage2               = rd_stage2;
    wr_stage2.col_group     = slot_hold_i.wr_group;
  end

  assign col_rd_kill = hold_i || block_i.col || slot_hold_i.rd_all;
  assign col_wr_kill = hold_i || block_i.col || slot_hold_i.wr_all;
  assign act_kill    = hold_i || block_i.act || slot_hold_i.act_all;
  assign pre_kill    = hold_i || block_i.pre || slot_hold_i.pre_all;

  // Queues
  col_pick_t rd_col_pick;
  act_pick_t rd_act_pick;
  pre_pick_t rd_pre_pick;
  col_pick_t wr_col_pick;
  act_pick_t wr_act_pick;
  pre_pick_t wr_pre_pick;
  logic      rd_act_first;
  logic      rd_pre_first;
  logic      wr_act_first;
  logic      wr_pre_first;
  logic      act_first_q;
  logic      pre_first_q;
  logic      rd_col_aged;
  logic      rd_col_gnt;
  logic      wr_col_gnt;
  logic      rd_axi_ready;
  logic      rd_merge_ready;
  logic      rd_axi_able;
  logic      rd_merge_able;
  logic      wr_ready;
  logic      wr_able;
  logic      wr_urgent;
  logic      rd_class_issued;
  logic      wr_class_issued;

  ilo_sched_rdq #(
      .N        (RdQueue),
      .NUM_BANKS(NumBanks)
  ) u_rdq (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .alloc_i         (rd_alloc),
      .alloc_idx_i     (rd_free_q),
      .alloc_addr_i    (enq_i.addr),
      .alloc_dest_i    (rd_alloc_dest),
      .alloc_rob_i     (enq_i.rob),
      .alloc_wr_entry_i(stage_wr_entry_q),
      .alloc_open_i    (enq_open),
      .alloc_hit_i     (enq_hit),
      .age_limit_i     (cfg_i.rd_age_limit),
      .done_i          (rd_done_i),
      .close_all_i     (close_all),
      .close_i         (close_one),
      .close_bank_i    (pre_bank),
      .open_i          (open_one),
      .open_bank_i     (act_bank),
      .open_row_i      (act_row),
      .blocked_i       (rd_blocked),
      .write_mode_i    (write_mode),
      .write_own_i     (write_own),
      .col_ok_i        (col_ok_rd),
      .miss_ok_i       (miss_ok),
      .miss_aged_ok_i  (miss_aged_ok),
      .ref_wait_i      (ref_wait_q),
      .act_first_i     (act_first_q),
      .pre_first_i     (pre_first_q),
      .stage2_i        (rd_stage2),
      .hit_bank_o      (rd_hit_bank),
      .aged_miss_bank_o(rd_aged_miss_bank),
      .pend_bank_o     (rd_pend_bank),
      .act_first_o     (rd_act_first),
      .pre_first_o     (rd_pre_first),
      .axi_ready_o     (rd_axi_ready),
      .merge_ready_o   (rd_merge_ready),
      .axi_able_o      (rd_axi_able),
      .merge_able_o    (rd_merge_able),
      .valid_o         (rd_valid),
      .col_pick_o      (rd_col_pick),
      .col_aged_o      (rd_col_aged),
      .act_pick_o      (rd_act_pick),
      .pre_pick_o      (rd_pre_pick),
      .col_gnt_i       (rd_col_gnt)
  );

  ilo_sched_wrq #(
      .N        (WrQueue),
      .NUM_BANKS(NumBanks)
  ) u_wrq (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .alloc_i         (wr_alloc),
      .alloc_idx_i     (stage_wr_entry_q),
      .alloc_addr_i    (enq_i.addr),
      .alloc_merge_i   (merge_alloc),
      .alloc_open_i    (enq_open),
      .alloc_hit_i     (enq_hit),
      .age_limit_i     (cfg_i.wr_age_limit),
      .merge_done_i    (merge_done_i),
      .confirm_i       (wr_confirm_i),
      .close_all_i     (close_all),
      .close_i         (close_one),
      .close_bank_i    (pre_bank),
      .open_i          (open_one),
      .open_bank_i     (act_bank),
      .open_row_i      (act_row),
      .blocked_i       (wr_blocked),
      .waited_i        (wr_waited),
      .write_mode_i    (write_mode),
      .write_own_i     (write_own),
      .col_ok_i        (col_ok_wr),
      .miss_ok_i       (miss_ok),
      .miss_aged_ok_i  (miss_aged_ok),
      .ref_wait_i      (ref_wait_q),
      .act_first_i     (act_first_q),
      .pre_first_i     (pre_first_q),
      .stage2_i        (wr_stage2),
      .hit_bank_o      (wr_hit_bank),
      .aged_miss_bank_o(wr_aged_miss_bank),
      .pend_bank_o     (wr_pend_bank),
      .act_first_o     (wr_act_first),
      .pre_first_o     (wr_pre_first),
      .ready_o         (wr_ready),
      .able_o          (wr_able),
      .urgent_o        (wr_urgent),
      .valid_o         (wr_valid),
      .col_pick_o      (wr_col_pick),
      .act_pick_o      (wr_act_pick),
      .pre_pick_o      (wr_pre_pick),
      .col_gnt_i       (wr_col_gnt)
  );

  ilo_sched_mode u_mode (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .wr_hi_mark_i (cfg_i.wr_hi_mark),
      .wr_lo_mark_i (cfg_i.wr_lo_mark),
      .drain_limit_i(cfg_i.drain_limit),
      .timing_i     (timing_i),
      .wr_queued_i  (wr_queued_q),
      .rd_ready_i   (rd_axi_ready),
      .wr_ready_i   (wr_ready || rd_merge_ready),
      .rd_able_i    (rd_axi_able),
      .wr_able_i    (wr_able || rd_merge_able),
      .wr_urgent_i  (wr_urgent),
      .wr_issued_i  (wr_class_issued),
      .rd_issued_i  (rd_class_issued),
      .act_none_i   (~|act_ok_i),
      .write_mode_o (write_mode),
      .write_own_o  (write_own)
  );

  // Activates and precharges of the other mode's class are picked only in
  // cycles whose stage one found none of the current class, so they use idle
  // slots to prepare rows without taking a slot from the current class.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      act_first_q <= 1'b0;
      pre_first_q <= 1'b0;
    end else begin
      act_first_q <= rd_act_first || wr_act_first;
      pre_first_q <= rd_pre_first || wr_pre_first;
    end
  end

  // Column pick: in write mode a write goes ahead of a merge read unless the
  // merge read has aged, so a stream of write hits cannot starve it. In read
  // mode only AXI reads are candidates.
  logic use_wr_col;
  logic rd_col_valid;
  logic wr_col_valid;

  assign rd_col_valid = rd_col_pick.valid && !col_rd_kill;
  assign wr_col_valid = wr_col_pick.valid && !col_wr_kill;
  assign use_wr_col   = wr_col_valid && !wr_pick_hold_i && !(rd_col_valid && rd_col_aged);

  always_comb begin
    col_pick_o       = use_wr_col ? wr_col_pick : rd_col_pick;
    col_pick_o.valid = use_wr_col || rd_col_valid;
  end

  assign rd_col_gnt = col_gnt_i && !use_wr_col;
  assign wr_col_gnt = col_gnt_i && use_wr_col;

  // Column commands by mode class, merge reads with the writes
  assign rd_class_issued = rd_col_gnt && (rd_col_pick.rd.dest == DEST_AXI);
  assign wr_class_issued = wr_col_gnt || (rd_col_gnt && (rd_col_pick.rd.dest != DEST_AXI));

  // Activate pick: the queue of the current mode first
  always_comb begin
    if (write_mode) act_pick_o = wr_act_pick.valid ? wr_act_pick : rd_act_pick;
    else act_pick_o = rd_act_pick.valid ? rd_act_pick : wr_act_pick;
    act_pick_o.valid = !act_kill && (rd_act_pick.valid || wr_act_pick.valid);
  end

  // Idle-close choice, made in stage one: banks after the last one served
  // go first, so every idle bank gets its turn
  logic [BankIdxW-1:0] idle_ptr_q;
  logic [NumBanks-1:0] idle_after;
  logic                idle_after_found;
  logic [BankIdxW-1:0] idle_after_bank;
  logic                idle_any_found;
  logic [BankIdxW-1:0] idle_any_bank;
  logic                idle_valid_q;
  logic [BankIdxW-1:0] idle_bank_q;
  logic                idle_sel;

  assign idle_after = ({NumBanks{1'b1}} << idle_ptr_q) << 1;

  ilo_sched_lowest #(
      .N   (NumBanks),
      .IDXW(BankIdxW)
  ) u_idle_after (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .vec_i  (idle_d & idle_after),
      .found_o(idle_after_found),
      .idx_o  (idle_after_bank)
  );

  ilo_sched_lowest #(
      .N   (NumBanks),
      .IDXW(BankIdxW)
  ) u_idle_any (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .vec_i  (idle_d),
      .found_o(idle_any_found),
      .idx_o  (idle_any_bank)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_valid_q <= 1'b0;
      idle_bank_q  <= '0;
      idle_ptr_q   <= '0;
    end else begin
      idle_valid_q <= idle_any_found;
      idle_bank_q  <= idle_after_found ? idle_after_bank : idle_any_bank;
      if (pre_gnt_i && idle_sel) idle_ptr_q <= idle_bank_q;
    end
  end

  // Precharge pick: queues by mode, then the idle bank
  bank_addr_t idle_bank;
  // An idle bank only ever takes a precharge
  /* verilator lint_off UNUSEDSIGNAL */
  stage2_ok_t idle_now;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    idle_bank               = '0;
    idle_bank[BankIdxW-1:0] = idle_bank_q;
  end

  assign idle_now = stage2_check(idle_bank, rd_stage2);
  assign idle_sel = idle_valid_q && idle_now.pre && !rd_pre_pick.valid && !wr_pre_pick.valid;

  always_comb begin
    if (write_mode) pre_pick_o = wr_pre_pick.valid ? wr_pre_pick : rd_pre_pick;
    else pre_pick_o = rd_pre_pick.valid ? rd_pre_pick : wr_pre_pick;
    if (idle_sel) pre_pick_o.bank = idle_bank;
    pre_pick_o.valid = !pre_kill && (rd_pre_pick.valid || wr_pre_pick.valid || idle_sel);
  end

  // Free entries after this cycle's retirements, with and without the entry
  // an enqueue of this cycle takes. Searching both keeps the enqueue out of
  // the search path: it only selects the result. A read takes its entry when
  // it leaves the stage, a write when it is granted, because the front end
  // fills that write buffer entry in the same cycle.
  logic    [RdQueue-1:0] rd_free_keep;
  logic    [RdQueue-1:0] rd_free_take;
  logic    [WrQueue-1:0] wr_free_keep;
  logic    [WrQueue-1:0] wr_free_take;
  logic                  rd_keep_found;
  logic                  rd_take_found;
  logic                  wr_keep_found;
  logic                  wr_take_found;
  rd_tag_t               rd_keep_idx;
  rd_tag_t               rd_take_idx;
  wr_tag_t               wr_keep_idx;
  wr_tag_t               wr_take_idx;

  for (genvar e = 0; e < RdQueue; e++) begin : g_rd_free
    assign rd_free_keep[e] = !rd_valid[e] || (rd_retire && (rd_done_i.entry == rd_tag_t'(e)));
    assign rd_free_take[e] = rd_free_keep[e] && (rd_free_q != rd_tag_t'(e));
  end

  for (genvar e = 0; e < WrQueue; e++) begin : g_wr_free
    assign wr_free_keep[e] = (!wr_valid[e] && !(wr_alloc && (stage_wr_entry_q == wr_tag_t'(e)))) ||
        (wr_retire && (wr_confirm_i.entry == wr_tag_t'(e))) ||
        (wr_cancel && (merge_done_i.entry == wr_tag_t'(e)));
    assign wr_free_take[e] = wr_free_keep[e] && (wr_free_q != wr_tag_t'(e));
  end

  ilo_sched_lowest #(
      .N   (RdQueue),
      .IDXW(RD_TAG_W)
  ) u_rd_keep (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .vec_i  (rd_free_keep),
      .found_o(rd_keep_found),
      .idx_o  (rd_keep_idx)
  );

  ilo_sched_lowest #(
      .N   (RdQueue),
      .IDXW(RD_TAG_W)
  ) u_rd_take (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .vec_i  (rd_free_take),
      .found_o(rd_take_found),
      .idx_o  (rd_take_idx)
  );

  ilo_sched_lowest #(
      .N   (WrQueue),
      .IDXW(WR_TAG_W)
  ) u_wr_keep (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .vec_i  (wr_free_keep),
      .found_o(wr_keep_found),
      .idx_o  (wr_keep_idx)
  );

  ilo_sched_lowest #(
      .N   (WrQueue),
      .IDXW(WR_TAG_W)
  ) u_wr_take (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .vec_i  (wr_free_take),
      .found_o(wr_take_found),
      .idx_o  (wr_take_idx)
  );

  assign rd_free_d   = rd_alloc ? rd_take_idx : rd_keep_idx;
  assign wr_free_d   = wr_take ? wr_take_idx : wr_keep_idx;

  // The counts take a request at its grant, so the readies cover the stage
  assign rd_count_d  = rd_count_q + 8'(rd_take) - 8'(rd_retire);
  assign wr_count_d  = wr_count_q + 7'(wr_take) - 7'(wr_retire) - 7'(wr_cancel);
  // The write count for the watermarks follows the grant a cycle late, which
  // keeps the grant path out of it
  assign wr_queued_d = wr_queued_q + 7'(wr_alloc) - 7'(wr_issue_q) - 7'(wr_cancel);

  // AXI reads leave the reserved read entries to merges, AXI writes the reserved write entry
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_count_q    <= '0;
      wr_count_q    <= '0;
      wr_queued_q   <= '0;
      wr_issue_q    <= 1'b0;
      rd_free_q     <= '0;
      wr_free_q     <= '0;
      rd_ready_q    <= 1'b0;
      wr_ready_q    <= 1'b0;
      scrub_ready_q <= 1'b0;
    end else begin
      rd_count_q    <= rd_count_d;
      wr_count_q    <= wr_count_d;
      wr_queued_q   <= wr_queued_d;
      wr_issue_q    <= wr_col_gnt;
      rd_free_q     <= rd_free_d;
      wr_free_q     <= wr_free_d;
      rd_ready_q    <= (rd_count_d < 8'(RD_ENTRIES));
      wr_ready_q    <= (wr_count_d < 7'(WR_ENTRIES)) && (rd_count_d < 8'(RdQueue));
      scrub_ready_q <= (wr_count_d < 7'(WrQueue)) && (rd_count_d < 8'(RdQueue));
    end
  end

  assign enq_rd_ready_o    = rd_ready_q;
  assign enq_wr_ready_o    = wr_ready_q;
  assign enq_scrub_ready_o = scrub_ready_q;
  assign wr_free_entry_o   = wr_free_q;

  assign rd_pending_o      = rd_count_q;
  assign wr_pending_o      = wr_count_q;
  assign idle_o            = (rd_count_q == '0) && (wr_count_q == '0);

  // Assertions
  `ILO_ASSERT(sched_hold_no_pick,
              hold_i |-> !col_pick_o.valid && !act_pick_o.valid && !pre_pick_o.valid)
  `ILO_ASSERT(sched_col_gnt_picked, col_gnt_i |-> col_pick_o.valid)
  `ILO_ASSERT(sched_act_gnt_picked, act_gnt_i |-> act_pick_o.valid)
  `ILO_ASSERT(sched_pre_gnt_picked, pre_gnt_i |-> pre_pick_o.valid)
  `ILO_ASSERT(sched_pre_col_apart,
              col_pick_o.valid && pre_pick_o.valid |-> col_pick_o.bank != pre_pick_o.bank)
  `ILO_ASSERT(sched_act_col_apart,
              col_pick_o.valid && act_pick_o.valid |-> col_pick_o.bank != act_pick_o.bank)
  `ILO_ASSERT(sched_act_pre_apart,
              act_pick_o.valid && pre_pick_o.valid |-> act_pick_o.bank != pre_pick_o.bank)
  `ILO_ASSERT(sched_rd_count, int'(rd_count_q) == $countones(rd_valid) + int'(rd_alloc))
  `ILO_ASSERT(sched_wr_count, int'(wr_count_q) == $countones(wr_valid) + int'(wr_alloc))
  `ILO_ASSERT(sched_rd_floor, fire_rd |-> rd_count_q < 8'(RD_ENTRIES))
  `ILO_ASSERT(sched_wr_floor, fire_wr |-> wr_count_q < 7'(WR_ENTRIES))
  `ILO_ASSERT(sched_issued_write_queued,
              col_issue_i.valid && col_issue_i.write |-> wr_valid[col_issue_i.wr[$clog2(WrQueue)
              -1:0]])
  `ILO_ASSERT(sched_rd_free_found,
              (rd_count_q - 8'(rd_retire) < 8'(RdQueue)) == (rd_alloc ? rd_take_found : rd_keep_found))
  `ILO_ASSERT(sched_wr_free_found,
              (wr_count_d < 7'(WrQueue)) == (wr_take ? wr_take_found : wr_keep_found))
  `ILO_ASSERT(sched_wr_free_entry, wr_alloc |-> !wr_valid[stage_wr_entry_q[$clog2(WrQueue)-1:0]])
  `ILO_ASSERT(sched_wr_grant_entry,
              wr_take |-> !wr_valid[wr_free_q[$clog2(WrQueue)-1:0]] &&
              !(wr_alloc && stage_wr_entry_q == wr_free_q))

  // Stage
  `ILO_ASSERT_ONEHOT0(sched_grant_one, {enq_grant_i.rd, enq_grant_i.wr, enq_grant_i.scrub})
  `ILO_ASSERT(sched_grant_partial, !enq_grant_i.partial || enq_grant_i.wr)
  `ILO_ASSERT(sched_stage_rd_kind, stage_q.rd |-> enq_i.kind == ENQ_READ)
  `ILO_ASSERT(sched_stage_wr_kind,
              stage_q.wr |-> enq_i.kind == ENQ_WRITE && stage_q.partial == !enq_i.full)
  `ILO_ASSERT(sched_stage_scrub_kind, stage_q.scrub |-> enq_i.kind == ENQ_SCRUB)
  `ILO_ASSERT(sched_idle_pick_open, idle_sel |-> open_eff[idle_bank_q])
  `ILO_ASSERT_KNOWN(sched_col_valid_known, col_pick_o.valid)
  `ILO_ASSERT_KNOWN(sched_act_valid_known, act_pick_o.valid)
  `ILO_ASSERT_KNOWN(sched_pre_valid_known, pre_pick_o.valid)

`ifndef SYNTHESIS
  // A granted column command finds its bank open on its row in the bank state machines
  logic col_bank_ok;

  always_comb begin
    logic [BankIdxW-1:0] bank;
    bank = col_pick_o.bank[BankIdxW-1:0];
    col_bank_ok = open_eff[bank] &&
        ((opening[bank] ? act_row : bank_row_i[bank]) == col_pick_o.row);
  end

  `ILO_ASSERT(sched_col_gnt_open_row, col_gnt_i |-> col_bank_ok)

  // Entries follow their banks exactly, so an activate finds its bank closed
  // and a precharge finds it open by the bank state machines too
  `ILO_ASSERT(sched_act_gnt_closed, act_gnt_i |-> !open_eff[act_pick_o.bank[BankIdxW-1:0]])
  `ILO_ASSERT(sched_pre_gnt_open, pre_gnt_i |-> open_eff[pre_pick_o.bank[BankIdxW-1:0]])

  // A row opened under a claim gets no precharge pick in the next cycle
  logic claimed_opening;

  assign claimed_opening = |(opening & claim_q);

  `ILO_ASSERT(sched_claimed_act_no_pre, pre_pick_o.valid && $past(claimed_opening)
                                        |-> pre_pick_o.bank != $past(act_bank))
`endif

endmodule
