// Issue stage of one pseudo-channel: the single point where the retry engine,
// the refresh manager, the PHY sequencer and the three scheduler pickers meet
// and the slot registers are loaded. Requests are granted in a fixed order
// (retry, urgent refresh, sequencer, pickers, non-urgent refresh), each one
// only if its slot is free and it clashes with nothing granted before it in
// the same cycle. Picks arrive legal and clear of the sources ahead of them,
// because the registered pick blocks and the refresh claims already kept them
// out of the pickers, and every other source is granted only when its command
// is legal next cycle and those blocks covered it.
`include "ilo_assert.svh"

module ilo_cmd_issue
  import ilo_pkg::*;
#(
    parameter  int unsigned NUM_SID  = 4,
    localparam int unsigned NumBanks = NUM_SID * BANKS_PER_SID
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    // Scheduler picks
    // verilator lint_off UNUSEDSIGNAL
    // Column commands carry no row, and the issue stage adds valid and parity
    // to the commands of every other source itself.
    input  col_pick_t                     col_pick_i,
    output logic                          col_gnt_o,
    input  act_pick_t                     act_pick_i,
    output logic                          act_gnt_o,
    input  pre_pick_t                     pre_pick_i,
    output logic                          pre_gnt_o,
    // Refresh manager, precharge and refresh
    input  logic                          ref_pre_valid_i,
    input  logic                          ref_pre_urgent_i,
    input  phy_cmd_t                      ref_pre_i,
    output logic                          ref_pre_gnt_o,
    input  logic                          ref_valid_i,
    input  logic                          ref_urgent_i,
    input  phy_cmd_t                      ref_cmd_i,
    output logic                          ref_gnt_o,
    // Holds the refreshes that are not urgent
    input  logic                          ref_wait_i,
    // PHY sequencer
    input  logic                          seq_valid_i,
    input  phy_cmd_t                      seq_cmd_i,
    output logic                          seq_gnt_o,
    // Retry engine
    input  logic                          rty_valid_i,
    input  phy_cmd_t                      rty_cmd_i,
    input  col_issue_t                    rty_col_i,
    output logic                          rty_gnt_o,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                          win_room_i,
    // Training: nothing may reach the PHY, whatever its source
    input  logic                          issue_hold_i,
    // Alert on the pins this cycle, and an alert recovery under way
    input  logic                          alert_i,
    input  logic                          recovery_busy_i,
    // Legal next cycle, the same-bank part from ilo_bank_state
    input  logic           [NumBanks-1:0] bank_act_legal_i,
    input  logic           [NumBanks-1:0] bank_col_legal_i,
    input  logic           [NumBanks-1:0] bank_pre_legal_i,
    input  logic                          bank_prea_legal_i,
    input  logic                          bank_settled_i,
    // and the channel rules from ilo_timing
    input  logic           [NumBanks-1:0] act_legal_i,
    input  logic           [NumBanks-1:0] rd_legal_i,
    input  logic           [NumBanks-1:0] wr_legal_i,
    input  logic           [NumBanks-1:0] refpb_legal_i,
    input  logic                          quiet_legal_i,
    input  logic                          clear_legal_i,
    // Banks that stage one keeps from the pickers for urgent refreshes
    input  logic           [NumBanks-1:0] ref_claim_i,
    // Kinds and stack IDs the pickers must leave to the sources ahead
    output pick_block_t                   block_o,
    // Slot registers and the column command tags
    output phy_cmd_slots_t                slots_o,
    output col_issue_t                    col_issue_o
);

  localparam int BankIdxW = $clog2(NumBanks);
  localparam int SlotIdxW = $clog2(NUM_SLOTS);
  localparam int SidIdxW = (NUM_SID > 1) ? $clog2(NUM_SID) : 1;
  localparam int PhyCmdW = $bits(phy_cmd_t);

  // Requests in grant order
  localparam int unsigned ReqRetry = 0;
  localparam int unsigned ReqRefPreUrgent = 1;
  localparam int unsigned ReqRefUrgent = 2;
  localparam int unsigned ReqSeq = 3;
  localparam int unsigned ReqCol = 4;
  localparam int unsigned ReqAct = 5;
  localparam int unsigned ReqPre = 6;
  localparam int unsigned ReqRefPre = 7;
  localparam int unsigned ReqRef = 8;
  localparam int unsigned NumReq = 9;

  typedef logic [SlotIdxW-1:0] slot_idx_t;
  typedef logic [BankIdxW-1:0] bank_idx_t;

  // A requested command: a phy_cmd_t without valid and parity
  typedef struct packed {
    cmd_e       cmd;
    bank_addr_t bank;
    row_t       row;
    col_t       col;
    mr_addr_t   mr_addr;
    mr_data_t   mr_data;
  } req_cmd_t;

  function automatic slot_idx_t slot_of(cmd_e cmd);
    case (cmd)
      CMD_PRE, CMD_PREA:                      return slot_idx_t'(SLOT_PRE);
      CMD_ACT:                                return slot_idx_t'(SLOT_ACT);
      CMD_RD, CMD_WR:                         return slot_idx_t'(SLOT_COL);
      CMD_NOP, CMD_REFPB, CMD_REFAB, CMD_MRW: return slot_idx_t'(SLOT_MNT);
      default:                                return slot_idx_t'(SLOT_MNT);
    endcase
  endfunction

  function automatic logic is_command(cmd_e cmd);
    return (cmd != CMD_NOP) && (cmd <= CMD_MRW);
  endfunction

  function automatic logic is_col(cmd_e cmd);
    return (cmd == CMD_RD) || (cmd == CMD_WR);
  endfunction

  function automatic logic all_bank(cmd_e cmd);
    return (cmd == CMD_PREA) || (cmd == CMD_REFAB) || (cmd == CMD_MRW);
  endfunction

  function automatic logic is_clear(cmd_e cmd, mr_addr_t mr_addr, mr_data_t mr_data);
    return (cmd == CMD_MRW) && (mr_addr == MR_CLEAR_ADDR) && (mr_data == MR_CLEAR_DATA);
  endfunction

  // Two commands that may not share a cycle
  function automatic logic clash(cmd_e a_cmd, bank_addr_t a_bank, cmd_e b_cmd, bank_addr_t b_bank);
    logic same_slot;
    logic same_bank;
    logic alone;
    logic act_and_ref;
    same_slot = (slot_of(a_cmd) == slot_of(b_cmd));
    same_bank = (a_bank == b_bank);
    alone = all_bank(a_cmd) || all_bank(b_cmd);
    act_and_ref = ((a_cmd == CMD_ACT) && (b_cmd == CMD_REFPB)) ||
                  ((a_cmd == CMD_REFPB) && (b_cmd == CMD_ACT));
    return same_slot || same_bank || alone || (act_and_ref && (a_bank.sid == b_bank.sid));
  endfunction

  // Unused fields go out as zero, and parity covers the rest
  function automatic phy_cmd_t normalize(req_cmd_t cmd);
    phy_cmd_t out;
    out       = '0;
    out.valid = 1'b1;
    out.cmd   = cmd.cmd;
    case (cmd.cmd)
      CMD_PRE, CMD_REFPB: out.bank = cmd.bank;
      CMD_ACT: begin
        out.bank = cmd.bank;
        out.row  = cmd.row;
      end
      CMD_RD, CMD_WR: begin
        out.bank = cmd.bank;
        out.col  = cmd.col;
      end
      CMD_MRW: begin
        out.mr_addr = cmd.mr_addr;
        out.mr_data = cmd.mr_data;
      end
      CMD_NOP, CMD_PREA, CMD_REFAB: ;
      default: ;
    endcase
    out.par = cmd_parity(out);
    return out;
  endfunction

  // Requests as commands
  req_cmd_t [NumReq-1:0] req_cmd;
  logic     [NumReq-1:0] req_valid;
  logic     [NumReq-1:0] req_ready;
  logic     [NumReq-1:0] gnt;

  always_comb begin
    req_cmd                    = '0;

    req_cmd[ReqRetry]          = req_cmd_t'(rty_cmd_i[PhyCmdW-2:1]);
    req_cmd[ReqRefPreUrgent]   = req_cmd_t'(ref_pre_i[PhyCmdW-2:1]);
    req_cmd[ReqRefUrgent]      = req_cmd_t'(ref_cmd_i[PhyCmdW-2:1]);
    req_cmd[ReqSeq]            = req_cmd_t'(seq_cmd_i[PhyCmdW-2:1]);
    req_cmd[ReqRefPre]         = req_cmd_t'(ref_pre_i[PhyCmdW-2:1]);
    req_cmd[ReqRef]            = req_cmd_t'(ref_cmd_i[PhyCmdW-2:1]);

    req_cmd[ReqCol].cmd        = col_pick_i.write ? CMD_WR : CMD_RD;
    req_cmd[ReqCol].bank       = col_pick_i.bank;
    req_cmd[ReqCol].col        = col_pick_i.col;
    req_cmd[ReqAct].cmd        = CMD_ACT;
    req_cmd[ReqAct].bank       = act_pick_i.bank;
    req_cmd[ReqAct].row        = act_pick_i.row;
    req_cmd[ReqPre].cmd        = CMD_PRE;
    req_cmd[ReqPre].bank       = pre_pick_i.bank;

    req_valid                  = '0;
    req_valid[ReqRetry]        = rty_valid_i;
    req_valid[ReqRefPreUrgent] = ref_pre_valid_i && ref_pre_urgent_i;
    req_valid[ReqRefUrgent]    = ref_valid_i && ref_urgent_i;
    req_valid[ReqSeq]          = seq_valid_i && !recovery_busy_i;
    req_valid[ReqCol]          = col_pick_i.valid;
    req_valid[ReqAct]          = act_pick_i.valid;
    req_valid[ReqPre]          = pre_pick_i.valid;
    req_valid[ReqRefPre]       = ref_pre_valid_i && !ref_pre_urgent_i && !ref_wait_i;
    req_valid[ReqRef]          = ref_valid_i && !ref_urgent_i && !ref_wait_i;
  end

  // Bank state and channel rules together
  logic [NumBanks-1:0] act_legal;
  logic [NumBanks-1:0] pre_legal;
  logic [NumBanks-1:0] rd_legal;
  logic [NumBanks-1:0] wr_legal;
  logic [NumBanks-1:0] refpb_legal;
  logic                prea_legal;
  logic                settled_legal;

  assign act_legal     = bank_act_legal_i & act_legal_i;
  assign pre_legal     = bank_pre_legal_i & {NumBanks{quiet_legal_i}};
  assign rd_legal      = bank_col_legal_i & rd_legal_i;
  assign wr_legal      = bank_col_legal_i & wr_legal_i;
  assign refpb_legal   = bank_act_legal_i & refpb_legal_i;
  assign prea_legal    = bank_prea_legal_i && quiet_legal_i;
  assign settled_legal = bank_settled_i && quiet_legal_i;

  // Legal next cycle against every command up to now
  logic      [NumReq-1:0] req_legal;
  slot_idx_t [NumReq-1:0] req_slot;

  always_comb begin
    for (int unsigned r = 0; r < NumReq; r++) begin
      bank_idx_t bank;
      bank = req_cmd[r].bank[BankIdxW-1:0];
      req_slot[r] = slot_of(req_cmd[r].cmd);
      case (req_cmd[r].cmd)
        CMD_PRE:   req_legal[r] = pre_legal[bank];
        CMD_PREA:  req_legal[r] = prea_legal;
        CMD_ACT:   req_legal[r] = act_legal[bank];
        CMD_RD:    req_legal[r] = rd_legal[bank];
        CMD_WR:    req_legal[r] = wr_legal[bank];
        CMD_REFPB: req_legal[r] = refpb_legal[bank];
        CMD_REFAB: req_legal[r] = settled_legal;
        CMD_MRW: begin
          if (is_clear(req_cmd[r].cmd, req_cmd[r].mr_addr, req_cmd[r].mr_data)) begin
            req_legal[r] = clear_legal_i;
          end else begin
            req_legal[r] = settled_legal;
          end
        end
        CMD_NOP:   req_legal[r] = 1'b0;
        default:   req_legal[r] = 1'b0;
      endcase
    end
  end

  // Pick blocks. A source ahead of the pickers that requests anything blocks
  // what it could clash with, whether or not it is granted. The retry engine
  // and the sequencer block every pick, because their next command depends on
  // late bank state. The blocks are registered, so the pickers see the
  // requests of the cycle before, and a source is granted only while the
  // blocks of this cycle cover its request. A new request therefore waits one
  // cycle, and a block outlives its request by one cycle. Urgent refreshes and
  // their precharges are covered on their bank by the refresh claim of the
  // cycle before, from which stage one dropped the bank's candidates.
  logic                urgent_pre;
  logic                urgent_ref;
  logic                urgent_all;
  logic                urgent_refpb;
  logic                all_block_q;
  logic                pre_block_q;
  logic [ NUM_SID-1:0] sid_block_q;
  logic [ NUM_SID-1:0] sid_block_d;
  logic [NumBanks-1:0] claim_q;

  assign urgent_pre = ref_pre_valid_i && ref_pre_urgent_i;
  assign urgent_ref = ref_valid_i && ref_urgent_i;
  assign urgent_refpb = urgent_ref && (ref_cmd_i.cmd == CMD_REFPB);
  assign urgent_all = (urgent_pre && (ref_pre_i.cmd == CMD_PREA)) ||
                      (urgent_ref && (ref_cmd_i.cmd == CMD_REFAB));

  // The activate block of an urgent per-bank refresh keeps its stack ID while
  // urgent per-bank refreshes are requested, because the refresh manager may
  // alternate between two urgent banks of different stack IDs and each must
  // find its own ID blocked. It also keeps a steady stream of activates from
  // holding the refresh off through tRREFD.
  always_comb begin
    sid_block_d = '0;
    if (urgent_refpb) begin
      sid_block_d = sid_block_q;
      sid_block_d[ref_cmd_i.bank.sid[SidIdxW-1:0]] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      all_block_q <= 1'b0;
      pre_block_q <= 1'b0;
      sid_block_q <= '0;
      claim_q     <= '0;
    end else begin
      all_block_q <= rty_valid_i || seq_valid_i || urgent_all;
      pre_block_q <= urgent_pre;
      sid_block_q <= sid_block_d;
      claim_q     <= ref_claim_i;
    end
  end

  always_comb begin
    block_o         = '0;
    block_o.col     = all_block_q || !win_room_i;
    block_o.act     = all_block_q;
    block_o.pre     = all_block_q || pre_block_q;
    block_o.act_sid[NUM_SID-1:0] = sid_block_q;
  end

  // Requests the blocks of this cycle cover. The bits of the picks are unused.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NumReq-1:0] covered;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    bank_idx_t pre_bank;
    bank_idx_t ref_bank;
    pre_bank = ref_pre_i.bank[BankIdxW-1:0];
    ref_bank = ref_cmd_i.bank[BankIdxW-1:0];
    covered = '1;
    covered[ReqRetry] = all_block_q;
    covered[ReqSeq] = all_block_q;
    if (ref_pre_i.cmd == CMD_PREA) covered[ReqRefPreUrgent] = all_block_q;
    else covered[ReqRefPreUrgent] = pre_block_q && claim_q[pre_bank];
    if (ref_cmd_i.cmd == CMD_REFAB) covered[ReqRefUrgent] = all_block_q;
    else covered[ReqRefUrgent] = claim_q[ref_bank] && sid_block_q[ref_cmd_i.bank.sid[SidIdxW-1:0]];
  end

  // Picks are legal by construction, every other source is checked here.
  // Column and maintenance commands need room in the command window, except
  // those of the retry engine, whose replays keep their own rows and whose
  // clearing writes take none.
  for (genvar r = 0; r < NumReq; r++) begin : g_req
    if ((r == ReqCol) || (r == ReqAct) || (r == ReqPre)) begin : g_pick
      assign req_ready[r] = req_valid[r];
    end else begin : g_checked
      logic room;

      assign room = win_room_i || (req_slot[r] < slot_idx_t'(SLOT_COL)) || (r == ReqRetry);
      assign req_ready[r] = req_valid[r] && is_command(req_cmd[r].cmd) && req_legal[r] && room &&
          covered[r];
    end
  end

  // Clashes between every pair of requests
  logic [NumReq-1:0][NumReq-1:0] clashes;

  always_comb begin
    clashes = '0;
    for (int unsigned r = 0; r < NumReq; r++) begin
      for (int unsigned q = 0; q < r; q++) begin
        clashes[r][q] = clash(req_cmd[r].cmd, req_cmd[r].bank, req_cmd[q].cmd, req_cmd[q].bank);
      end
    end
  end

  // Grant in order against everything granted before. Picks skip the clash
  // check, which the blocks make redundant, and the assertions below hold
  // them to it.
  always_comb begin
    gnt = '0;
    for (int unsigned r = 0; r < NumReq; r++) begin
      gnt[r] = req_ready[r] && !issue_hold_i;
      if ((r != ReqCol) && (r != ReqAct) && (r != ReqPre)) begin
        for (int unsigned q = 0; q < r; q++) begin
          if (gnt[q] && clashes[r][q]) gnt[r] = 1'b0;
        end
      end
    end
  end

  // A refresh, its precharge or a sequencer command granted in the cycle of an
  // alert would reach the stack after the alert, so it is dropped here, at the
  // slot register, and its source sees no grant. The alert comes straight
  // from the pins, so it must not reach the grant order, the pick blocks or
  // the picks behind them. From the next cycle the recovery keeps the sequencer out
  // until its replays are done, because the sequencer knows nothing of the
  // commands the stack dropped or of the banks the recovery closed.
  logic [NumReq-1:0] gnt_slot;

  always_comb begin
    gnt_slot = gnt;
    if (alert_i) begin
      gnt_slot[ReqRefPreUrgent] = 1'b0;
      gnt_slot[ReqRefUrgent]    = 1'b0;
      gnt_slot[ReqSeq]          = 1'b0;
      gnt_slot[ReqRefPre]       = 1'b0;
      gnt_slot[ReqRef]          = 1'b0;
    end
  end

  assign rty_gnt_o     = gnt[ReqRetry];
  assign ref_pre_gnt_o = gnt_slot[ReqRefPreUrgent] || gnt_slot[ReqRefPre];
  assign ref_gnt_o     = gnt_slot[ReqRefUrgent] || gnt_slot[ReqRef];
  assign seq_gnt_o     = gnt_slot[ReqSeq];
  assign col_gnt_o     = gnt[ReqCol];
  assign act_gnt_o     = gnt[ReqAct];
  assign pre_gnt_o     = gnt[ReqPre];

  // Next slot contents
  phy_cmd_slots_t slots_d;
  phy_cmd_slots_t slots_q;
  col_issue_t     col_issue_d;
  col_issue_t     col_issue_q;

  always_comb begin
    slots_d = '0;
    for (int unsigned r = 0; r < NumReq; r++) begin
      if (gnt_slot[r]) slots_d[req_slot[r]] = normalize(req_cmd[r]);
    end
  end

  // Only commands with a queue tag reach the data paths
  always_comb begin
    col_issue_d = '0;
    if (gnt[ReqCol]) begin
      col_issue_d.valid  = 1'b1;
      col_issue_d.write  = col_pick_i.write;
      col_issue_d.rd     = col_pick_i.rd;
      col_issue_d.wr     = col_pick_i.wr;
      col_issue_d.poison = col_pick_i.poison;
    end else if (gnt[ReqRetry] && is_col(rty_cmd_i.cmd)) begin
      col_issue_d = rty_col_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slots_q     <= '0;
      col_issue_q <= '0;
    end else begin
      slots_q     <= slots_d;
      col_issue_q <= col_issue_d;
    end
  end

  assign slots_o     = slots_q;
  assign col_issue_o = col_issue_q;

  // Legality of each slot's command when it was granted
  logic [NUM_SLOTS-1:0] slot_legal_d;

  always_comb begin
    slot_legal_d = '0;
    for (int unsigned r = 0; r < NumReq; r++) begin
      if (gnt[r]) slot_legal_d[req_slot[r]] = req_legal[r];
    end
  end

  // Slot classes
  `ILO_ASSERT(slot_pre_class,
              slots_q[SLOT_PRE].valid |-> (slots_q[SLOT_PRE].cmd inside {CMD_PRE, CMD_PREA}))
  `ILO_ASSERT(slot_act_class, slots_q[SLOT_ACT].valid |-> (slots_q[SLOT_ACT].cmd == CMD_ACT))
  `ILO_ASSERT(slot_col_class,
              slots_q[SLOT_COL].valid |-> (slots_q[SLOT_COL].cmd inside {CMD_RD, CMD_WR}))
  `ILO_ASSERT(
      slot_mnt_class,
      slots_q[SLOT_MNT].valid |-> (slots_q[SLOT_MNT].cmd inside {CMD_REFPB, CMD_REFAB, CMD_MRW}))

  // Parity and stack ID range of every slot
  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_slot_check
    `ILO_ASSERT(slot_parity, slots_q[s].valid |-> (slots_q[s].par == cmd_parity(slots_q[s])))
    `ILO_ASSERT(slot_sid_range, slots_q[s].valid |-> (32'(slots_q[s].bank.sid) < NUM_SID))
    `ILO_ASSERT(slot_legal, slots_q[s].valid |-> $past(slot_legal_d[s]))
    `ILO_ASSERT_KNOWN(slot_valid_known, slots_q[s].valid)
  end

  // One command per bank, all-bank commands alone, tRREFD inside a cycle
  for (genvar a = 0; a < NUM_SLOTS; a++) begin : g_pair
    for (genvar b = a + 1; b < NUM_SLOTS; b++) begin : g_with
      logic both_valid;
      logic compatible;

      assign both_valid = slots_q[a].valid && slots_q[b].valid;
      assign compatible = !clash(slots_q[a].cmd, slots_q[a].bank, slots_q[b].cmd, slots_q[b].bank);

      `ILO_ASSERT(slots_compatible, both_valid |-> compatible)
    end
  end

  // Picks honour the blocks and meet no granted request ahead of them
  logic [NumReq-1:0] pick_clash;

  always_comb begin
    pick_clash = '0;
    for (int unsigned r = ReqCol; r <= ReqPre; r++) begin
      for (int unsigned q = 0; q < r; q++) begin
        if (gnt[r] && gnt[q] && clashes[r][q]) pick_clash[r] = 1'b1;
      end
    end
  end

  `ILO_ASSERT(picks_clash_free, pick_clash == '0)
  `ILO_ASSERT(col_pick_unblocked,
              col_pick_i.valid |-> !block_o.col && !claim_q[col_pick_i.bank[BankIdxW-1:0]])
  `ILO_ASSERT(
      act_pick_unblocked,
      act_pick_i.valid |-> !block_o.act && !claim_q[act_pick_i.bank[BankIdxW-1:0]] && !sid_block_q[act_pick_i.bank.sid[SidIdxW-1:0]])
  `ILO_ASSERT(pre_pick_unblocked,
              pre_pick_i.valid |-> !block_o.pre && !claim_q[pre_pick_i.bank[BankIdxW-1:0]])

  `ILO_ASSERT(col_issue_aligned, col_issue_q.valid |-> slots_q[SLOT_COL].valid)
  `ILO_ASSERT(col_issue_kind,
              col_issue_q.valid |-> (col_issue_q.write == (slots_q[SLOT_COL].cmd == CMD_WR)))
  // The sequencer may withdraw a command that was never granted, but changes
  // it only after an alert
  `ILO_ASSERT(seq_cmd_held,
              $past(seq_valid_i && !seq_gnt_o && !alert_i) && seq_valid_i |-> $stable(seq_cmd_i))
  `ILO_ASSERT(seq_not_in_recovery, seq_gnt_o |-> !alert_i && !recovery_busy_i)
  `ILO_ASSERT(hold_empties_slots, $past(issue_hold_i) |-> (slots_q == '0))
  `ILO_ASSERT(
      no_refresh_after_alert,
      $past(alert_i)
      |-> !(slots_q[SLOT_MNT].valid && (slots_q[SLOT_MNT].cmd inside {CMD_REFPB, CMD_REFAB})))
  `ILO_ASSERT(seq_cmd_class, seq_valid_i |-> is_command(seq_cmd_i.cmd))
  `ILO_ASSERT(rty_cmd_class, rty_valid_i |-> is_command(rty_cmd_i.cmd))
  `ILO_ASSERT(ref_pre_class, ref_pre_valid_i |-> (ref_pre_i.cmd inside {CMD_PRE, CMD_PREA}))
  `ILO_ASSERT(ref_cmd_class, ref_valid_i |-> (ref_cmd_i.cmd inside {CMD_REFPB, CMD_REFAB}))
  `ILO_ASSERT(ref_wait_urgent_only, ref_wait_i && ref_gnt_o |-> ref_urgent_i)
  `ILO_ASSERT(ref_pre_wait_urgent_only, ref_wait_i && ref_pre_gnt_o |-> ref_pre_urgent_i)

endmodule
