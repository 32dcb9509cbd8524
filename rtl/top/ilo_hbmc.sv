// Iloilo-HBMC top: one channel pipeline per pseudo-channel, one register
// block and one PHY sequencer. AXI port p serves pseudo-channel p only.
`include "ilo_assert.svh"

module ilo_hbmc
  import ilo_pkg::*;
#(
    parameter int unsigned NUM_PC     = 2,
    parameter int unsigned NUM_SID    = 4,
    parameter int unsigned RD_ENTRIES = 96,
    parameter int unsigned WR_ENTRIES = 48,
    parameter int unsigned ROB_SLOTS  = 128,
    parameter int unsigned ADDR_W     = 31
) (
    input logic clk_i,
    input logic rst_ni,

    // AXI4 slave ports
    input  logic    [NUM_PC-1:0] axi_aw_valid_i,
    output logic    [NUM_PC-1:0] axi_aw_ready_o,
    input  axi_ax_t [NUM_PC-1:0] axi_aw_i,
    input  logic    [NUM_PC-1:0] axi_w_valid_i,
    output logic    [NUM_PC-1:0] axi_w_ready_o,
    input  axi_w_t  [NUM_PC-1:0] axi_w_i,
    output logic    [NUM_PC-1:0] axi_b_valid_o,
    input  logic    [NUM_PC-1:0] axi_b_ready_i,
    output axi_b_t  [NUM_PC-1:0] axi_b_o,
    input  logic    [NUM_PC-1:0] axi_ar_valid_i,
    output logic    [NUM_PC-1:0] axi_ar_ready_o,
    input  axi_ax_t [NUM_PC-1:0] axi_ar_i,
    output logic    [NUM_PC-1:0] axi_r_valid_o,
    input  logic    [NUM_PC-1:0] axi_r_ready_i,
    output axi_r_t  [NUM_PC-1:0] axi_r_o,

    // APB4 registers
    input  apb_req_t apb_i,
    output apb_rsp_t apb_o,

    // PHY command, data and returns per pseudo-channel
    output phy_cmd_slots_t [NUM_PC-1:0] phy_cmd_o,
    output phy_data_t      [NUM_PC-1:0] phy_wdata_o,
    input  phy_data_t      [NUM_PC-1:0] phy_rdata_i,
    input  phy_alert_t     [NUM_PC-1:0] phy_alert_i,
    input  logic           [NUM_PC-1:0] phy_wpe_i,

    // PHY control
    output logic phy_init_start_o,
    input  logic phy_init_done_i,
    output logic phy_train_req_o,
    input  logic phy_train_ack_i,

    output logic irq_o
);

  localparam int unsigned SettleW = 16;
  localparam int unsigned RdDelayW = 3;
  localparam int unsigned ScrubIntervalW = 24;

  logic                               rst_sync_n;

  timing_cfg_t                        timing;
  sched_cfg_t                         sched_cfg;
  mr_table_t                          mr_table;
  logic          [       SettleW-1:0] settle_cycles;

  // Patrol scrubbers
  logic                               scrub_enable;
  logic          [ScrubIntervalW-1:0] scrub_interval;
  logic          [        NUM_PC-1:0] scrub_run;
  logic          [        NUM_PC-1:0] scrub_valid;
  logic          [        NUM_PC-1:0] scrub_ready;
  line_addr_t    [        NUM_PC-1:0] scrub_line;
  logic          [        NUM_PC-1:0] scrub_pos_valid;
  line_addr_t    [        NUM_PC-1:0] scrub_pos;

  // Channel status and error events
  chan_status_t  [        NUM_PC-1:0] chan_status;
  logic          [        NUM_PC-1:0] error_unhandled;
  rd_event_t     [        NUM_PC-1:0] rd_event;
  cmd_event_t    [        NUM_PC-1:0] cmd_event;
  logic          [        NUM_PC-1:0] dead_pin_mark;
  dead_pin_t     [        NUM_PC-1:0] dead_pin;
  dead_pin_cfg_t [        NUM_PC-1:0] dead_pin_cfg;
  logic                               ref_hold;
  logic          [        NUM_PC-1:0] ref_owed;
  logic          [        NUM_PC-1:0] rd_data_valid;

  phy_cmd_t      [        NUM_PC-1:0] seq_cmd;
  logic          [        NUM_PC-1:0] seq_valid;
  logic          [        NUM_PC-1:0] seq_gnt;
  logic          [        NUM_PC-1:0] seq_busy;
  logic          [        NUM_PC-1:0] seq_ref_hold;
  logic          [        NUM_PC-1:0] issue_hold;

  logic                               mrw_req;
  mr_addr_t                           mrw_addr;
  mr_data_t                           mrw_data;
  logic          [        NUM_PC-1:0] mrw_pc_mask;
  logic                               mrw_done;
  logic                               train_req;
  logic                               train_done;
  logic                               train_timeout;
  logic                               align_fail;
  logic                               seq_timeout;
  logic                               rd_delay_valid;
  logic          [      RdDelayW-1:0] rd_delay;
  logic                               init_done;
  logic          [        NUM_PC-1:0] pc_cleared;
  logic          [        NUM_PC-1:0] pc_refresh_on;
  logic                               seq_all_busy;
  logic                               train_busy;

  // Reset deassertion synchronized
  ilo_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_sync_n)
  );

  ilo_regs #(
      .NUM_PC    (NUM_PC),
      .NUM_SID   (NUM_SID),
      .WR_ENTRIES(WR_ENTRIES)
  ) u_regs (
      .clk_i            (clk_i),
      .rst_ni           (rst_sync_n),
      .apb_i            (apb_i),
      .apb_o            (apb_o),
      .timing_o         (timing),
      .sched_cfg_o      (sched_cfg),
      .mr_table_o       (mr_table),
      .scrub_enable_o   (scrub_enable),
      .scrub_interval_o (scrub_interval),
      .chan_status_i    (chan_status),
      .error_unhandled_i(error_unhandled),
      .rd_event_i       (rd_event),
      .cmd_event_i      (cmd_event),
      .dead_pin_mark_i  (dead_pin_mark),
      .dead_pin_i       (dead_pin),
      .scrub_pos_valid_i(scrub_pos_valid),
      .scrub_pos_i      (scrub_pos),
      .dead_pin_cfg_o   (dead_pin_cfg),
      .ref_hold_o       (ref_hold),
      .mrw_req_o        (mrw_req),
      .mrw_addr_o       (mrw_addr),
      .mrw_data_o       (mrw_data),
      .mrw_pc_mask_o    (mrw_pc_mask),
      .train_req_o      (train_req),
      .settle_cycles_o  (settle_cycles),
      .init_done_i      (init_done),
      .seq_busy_i       (seq_all_busy),
      .train_busy_i     (train_busy),
      .mrw_done_i       (mrw_done),
      .train_done_i     (train_done),
      .train_timeout_i  (train_timeout),
      .align_fail_i     (align_fail),
      .seq_timeout_i    (seq_timeout),
      .rd_delay_valid_i (rd_delay_valid),
      .rd_delay_i       (rd_delay),
      .irq_o            (irq_o)
  );

  ilo_phy_seq #(
      .NUM_PC(NUM_PC)
  ) u_phy_seq (
      .clk_i           (clk_i),
      .rst_ni          (rst_sync_n),
      .timing_i        (timing),
      .sched_cfg_i     (sched_cfg),
      .mr_table_i      (mr_table),
      .settle_cycles_i (settle_cycles),
      .mrw_req_i       (mrw_req),
      .mrw_addr_i      (mrw_addr),
      .mrw_data_i      (mrw_data),
      .mrw_pc_mask_i   (mrw_pc_mask),
      .mrw_done_o      (mrw_done),
      .train_req_i     (train_req),
      .train_done_o    (train_done),
      .train_timeout_o (train_timeout),
      .align_fail_o    (align_fail),
      .seq_timeout_o   (seq_timeout),
      .rd_delay_valid_o(rd_delay_valid),
      .rd_delay_o      (rd_delay),
      .init_done_o     (init_done),
      .pc_cleared_o    (pc_cleared),
      .pc_refresh_on_o (pc_refresh_on),
      .busy_o          (seq_all_busy),
      .train_busy_o    (train_busy),
      .seq_cmd_o       (seq_cmd),
      .seq_valid_o     (seq_valid),
      .seq_gnt_i       (seq_gnt),
      .seq_busy_o      (seq_busy),
      .ref_hold_o      (seq_ref_hold),
      .issue_hold_o    (issue_hold),
      .ref_owed_i      (ref_owed),
      .rd_data_valid_i (rd_data_valid),
      .phy_cmd_i       (phy_cmd_o),
      .phy_alert_i     (phy_alert_i),
      .phy_init_start_o(phy_init_start_o),
      .phy_init_done_i (phy_init_done_i),
      .phy_train_req_o (phy_train_req_o),
      .phy_train_ack_i (phy_train_ack_i)
  );

  for (genvar pc = 0; pc < NUM_PC; pc++) begin : g_pc
    // Scrubbing runs only with the channel open for work
    assign scrub_run[pc] = scrub_enable && sched_cfg.enable && init_done && !chan_status[pc].fatal;

    ilo_scrub #(
        .ADDR_W(ADDR_W)
    ) u_scrub (
        .clk_i        (clk_i),
        .rst_ni       (rst_sync_n),
        .run_i        (scrub_run[pc]),
        .interval_i   (scrub_interval),
        .scrub_valid_o(scrub_valid[pc]),
        .scrub_ready_i(scrub_ready[pc]),
        .scrub_line_o (scrub_line[pc]),
        .pos_valid_o  (scrub_pos_valid[pc]),
        .pos_o        (scrub_pos[pc])
    );

    ilo_channel #(
        .NUM_SID   (NUM_SID),
        .RD_ENTRIES(RD_ENTRIES),
        .WR_ENTRIES(WR_ENTRIES),
        .ROB_SLOTS (ROB_SLOTS),
        .ADDR_W    (ADDR_W)
    ) u_channel (
        .clk_i            (clk_i),
        .rst_ni           (rst_sync_n),
        .timing_i         (timing),
        .sched_cfg_i      (sched_cfg),
        .init_done_i      (init_done),
        .pc_cleared_i     (pc_cleared[pc]),
        .pc_refresh_on_i  (pc_refresh_on[pc]),
        .ref_hold_i       (ref_hold),
        .aw_valid_i       (axi_aw_valid_i[pc]),
        .aw_ready_o       (axi_aw_ready_o[pc]),
        .aw_i             (axi_aw_i[pc]),
        .w_valid_i        (axi_w_valid_i[pc]),
        .w_ready_o        (axi_w_ready_o[pc]),
        .w_i              (axi_w_i[pc]),
        .b_valid_o        (axi_b_valid_o[pc]),
        .b_ready_i        (axi_b_ready_i[pc]),
        .b_o              (axi_b_o[pc]),
        .ar_valid_i       (axi_ar_valid_i[pc]),
        .ar_ready_o       (axi_ar_ready_o[pc]),
        .ar_i             (axi_ar_i[pc]),
        .r_valid_o        (axi_r_valid_o[pc]),
        .r_ready_i        (axi_r_ready_i[pc]),
        .r_o              (axi_r_o[pc]),
        .seq_valid_i      (seq_valid[pc]),
        .seq_cmd_i        (seq_cmd[pc]),
        .seq_gnt_o        (seq_gnt[pc]),
        .seq_busy_i       (seq_busy[pc]),
        .seq_ref_hold_i   (seq_ref_hold[pc]),
        .issue_hold_i     (issue_hold[pc]),
        .scrub_valid_i    (scrub_valid[pc]),
        .scrub_ready_o    (scrub_ready[pc]),
        .scrub_line_i     (scrub_line[pc]),
        .phy_cmd_o        (phy_cmd_o[pc]),
        .phy_wdata_o      (phy_wdata_o[pc]),
        .phy_rdata_i      (phy_rdata_i[pc]),
        .phy_alert_i      (phy_alert_i[pc]),
        .phy_wpe_i        (phy_wpe_i[pc]),
        .status_o         (chan_status[pc]),
        .error_unhandled_o(error_unhandled[pc]),
        .rd_event_o       (rd_event[pc]),
        .cmd_event_o      (cmd_event[pc]),
        .ref_owed_o       (ref_owed[pc]),
        .rd_data_valid_o  (rd_data_valid[pc]),
        .dead_pin_cfg_i   (dead_pin_cfg[pc]),
        .dead_pin_o       (dead_pin[pc]),
        .dead_pin_mark_o  (dead_pin_mark[pc])
    );
  end

  `ILO_ASSERT_KNOWN(top_irq_known, irq_o)

endmodule
