// One pseudo-channel: AXI front end, enqueue, scheduler, bank state and
// timing, refresh, issue stage, write and read data paths and the command
// window. Every column access of the channel passes one enqueue port and one
// issue stage, which are its two ordering points.
`include "ilo_assert.svh"

module ilo_channel
  import ilo_pkg::*;
#(
    parameter  int unsigned NUM_SID    = 4,
    parameter  int unsigned RD_ENTRIES = 96,
    parameter  int unsigned WR_ENTRIES = 48,
    parameter  int unsigned ROB_SLOTS  = 128,
    parameter  int unsigned ADDR_W     = 31,
    localparam int unsigned NumBanks   = num_banks(NUM_SID)
) (
    input  logic           clk_i,
    input  logic           rst_ni,

    // Configuration and control
    input  timing_cfg_t    timing_i,
    input  sched_cfg_t     sched_cfg_i,
    input  logic           init_done_i,
    input  logic           pc_cleared_i,
    input  logic           pc_refresh_on_i,
    input  logic           ref_hold_i,

    // AXI4 slave
    input  logic           aw_valid_i,
    output logic           aw_ready_o,
    input  axi_ax_t        aw_i,
    input  logic           w_valid_i,
    output logic           w_ready_o,
    input  axi_w_t         w_i,
    output logic           b_valid_o,
    input  logic           b_ready_i,
    output axi_b_t         b_o,
    input  logic           ar_valid_i,
    output logic           ar_ready_o,
    input  axi_ax_t        ar_i,
    output logic           r_valid_o,
    input  logic           r_ready_i,
    output axi_r_t         r_o,

    // Sequencer commands
    input  logic           seq_valid_i,
    input  phy_cmd_t       seq_cmd_i,
    output logic           seq_gnt_o,
    input  logic           seq_busy_i,
    input  logic           seq_ref_hold_i,
    input  logic           issue_hold_i,

    // Scrub requests
    input  logic           scrub_valid_i,
    output logic           scrub_ready_o,
    input  line_addr_t     scrub_line_i,

    // PHY
    output phy_cmd_slots_t phy_cmd_o,
    output phy_data_t      phy_wdata_o,
    input  phy_data_t      phy_rdata_i,
    input  phy_alert_t     phy_alert_i,
    input  logic           phy_wpe_i,

    // Status and events
    output chan_status_t   status_o,
    output logic           error_unhandled_o,
    output rd_event_t      rd_event_o,
    output cmd_event_t     cmd_event_o,
    output logic           ref_owed_o,
    output logic           rd_data_valid_o,

    // Dead-pin mark
    input  dead_pin_cfg_t  dead_pin_cfg_i,
    output dead_pin_t      dead_pin_o,
    output logic           dead_pin_mark_o
);

  // Front end
  logic accept;
  logic wr_fe_idle;
  logic rd_fe_idle;

  logic       wr_line_valid;
  logic       wr_line_ready;
  line_addr_t wr_line_addr;
  line_data_t wr_line_data;
  line_strb_t wr_line_strb;

  logic       rd_line_valid;
  logic       rd_line_ready;
  line_addr_t rd_line_addr;
  rob_tag_t   rd_line_rob;

  rob_wr_t rob_wr;

  // Enqueue port
  enq_grant_t enq_grant;
  enq_req_t   enq;
  logic       enq_rd_ready;
  logic       enq_wr_ready;
  logic       enq_scrub_ready;
  wr_tag_t    wr_free_entry;

  logic       fill_valid;
  logic       fill_ready;
  wr_tag_t    fill_entry;
  line_data_t fill_data;
  line_strb_t fill_strb;

  // Bank state and timing
  logic [NumBanks-1:0] bank_open;
  row_t [NumBanks-1:0] bank_row;
  logic [NumBanks-1:0] idle_expired;
  logic [NumBanks-1:0] bank_act_ok;
  logic [NumBanks-1:0] bank_act_ok_now;
  logic [NumBanks-1:0] bank_act_legal;
  logic [NumBanks-1:0] bank_col_ok;
  logic [NumBanks-1:0] bank_col_ok_now;
  logic [NumBanks-1:0] bank_col_legal;
  logic [NumBanks-1:0] bank_pre_ok;
  logic [NumBanks-1:0] bank_pre_ok_now;
  logic [NumBanks-1:0] bank_pre_legal;
  logic                bank_prea_legal;
  logic                bank_settled;

  logic [NumBanks-1:0] act_ok;
  logic [NumBanks-1:0] pre_ok;
  logic [NumBanks-1:0] rd_ok;
  logic [NumBanks-1:0] wr_ok;
  slot_hold_t          slot_hold;
  logic [NumBanks-1:0] act_legal;
  logic [NumBanks-1:0] rd_legal;
  logic [NumBanks-1:0] wr_legal;
  logic [NumBanks-1:0] refpb_legal;
  logic                quiet_legal;
  logic                clear_legal;

  // Refresh
  logic [NumBanks-1:0] ref_block;
  logic [NumBanks-1:0] ref_block_sched;
  logic [NumBanks-1:0] ref_claim;
  logic [NumBanks-1:0] bank_pending;
  logic                ref_pre_valid;
  logic                ref_pre_urgent;
  phy_cmd_t            ref_pre;
  logic                ref_pre_gnt;
  logic                ref_valid;
  logic                ref_urgent;
  phy_cmd_t            ref_cmd;
  logic                ref_gnt;
  logic                ref_wait;
  logic                idle_read;
  logic                idle_read_q;

  // Picks and issue
  col_pick_t      col_pick;
  logic           col_gnt;
  act_pick_t      act_pick;
  logic           act_gnt;
  pre_pick_t      pre_pick;
  logic           pre_gnt;
  phy_cmd_slots_t slots;
  pick_block_t    pick_block;
  col_issue_t     col_issue;
  logic           hold;

  // Completions
  rd_done_t    rd_done;
  merge_data_t merge_data;
  merge_done_t merge_done;
  wr_confirm_t wr_confirm;
  logic        wr_pick_hold;
  pin_obs_t    pin_obs;
  dead_pin_t   dead_pin_next;

  // Command window and recovery
  logic                rty_valid;
  phy_cmd_t            rty_cmd;
  col_issue_t          rty_col;
  logic                rty_gnt;
  logic                win_room;
  logic                win_empty;
  logic                rty_busy;
  logic                rty_ref_wait;
  logic                recovery_block;
  phy_cmd_t            owed_back;
  logic [NumBanks-1:0] ref_cancel;
  logic                refab_cancel;
  logic                rty_fatal;
  cmd_event_t          cmd_event;
  rd_event_t           rd_event;
  rd_tag_t             owed_query;
  logic                owed_hit;
  wr_tag_t             wpe_entry;
  line_addr_t          wpe_line;

  // Scheduler status
  line_addr_t rd_done_line;
  logic [7:0] rd_pending;
  logic [6:0] wr_pending;
  logic       sched_idle;

  // AXI ports open once initialized and enabled, and close for good on a fatal error
  assign accept = init_done_i && sched_cfg_i.enable && !rty_fatal;
  assign hold = !init_done_i || seq_busy_i || rty_busy;

  ilo_axi_wr #(
      .ADDR_W(ADDR_W)
  ) u_axi_wr (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .accept_i       (accept),
      .fatal_i        (rty_fatal),
      .aw_valid_i     (aw_valid_i),
      .aw_ready_o     (aw_ready_o),
      .aw_i           (aw_i),
      .w_valid_i      (w_valid_i),
      .w_ready_o      (w_ready_o),
      .w_i            (w_i),
      .b_valid_o      (b_valid_o),
      .b_ready_i      (b_ready_i),
      .b_o            (b_o),
      .wr_line_valid_o(wr_line_valid),
      .wr_line_ready_i(wr_line_ready),
      .wr_line_addr_o (wr_line_addr),
      .wr_line_data_o (wr_line_data),
      .wr_line_strb_o (wr_line_strb),
      .idle_o         (wr_fe_idle)
  );

  ilo_axi_rd #(
      .ADDR_W   (ADDR_W),
      .ROB_SLOTS(ROB_SLOTS)
  ) u_axi_rd (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .accept_i       (accept),
      .fatal_i        (rty_fatal),
      .ar_valid_i     (ar_valid_i),
      .ar_ready_o     (ar_ready_o),
      .ar_i           (ar_i),
      .r_valid_o      (r_valid_o),
      .r_ready_i      (r_ready_i),
      .r_o            (r_o),
      .rd_line_valid_o(rd_line_valid),
      .rd_line_ready_i(rd_line_ready),
      .rd_line_addr_o (rd_line_addr),
      .rd_line_rob_o  (rd_line_rob),
      .rob_wr_i       (rob_wr),
      .idle_o         (rd_fe_idle)
  );

  ilo_enq #(
      .NUM_SID(NUM_SID)
  ) u_enq (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .bank_hash_i      (sched_cfg_i.bank_hash),
      .fatal_i          (rty_fatal),
      .scrub_valid_i    (scrub_valid_i),
      .scrub_ready_o    (scrub_ready_o),
      .scrub_line_i     (scrub_line_i),
      .rd_line_valid_i  (rd_line_valid),
      .rd_line_ready_o  (rd_line_ready),
      .rd_line_addr_i   (rd_line_addr),
      .rd_line_rob_i    (rd_line_rob),
      .wr_line_valid_i  (wr_line_valid),
      .wr_line_ready_o  (wr_line_ready),
      .wr_line_addr_i   (wr_line_addr),
      .wr_line_data_i   (wr_line_data),
      .wr_line_strb_i   (wr_line_strb),
      .enq_grant_o      (enq_grant),
      .enq_o            (enq),
      .enq_rd_ready_i   (enq_rd_ready),
      .enq_wr_ready_i   (enq_wr_ready),
      .enq_scrub_ready_i(enq_scrub_ready),
      .wr_free_entry_i  (wr_free_entry),
      .fill_valid_o     (fill_valid),
      .fill_ready_i     (fill_ready),
      .fill_entry_o     (fill_entry),
      .fill_data_o      (fill_data),
      .fill_strb_o      (fill_strb)
  );

  ilo_sched #(
      .NUM_SID   (NUM_SID),
      .RD_ENTRIES(RD_ENTRIES),
      .WR_ENTRIES(WR_ENTRIES)
  ) u_sched (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .timing_i         (timing_i),
      .cfg_i            (sched_cfg_i),
      .hold_i           (hold),
      .enq_grant_i      (enq_grant),
      .enq_i            (enq),
      .enq_rd_ready_o   (enq_rd_ready),
      .enq_wr_ready_o   (enq_wr_ready),
      .enq_scrub_ready_o(enq_scrub_ready),
      .wr_free_entry_o  (wr_free_entry),
      .bank_open_i      (bank_open),
      .bank_row_i       (bank_row),
      .idle_expired_i   (idle_expired),
      .act_ok_i         (act_ok),
      .pre_ok_i         (pre_ok),
      .rd_ok_i          (rd_ok),
      .wr_ok_i          (wr_ok),
      .slot_hold_i      (slot_hold),
      .ref_block_i      (ref_block_sched),
      .ref_claim_i      (ref_claim),
      .bank_pending_o   (bank_pending),
      .block_i          (pick_block),
      .col_pick_o       (col_pick),
      .col_gnt_i        (col_gnt),
      .act_pick_o       (act_pick),
      .act_gnt_i        (act_gnt),
      .pre_pick_o       (pre_pick),
      .pre_gnt_i        (pre_gnt),
      .slots_i          (slots),
      .col_issue_i      (col_issue),
      .rd_done_i        (rd_done),
      .merge_done_i     (merge_done),
      .wr_confirm_i     (wr_confirm),
      .wr_pick_hold_i   (wr_pick_hold),
      .rd_done_line_o   (rd_done_line),
      .wr_lookup_i      (wpe_entry),
      .wr_lookup_line_o (wpe_line),
      .rd_pending_o     (rd_pending),
      .wr_pending_o     (wr_pending),
      .idle_o           (sched_idle)
  );

  ilo_bank_state #(
      .NUM_SID(NUM_SID)
  ) u_bank_state (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .timing_i      (timing_i),
      .idle_close_i  (sched_cfg_i.idle_close),
      .slots_i       (slots),
      .ref_cancel_i  (ref_cancel),
      .bank_open_o   (bank_open),
      .bank_row_o    (bank_row),
      .idle_expired_o(idle_expired),
      .act_ok_o      (bank_act_ok),
      .act_ok_now_o  (bank_act_ok_now),
      .act_legal_o   (bank_act_legal),
      .col_ok_o      (bank_col_ok),
      .col_ok_now_o  (bank_col_ok_now),
      .col_legal_o   (bank_col_legal),
      .pre_ok_o      (bank_pre_ok),
      .pre_ok_now_o  (bank_pre_ok_now),
      .pre_legal_o   (bank_pre_legal),
      .prea_legal_o  (bank_prea_legal),
      .settled_o     (bank_settled)
  );

  ilo_timing #(
      .NUM_SID(NUM_SID)
  ) u_timing (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .timing_i         (timing_i),
      .slots_i          (slots),
      .refab_cancel_i   (refab_cancel),
      .bank_act_ok_i    (bank_act_ok),
      .bank_act_ok_now_i(bank_act_ok_now),
      .bank_col_ok_i    (bank_col_ok),
      .bank_col_ok_now_i(bank_col_ok_now),
      .bank_pre_ok_i    (bank_pre_ok),
      .bank_pre_ok_now_i(bank_pre_ok_now),
      .act_ok_o         (act_ok),
      .pre_ok_o         (pre_ok),
      .rd_ok_o          (rd_ok),
      .wr_ok_o          (wr_ok),
      .hold_o           (slot_hold),
      .act_legal_o      (act_legal),
      .rd_legal_o       (rd_legal),
      .wr_legal_o       (wr_legal),
      .refpb_legal_o    (refpb_legal),
      .quiet_legal_o    (quiet_legal),
      .clear_legal_o    (clear_legal)
  );

  ilo_refresh #(
      .NUM_SID(NUM_SID)
  ) u_refresh (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .timing_i         (timing_i),
      .sched_cfg_i      (sched_cfg_i),
      .slots_i          (slots),
      .bank_pending_i   (bank_pending),
      .bank_ready_i     (bank_act_legal),
      .bank_pre_legal_i (bank_pre_legal),
      .bank_prea_legal_i(bank_prea_legal),
      .bank_settled_i   (bank_settled),
      .refpb_legal_i    (refpb_legal),
      .quiet_legal_i    (quiet_legal),
      .init_done_i      (pc_refresh_on_i),
      .hold_i           (ref_wait),
      .ref_hold_i       (ref_hold_i),
      .recovery_block_i (recovery_block),
      .owed_back_i      (owed_back),
      .ref_block_o      (ref_block),
      .ref_claim_o      (ref_claim),
      .ref_owed_o       (ref_owed_o),
      .ref_pre_valid_o  (ref_pre_valid),
      .ref_pre_urgent_o (ref_pre_urgent),
      .ref_pre_o        (ref_pre),
      .ref_pre_gnt_i    (ref_pre_gnt),
      .ref_valid_o      (ref_valid),
      .ref_urgent_o     (ref_urgent),
      .ref_cmd_o        (ref_cmd),
      .ref_gnt_i        (ref_gnt)
  );

  // Idle reads. A read whose AR handshake finds the PC idle holds back new
  // non-urgent refreshes until the first RD is on the PHY, and the banks that
  // owe one stay open to it, so its latency meets no refresh that started
  // after the handshake. The handshake cycle counts too, because a refresh
  // granted then is on the PHY before the read reaches the scheduler. The
  // sequencer and a recovery end the hold, since the read is then no longer
  // idle and the sequencer's training waits for the refreshes.
  logic rd_on_phy;

  assign idle_read = ar_valid_i && ar_ready_o && rd_fe_idle && wr_fe_idle && sched_idle &&
                     !seq_busy_i && !rty_busy;
  assign rd_on_phy = slots[SLOT_COL].valid && (slots[SLOT_COL].cmd == CMD_RD);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_read_q <= 1'b0;
    end else if (idle_read) begin
      idle_read_q <= 1'b1;
    end else if (rd_on_phy || seq_busy_i || rty_busy || rty_fatal) begin
      idle_read_q <= 1'b0;
    end
  end

  // Non-urgent refreshes also wait while the retry engine owes commands
  assign ref_wait = seq_ref_hold_i || rty_ref_wait || idle_read || idle_read_q;

  // A locked write holds the refreshes that can wait until the channel
  // drains, so a read waiting on such a refresh would never drain. Its bank is
  // let open while the hold lasts, and so is every bank while an idle read is
  // on its way. Claimed banks stay closed to the scheduler.
  assign ref_block_sched = (ref_hold_i || idle_read_q) ? '0 : ref_block;

  ilo_cmd_issue #(
      .NUM_SID(NUM_SID)
  ) u_cmd_issue (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .col_pick_i       (col_pick),
      .col_gnt_o        (col_gnt),
      .act_pick_i       (act_pick),
      .act_gnt_o        (act_gnt),
      .pre_pick_i       (pre_pick),
      .pre_gnt_o        (pre_gnt),
      .ref_pre_valid_i  (ref_pre_valid),
      .ref_pre_urgent_i (ref_pre_urgent),
      .ref_pre_i        (ref_pre),
      .ref_pre_gnt_o    (ref_pre_gnt),
      .ref_valid_i      (ref_valid),
      .ref_urgent_i     (ref_urgent),
      .ref_cmd_i        (ref_cmd),
      .ref_gnt_o        (ref_gnt),
      .ref_wait_i       (ref_wait),
      .seq_valid_i      (seq_valid_i),
      .seq_cmd_i        (seq_cmd_i),
      .seq_gnt_o        (seq_gnt_o),
      .rty_valid_i      (rty_valid),
      .rty_cmd_i        (rty_cmd),
      .rty_col_i        (rty_col),
      .rty_gnt_o        (rty_gnt),
      .win_room_i       (win_room),
      .issue_hold_i     (issue_hold_i),
      .alert_i          (phy_alert_i.valid),
      .recovery_busy_i  (rty_busy),
      .bank_act_legal_i (bank_act_legal),
      .bank_col_legal_i (bank_col_legal),
      .bank_pre_legal_i (bank_pre_legal),
      .bank_prea_legal_i(bank_prea_legal),
      .bank_settled_i   (bank_settled),
      .act_legal_i      (act_legal),
      .rd_legal_i       (rd_legal),
      .wr_legal_i       (wr_legal),
      .refpb_legal_i    (refpb_legal),
      .quiet_legal_i    (quiet_legal),
      .clear_legal_i    (clear_legal),
      .ref_claim_i      (ref_claim),
      .block_o          (pick_block),
      .slots_o          (slots),
      .col_issue_o      (col_issue)
  );

  ilo_wr_data u_wr_data (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .fill_valid_i  (fill_valid),
      .fill_ready_o  (fill_ready),
      .fill_entry_i  (fill_entry),
      .fill_data_i   (fill_data),
      .fill_strb_i   (fill_strb),
      .col_issue_i   (col_issue),
      .timing_i      (timing_i),
      .merge_data_i  (merge_data),
      .dead_pin_i    (dead_pin_next),
      .phy_wpe_i     (phy_wpe_i),
      .phy_wdata_o   (phy_wdata_o),
      .merge_done_o  (merge_done),
      .wr_pick_hold_o(wr_pick_hold)
  );

  ilo_rd_return u_rd_return (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .col_issue_i   (col_issue),
      .timing_i      (timing_i),
      .phy_rdata_i   (phy_rdata_i),
      .dead_pin_i    (dead_pin_next),
      .owed_query_o  (owed_query),
      .owed_hit_i    (owed_hit),
      .rob_wr_o      (rob_wr),
      .merge_data_o  (merge_data),
      .rd_done_o     (rd_done),
      .rd_done_line_i(rd_done_line),
      .rd_event_o    (rd_event),
      .pin_obs_o     (pin_obs)
  );

  ilo_dead_pin u_dead_pin (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .cfg_i       (dead_pin_cfg_i),
      .obs_i       (pin_obs),
      .dead_pin_o  (dead_pin_o),
      .mark_next_o (dead_pin_next),
      .mark_event_o(dead_pin_mark_o)
  );

  ilo_retry #(
      .NUM_SID(NUM_SID)
  ) u_retry (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .timing_i        (timing_i),
      .alert_fatal_i   (sched_cfg_i.alert_fatal),
      .slots_i         (slots),
      .col_issue_i     (col_issue),
      .bank_open_i     (bank_open),
      .bank_row_i      (bank_row),
      .phy_alert_i     (phy_alert_i),
      .alert_enable_i  (pc_cleared_i),
      .phy_wpe_i       (phy_wpe_i),
      .wr_confirm_o    (wr_confirm),
      .win_room_o      (win_room),
      .win_empty_o     (win_empty),
      .busy_o          (rty_busy),
      .ref_wait_o      (rty_ref_wait),
      .fatal_o         (rty_fatal),
      .cmd_event_o     (cmd_event),
      .wpe_entry_o     (wpe_entry),
      .wpe_line_i      (wpe_line),
      .owed_query_i    (owed_query),
      .owed_hit_o      (owed_hit),
      .bank_act_legal_i(bank_act_legal),
      .bank_col_legal_i(bank_col_legal),
      .act_legal_i     (act_legal),
      .rd_legal_i      (rd_legal),
      .wr_legal_i      (wr_legal),
      .rty_valid_o     (rty_valid),
      .rty_cmd_o       (rty_cmd),
      .rty_col_o       (rty_col),
      .rty_gnt_i       (rty_gnt),
      .recovery_block_o(recovery_block),
      .owed_back_o     (owed_back),
      .ref_cancel_o    (ref_cancel),
      .refab_cancel_o  (refab_cancel)
  );

  assign phy_cmd_o = slots;
  assign error_unhandled_o = rty_fatal;

  assign rd_event_o  = rd_event;
  assign cmd_event_o = cmd_event;

  assign rd_data_valid_o = phy_rdata_i.valid;

  // Idle: nothing queued and nothing in the window. The registers add
  // CTRL.ENABLE to make the quiesced state.
  assign status_o.idle = wr_fe_idle && rd_fe_idle && sched_idle && win_empty;
  assign status_o.fatal = rty_fatal;
  assign status_o.rd_pending = rd_pending;
  assign status_o.wr_pending = wr_pending;

  `ILO_ASSERT_KNOWN(chan_phy_cmd_known, phy_cmd_o)
  `ILO_ASSERT(chan_no_issue_in_hold_from_pickers,
              !(hold && (col_gnt || act_gnt || pre_gnt)))
  `ILO_ASSERT(chan_idle_read_before_refresh, (idle_read || idle_read_q) && ref_gnt |-> ref_urgent)

endmodule
