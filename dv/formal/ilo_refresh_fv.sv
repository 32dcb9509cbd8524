// Formal harness of ilo_refresh in per-bank mode: the refresh debt of one
// bank, counted the way the stack counts it, stays within the limit
module ilo_refresh_fv
  import ilo_pkg::*;
#(
    parameter  int unsigned NUM_SID  = 1,
    localparam int unsigned NumBanks = NUM_SID * BANKS_PER_SID
) (
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic [BANK_W-1:0]      watch_bank_i,
    input logic [3:0]             postpone_i,
    input logic [7:0]             phase_i,
    input logic                   init_done_i,
    input logic                   hold_i,
    input logic                   ref_hold_i,
    input logic                   recovery_block_i,
    input logic [NumBanks-1:0]    bank_pending_i,
    input logic [NumBanks-1:0]    bank_ready_i,
    input logic [NumBanks-1:0]    pre_legal_i,
    input logic [NumBanks-1:0]    refpb_legal_i,
    input logic                   ref_pre_gnt_i,
    input logic                   ref_gnt_i,
    input logic                   other_pre_i,
    input logic                   other_act_i,
    input logic                   other_mrw_i,
    input logic [BANK_W-1:0]      other_bank_i,
    input logic                   back_i
);

  localparam int unsigned BankIdxW = $clog2(NumBanks);

  // Formal runs start in reset
`ifdef FORMAL
  logic started_q = 1'b0;
  always_ff @(posedge clk_i) started_q <= 1'b1;
  always_comb if (!started_q) assume (!rst_ni);
`endif

  // tREFI scaled to 256 cycles, so a bank is ticked every 16 cycles. The
  // bounds of the environment are scaled with it: an urgent refresh needs a
  // precharge and a refresh within one tick, as in the test timing set, where
  // a tick comes every 97 cycles and the two take about 30.
  localparam int unsigned Refi = 256;
  localparam int unsigned PhaseW = $clog2(Refi);
  localparam int unsigned GrantLimit = 4;
  localparam int unsigned BlockLimit = 8;
  localparam int unsigned LegalLimit = 4;
  localparam int unsigned Horizon = 8;
  localparam int unsigned BlockGap = 64;

  // Watched bank, limit and the stack's phase, drawn during reset
  logic [BankIdxW-1:0] watch_q;
  logic [3:0]          limit_q;
  logic [PhaseW-1:0]   phase_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      watch_q <= watch_bank_i[BankIdxW-1:0];
      limit_q <= postpone_i;
      phase_q <= phase_i[PhaseW-1:0];
    end
  end

  timing_cfg_t timing;
  sched_cfg_t  sched_cfg;

  always_comb begin
    timing = '0;
    timing.t_refi = REFI_W'(Refi);
    sched_cfg = '0;
    sched_cfg.ref_mode = REF_PER_BANK;
    sched_cfg.ref_enable = 1'b1;
    sched_cfg.ref_postpone = limit_q;
  end

  // Slot registers: the manager's granted requests, then other sources
  phy_cmd_slots_t slots_q;
  phy_cmd_t       owed_back;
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
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .timing_i        (timing),
      .sched_cfg_i     (sched_cfg),
      .owed_back_i     (owed_back),
      .slots_i         (slots_q),
      .bank_pending_i  (bank_pending_i),
      .bank_ready_i    (bank_ready_i),
      .pre_legal_i     (pre_legal_i),
      .refpb_legal_i   (refpb_legal_i),
      .prea_legal_i    (1'b0),
      .refab_legal_i   (1'b0),
      .init_done_i     (init_done_i),
      .hold_i          (hold_i),
      .ref_hold_i      (ref_hold_i),
      .recovery_block_i(recovery_block_i),
      .ref_block_o     (ref_block),
      .ref_claim_o     (ref_claim),
      .ref_owed_o      (ref_owed),
      .ref_pre_valid_o (ref_pre_valid),
      .ref_pre_urgent_o(ref_pre_urgent),
      .ref_pre_o       (ref_pre),
      .ref_pre_gnt_i   (ref_pre_gnt_i),
      .ref_valid_o     (ref_valid),
      .ref_urgent_o    (ref_urgent),
      .ref_cmd_o       (ref_cmd),
      .ref_gnt_i       (ref_gnt_i)
  );

  phy_cmd_t other_pre;
  phy_cmd_t other_act;
  phy_cmd_t other_mrw;

  always_comb begin
    other_pre       = '0;
    other_pre.valid = other_pre_i;
    other_pre.cmd   = CMD_PRE;
    other_pre.bank  = other_bank_i;
    other_act       = '0;
    other_act.valid = other_act_i;
    other_act.cmd   = CMD_ACT;
    other_act.bank  = other_bank_i;
    other_mrw       = '0;
    other_mrw.valid = other_mrw_i;
    other_mrw.cmd   = CMD_MRW;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slots_q <= '0;
    end else begin
      slots_q[SLOT_PRE] <= ref_pre_gnt_i ? ref_pre : other_pre;
      slots_q[SLOT_ACT] <= other_act;
      slots_q[SLOT_COL] <= '0;
      slots_q[SLOT_MNT] <= ref_gnt_i ? ref_cmd : other_mrw;
    end
  end

  // Refreshes of the watched bank on the PHY within the alert horizon, which
  // the stack may still drop and the retry engine hand back
  logic [3:0] recent_q;
  logic [Horizon-1:0] issued_q;
  logic paid;
  logic back;

  assign paid = slots_q[SLOT_MNT].valid && slots_q[SLOT_MNT].cmd == CMD_REFPB
                && slots_q[SLOT_MNT].bank[BankIdxW-1:0] == watch_q;
  assign back = back_i && issued_q != '0;

  always_comb begin
    owed_back = '0;
    owed_back.valid = back;
    owed_back.cmd   = CMD_REFPB;
    owed_back.bank  = bank_addr_t'(watch_q);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_q <= '0;
    end else begin
      logic [Horizon-1:0] next;
      next = {issued_q[Horizon-2:0], paid};
      // The oldest refresh still in the horizon goes back first
      if (back) begin
        logic found;
        found = 1'b0;
        for (int i = Horizon - 1; i >= 0; i--) begin
          if (next[i] && !found) begin
            next[i] = 1'b0;
            found   = 1'b1;
          end
        end
      end
      issued_q <= next;
    end
  end

  // The stack's count: one refresh owed every tREFI from its own phase,
  // counted from init_done
  logic [PhaseW-1:0] tick_q;
  logic signed [5:0] debt_q;
  logic              counting_q;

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
        if (tick_q == '1) next = next + 6'sd1;
      end
      if (paid) next = next - 6'sd1;
      if (back) next = next + 6'sd1;
      debt_q <= next;
    end
  end

  // Environment: the limit as the register stores it (1 to 8), init_done
  // holds once set, grants only for requests, urgent requests granted within
  // GrantLimit cycles, recovery blocks at most BlockLimit cycles, the watched
  // bank's legality comes within LegalLimit cycles, and activates to a bank
  // only while its ref_block was low two cycles earlier (stage one)
  logic init_q;
  logic [NumBanks-1:0] block_d1_q;
  logic [NumBanks-1:0] block_d2_q;
  logic [3:0] pre_wait_q;
  logic [3:0] ref_wait_q;
  logic [3:0] block_run_q;
  logic [6:0] gap_q;
  logic [3:0] ready_run_q;
  logic [3:0] pre_legal_run_q;
  logic [3:0] refpb_legal_run_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_q            <= 1'b0;
      block_d1_q        <= '0;
      block_d2_q        <= '0;
      pre_wait_q        <= '0;
      ref_wait_q        <= '0;
      block_run_q       <= '0;
      gap_q             <= '0;
      ready_run_q       <= '0;
      pre_legal_run_q   <= '0;
      refpb_legal_run_q <= '0;
    end else begin
      init_q     <= init_done_i;
      block_d1_q <= ref_block;
      block_d2_q <= block_d1_q;
      pre_wait_q <= (ref_pre_valid && ref_pre_urgent && !ref_pre_gnt_i) ? pre_wait_q + 1'b1 : '0;
      ref_wait_q <= (ref_valid && ref_urgent && !ref_gnt_i) ? ref_wait_q + 1'b1 : '0;
      block_run_q <= recovery_block_i ? block_run_q + 1'b1 : '0;
      if (recovery_block_i) gap_q <= '0;
      else if (gap_q != '1) gap_q <= gap_q + 1'b1;
      ready_run_q <= bank_ready_i[watch_q] ? '0 : ready_run_q + 1'b1;
      pre_legal_run_q <= pre_legal_i[watch_q] ? '0 : pre_legal_run_q + 1'b1;
      refpb_legal_run_q <= refpb_legal_i[watch_q] ? '0 : refpb_legal_run_q + 1'b1;
    end
  end

  ref_env_limit: assume property (@(posedge clk_i) disable iff (!rst_ni)
                                 (limit_q >= 4'd1 && limit_q <= 4'd8));
  ref_env_init: assume property (@(posedge clk_i) disable iff (!rst_ni) (!init_q || init_done_i));
  ref_env_pre_gnt: assume property (@(posedge clk_i) disable iff (!rst_ni)
                                   (!ref_pre_gnt_i || ref_pre_valid));
  ref_env_gnt: assume property (@(posedge clk_i) disable iff (!rst_ni) (!ref_gnt_i || ref_valid));
  ref_env_pre_urgent: assume property (@(posedge clk_i) disable iff (!rst_ni)
                                      (pre_wait_q < 4'(GrantLimit)));
  ref_env_urgent: assume property (@(posedge clk_i) disable iff (!rst_ni)
                                  (ref_wait_q < 4'(GrantLimit)));
  ref_env_block: assume property (@(posedge clk_i) disable iff (!rst_ni)
                                 (block_run_q < 4'(BlockLimit)));
  ref_env_gap: assume property (@(posedge clk_i) disable iff (!rst_ni)
                               (!recovery_block_i || block_run_q != '0 || gap_q >= 7'(BlockGap)));
  ref_env_ready: assume property (@(posedge clk_i) disable iff (!rst_ni)
                                 (ready_run_q < 4'(LegalLimit)
                                  && pre_legal_run_q < 4'(LegalLimit)
                                  && refpb_legal_run_q < 4'(LegalLimit)));
  ref_env_act: assume property (@(posedge clk_i) disable iff (!rst_ni)
                               (!other_act_i || (32'(other_bank_i) < NumBanks
                                                 && !block_d2_q[other_bank_i[BankIdxW-1:0]])));

  // The stack allows one interval beyond the limit for its phase
  ref_debt: assert property (@(posedge clk_i) disable iff (!rst_ni)
                             (debt_q <= $signed({2'b00, limit_q}) + 6'sd1));

endmodule
