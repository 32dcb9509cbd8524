// Formal harness of ilo_refresh: the refresh debt of one bank, counted the
// way the stack counts it, stays within the limit in both refresh modes
module ilo_refresh_fv
  import ilo_pkg::*;
#(
    parameter  int unsigned NUM_SID  = 1,
    localparam int unsigned NumBanks = NUM_SID * BANKS_PER_SID
) (
    input logic                clk_i,
    input logic                rst_ni,
    input logic [BANK_W-1:0]   watch_bank_i,
    input logic [3:0]          postpone_i,
    input logic [9:0]          phase_i,
    input logic                all_bank_i,
    input logic                init_done_i,
    input logic                hold_i,
    input logic                ref_hold_i,
    input logic                alert_i,
    input logic                prea_i,
    input logic                replay_end_i,
    input logic [NumBanks-1:0] bank_pending_i,
    input logic [NumBanks-1:0] bank_ready_i,
    input logic [NumBanks-1:0] pre_legal_i,
    input logic [NumBanks-1:0] refpb_legal_i,
    input logic                prea_legal_i,
    input logic                refab_legal_i,
    input logic                ref_pre_gnt_i,
    input logic                ref_gnt_i,
    input logic                other_pre_i,
    input logic [BANK_W-1:0]   other_pre_bank_i,
    input logic                other_act_i,
    input logic [BANK_W-1:0]   other_act_bank_i,
    input logic                other_mrw_i,
    input logic                back_i
);

  localparam int unsigned BankIdxW = $clog2(NumBanks);

  // Formal runs start in reset
`ifdef FORMAL
  logic started_q = 1'b0;
  always_ff @(posedge clk_i) started_q <= 1'b1;
  always_comb if (!started_q) assume (!rst_ni);
`endif

  // tREFI is scaled to 1024 cycles, so a bank is ticked every 64 cycles in
  // per-bank mode. The bounds below are scaled with it (see the formal
  // document, Refresh manager).
  localparam int unsigned Refi = 1024;
  localparam int unsigned TickW = $clog2(Refi / NumBanks);
  localparam int unsigned PhaseW = $clog2(Refi);
  localparam int unsigned LegalLimit = 1;
  localparam int unsigned GrantLimit = 2;
  localparam int unsigned BlockLimit = 2;
  localparam int unsigned BlockGap = 64;
  localparam int unsigned ReplayLimit = 3;
  localparam int unsigned Horizon = 2;
  localparam int unsigned FirstPay = 32;
  localparam int unsigned Settle = 31;

  typedef logic [BankIdxW-1:0] bank_idx_t;
  typedef logic [PhaseW-1:0] phase_t;

  // Watched bank, limit, mode and the stack's phase, drawn during reset
  bank_idx_t    watch_q;
  logic [3:0]   limit_q;
  phase_t       phase_q;
  logic         all_bank_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      watch_q    <= watch_bank_i[BankIdxW-1:0];
      limit_q    <= postpone_i;
      phase_q    <= phase_i[PhaseW-1:0];
      all_bank_q <= all_bank_i;
    end
  end

  timing_cfg_t timing;
  sched_cfg_t  sched_cfg;

  always_comb begin
    timing = '0;
    timing.t_refi = REFI_W'(Refi);
    sched_cfg = '0;
    sched_cfg.ref_mode = all_bank_q ? REF_ALL_BANK : REF_PER_BANK;
    sched_cfg.ref_enable = 1'b1;
    sched_cfg.ref_postpone = limit_q;
  end

  // Recovery: blocked from the cycle after an alert until the precharge-all
  // is granted, then a replay whose activates ignore ref_block
  logic       block_q;
  logic       replay_q;
  logic [2:0] block_run_q;
  logic [3:0] replay_run_q;
  logic [6:0] gap_q;
  logic       prea_now;

  assign prea_now = block_q && prea_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      block_q      <= 1'b0;
      replay_q     <= 1'b0;
      block_run_q  <= '0;
      replay_run_q <= '0;
      gap_q        <= '1;
    end else begin
      if (!block_q && alert_i) begin
        block_q <= 1'b1;
        replay_q <= 1'b0;
      end else if (prea_now) begin
        block_q <= 1'b0;
        replay_q <= 1'b1;
      end else if (replay_q && replay_end_i) begin
        replay_q <= 1'b0;
      end
      block_run_q  <= block_q && !prea_now ? block_run_q + 1'b1 : '0;
      replay_run_q <= replay_q && !replay_end_i ? replay_run_q + 1'b1 : '0;
      if (block_q) gap_q <= '0;
      else if (gap_q != '1) gap_q <= gap_q + 1'b1;
    end
  end

  // Slot registers: the manager's granted requests, then other sources
  phy_cmd_slots_t      slots_q;
  phy_cmd_t            owed_back;
  logic [NumBanks-1:0] ref_block;
  logic [NumBanks-1:0] ref_claim;
  logic                ref_owed;
  logic                ref_pre_valid;
  logic                ref_pre_urgent;
  phy_cmd_t            ref_pre;
  logic                ref_valid;
  logic                ref_urgent;
  phy_cmd_t            ref_cmd;

  ilo_refresh #(
      .NUM_SID(NUM_SID)
  ) u_dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .timing_i         (timing),
      .sched_cfg_i      (sched_cfg),
      .owed_back_i      (owed_back),
      .slots_i          (slots_q),
      .bank_pending_i   (bank_pending_i),
      .bank_ready_i     (bank_ready_i),
      .bank_pre_legal_i (pre_legal_i),
      .bank_prea_legal_i(prea_legal_i),
      .bank_settled_i   (refab_legal_i),
      .refpb_legal_i    (refpb_legal_i),
      .quiet_legal_i    (1'b1),
      .init_done_i      (init_done_i),
      .hold_i           (hold_i),
      .ref_hold_i       (ref_hold_i),
      .recovery_block_i (block_q),
      .ref_block_o      (ref_block),
      .ref_claim_o      (ref_claim),
      .ref_owed_o       (ref_owed),
      .ref_pre_valid_o  (ref_pre_valid),
      .ref_pre_urgent_o (ref_pre_urgent),
      .ref_pre_o        (ref_pre),
      .ref_pre_gnt_i    (ref_pre_gnt_i),
      .ref_valid_o      (ref_valid),
      .ref_urgent_o     (ref_urgent),
      .ref_cmd_o        (ref_cmd),
      .ref_gnt_i        (ref_gnt_i)
  );

  phy_cmd_t slot_pre;
  phy_cmd_t slot_act;
  phy_cmd_t slot_mnt;

  always_comb begin
    slot_pre = '0;
    if (ref_pre_gnt_i) begin
      slot_pre = ref_pre;
    end else if (prea_now) begin
      slot_pre.valid = 1'b1;
      slot_pre.cmd   = CMD_PREA;
    end else if (other_pre_i) begin
      slot_pre.valid = 1'b1;
      slot_pre.cmd   = CMD_PRE;
      slot_pre.bank  = other_pre_bank_i;
    end
    slot_act       = '0;
    slot_act.valid = other_act_i;
    slot_act.cmd   = CMD_ACT;
    slot_act.bank  = other_act_bank_i;
    slot_mnt       = '0;
    if (ref_gnt_i) begin
      slot_mnt = ref_cmd;
    end else if (other_mrw_i) begin
      slot_mnt.valid = 1'b1;
      slot_mnt.cmd   = CMD_MRW;
    end
  end

  // Open banks after the commands on the PHY this cycle
  logic [NumBanks-1:0] open_q;
  logic [NumBanks-1:0] open_next;

  always_comb begin
    open_next = open_q;
    if (slot_pre.valid && slot_pre.cmd == CMD_PREA) open_next = '0;
    if (slot_pre.valid && slot_pre.cmd == CMD_PRE) open_next[slot_pre.bank[BankIdxW-1:0]] = 1'b0;
    if (slot_act.valid) open_next[slot_act.bank[BankIdxW-1:0]] = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slots_q <= '0;
      open_q  <= '0;
    end else begin
      slots_q[SLOT_PRE] <= slot_pre;
      slots_q[SLOT_ACT] <= slot_act;
      slots_q[SLOT_COL] <= '0;
      slots_q[SLOT_MNT] <= slot_mnt;
      open_q            <= open_next;
    end
  end

  // Refreshes that pay the watched bank, and those still within the alert
  // horizon, which the stack may drop and the retry engine hand back during
  // the next recovery block. The horizon stands still while blocked.
  logic               paid;
  logic               back;
  logic [Horizon-1:0] issued_q;
  logic [2:0]         pend;
  logic [1:0]         recent_q;

  assign paid = slots_q[SLOT_MNT].valid &&
                ((slots_q[SLOT_MNT].cmd == CMD_REFAB) ||
                 (slots_q[SLOT_MNT].cmd == CMD_REFPB &&
                  slots_q[SLOT_MNT].bank[BankIdxW-1:0] == watch_q));
  assign back = back_i && block_q && (issued_q != '0);

  always_comb begin
    pend = '0;
    for (int i = 0; i < Horizon; i++) pend = pend + 3'(issued_q[i]);
  end

  always_comb begin
    owed_back = '0;
    owed_back.valid = back;
    owed_back.cmd   = all_bank_q ? CMD_REFAB : CMD_REFPB;
    owed_back.bank  = all_bank_q ? '0 : bank_addr_t'(watch_q);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_q <= '0;
      recent_q <= '0;
    end else begin
      logic [Horizon-1:0] next;
      logic found;
      next = block_q ? (issued_q | Horizon'(paid)) : {issued_q[Horizon-2:0], paid};
      // The oldest refresh still in the horizon goes back first
      found = 1'b0;
      for (int i = Horizon - 1; i >= 0; i--) begin
        if (back && next[i] && !found) begin
          next[i] = 1'b0;
          found   = 1'b1;
        end
      end
      issued_q <= next;
      recent_q <= {recent_q[0], paid};
    end
  end

  // The stack's count: one refresh owed every tREFI from its own phase,
  // counted from init_done. As in the stack model, a refresh pulled in
  // ahead of time is credited only down to minus the limit.
  phase_t            tick_q;
  logic signed [5:0] debt_q;
  logic              counting_q;
  logic              stack_tick;
  logic signed [5:0] credit_floor;

  assign stack_tick   = counting_q && (tick_q == '1);
  assign credit_floor = -$signed({2'b00, limit_q});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tick_q     <= '0;
      debt_q     <= '0;
      counting_q <= 1'b0;
    end else begin
      logic signed [5:0] next;
      next = debt_q;
      if (!counting_q) begin
        counting_q <= init_done_i;
        tick_q     <= phase_q;
      end else begin
        tick_q <= tick_q + 1'b1;
      end
      if (stack_tick) next = next + 6'sd1;
      if (paid && next > credit_floor) next = next - 6'sd1;
      if (back) next = next + 6'sd1;
      debt_q <= next;
    end
  end

  // Environment: init_done holds once set, every grant is for a valid and
  // legal request that the hold leaves alone, as in the issue stage, and the
  // issue stage blocks activates during a recovery
  // block and, outside a replay, to banks whose ref_block it saw two cycles
  // earlier (stage one)
  logic                init_q;
  logic [NumBanks-1:0] block_d1_q;
  logic [NumBanks-1:0] block_d2_q;
  logic                pre_legal_now;
  logic                ref_legal_now;
  logic                act_clash;

  assign pre_legal_now = (ref_pre.cmd == CMD_PREA) ? (open_q != '0) :
                         open_q[ref_pre.bank[BankIdxW-1:0]];
  assign ref_legal_now = (ref_cmd.cmd == CMD_REFAB) ? (open_q == '0) :
                         !open_q[ref_cmd.bank[BankIdxW-1:0]];
  assign act_clash = (ref_gnt_i && (ref_cmd.cmd == CMD_REFAB ||
                                    ref_cmd.bank == other_act_bank_i)) ||
                     (ref_pre_gnt_i && (ref_pre.cmd == CMD_PREA ||
                                        ref_pre.bank == other_act_bank_i)) ||
                     prea_now ||
                     (other_pre_i && other_pre_bank_i == other_act_bank_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_q     <= 1'b0;
      block_d1_q <= '0;
      block_d2_q <= '0;
    end else begin
      init_q     <= init_done_i;
      block_d1_q <= ref_block;
      block_d2_q <= block_d1_q;
    end
  end

  ref_env_limit: assume property (@(posedge clk_i) disable iff (!rst_ni)
                                 (limit_q >= 4'd1 && limit_q <= 4'd8));
  ref_env_init: assume property (@(posedge clk_i) disable iff (!rst_ni) (!init_q || init_done_i));
  ref_env_pre_gnt: assume property (@(posedge clk_i) disable iff (!rst_ni)
                                   (!ref_pre_gnt_i || (ref_pre_valid && pre_legal_now
                                                       && !(hold_i && !ref_pre_urgent))));
  ref_env_gnt: assume property (@(posedge clk_i) disable iff (!rst_ni)
                               (!ref_gnt_i || (ref_valid && ref_legal_now
                                                   && !(hold_i && !ref_urgent))));
  logic [BankIdxW-1:0] act_bank;

  assign act_bank = other_act_bank_i[BankIdxW-1:0];

  ref_env_act: assume property (@(posedge clk_i) disable iff (!rst_ni)
                               (!other_act_i || (32'(other_act_bank_i) < NumBanks && !block_q
                                                 && !open_q[act_bank] && !act_clash
                                                 && (replay_q || !block_d2_q[act_bank]))));
  ref_env_pre: assume property (@(posedge clk_i) disable iff (!rst_ni)
                               (!other_pre_i || (32'(other_pre_bank_i) < NumBanks && !block_q)));
  ref_env_mrw: assume property (@(posedge clk_i) disable iff (!rst_ni) (!other_mrw_i || !block_q));
  ref_env_open: assume property (@(posedge clk_i) disable iff (!rst_ni)
                                ((pre_legal_i & ~open_q) == '0 && (bank_ready_i & open_q) == '0
                                 && (refpb_legal_i & open_q) == '0
                                 && (!refab_legal_i || open_q == '0)));

  // Environment bounds. Outside a recovery and a replay, a claimed bank
  // becomes legal within LegalLimit cycles and an urgent legal request is
  // granted within GrantLimit cycles. A recovery block lasts at most
  // BlockLimit cycles, BlockGap cycles apart, and a replay ReplayLimit.
  logic [NumBanks-1:0][1:0] pre_run_q;
  logic [NumBanks-1:0][1:0] ready_run_q;
  logic [1:0]               prea_run_q;
  logic [1:0]               refab_run_q;
  logic [1:0]               pre_wait_q;
  logic [1:0]               ref_wait_q;
  logic                     quiet;
  logic [NumBanks-1:0]      refreshed;

  assign quiet = !block_q && !replay_q;

  always_comb begin
    refreshed = '0;
    if (slots_q[SLOT_MNT].valid && slots_q[SLOT_MNT].cmd == CMD_REFAB) refreshed = '1;
    if (slots_q[SLOT_MNT].valid && slots_q[SLOT_MNT].cmd == CMD_REFPB) begin
      refreshed[slots_q[SLOT_MNT].bank[BankIdxW-1:0]] = 1'b1;
    end
  end

  function automatic logic [1:0] run_step(logic [1:0] run, logic cond);
    return !cond ? 2'd0 : (run == 2'd3) ? run : run + 2'd1;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pre_run_q   <= '0;
      ready_run_q <= '0;
      prea_run_q  <= '0;
      refab_run_q <= '0;
      pre_wait_q  <= '0;
      ref_wait_q  <= '0;
    end else begin
      for (int b = 0; b < NumBanks; b++) begin
        pre_run_q[b]   <= run_step(pre_run_q[b], quiet && ref_claim[b] && open_q[b]);
        ready_run_q[b] <= run_step(ready_run_q[b], quiet && ref_claim[b] && !open_q[b]
                                                   && !refreshed[b]);
      end
      prea_run_q  <= run_step(prea_run_q, quiet && ref_claim != '0 && open_q != '0);
      refab_run_q <= run_step(refab_run_q, quiet && ref_claim != '0 && open_q == '0
                                           && refreshed == '0);
      pre_wait_q  <= run_step(pre_wait_q, quiet && ref_pre_valid && ref_pre_urgent
                                          && pre_legal_now && !ref_pre_gnt_i);
      ref_wait_q  <= run_step(ref_wait_q, quiet && ref_valid && ref_urgent && ref_legal_now
                                          && !ref_gnt_i);
    end
  end

  logic [NumBanks-1:0] pre_due;
  logic [NumBanks-1:0] ready_due;

  // The runs count up to the last cycle, so each is due only while its bank
  // is still in the state it counted
  for (genvar b = 0; b < NumBanks; b++) begin : g_env
    assign pre_due[b]   = pre_run_q[b] >= 2'(LegalLimit) && open_q[b];
    assign ready_due[b] = ready_run_q[b] >= 2'(LegalLimit) && !open_q[b];
  end

  ref_env_legal: assume property (@(posedge clk_i) disable iff (!rst_ni)
                                 ((pre_due & ~pre_legal_i) == '0
                                  && (ready_due & ~bank_ready_i) == '0
                                  && (prea_run_q < 2'(LegalLimit) || open_q == '0 || prea_legal_i)
                                  && (refab_run_q < 2'(LegalLimit) || open_q != '0
                                      || refab_legal_i)));
  ref_env_grant: assume property (@(posedge clk_i) disable iff (!rst_ni)
                                 (pre_wait_q < 2'(GrantLimit) && ref_wait_q < 2'(GrantLimit)));
  ref_env_block: assume property (@(posedge clk_i) disable iff (!rst_ni)
                                 (!alert_i || block_q || gap_q >= 7'(BlockGap)));
  ref_env_block_end: assume property (@(posedge clk_i) disable iff (!rst_ni)
                                     (!block_q || prea_i || block_run_q < 3'(BlockLimit - 1)));
  ref_env_replay_end: assume property (@(posedge clk_i) disable iff (!rst_ni)
                                      (!replay_q || replay_end_i
                                       || replay_run_q < 4'(ReplayLimit - 1)));

  // A locked write's hold comes only while no urgent refresh could wait for
  // it. Urgent refreshes that do wait, for up to three quarters of a
  // rotation, are beyond the depth of this proof (see the formal document).
  ref_env_lock: assume property (@(posedge clk_i) disable iff (!rst_ni)
                                (!ref_hold_i || ((u_dut.urgent & u_dut.spare) == '0
                                                 && !(u_dut.urgent_all && u_dut.spare_all)
                                                 && !(u_dut.ref_urgent_q && u_dut.ref_spare_q))));

  // The stack allows one interval beyond the limit for its phase
  ref_debt: assert property (@(posedge clk_i) disable iff (!rst_ni)
                             (debt_q <= $signed({2'b00, limit_q}) + 6'sd1));

  // Strengthening
  //
  // These read the manager's own count, interval timer and rotation, and make
  // ref_debt inductive. lead_q is the stack's ticks less the manager's ticks
  // of the watched bank, which both come once per tREFI.
  logic              rtl_tick;
  logic signed [1:0] lead_q;
  logic [3:0]        owed;
  logic [PhaseW-1:0] stack_left;
  logic [PhaseW-1:0] manager_left;
  logic [NumBanks-1:0][PhaseW-1:0] age;

  assign rtl_tick = u_dut.tick && (all_bank_q || u_dut.rotation_q == watch_q);
  assign owed = all_bank_q ? u_dut.owed_all_q : u_dut.owed_q[watch_q];
  assign stack_left = ~tick_q;

  for (genvar b = 0; b < NumBanks; b++) begin : g_age
    assign age[b] = all_bank_q ? ~u_dut.interval_q[PhaseW-1:0] :
                    ~{bank_idx_t'(bank_idx_t'(b) - u_dut.rotation_q), u_dut.interval_q[TickW-1:0]};
  end
  assign manager_left = ~age[watch_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) lead_q <= '0;
    else lead_q <= lead_q + 2'(stack_tick) - 2'(rtl_tick);
  end

  logic startup_ok;
  logic timer_ok;
  logic lead_ok;
  logic count_ok;
  logic episode_ok;
  logic request_ok;

  // Nothing is counted or requested before init_done
  assign startup_ok = counting_q ||
                      (u_dut.owed_q == '0 && u_dut.owed_all_q == '0 && u_dut.interval_q == '0
                       && u_dut.rotation_q == '0 && debt_q == '0 && lead_q == '0
                       && issued_q == '0 && recent_q == '0 && !u_dut.ref_valid_q
                       && !u_dut.pre_valid_q && u_dut.ref_urgent_cand_q == '0
                       && u_dut.ref_normal_cand_q == '0 && !u_dut.refab_cand_q
                       && !u_dut.ref_gnt_q && slots_q[SLOT_MNT].cmd != CMD_REFPB
                       && slots_q[SLOT_MNT].cmd != CMD_REFAB);
  assign timer_ok = !counting_q || (init_q &&
                    (all_bank_q ? (u_dut.interval_q <= REFI_W'(Refi - 1) && u_dut.rotation_q == '0)
                                : (u_dut.interval_q <= REFI_W'(Refi / NumBanks - 1))));
  assign lead_ok = lead_q != 2'sb10 && (lead_q != 2'sd1 || manager_left <= stack_left)
                   && (lead_q != -2'sd1 || stack_left <= manager_left);

  // The manager never owes less than the stack, apart from the lead, and
  // counts the refreshes that may still come back
  always_comb begin
    count_ok = debt_q <= $signed({2'b00, owed}) + lead_q && debt_q >= credit_floor
               && {1'b0, owed} + 5'(pend) <= {1'b0, limit_q};
    if (all_bank_q) begin
      for (int b = 0; b < NumBanks; b++) begin
        if (u_dut.owed_q[b] > u_dut.owed_all_q) count_ok = 1'b0;
      end
    end else begin
      if (u_dut.owed_all_q != '0) count_ok = 1'b0;
      for (int b = 0; b < NumBanks; b++) begin
        if (u_dut.owed_q[b] > limit_q) count_ok = 1'b0;
      end
    end
  end

  // A count at the limit was reached within FirstPay cycles of its tick
  // until the watched bank's first refresh, and within Settle cycles of that
  // refresh after it. The second part holds a hand-back and a second urgent
  // refresh.
  logic              hot;
  logic              paid_once_q;
  logic [PhaseW-1:0] pay_age_q;

  assign hot = {1'b0, owed} + 5'(pend) >= {1'b0, limit_q};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      paid_once_q <= 1'b0;
      pay_age_q   <= '0;
    end else begin
      paid_once_q <= hot && (paid_once_q || paid);
      if (hot && paid && !paid_once_q) pay_age_q <= age[watch_q];
    end
  end

  always_comb begin
    episode_ok = 1'b1;
    if (counting_q) begin
      if (paid_once_q) begin
        if (pay_age_q > PhaseW'(FirstPay) || age[watch_q] < pay_age_q
            || age[watch_q] > pay_age_q + PhaseW'(Settle)) episode_ok = 1'b0;
      end else if (hot && age[watch_q] > PhaseW'(FirstPay)) begin
        episode_ok = 1'b0;
      end
      if (!all_bank_q) begin
        for (int b = 0; b < NumBanks; b++) begin
          if (bank_idx_t'(b) != watch_q && u_dut.owed_q[b] >= limit_q
              && age[b] > PhaseW'(FirstPay)) episode_ok = 1'b0;
        end
      end
    end
  end

  // A refresh request of the watched bank always owes a refresh, and none is
  // made in the three cycles after the last grant, while that refresh is on
  // its way to the manager's count. Nothing in the environment refuses such
  // a repeat.
  logic repeat_ok;

  assign request_ok = !u_dut.ref_valid_q || owed != '0 ||
                      (!all_bank_q && u_dut.ref_cmd_q.bank[BankIdxW-1:0] != watch_q);
  assign repeat_ok = !(ref_valid && (paid || recent_q != '0) &&
                       (ref_cmd.cmd == CMD_REFAB || ref_cmd.bank[BankIdxW-1:0] == watch_q));

  // The scheduler's view of ref_block lags by two cycles only. A bank that
  // was not due two cycles ago has since been ticked or handed back at most.
  logic stage_ok;

  always_comb begin
    stage_ok = 1'b1;
    for (int b = 0; b < NumBanks; b++) begin
      logic [3:0] count;
      logic [3:0] room;
      count = all_bank_q ? u_dut.owed_all_q : u_dut.owed_q[b];
      room  = (age[b] <= PhaseW'(1)) ? 4'd1 : 4'd0;
      if ((all_bank_q || bank_idx_t'(b) == watch_q) && (block_q || gap_q < 7'd2)) begin
        room = room + 4'd2;
      end
      if (counting_q && !block_d1_q[b] && count > room) stage_ok = 1'b0;
      if (counting_q && !block_d2_q[b] && count > room) stage_ok = 1'b0;
    end
  end

  ref_stage: assert property (@(posedge clk_i) disable iff (!rst_ni) (stage_ok));

  // A replay starts as its block ends
  logic recovery_ok;

  assign recovery_ok = !(block_q && replay_q) && (!replay_q || gap_q == 7'(replay_run_q))
                       && (!block_q || block_run_q < 3'(BlockLimit))
                       && (!replay_q || replay_run_q < 4'(ReplayLimit));

  ref_recovery: assert property (@(posedge clk_i) disable iff (!rst_ni) (recovery_ok));
  ref_startup: assert property (@(posedge clk_i) disable iff (!rst_ni) (startup_ok));
  ref_timer: assert property (@(posedge clk_i) disable iff (!rst_ni) (timer_ok));
  ref_lead: assert property (@(posedge clk_i) disable iff (!rst_ni) (lead_ok));
  ref_count: assert property (@(posedge clk_i) disable iff (!rst_ni) (count_ok));
  ref_episode: assert property (@(posedge clk_i) disable iff (!rst_ni) (episode_ok));
  ref_request: assert property (@(posedge clk_i) disable iff (!rst_ni) (request_ok));
  ref_repeat: assert property (@(posedge clk_i) disable iff (!rst_ni) (repeat_ok));

  // The cases that make the limit hard are reachable: a replay activate
  // opens the claimed watched bank and its urgent precharge follows, and a
  // refresh handed back while over the limit is paid again in one episode
  logic reopened_q;
  logic backed_q;
  logic replay_act;

  assign replay_act = replay_q && other_act_i && ref_claim[watch_q]
                      && other_act_bank_i[BankIdxW-1:0] == watch_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reopened_q <= 1'b0;
      backed_q   <= 1'b0;
    end else begin
      reopened_q <= ref_claim[watch_q] && (reopened_q || replay_act);
      backed_q   <= hot && (backed_q || back);
    end
  end

  ref_cover_replay_act: cover property (@(posedge clk_i) disable iff (!rst_ni) (replay_act));
  ref_cover_reopen_pre: cover property (@(posedge clk_i) disable iff (!rst_ni)
                                       (reopened_q && ref_pre_gnt_i && ref_pre_urgent
                                        && ref_pre.bank[BankIdxW-1:0] == watch_q));
  ref_cover_repaid: cover property (@(posedge clk_i) disable iff (!rst_ni)
                                   (backed_q && paid && !all_bank_q));
  ref_cover_repaid_all: cover property (@(posedge clk_i) disable iff (!rst_ni)
                                       (backed_q && paid && all_bank_q));

endmodule
