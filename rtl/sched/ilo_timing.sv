// Channel timing of one pseudo-channel: the rules between banks (column
// spacing, turnarounds, activate spacing and the four-activate window per
// stack ID, refresh and mode-register quiet times). Stage one combines them
// with the same-bank part from ilo_bank_state into per-bank checks. The
// issue-stage results carry the channel rules alone, and every consumer ANDs
// them with the bank state's own vectors, so the bank state and these rules
// reach it side by side. Timers count down from the programmed spacing as in
// ilo_bank_state, and the tFAW history keeps the last four activates per
// stack ID, newest first.
`include "ilo_assert.svh"

module ilo_timing
  import ilo_pkg::*;
#(
    parameter  int unsigned NUM_SID   = 4,
    localparam int unsigned NumBanks  = NUM_SID * BANKS_PER_SID,
    localparam int unsigned NumGroups = NUM_SID * (1 << BG_W)
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  timing_cfg_t                   timing_i,
    input  phy_cmd_slots_t                slots_i,
    input  logic                          refab_cancel_i,
    // Same-bank part from ilo_bank_state
    input  logic           [NumBanks-1:0] bank_act_ok_i,
    input  logic           [NumBanks-1:0] bank_act_ok_now_i,
    input  logic           [NumBanks-1:0] bank_col_ok_i,
    input  logic           [NumBanks-1:0] bank_col_ok_now_i,
    input  logic           [NumBanks-1:0] bank_pre_ok_i,
    input  logic           [NumBanks-1:0] bank_pre_ok_now_i,
    // Stage one: legal two cycles ahead
    output logic           [NumBanks-1:0] act_ok_o,
    output logic           [NumBanks-1:0] pre_ok_o,
    output logic           [NumBanks-1:0] rd_ok_o,
    output logic           [NumBanks-1:0] wr_ok_o,
    // Stage two: what the slots now hold back, beyond their own banks
    output slot_hold_t                    hold_o,
    // Issue stage: the channel rules for next cycle, without the bank state
    output logic           [NumBanks-1:0] act_legal_o,
    output logic           [NumBanks-1:0] rd_legal_o,
    output logic           [NumBanks-1:0] wr_legal_o,
    output logic           [NumBanks-1:0] refpb_legal_o,
    output logic                          quiet_legal_o,
    output logic                          clear_legal_o
);

  localparam int unsigned FawDepth = 4;
  localparam int BankIdxW = $clog2(NumBanks);
  localparam int unsigned RfcAbW = $bits(timing_i.t_rfc_ab);
  localparam int GroupIdxW = $clog2(NumGroups);
  localparam int SidIdxW = (NUM_SID > 1) ? $clog2(NUM_SID) : 1;

  typedef logic [RfcAbW-1:0] rfc_ab_t;
  typedef logic [GroupIdxW-1:0] group_idx_t;
  typedef logic [SidIdxW-1:0] sid_idx_t;

  // One rule seen by the three consumers
  typedef struct packed {
    logic ok;
    logic ok_now;
    logic legal;
  } rule_t;

  function automatic rule_t rule_check(timer_t count, logic event_now, timer_t spacing);
    rule_t rule;
    rule.ok_now = !(event_now && (spacing > 1));
    rule.ok     = (count <= 3) && !(event_now && (spacing > 2));
    rule.legal  = (count <= 2) && rule.ok_now;
    return rule;
  endfunction

  function automatic timer_t count_step(timer_t count, logic load, timer_t value);
    timer_t next;
    next = (count != '0) ? count - 1'b1 : '0;
    return (load && (value > next)) ? value : next;
  endfunction

  // Commands on the PHY now
  logic act_ev;
  logic col_ev;
  logic rd_ev;
  logic wr_ev;
  logic refpb_ev;
  logic refab_ev;
  logic mrw_ev;
  group_idx_t act_group;
  sid_idx_t act_sid;
  group_idx_t col_group;
  sid_idx_t ref_sid;

  assign act_ev   = slots_i[SLOT_ACT].valid && (slots_i[SLOT_ACT].cmd == CMD_ACT);
  assign rd_ev    = slots_i[SLOT_COL].valid && (slots_i[SLOT_COL].cmd == CMD_RD);
  assign wr_ev    = slots_i[SLOT_COL].valid && (slots_i[SLOT_COL].cmd == CMD_WR);
  assign col_ev   = rd_ev || wr_ev;
  assign refpb_ev = slots_i[SLOT_MNT].valid && (slots_i[SLOT_MNT].cmd == CMD_REFPB);
  assign refab_ev = slots_i[SLOT_MNT].valid && (slots_i[SLOT_MNT].cmd == CMD_REFAB);
  assign mrw_ev   = slots_i[SLOT_MNT].valid && (slots_i[SLOT_MNT].cmd == CMD_MRW);

  // Bank group index is {sid, bg}, and the small build has one stack ID
  if (NUM_SID > 1) begin : g_many_sid
    sid_idx_t col_sid;

    assign act_sid   = slots_i[SLOT_ACT].bank.sid[SidIdxW-1:0];
    assign col_sid   = slots_i[SLOT_COL].bank.sid[SidIdxW-1:0];
    assign ref_sid   = slots_i[SLOT_MNT].bank.sid[SidIdxW-1:0];
    assign act_group = {act_sid, slots_i[SLOT_ACT].bank.bg};
    assign col_group = {col_sid, slots_i[SLOT_COL].bank.bg};
  end else begin : g_one_sid
    assign act_sid   = '0;
    assign ref_sid   = '0;
    assign act_group = slots_i[SLOT_ACT].bank.bg;
    assign col_group = slots_i[SLOT_COL].bank.bg;
  end

  // Commands now per bank group and stack ID
  logic [NumGroups-1:0] col_group_ev;
  logic [NumGroups-1:0] wr_group_ev;
  logic [NumGroups-1:0] act_group_ev;
  logic [  NUM_SID-1:0] act_sid_ev;
  logic [  NUM_SID-1:0] ref_sid_ev;

  always_comb begin
    for (int unsigned g = 0; g < NumGroups; g++) begin
      col_group_ev[g] = col_ev && (col_group == group_idx_t'(g));
      wr_group_ev[g]  = wr_ev && (col_group == group_idx_t'(g));
      act_group_ev[g] = act_ev && (act_group == group_idx_t'(g));
    end
    for (int unsigned s = 0; s < NUM_SID; s++) begin
      act_sid_ev[s] = act_ev && (act_sid == sid_idx_t'(s));
      ref_sid_ev[s] = refpb_ev && (ref_sid == sid_idx_t'(s));
    end
  end

  // Channel timers
  timer_t ccd_s_q;
  timer_t wtr_s_q;
  timer_t rtw_q;
  timer_t mrd_q;
  rfc_ab_t rfc_ab_q;
  timer_t [NumGroups-1:0] ccd_l_q;
  timer_t [NumGroups-1:0] wtr_l_q;
  timer_t [NumGroups-1:0] rrd_l_q;
  timer_t [NUM_SID-1:0] rrd_s_q;
  timer_t [NUM_SID-1:0] rrefd_ref_q;
  timer_t [NUM_SID-1:0] rrefd_act_q;
  timer_t [NUM_SID-1:0][FawDepth-1:0] faw_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ccd_s_q     <= '0;
      wtr_s_q     <= '0;
      rtw_q       <= '0;
      mrd_q       <= '0;
      rfc_ab_q    <= '0;
      ccd_l_q     <= '0;
      wtr_l_q     <= '0;
      rrd_l_q     <= '0;
      rrd_s_q     <= '0;
      rrefd_ref_q <= '0;
      rrefd_act_q <= '0;
      faw_q       <= '0;
    end else begin
      ccd_s_q <= count_step(ccd_s_q, col_ev, timing_i.t_ccd_s);
      wtr_s_q <= count_step(wtr_s_q, wr_ev, timing_i.t_wtr_s);
      rtw_q   <= count_step(rtw_q, rd_ev, timing_i.t_rtw);
      mrd_q   <= count_step(mrd_q, mrw_ev, timing_i.t_mrd);

      // A refresh that the stack dropped must not hold the recovery
      if (refab_cancel_i) rfc_ab_q <= '0;
      else if (refab_ev) rfc_ab_q <= timing_i.t_rfc_ab;
      else if (rfc_ab_q != '0) rfc_ab_q <= rfc_ab_q - 1'b1;

      for (int unsigned g = 0; g < NumGroups; g++) begin
        ccd_l_q[g] <= count_step(ccd_l_q[g], col_group_ev[g], timing_i.t_ccd_l);
        wtr_l_q[g] <= count_step(wtr_l_q[g], wr_group_ev[g], timing_i.t_wtr_l);
        rrd_l_q[g] <= count_step(rrd_l_q[g], act_group_ev[g], timing_i.t_rrd_l);
      end

      for (int unsigned s = 0; s < NUM_SID; s++) begin
        rrd_s_q[s]     <= count_step(rrd_s_q[s], act_sid_ev[s], timing_i.t_rrd_s);
        rrefd_ref_q[s] <= count_step(rrefd_ref_q[s], ref_sid_ev[s], timing_i.t_rrefd);
        rrefd_act_q[s] <= count_step(rrefd_act_q[s], act_sid_ev[s], timing_i.t_rrefd);

        // tFAW history: shift in the new activate, the oldest drops out
        if (act_sid_ev[s]) begin
          faw_q[s][0] <= timing_i.t_faw;
          for (int unsigned i = 1; i < FawDepth; i++) begin
            faw_q[s][i] <= count_step(faw_q[s][i-1], 1'b0, '0);
          end
        end else begin
          for (int unsigned i = 0; i < FawDepth; i++) begin
            faw_q[s][i] <= count_step(faw_q[s][i], 1'b0, '0);
          end
        end
      end
    end
  end

  // Rules that hold for every command
  rule_t quiet;
  rule_t rfc_ab_rule;
  rule_t mrd_rule;

  assign rfc_ab_rule.ok_now = !(refab_ev && (timing_i.t_rfc_ab > 1));
  assign rfc_ab_rule.ok = (rfc_ab_q <= 3) && !(refab_ev && (timing_i.t_rfc_ab > 2));
  assign rfc_ab_rule.legal = (rfc_ab_q <= 2) && rfc_ab_rule.ok_now;
  assign mrd_rule = rule_check(mrd_q, mrw_ev, timing_i.t_mrd);
  assign quiet = rfc_ab_rule & mrd_rule;

  // Column rules across the channel
  rule_t ccd_s_rule;
  rule_t wtr_s_rule;
  rule_t rtw_rule;
  rule_t rd_chan;
  rule_t wr_chan;

  assign ccd_s_rule = rule_check(ccd_s_q, col_ev, timing_i.t_ccd_s);
  assign wtr_s_rule = rule_check(wtr_s_q, wr_ev, timing_i.t_wtr_s);
  assign rtw_rule   = rule_check(rtw_q, rd_ev, timing_i.t_rtw);
  assign rd_chan    = ccd_s_rule & wtr_s_rule & quiet;
  assign wr_chan    = ccd_s_rule & rtw_rule & quiet;

  // Rules per bank group
  rule_t [NumGroups-1:0] rd_group;
  rule_t [NumGroups-1:0] wr_group;
  rule_t [NumGroups-1:0] act_group_rule;

  for (genvar g = 0; g < NumGroups; g++) begin : g_group
    rule_t ccd_l_rule;
    rule_t wtr_l_rule;

    assign ccd_l_rule        = rule_check(ccd_l_q[g], col_group_ev[g], timing_i.t_ccd_l);
    assign wtr_l_rule        = rule_check(wtr_l_q[g], wr_group_ev[g], timing_i.t_wtr_l);
    assign rd_group[g]       = ccd_l_rule & wtr_l_rule;
    assign wr_group[g]       = ccd_l_rule;
    assign act_group_rule[g] = rule_check(rrd_l_q[g], act_group_ev[g], timing_i.t_rrd_l);
  end

  // Rules per stack ID
  rule_t [NUM_SID-1:0] act_sid_rule;
  rule_t [NUM_SID-1:0] ref_sid_rule;

  for (genvar s = 0; s < NUM_SID; s++) begin : g_sid
    rule_t rrd_s_rule;
    rule_t after_ref_rule;
    rule_t after_act_rule;
    rule_t faw_rule;

    assign rrd_s_rule     = rule_check(rrd_s_q[s], act_sid_ev[s], timing_i.t_rrd_s);
    assign after_ref_rule = rule_check(rrefd_ref_q[s], ref_sid_ev[s], timing_i.t_rrefd);
    assign after_act_rule = rule_check(rrefd_act_q[s], act_sid_ev[s], timing_i.t_rrefd);

    // With an activate now, the oldest of the last four is history entry 2
    always_comb begin
      if (act_sid_ev[s]) begin
        faw_rule.ok     = faw_q[s][FawDepth-2] <= 3;
        faw_rule.ok_now = faw_q[s][FawDepth-2] <= 2;
        faw_rule.legal  = faw_q[s][FawDepth-2] <= 2;
      end else begin
        faw_rule.ok     = faw_q[s][FawDepth-1] <= 3;
        faw_rule.ok_now = 1'b1;
        faw_rule.legal  = faw_q[s][FawDepth-1] <= 2;
      end
    end

    assign act_sid_rule[s] = rrd_s_rule & after_ref_rule & faw_rule;
    assign ref_sid_rule[s] = after_ref_rule & after_act_rule;
  end

  // Per-bank results
  logic [NumBanks-1:0] act_rule_ok;
  logic [NumBanks-1:0] act_rule_ok_now;
  logic [NumBanks-1:0] act_rule_legal;
  logic [NumBanks-1:0] rd_rule_ok;
  logic [NumBanks-1:0] rd_rule_ok_now;
  logic [NumBanks-1:0] rd_rule_legal;
  logic [NumBanks-1:0] wr_rule_ok;
  logic [NumBanks-1:0] wr_rule_ok_now;
  logic [NumBanks-1:0] wr_rule_legal;

  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    localparam int unsigned Group = b / (1 << BA_W);
    localparam int unsigned Sid = b / BANKS_PER_SID;

    assign {act_rule_ok[b], act_rule_ok_now[b], act_rule_legal[b]} =
        act_group_rule[Group] & act_sid_rule[Sid] & quiet;
    assign {rd_rule_ok[b], rd_rule_ok_now[b], rd_rule_legal[b]} = rd_group[Group] & rd_chan;
    assign {wr_rule_ok[b], wr_rule_ok_now[b], wr_rule_legal[b]} = wr_group[Group] & wr_chan;

    assign refpb_legal_o[b] = ref_sid_rule[Sid].legal && quiet.legal;
  end

  assign act_ok_o = bank_act_ok_i & act_rule_ok;
  assign rd_ok_o  = bank_col_ok_i & rd_rule_ok;
  assign wr_ok_o  = bank_col_ok_i & wr_rule_ok;
  assign pre_ok_o = bank_pre_ok_i & {NumBanks{quiet.ok}};

  // Issue stage. A precharge, precharge-all, all-bank refresh or
  // mode-register write needs the quiet times alone, and the clearing write
  // waits for a mode-register write but not for tRFCab.
  assign act_legal_o   = act_rule_legal;
  assign rd_legal_o    = rd_rule_legal;
  assign wr_legal_o    = wr_rule_legal;
  assign quiet_legal_o = quiet.legal;
  assign clear_legal_o = mrd_rule.legal;

  // Stage-two holds. Every rule of the slots now has the scope of one slot's
  // bank group, stack ID or bank, or the whole channel, so the pickers
  // compare each entry's bank with the slots instead of selecting per-bank
  // vectors. The same-bank rules of an ACT, PRE or REFPB are left out,
  // because the pickers keep every bank in those slots busy anyway.
  logic faw_full;

  assign faw_full = faw_q[act_sid][FawDepth-2] > 2;

  assign hold_o.rd_all = !rd_chan.ok_now;
  assign hold_o.wr_all = !wr_chan.ok_now;
  assign hold_o.act_all = !quiet.ok_now;
  assign hold_o.pre_all = !quiet.ok_now;
  assign hold_o.rd_group = (col_ev && (timing_i.t_ccd_l > 1)) || (wr_ev && (timing_i.t_wtr_l > 1));
  assign hold_o.wr_group = col_ev && (timing_i.t_ccd_l > 1);
  assign hold_o.act_group = act_ev && (timing_i.t_rrd_l > 1);
  assign hold_o.act_sid = act_ev && ((timing_i.t_rrd_s > 1) || faw_full);
  assign hold_o.ref_sid = refpb_ev && (timing_i.t_rrefd > 1);
  assign hold_o.pre_col_bank = (rd_ev && (timing_i.t_rtp > 1)) || (wr_ev && (timing_i.t_wr > 1));

  // Stage one and stage two together equal the issue-stage check
  // verilog_format: off
  `ILO_ASSERT(act_rules_agree,
              $stable(timing_i) && !$past(refab_cancel_i) |->
              (($past(act_rule_ok) & act_rule_ok_now) == act_rule_legal))
  `ILO_ASSERT(rd_rules_agree,
              $stable(timing_i) && !$past(refab_cancel_i) |->
              (($past(rd_rule_ok) & rd_rule_ok_now) == rd_rule_legal))
  `ILO_ASSERT(wr_rules_agree,
              $stable(timing_i) && !$past(refab_cancel_i) |->
              (($past(wr_rule_ok) & wr_rule_ok_now) == wr_rule_legal))
  // verilog_format: on

`ifndef SYNTHESIS
  // The holds, decoded per bank, equal the per-bank stage-two checks on every
  // bank that the slots leave free
  logic [NumBanks-1:0] act_ok_now;
  logic [NumBanks-1:0] pre_ok_now;
  logic [NumBanks-1:0] rd_ok_now;
  logic [NumBanks-1:0] wr_ok_now;
  logic [NumBanks-1:0] slot_free;
  logic [NumBanks-1:0] act_hold_ok;
  logic [NumBanks-1:0] pre_hold_ok;
  logic [NumBanks-1:0] rd_hold_ok;
  logic [NumBanks-1:0] wr_hold_ok;

  assign act_ok_now = bank_act_ok_now_i & act_rule_ok_now;
  assign pre_ok_now = bank_pre_ok_now_i & {NumBanks{quiet.ok_now}};
  assign rd_ok_now  = bank_col_ok_now_i & rd_rule_ok_now;
  assign wr_ok_now  = bank_col_ok_now_i & wr_rule_ok_now;

  for (genvar b = 0; b < NumBanks; b++) begin : g_hold_check
    bank_addr_t bank;
    logic same_col_group;
    logic same_act_group;

    assign bank = bank_addr_t'(b);
    assign slot_free[b] =
        !(slots_i[SLOT_PRE].valid && ((slots_i[SLOT_PRE].cmd == CMD_PREA) ||
                                      (slots_i[SLOT_PRE].bank == bank))) &&
        !(act_ev && (slots_i[SLOT_ACT].bank == bank)) &&
        !(refpb_ev && (slots_i[SLOT_MNT].bank == bank)) && !refab_ev && !mrw_ev;
    assign same_col_group = {slots_i[SLOT_COL].bank.sid, slots_i[SLOT_COL].bank.bg} ==
        {bank.sid, bank.bg};
    assign same_act_group = {slots_i[SLOT_ACT].bank.sid, slots_i[SLOT_ACT].bank.bg} ==
        {bank.sid, bank.bg};
    assign rd_hold_ok[b] = !hold_o.rd_all && !(hold_o.rd_group && same_col_group);
    assign wr_hold_ok[b] = !hold_o.wr_all && !(hold_o.wr_group && same_col_group);
    assign act_hold_ok[b] = !hold_o.act_all && !(hold_o.act_group && same_act_group) &&
        !(hold_o.act_sid && (slots_i[SLOT_ACT].bank.sid == bank.sid)) &&
        !(hold_o.ref_sid && (slots_i[SLOT_MNT].bank.sid == bank.sid));
    assign pre_hold_ok[b] = !hold_o.pre_all &&
        !(hold_o.pre_col_bank && (slots_i[SLOT_COL].bank == bank));
  end

  `ILO_ASSERT(act_hold_exact, (act_hold_ok & slot_free) == (act_ok_now & slot_free))
  `ILO_ASSERT(pre_hold_exact, (pre_hold_ok & slot_free) == (pre_ok_now & slot_free))
  `ILO_ASSERT(rd_hold_exact, (rd_hold_ok & slot_free) == (rd_ok_now & slot_free))
  `ILO_ASSERT(wr_hold_exact, (wr_hold_ok & slot_free) == (wr_ok_now & slot_free))
`endif

  // Commands on the PHY met every channel rule the cycle before
  logic [NumBanks-1:0] act_hot;
  logic [NumBanks-1:0] rd_hot;
  logic [NumBanks-1:0] wr_hot;
  logic [ NUM_SID-1:0] ref_hot;
  logic [ NUM_SID-1:0] ref_sid_legal;

  always_comb begin
    act_hot                                       = '0;
    rd_hot                                        = '0;
    wr_hot                                        = '0;
    ref_hot                                       = '0;
    act_hot[slots_i[SLOT_ACT].bank[BankIdxW-1:0]] = act_ev;
    rd_hot[slots_i[SLOT_COL].bank[BankIdxW-1:0]]  = rd_ev;
    wr_hot[slots_i[SLOT_COL].bank[BankIdxW-1:0]]  = wr_ev;
    ref_hot[ref_sid]                              = refpb_ev;
    for (int unsigned s = 0; s < NUM_SID; s++) begin
      ref_sid_legal[s] = ref_sid_rule[s].legal && quiet.legal;
    end
  end

  `ILO_ASSERT(act_rules_met, (act_hot & ~$past(act_rule_legal)) == '0)
  `ILO_ASSERT(rd_rules_met, (rd_hot & ~$past(rd_rule_legal)) == '0)
  `ILO_ASSERT(wr_rules_met, (wr_hot & ~$past(wr_rule_legal)) == '0)
  `ILO_ASSERT(refpb_rules_met, (ref_hot & ~$past(ref_sid_legal)) == '0)
  `ILO_ASSERT(refab_rules_met, refab_ev |-> $past(quiet.legal))
  `ILO_ASSERT(mrw_rules_met, mrw_ev |-> $past(mrd_rule.legal))

endmodule
