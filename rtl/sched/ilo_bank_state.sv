// Bank state machines of one pseudo-channel: open row, same-bank timers and
// idle-close counts, all updated from the commands in the slot registers.
// Each timer is loaded with the programmed spacing when its command is on the
// PHY and counts down, so a command k cycles ahead respects it once the count
// is at most k + 1. We give the same-bank part of the three checks used
// upstream: two cycles ahead (stage one), against the slots alone (stage two)
// and one cycle ahead against everything (issue stage).
`include "ilo_assert.svh"

module ilo_bank_state
  import ilo_pkg::*;
#(
    parameter  int unsigned NUM_SID  = 4,
    localparam int unsigned NumBanks = NUM_SID * BANKS_PER_SID
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  timing_cfg_t                   timing_i,
    input  logic           [         7:0] idle_close_i,
    input  phy_cmd_slots_t                slots_i,
    input  logic           [NumBanks-1:0] ref_cancel_i,
    output logic           [NumBanks-1:0] bank_open_o,
    output row_t           [NumBanks-1:0] bank_row_o,
    output logic           [NumBanks-1:0] idle_expired_o,
    output logic           [NumBanks-1:0] act_ok_o,
    output logic           [NumBanks-1:0] act_ok_now_o,
    output logic           [NumBanks-1:0] act_legal_o,
    output logic           [NumBanks-1:0] col_ok_o,
    output logic           [NumBanks-1:0] col_ok_now_o,
    output logic           [NumBanks-1:0] col_legal_o,
    output logic           [NumBanks-1:0] pre_ok_o,
    output logic           [NumBanks-1:0] pre_ok_now_o,
    output logic           [NumBanks-1:0] pre_legal_o,
    output logic                          prea_legal_o,
    output logic                          settled_o
);

  localparam int BankIdxW = $clog2(NumBanks);

  typedef enum logic {
    BANK_CLOSED = 1'b0,
    BANK_OPEN   = 1'b1
  } bank_fsm_e;

  function automatic timer_t count_step(timer_t count, timer_t load);
    timer_t next;
    next = (count != '0) ? count - 1'b1 : '0;
    return (load > next) ? load : next;
  endfunction


  // Commands on the PHY now, per bank
  logic [NumBanks-1:0] pre_ev;
  logic [NumBanks-1:0] pre_bank_ev;
  logic [NumBanks-1:0] act_ev;
  logic [NumBanks-1:0] rd_ev;
  logic [NumBanks-1:0] wr_ev;
  logic [NumBanks-1:0] ref_ev;
  logic                prea_ev;
  logic                refab_ev;
  logic                mrw_ev;

  assign prea_ev  = slots_i[SLOT_PRE].valid && (slots_i[SLOT_PRE].cmd == CMD_PREA);
  assign refab_ev = slots_i[SLOT_MNT].valid && (slots_i[SLOT_MNT].cmd == CMD_REFAB);
  assign mrw_ev   = slots_i[SLOT_MNT].valid && (slots_i[SLOT_MNT].cmd == CMD_MRW);

  always_comb begin
    pre_bank_ev = '0;
    act_ev      = '0;
    rd_ev       = '0;
    wr_ev       = '0;
    ref_ev      = '0;
    if (slots_i[SLOT_PRE].valid && (slots_i[SLOT_PRE].cmd == CMD_PRE)) begin
      pre_bank_ev[slots_i[SLOT_PRE].bank[BankIdxW-1:0]] = 1'b1;
    end
    if (slots_i[SLOT_ACT].valid && (slots_i[SLOT_ACT].cmd == CMD_ACT)) begin
      act_ev[slots_i[SLOT_ACT].bank[BankIdxW-1:0]] = 1'b1;
    end
    if (slots_i[SLOT_COL].valid && (slots_i[SLOT_COL].cmd == CMD_RD)) begin
      rd_ev[slots_i[SLOT_COL].bank[BankIdxW-1:0]] = 1'b1;
    end
    if (slots_i[SLOT_COL].valid && (slots_i[SLOT_COL].cmd == CMD_WR)) begin
      wr_ev[slots_i[SLOT_COL].bank[BankIdxW-1:0]] = 1'b1;
    end
    if (slots_i[SLOT_MNT].valid && (slots_i[SLOT_MNT].cmd == CMD_REFPB)) begin
      ref_ev[slots_i[SLOT_MNT].bank[BankIdxW-1:0]] = 1'b1;
    end
  end

  assign pre_ev = pre_bank_ev | {NumBanks{prea_ev}};

  // Spacings beyond one and two cycles
  logic rp_gt1, rp_gt2;
  logic rc_gt1, rc_gt2;
  logic rfc_gt1, rfc_gt2;
  logic rcd_gt1, rcd_gt2;
  logic ras_gt1, ras_gt2;
  logic rtp_gt1, rtp_gt2;
  logic wr_gt1, wr_gt2;

  assign rp_gt1  = timing_i.t_rp > 1;
  assign rp_gt2  = timing_i.t_rp > 2;
  assign rc_gt1  = timing_i.t_rc > 1;
  assign rc_gt2  = timing_i.t_rc > 2;
  assign rfc_gt1 = timing_i.t_rfc_pb > 1;
  assign rfc_gt2 = timing_i.t_rfc_pb > 2;
  assign rcd_gt1 = timing_i.t_rcd > 1;
  assign rcd_gt2 = timing_i.t_rcd > 2;
  assign ras_gt1 = timing_i.t_ras > 1;
  assign ras_gt2 = timing_i.t_ras > 2;
  assign rtp_gt1 = timing_i.t_rtp > 1;
  assign rtp_gt2 = timing_i.t_rtp > 2;
  assign wr_gt1  = timing_i.t_wr > 1;
  assign wr_gt2  = timing_i.t_wr > 2;

  bank_fsm_e [NumBanks-1:0] state_q;
  row_t      [NumBanks-1:0] row_q;
  timer_t    [NumBanks-1:0] act_wait_q;
  timer_t    [NumBanks-1:0] col_wait_q;
  timer_t    [NumBanks-1:0] pre_wait_q;
  timer_t    [NumBanks-1:0] idle_q;

  logic      [NumBanks-1:0] open_q;
  logic      [NumBanks-1:0] open_next;
  logic      [NumBanks-1:0] act_timer_legal;
  logic      [NumBanks-1:0] col_timer_legal;
  logic      [NumBanks-1:0] pre_timer_legal;
  logic      [NumBanks-1:0] act_timer_ok;
  logic      [NumBanks-1:0] col_timer_ok;
  logic      [NumBanks-1:0] pre_timer_ok;
  logic      [NumBanks-1:0] act_timer_now;
  logic      [NumBanks-1:0] col_timer_now;
  logic      [NumBanks-1:0] pre_timer_now;

  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    timer_t act_load;
    timer_t col_load;
    timer_t pre_load;
    logic   act_gt1_ev;
    logic   act_gt2_ev;
    logic   col_gt1_ev;
    logic   col_gt2_ev;
    logic   pre_gt1_ev;
    logic   pre_gt2_ev;

    // Timer loads, at most one command per bank and cycle
    always_comb begin
      act_load = '0;
      if (ref_ev[b]) act_load = timing_i.t_rfc_pb;
      else if (act_ev[b]) act_load = timing_i.t_rc;
      else if (pre_ev[b]) act_load = timing_i.t_rp;

      col_load = act_ev[b] ? timing_i.t_rcd : '0;

      pre_load = '0;
      if (act_ev[b]) pre_load = timing_i.t_ras;
      else if (wr_ev[b]) pre_load = timing_i.t_wr;
      else if (rd_ev[b]) pre_load = timing_i.t_rtp;
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        state_q[b]    <= BANK_CLOSED;
        row_q[b]      <= '0;
        act_wait_q[b] <= '0;
        col_wait_q[b] <= '0;
        pre_wait_q[b] <= '0;
        idle_q[b]     <= '0;
      end else begin
        if (act_ev[b]) begin
          state_q[b] <= BANK_OPEN;
          row_q[b]   <= slots_i[SLOT_ACT].row;
        end else if (pre_ev[b]) begin
          state_q[b] <= BANK_CLOSED;
        end

        // A refresh that the stack dropped must not hold the bank
        act_wait_q[b] <= count_step(ref_cancel_i[b] ? '0 : act_wait_q[b], act_load);
        col_wait_q[b] <= count_step(col_wait_q[b], col_load);
        pre_wait_q[b] <= count_step(pre_wait_q[b], pre_load);

        if (act_ev[b] || rd_ev[b] || wr_ev[b]) idle_q[b] <= idle_close_i;
        else if (idle_q[b] != '0) idle_q[b] <= idle_q[b] - 1'b1;
      end
    end

    assign open_q[b] = (state_q[b] == BANK_OPEN);
    assign open_next[b] = (open_q[b] || act_ev[b]) && !pre_ev[b];

    // Commands now whose spacing reaches one or two cycles ahead
    assign act_gt1_ev = (ref_ev[b] && rfc_gt1) || (act_ev[b] && rc_gt1) || (pre_ev[b] && rp_gt1);
    assign act_gt2_ev = (ref_ev[b] && rfc_gt2) || (act_ev[b] && rc_gt2) || (pre_ev[b] && rp_gt2);
    assign col_gt1_ev = act_ev[b] && rcd_gt1;
    assign col_gt2_ev = act_ev[b] && rcd_gt2;
    assign pre_gt1_ev = (act_ev[b] && ras_gt1) || (wr_ev[b] && wr_gt1) || (rd_ev[b] && rtp_gt1);
    assign pre_gt2_ev = (act_ev[b] && ras_gt2) || (wr_ev[b] && wr_gt2) || (rd_ev[b] && rtp_gt2);

    assign act_timer_ok[b] = (act_wait_q[b] <= 3) && !act_gt2_ev;
    assign act_timer_now[b] = !act_gt1_ev;
    assign act_timer_legal[b] = (act_wait_q[b] <= 2) && !act_gt1_ev;
    assign col_timer_ok[b] = (col_wait_q[b] <= 3) && !col_gt2_ev;
    assign col_timer_now[b] = !col_gt1_ev;
    assign col_timer_legal[b] = (col_wait_q[b] <= 2) && !col_gt1_ev;
    assign pre_timer_ok[b] = (pre_wait_q[b] <= 3) && !pre_gt2_ev;
    assign pre_timer_now[b] = !pre_gt1_ev;
    assign pre_timer_legal[b] = (pre_wait_q[b] <= 2) && !pre_gt1_ev;

    // Bank state now: an activate opens the bank, a precharge closes it
    assign act_ok_o[b] = act_timer_ok[b] && !act_ev[b];
    assign act_ok_now_o[b] = act_timer_now[b] && !act_ev[b];
    assign act_legal_o[b] = act_timer_legal[b] && !open_next[b];
    assign col_ok_o[b] = col_timer_ok[b] && !pre_ev[b];
    assign col_ok_now_o[b] = col_timer_now[b] && !pre_ev[b];
    assign col_legal_o[b] = col_timer_legal[b] && open_next[b];
    assign pre_ok_o[b] = pre_timer_ok[b] && !pre_ev[b];
    assign pre_ok_now_o[b] = pre_timer_now[b] && !pre_ev[b];
    assign pre_legal_o[b] = pre_timer_legal[b] && open_next[b];

    assign idle_expired_o[b] = open_q[b] && (idle_q[b] <= 1);
  end

  assign bank_open_o  = open_q;
  assign bank_row_o   = row_q;
  assign prea_legal_o = &(~open_next | pre_timer_legal);
  assign settled_o    = &act_legal_o;

  // Bank state rules on the slot registers
  `ILO_ASSERT(act_to_closed_bank, (act_ev & open_q) == '0)
  `ILO_ASSERT(col_to_open_bank, ((rd_ev | wr_ev) & ~open_q) == '0)
  `ILO_ASSERT(refpb_to_closed_bank, (ref_ev & open_q) == '0)
  `ILO_ASSERT(refab_all_closed, refab_ev |-> (open_q == '0))

  logic clear_ev;
  logic bank_twice;

  assign clear_ev = mrw_ev && (slots_i[SLOT_MNT].mr_addr == MR_CLEAR_ADDR) &&
                    (slots_i[SLOT_MNT].mr_data == MR_CLEAR_DATA);
  assign bank_twice = ((pre_ev & act_ev) | ((pre_ev | act_ev) & (rd_ev | wr_ev)) |
                       ((pre_ev | act_ev | rd_ev | wr_ev) & ref_ev)) != '0;

  `ILO_ASSERT(mrw_all_closed, mrw_ev && !clear_ev |-> (open_q == '0))
  `ILO_ASSERT(one_command_per_bank, !bank_twice)

  // Every same-bank timer holds when the command reaches the PHY
  `ILO_ASSERT(act_timers_met, (act_ev & ~$past(act_timer_legal)) == '0)
  `ILO_ASSERT(ref_timers_met, (ref_ev & ~$past(act_timer_legal)) == '0)
  `ILO_ASSERT(col_timers_met, ((rd_ev | wr_ev) & ~$past(col_timer_legal)) == '0)
  `ILO_ASSERT(pre_timers_met, (pre_bank_ev & open_q & ~$past(pre_timer_legal)) == '0)

  // Stage one and stage two together equal the issue-stage check
  // verilog_format: off
  `ILO_ASSERT(act_checks_agree,
              $stable(timing_i) && ($past(ref_cancel_i) == '0) |->
              (($past(act_timer_ok) & act_timer_now) == act_timer_legal))
  `ILO_ASSERT(col_checks_agree,
              $stable(timing_i) |-> (($past(col_timer_ok) & col_timer_now) == col_timer_legal))
  `ILO_ASSERT(pre_checks_agree,
              $stable(timing_i) |-> (($past(pre_timer_ok) & pre_timer_now) == pre_timer_legal))
  // verilog_format: on

endmodule
