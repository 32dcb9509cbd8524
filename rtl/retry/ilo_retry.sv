// Retry engine of one pseudo-channel. The command window keeps a row for every
// cycle with a read, write, refresh or mode-register write on the PHY and
// retires rows in order once they are past the alert and write-parity
// horizons, which confirms their writes. Alerts and write-parity errors mark
// the commands they drop owed, and an owed row never retires. Recovery and
// replay are not built yet, so the first error sets error_unhandled, freezes
// the window and holds the pickers until reset.
`include "ilo_assert.svh"

module ilo_retry
  import ilo_pkg::*;
#(
    parameter  int unsigned NUM_SID   = 4,
    parameter  int unsigned WIN_DEPTH = 48,
    localparam int unsigned NumBanks  = NUM_SID * BANKS_PER_SID
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    // verilator lint_off UNUSEDSIGNAL
    // Shared configuration struct, of which the latencies are used
    input  timing_cfg_t                   timing_i,
    // verilator lint_on UNUSEDSIGNAL
    input  phy_cmd_slots_t                slots_i,
    input  col_issue_t                    col_issue_i,
    input  phy_alert_t                    phy_alert_i,
    input  logic                          phy_wpe_i,
    output wr_confirm_t                   wr_confirm_o,
    output logic                          win_room_o,
    output logic                          win_empty_o,
    output logic                          busy_o,
    output logic                          error_unhandled_o,
    // Recovery commands to the issue stage and hooks to the refresh manager
    output logic                          rty_valid_o,
    output phy_cmd_t                      rty_cmd_o,
    output col_issue_t                    rty_col_o,
    input  logic                          rty_gnt_i,
    output logic                          recovery_block_o,
    output phy_cmd_t                      owed_back_o,
    output logic           [NumBanks-1:0] ref_cancel_o,
    output logic                          refab_cancel_o
);

  localparam int unsigned StampW = 8;
  localparam int unsigned HorizonW = LAT_W + 1;
  // Cycles past the later latency: one for the registered error inputs, one spare
  localparam int unsigned Margin = 2;
  localparam int PtrW = $clog2(WIN_DEPTH);
  localparam int CountW = $clog2(WIN_DEPTH + 1);

  typedef logic [StampW-1:0] stamp_t;
  typedef logic [PtrW-1:0] ptr_t;
  typedef logic [CountW-1:0] count_t;
  typedef logic [HorizonW-1:0] horizon_t;

  // Rows keep each command whole so that dropped commands can be reissued
  // from them
  typedef struct packed {
    stamp_t     stamp;
    phy_cmd_t   col_cmd;
    col_issue_t col_tag;
    phy_cmd_t   mnt_cmd;
  } win_row_t;

  if (WIN_DEPTH < (1 << LAT_W) + Margin + 2) begin : g_depth_check
    $error("WIN_DEPTH must hold every row inside the longest horizon");
  end

  function automatic ptr_t ptr_next(ptr_t ptr);
    return (ptr == ptr_t'(WIN_DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // Horizons in cycles after the command
  horizon_t horizon;
  horizon_t alert_age;
  horizon_t wpe_age;

  assign horizon   = ((timing_i.alert_lat > timing_i.wpe_lat) ? HorizonW'(timing_i.alert_lat) :
                                                                HorizonW'(timing_i.wpe_lat)) +
                     HorizonW'(Margin);
  assign alert_age = HorizonW'(timing_i.alert_lat) + 1'b1;
  assign wpe_age = HorizonW'(timing_i.wpe_lat) + 1'b1;

  // Error inputs, registered before the window looks at them
  phy_alert_t alert_q;
  logic       wpe_q;
  logic       error_q;
  logic       dropping_q;
  logic       frozen;
  logic       clear_now;

  assign frozen = error_q || phy_alert_i.valid || phy_wpe_i;
  assign clear_now = slots_i[SLOT_MNT].valid && (slots_i[SLOT_MNT].cmd == CMD_MRW) &&
                     (slots_i[SLOT_MNT].mr_addr == MR_CLEAR_ADDR) &&
                     (slots_i[SLOT_MNT].mr_data == MR_CLEAR_DATA);

  // Window state
  // verilator lint_off UNUSEDSIGNAL
  win_row_t [WIN_DEPTH-1:0] rows_q;
  // verilator lint_on UNUSEDSIGNAL
  logic     [WIN_DEPTH-1:0] row_valid_q;
  logic     [WIN_DEPTH-1:0] col_owed_q;
  logic     [WIN_DEPTH-1:0] mnt_owed_q;
  ptr_t                     head_q;
  ptr_t                     tail_q;
  count_t                   count_q;
  stamp_t                   now_q;

  logic                     insert;
  logic                     retire;
  logic                     head_write;
  wr_tag_t                  head_entry;
  stamp_t                   head_age;
  logic                     insert_owed;

  assign insert = slots_i[SLOT_COL].valid || slots_i[SLOT_MNT].valid;
  assign head_write = rows_q[head_q].col_tag.valid && rows_q[head_q].col_tag.write;
  assign head_entry = rows_q[head_q].col_tag.wr;
  assign head_age = now_q - rows_q[head_q].stamp;
  assign retire      = row_valid_q[head_q] && (head_age >= StampW'(horizon)) &&
                       !col_owed_q[head_q] && !mnt_owed_q[head_q] && !frozen;
  assign insert_owed = dropping_q || alert_q.valid;

  // Owed marks from the alert or write-parity error of this cycle
  logic [WIN_DEPTH-1:0] col_mark;
  logic [WIN_DEPTH-1:0] mnt_mark;

  always_comb begin
    col_mark = '0;
    mnt_mark = '0;
    for (int unsigned i = 0; i < WIN_DEPTH; i++) begin
      stamp_t age;
      age = now_q - rows_q[i].stamp;
      if (row_valid_q[i] && alert_q.valid) begin
        col_mark[i] = rows_q[i].col_cmd.valid &&
                      ((age < StampW'(alert_age)) ||
                       ((age == StampW'(alert_age)) && (alert_q.slot <= 2'(SLOT_COL))));
        mnt_mark[i] = rows_q[i].mnt_cmd.valid && (age <= StampW'(alert_age));
      end
      if (row_valid_q[i] && wpe_q && (age == StampW'(wpe_age)) &&
          rows_q[i].col_cmd.valid && (rows_q[i].col_cmd.cmd == CMD_WR)) begin
        col_mark[i] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alert_q     <= '0;
      wpe_q       <= 1'b0;
      error_q     <= 1'b0;
      dropping_q  <= 1'b0;
      row_valid_q <= '0;
      col_owed_q  <= '0;
      mnt_owed_q  <= '0;
      head_q      <= '0;
      tail_q      <= '0;
      count_q     <= '0;
      now_q       <= '0;
    end else begin
      alert_q <= phy_alert_i;
      wpe_q   <= phy_wpe_i;
      error_q <= frozen;
      now_q   <= now_q + 1'b1;

      // The stack drops everything after an alert until the clearing write
      if (clear_now) dropping_q <= 1'b0;
      else if (alert_q.valid) dropping_q <= 1'b1;

      col_owed_q <= col_owed_q | col_mark;
      mnt_owed_q <= mnt_owed_q | mnt_mark;

      if (retire) begin
        row_valid_q[head_q] <= 1'b0;
        head_q              <= ptr_next(head_q);
      end
      if (insert) begin
        row_valid_q[tail_q] <= 1'b1;
        col_owed_q[tail_q]  <= slots_i[SLOT_COL].valid && insert_owed;
        mnt_owed_q[tail_q]  <= slots_i[SLOT_MNT].valid && insert_owed && !clear_now;
        tail_q              <= ptr_next(tail_q);
      end
      if (insert && !retire) count_q <= count_q + 1'b1;
      else if (retire && !insert) count_q <= count_q - 1'b1;
    end
  end

  // Row payload is read only while its valid bit is set
  always_ff @(posedge clk_i) begin
    if (insert) begin
      rows_q[tail_q].stamp   <= now_q;
      rows_q[tail_q].col_cmd <= slots_i[SLOT_COL];
      rows_q[tail_q].col_tag <= col_issue_i;
      rows_q[tail_q].mnt_cmd <= slots_i[SLOT_MNT];
    end
  end

  // Confirmation of the write in the retiring row
  wr_confirm_t confirm_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      confirm_q <= '0;
    end else begin
      confirm_q.valid <= retire && head_write;
      confirm_q.entry <= head_entry;
    end
  end

  assign wr_confirm_o      = confirm_q;
  assign win_room_o        = (count_q <= count_t'(WIN_DEPTH - 2));
  assign win_empty_o       = (count_q == '0);
  assign busy_o            = error_q;
  assign error_unhandled_o = error_q;

  // Recovery is not built, so the engine never drives the command bus
  assign rty_valid_o       = 1'b0;
  assign rty_cmd_o         = '0;
  assign rty_col_o         = '0;
  assign recovery_block_o  = 1'b0;
  assign owed_back_o       = '0;
  assign ref_cancel_o      = '0;
  assign refab_cancel_o    = 1'b0;

  `ILO_ASSERT(win_no_overflow, insert |-> (count_q < count_t'(WIN_DEPTH)) || retire)
  `ILO_ASSERT(win_count_matches, count_q == count_t'($countones(row_valid_q)))
  `ILO_ASSERT(win_no_confirm_after_error, error_q |-> !confirm_q.valid)
  `ILO_ASSERT(win_confirm_old_enough, confirm_q.valid |-> ($past(head_age) >= StampW'($past
                                      (horizon))))
  `ILO_ASSERT(win_col_tag_aligned, col_issue_i.valid |-> slots_i[SLOT_COL].valid)
  `ILO_ASSERT(rty_gnt_requested, rty_gnt_i |-> rty_valid_o)
  `ILO_ASSERT_KNOWN(wr_confirm_known, confirm_q.valid)
  `ILO_ASSERT_KNOWN(error_known, error_q)

endmodule
