// Refresh manager of one pseudo-channel. A tick every tREFI / NUM_BANKS
// cycles adds an owed refresh to the next bank in rotation (per-bank mode), or
// every tREFI to the channel (all-bank mode), and every refresh in the slot
// registers pays one, whoever sent it. A bank that owes a refresh takes no new
// activate and is refreshed once closed. At the postponement limit it becomes
// urgent, the scheduler drops it and we precharge and refresh it ourselves.
// Counting starts at init_done, because the sequencer's catch-up covers
// whatever the stack owed before. While a locked write waits, an urgent bank
// whose next tick is more than a quarter of tREFI away waits as well.
`include "ilo_assert.svh"

module ilo_refresh
  import ilo_pkg::*;
#(
    parameter  int unsigned NUM_SID  = 4,
    localparam int unsigned NumBanks = NUM_SID * BANKS_PER_SID
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    // verilator lint_off UNUSEDSIGNAL
    // Shared structs, of which a few fields are used. owed_back_i is a
    // refresh that the stack dropped, owed again.
    input  timing_cfg_t                   timing_i,
    input  sched_cfg_t                    sched_cfg_i,
    input  phy_cmd_t                      owed_back_i,
    // verilator lint_on UNUSEDSIGNAL
    input  phy_cmd_slots_t                slots_i,
    input  logic           [NumBanks-1:0] bank_pending_i,
    // Legal next cycle: the bank state's part, and the channel rules
    input  logic           [NumBanks-1:0] bank_ready_i,
    input  logic           [NumBanks-1:0] bank_pre_legal_i,
    input  logic                          bank_prea_legal_i,
    input  logic                          bank_settled_i,
    input  logic           [NumBanks-1:0] refpb_legal_i,
    input  logic                          quiet_legal_i,
    input  logic                          init_done_i,
    input  logic                          hold_i,
    input  logic                          ref_hold_i,
    input  logic                          recovery_block_i,
    output logic           [NumBanks-1:0] ref_block_o,
    output logic           [NumBanks-1:0] ref_claim_o,
    output logic                          ref_owed_o,
    // Requests to the issue stage, slot 0 and slot 3. The issue stage holds
    // those that are not urgent while hold_i is set.
    output logic                          ref_pre_valid_o,
    output logic                          ref_pre_urgent_o,
    output phy_cmd_t                      ref_pre_o,
    input  logic                          ref_pre_gnt_i,
    output logic                          ref_valid_o,
    output logic                          ref_urgent_o,
    output phy_cmd_t                      ref_cmd_o,
    input  logic                          ref_gnt_i
);

  localparam int BankIdxW = $clog2(NumBanks);
  localparam int unsigned OwedW = 4;
  localparam int unsigned OwedMax = (1 << OwedW) - 1;

  typedef logic [OwedW-1:0] owed_t;
  typedef logic [BankIdxW-1:0] bank_idx_t;
  typedef logic [REFI_W-1:0] interval_t;

  function automatic owed_t owed_step(owed_t owed, logic [1:0] add, logic pay);
    logic [OwedW:0] sum;
    sum = {1'b0, owed} + {{(OwedW - 1) {1'b0}}, add};
    if (pay && (sum != '0)) sum = sum - 1'b1;
    return (sum > (OwedW + 1)'(OwedMax)) ? owed_t'(OwedMax) : sum[OwedW-1:0];
  endfunction

  function automatic phy_cmd_t make_cmd(cmd_e cmd, bank_idx_t bank);
    phy_cmd_t out;
    out       = '0;
    out.valid = 1'b1;
    out.cmd   = cmd;
    out.bank  = bank_addr_t'(BANK_W'(bank));
    out.par   = cmd_parity(out);
    return out;
  endfunction

  logic per_bank;
  logic enabled;

  assign per_bank = (sched_cfg_i.ref_mode == REF_PER_BANK);
  assign enabled  = sched_cfg_i.ref_enable && init_done_i;

  // Refresh interval, a shift because the bank count is a power of two
  interval_t interval;
  interval_t interval_q;
  bank_idx_t rotation_q;
  logic      tick;

  assign interval = per_bank ? (timing_i.t_refi >> BankIdxW) : timing_i.t_refi;
  assign tick     = enabled && (interval_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      interval_q <= '0;
      rotation_q <= '0;
    end else if (enabled) begin
      if (interval_q == '0) begin
        interval_q <= (interval > 1) ? interval - 1'b1 : '0;
        if (per_bank) rotation_q <= rotation_q + 1'b1;
      end else begin
        interval_q <= interval_q - 1'b1;
      end
    end
  end

  // Refreshes on the PHY now and refreshes given back
  logic      refpb_ev;
  logic      refab_ev;
  bank_idx_t refpb_bank;
  logic      back_pb;
  logic      back_ab;
  bank_idx_t back_bank;

  assign refpb_ev   = slots_i[SLOT_MNT].valid && (slots_i[SLOT_MNT].cmd == CMD_REFPB);
  assign refab_ev   = slots_i[SLOT_MNT].valid && (slots_i[SLOT_MNT].cmd == CMD_REFAB);
  assign refpb_bank = slots_i[SLOT_MNT].bank[BankIdxW-1:0];
  assign back_pb    = owed_back_i.valid && (owed_back_i.cmd == CMD_REFPB);
  assign back_ab    = owed_back_i.valid && (owed_back_i.cmd == CMD_REFAB);
  assign back_bank  = owed_back_i.bank[BankIdxW-1:0];

  // Owed refreshes per bank, and for the channel in all-bank mode
  owed_t [NumBanks-1:0] owed_q;
  owed_t                owed_all_q;
  logic  [NumBanks-1:0] due;
  logic  [NumBanks-1:0] urgent;
  logic                 due_all;
  logic                 urgent_all;
  owed_t                limit;

  assign limit = sched_cfg_i.ref_postpone;

  logic [NumBanks-1:0][1:0] owed_add;
  logic [NumBanks-1:0]      owed_pay;
  logic [         1:0]      owed_all_add;

  for (genvar b = 0; b < NumBanks; b++) begin : g_owed
    logic tick_here;
    logic back_here;

    assign tick_here   = tick && per_bank && (rotation_q == bank_idx_t'(b));
    assign back_here   = back_ab || (back_pb && (back_bank == bank_idx_t'(b)));
    assign owed_add[b] = {1'b0, tick_here} + {1'b0, back_here};
    assign owed_pay[b] = refab_ev || (refpb_ev && (refpb_bank == bank_idx_t'(b)));
  end

  assign owed_all_add = {1'b0, tick && !per_bank} + {1'b0, back_ab};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q     <= '0;
      owed_all_q <= '0;
    end else begin
      for (int unsigned b = 0; b < NumBanks; b++) begin
        owed_q[b] <= owed_step(owed_q[b], owed_add[b], owed_pay[b]);
      end
      owed_all_q <= owed_step(owed_all_q, owed_all_add, refab_ev);
    end
  end

  // Urgent one interval before the limit, and at the first owed refresh when
  // the limit is zero
  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    assign due[b]    = (owed_q[b] != '0);
    assign urgent[b] = due[b] && (owed_q[b] >= limit);
  end

  assign due_all    = (owed_all_q != '0);
  assign urgent_all = due_all && (owed_all_q >= limit);

  // Urgent refreshes that may wait for a locked write. A bank at the limit
  // has until its next tick before the stack may count it over, so we keep
  // it back only while that tick is at least a quarter of the rotation away
  // and let it go in time to be precharged and refreshed.
  localparam int unsigned NearTicks = NumBanks / 4;

  logic [NumBanks-1:0] spare;
  logic [NumBanks-1:0] claim;
  logic                spare_all;
  logic                claim_all;

  for (genvar b = 0; b < NumBanks; b++) begin : g_far
    bank_idx_t distance;

    assign distance = bank_idx_t'(b) - rotation_q;
    assign spare[b] = (distance >= bank_idx_t'(NearTicks)) && (owed_q[b] <= limit);
    assign claim[b] = urgent[b] && !(ref_hold_i && spare[b]);
  end

  assign spare_all = (interval_q >= (timing_i.t_refi >> 2)) && (owed_all_q <= limit);
  assign claim_all = urgent_all && !(ref_hold_i && spare_all);

  assign ref_block_o = !enabled ? '0 : per_bank ? due : {NumBanks{due_all}};
  assign ref_claim_o = !enabled ? '0 : per_bank ? claim : {NumBanks{claim_all}};
  assign ref_owed_o  = enabled && (per_bank ? (due != '0) : due_all);

  // Candidates, urgent first. An urgent refresh is requested as soon as its
  // bank is closed and past its own timers, and the issue stage then keeps
  // activates out of the stack ID until tRREFD lets it through. A bank whose
  // refresh is due and that nothing waits for is closed early, so its refresh
  // need not wait for idle close.
  logic                allow_urgent;
  logic                allow_normal;
  logic [NumBanks-1:0] ref_urgent_cand;
  logic [NumBanks-1:0] ref_normal_cand;
  logic [NumBanks-1:0] pre_urgent_cand;
  logic [NumBanks-1:0] pre_normal_cand;
  logic                refab_cand;
  logic                prea_cand;

  // A bank with a refresh or precharge on the PHY now sits out this cycle's
  // candidates. The owed count pays that refresh only at the end of the
  // cycle, and the grant mask below covers only the candidates of the grant
  // cycle itself, so a bank that owed one refresh would otherwise be
  // requested again three cycles after its grant with nothing left to pay.
  // Precharges are kept out the same way, so neither relies on the legal
  // inputs having seen the slot.
  logic [NumBanks-1:0] ref_on_phy;
  logic [NumBanks-1:0] pre_on_phy;
  logic                prea_ev;

  assign ref_on_phy = owed_pay;
  assign prea_ev    = slots_i[SLOT_PRE].valid && (slots_i[SLOT_PRE].cmd == CMD_PREA);

  always_comb begin
    pre_on_phy = {NumBanks{prea_ev}};
    if (slots_i[SLOT_PRE].valid && (slots_i[SLOT_PRE].cmd == CMD_PRE)) begin
      pre_on_phy[slots_i[SLOT_PRE].bank[BankIdxW-1:0]] = 1'b1;
    end
  end

  // Bank state and channel rules together
  logic [NumBanks-1:0] pre_legal;
  logic [NumBanks-1:0] refpb_legal;
  logic                prea_legal;
  logic                refab_legal;

  assign pre_legal = bank_pre_legal_i & {NumBanks{quiet_legal_i}};
  assign refpb_legal = bank_ready_i & refpb_legal_i;
  assign prea_legal = bank_prea_legal_i && quiet_legal_i;
  assign refab_legal = bank_settled_i && quiet_legal_i;

  assign allow_urgent = enabled && !recovery_block_i;
  assign allow_normal = allow_urgent && !hold_i;
  assign ref_urgent_cand = {NumBanks{allow_urgent && per_bank}} & claim & bank_ready_i &
                           ~ref_on_phy;
  assign ref_normal_cand = {NumBanks{allow_normal && per_bank}} & due & refpb_legal &
                           ~ref_on_phy;
  assign pre_urgent_cand = {NumBanks{allow_urgent && per_bank}} & claim & pre_legal &
                           ~pre_on_phy;
  assign pre_normal_cand = {NumBanks{allow_normal && per_bank}} & due & pre_legal &
                           ~bank_pending_i & ~pre_on_phy;

  // All-bank mode: precharge-all only when urgent and some bank is open
  assign refab_cand = !per_bank && due_all && refab_legal && !refab_ev &&
                      (claim_all ? allow_urgent : allow_normal);
  assign prea_cand = !per_bank && claim_all && allow_urgent && prea_legal && !prea_ev &&
                     (pre_legal != '0);

  // Candidates are registered before the arbiters, and requests after them.
  // Neither stage shows a granted command yet, so the cycle after a grant
  // masks the request and the arbiter input. The grant arrives late in its
  // cycle, which is why it is registered first and not used to clear the
  // two stages directly.
  logic                    ref_valid_q;
  logic                    ref_urgent_q;
  logic                    ref_spare_q;
  phy_cmd_t                ref_cmd_q;
  logic                    pre_valid_q;
  logic                    pre_urgent_q;
  phy_cmd_t                pre_cmd_q;
  logic                    ref_gnt_q;
  logic                    pre_gnt_q;

  logic     [NumBanks-1:0] ref_urgent_cand_q;
  logic     [NumBanks-1:0] ref_normal_cand_q;
  logic     [NumBanks-1:0] pre_urgent_cand_q;
  logic     [NumBanks-1:0] pre_normal_cand_q;
  logic     [NumBanks-1:0] spare_q;
  logic                    refab_cand_q;
  logic                    refab_urgent_q;
  logic                    refab_spare_q;
  logic                    prea_cand_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_gnt_q         <= 1'b0;
      pre_gnt_q         <= 1'b0;
      ref_urgent_cand_q <= '0;
      ref_normal_cand_q <= '0;
      pre_urgent_cand_q <= '0;
      pre_normal_cand_q <= '0;
      spare_q           <= '0;
      refab_cand_q      <= 1'b0;
      refab_urgent_q    <= 1'b0;
      refab_spare_q     <= 1'b0;
      prea_cand_q       <= 1'b0;
    end else begin
      ref_gnt_q         <= ref_gnt_i;
      pre_gnt_q         <= ref_pre_gnt_i;
      ref_urgent_cand_q <= ref_urgent_cand;
      ref_normal_cand_q <= ref_normal_cand;
      spare_q           <= spare;
      refab_cand_q      <= refab_cand;
      refab_urgent_q    <= claim_all;
      refab_spare_q     <= spare_all;
      pre_urgent_cand_q <= pre_urgent_cand;
      pre_normal_cand_q <= pre_normal_cand;
      prea_cand_q       <= prea_cand;
    end
  end

  logic [NumBanks-1:0] ref_cand;
  logic [NumBanks-1:0] pre_cand;
  logic                ref_cand_urgent;
  logic                pre_cand_urgent;

  assign ref_cand_urgent = !ref_gnt_q && (ref_urgent_cand_q != '0);
  assign pre_cand_urgent = !pre_gnt_q && (pre_urgent_cand_q != '0);

  always_comb begin
    ref_cand = ref_cand_urgent ? ref_urgent_cand_q : ref_normal_cand_q;
    pre_cand = pre_cand_urgent ? pre_urgent_cand_q : pre_normal_cand_q;
    if (ref_gnt_q) ref_cand = '0;
    if (pre_gnt_q) pre_cand = '0;
  end

  logic                     ref_pick_valid;
  logic                     pre_pick_valid;
  logic      [NumBanks-1:0] ref_pick_hot;
  logic      [NumBanks-1:0] pre_pick_hot;
  bank_idx_t                ref_pick;
  bank_idx_t                pre_pick;

  ilo_rr_arb #(
      .N(NumBanks)
  ) u_ref_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (ref_cand),
      .accept_i   (1'b1),
      .gnt_o      (ref_pick_hot),
      .gnt_idx_o  (ref_pick),
      .gnt_valid_o(ref_pick_valid)
  );

  ilo_rr_arb #(
      .N(NumBanks)
  ) u_pre_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (pre_cand),
      .accept_i   (1'b1),
      .gnt_o      (pre_pick_hot),
      .gnt_idx_o  (pre_pick),
      .gnt_valid_o(pre_pick_valid)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_valid_q  <= 1'b0;
      ref_urgent_q <= 1'b0;
      ref_spare_q  <= 1'b0;
      ref_cmd_q    <= '0;
      pre_valid_q  <= 1'b0;
      pre_urgent_q <= 1'b0;
      pre_cmd_q    <= '0;
    end else begin
      if (per_bank) begin
        ref_valid_q  <= ref_pick_valid;
        ref_urgent_q <= ref_cand_urgent;
        ref_spare_q  <= ((ref_pick_hot & spare_q) != '0);
        ref_cmd_q    <= make_cmd(CMD_REFPB, ref_pick);
        pre_valid_q  <= pre_pick_valid;
        pre_urgent_q <= pre_cand_urgent;
        pre_cmd_q    <= make_cmd(CMD_PRE, pre_pick);
      end else begin
        ref_valid_q  <= refab_cand_q && !ref_gnt_q;
        ref_urgent_q <= refab_urgent_q;
        ref_spare_q  <= refab_spare_q;
        ref_cmd_q    <= make_cmd(CMD_REFAB, '0);
        pre_valid_q  <= prea_cand_q && !pre_gnt_q;
        pre_urgent_q <= 1'b1;
        pre_cmd_q    <= make_cmd(CMD_PREA, '0);
      end
    end
  end

  // Requests already registered when a block or hold starts are held back
  // too. While a locked register write waits for the window to drain, a
  // refresh with time to spare stays registered and goes out as soon as the
  // hold drops. The flag is two cycles old, which only lets a bank that has
  // just come near its tick wait two cycles longer. hold_i is applied by the
  // issue stage instead, because it comes late from the AR handshake.
  assign ref_valid_o      = ref_valid_q && !ref_gnt_q && !recovery_block_i &&
                            !(ref_hold_i && (!ref_urgent_q || ref_spare_q));
  assign ref_urgent_o = ref_urgent_q;
  assign ref_cmd_o = ref_cmd_q;
  assign ref_pre_valid_o = pre_valid_q && !pre_gnt_q && !recovery_block_i;
  assign ref_pre_urgent_o = pre_urgent_q;
  assign ref_pre_o = pre_cmd_q;

  // No bank falls more than one interval past the postponement limit
  for (genvar b = 0; b < NumBanks; b++) begin : g_limit
    `ILO_ASSERT(ref_within_limit, enabled && per_bank |-> (owed_q[b] <= limit + 1'b1))
  end
  `ILO_ASSERT(ref_all_within_limit, enabled && !per_bank |-> (owed_all_q <= limit + 1'b1))
  `ILO_ASSERT(ref_urgent_first, ref_cand_urgent |-> ((ref_pick_hot & ~ref_urgent_cand_q) == '0))
  `ILO_ASSERT(pre_urgent_first, pre_cand_urgent |-> ((pre_pick_hot & ~pre_urgent_cand_q) == '0))
  `ILO_ASSERT(ref_gnt_requested, ref_gnt_i |-> ref_valid_q && !ref_gnt_q)
  `ILO_ASSERT(ref_pre_gnt_requested, ref_pre_gnt_i |-> pre_valid_q && !pre_gnt_q)
  `ILO_ASSERT(ref_no_repeat, ref_gnt_q |=> !ref_valid_q)
  `ILO_ASSERT(ref_pre_no_repeat, pre_gnt_q |=> !pre_valid_q)
  `ILO_ASSERT(owed_back_refresh,
              owed_back_i.valid |-> (owed_back_i.cmd inside {CMD_REFPB, CMD_REFAB}))
  `ILO_ASSERT(ref_hold_urgent_only, ref_hold_i && ref_valid_o |-> ref_urgent_o && !ref_spare_q)
  `ILO_ASSERT(ref_wait_urgent_only, hold_i && ref_gnt_i |-> ref_urgent_o)
  `ILO_ASSERT(ref_pre_wait_urgent_only, hold_i && ref_pre_gnt_i |-> ref_pre_urgent_o)
  `ILO_ASSERT_KNOWN(ref_valid_known, ref_valid_q)
  `ILO_ASSERT_KNOWN(ref_pre_valid_known, pre_valid_q)

  // A refresh request always has a refresh owed
  `ILO_ASSERT(ref_request_owed,
              ref_valid_o && (ref_cmd_o.cmd == CMD_REFPB) |->
              (owed_q[ref_cmd_o.bank[BankIdxW-1:0]] != '0))
  `ILO_ASSERT(ref_all_request_owed,
              ref_valid_o && (ref_cmd_o.cmd == CMD_REFAB) |-> (owed_all_q != '0))

`ifndef SYNTHESIS
  // Our requests keep t_rfc_pb after our REFPB of the same bank and t_rfc_ab
  // after our REFAB (interface specification, Stack rules), whatever the
  // issue stage would grant. Both count from the grant, because a request
  // reaches the PHY one cycle after its own grant at the earliest. A refresh
  // handed back never ran in the stack, so it leaves no spacing behind.
  timer_t [NumBanks-1:0] refpb_left_q;
  logic   [         9:0] refab_left_q;
  logic   [NumBanks-1:0] pre_closed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refpb_left_q <= '0;
      refab_left_q <= '0;
      pre_closed_q <= '0;
    end else begin
      for (int unsigned b = 0; b < NumBanks; b++) begin
        if (ref_gnt_i && (ref_cmd_o.cmd == CMD_REFPB) &&
            (ref_cmd_o.bank[BankIdxW-1:0] == bank_idx_t'(b))) begin
          refpb_left_q[b] <= (timing_i.t_rfc_pb != '0) ? timing_i.t_rfc_pb - 1'b1 : '0;
        end else if (back_ab || (back_pb && (back_bank == bank_idx_t'(b)))) begin
          refpb_left_q[b] <= '0;
        end else if (refpb_left_q[b] != '0) begin
          refpb_left_q[b] <= refpb_left_q[b] - 1'b1;
        end
      end
      if (ref_gnt_i && (ref_cmd_o.cmd == CMD_REFAB)) begin
        refab_left_q <= (timing_i.t_rfc_ab != '0) ? timing_i.t_rfc_ab - 1'b1 : '0;
      end else if (back_ab) begin
        refab_left_q <= '0;
      end else if (refab_left_q != '0) begin
        refab_left_q <= refab_left_q - 1'b1;
      end

      // Banks that our precharge closed and that no activate has opened since
      if (slots_i[SLOT_ACT].valid && (slots_i[SLOT_ACT].cmd == CMD_ACT)) begin
        pre_closed_q[slots_i[SLOT_ACT].bank[BankIdxW-1:0]] <= 1'b0;
      end
      if (ref_pre_gnt_i && (ref_pre_o.cmd == CMD_PREA)) pre_closed_q <= '1;
      if (ref_pre_gnt_i && (ref_pre_o.cmd == CMD_PRE)) begin
        pre_closed_q[ref_pre_o.bank[BankIdxW-1:0]] <= 1'b1;
      end
    end
  end

  `ILO_ASSERT(ref_refpb_spacing,
              ref_valid_o && (ref_cmd_o.cmd == CMD_REFPB) |->
              (refpb_left_q[ref_cmd_o.bank[BankIdxW-1:0]] == '0))
  `ILO_ASSERT(ref_refab_spacing,
              ref_valid_o && (ref_cmd_o.cmd == CMD_REFAB) |-> (refab_left_q == '0))

  // Nor do we precharge a bank again before it has been opened again
  `ILO_ASSERT(ref_pre_once,
              ref_pre_valid_o && (ref_pre_o.cmd == CMD_PRE) |->
              !pre_closed_q[ref_pre_o.bank[BankIdxW-1:0]])
  `ILO_ASSERT(ref_prea_once,
              ref_pre_valid_o && (ref_pre_o.cmd == CMD_PREA) |-> (pre_closed_q != '1))
`endif

endmodule
