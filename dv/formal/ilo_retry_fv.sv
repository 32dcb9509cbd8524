// Formal harness of ilo_retry: a stack that drops a failing command and
// everything after it until the clearing write, a picker that issues column
// commands to two banks, and two column commands followed by their tags
module ilo_retry_fv
  import ilo_pkg::*;
  import ilo_retry_pkg::*;
#(
    parameter int unsigned NUM_SID   = 1,
    parameter int unsigned WIN_DEPTH = 48
) (
    input logic       clk_i,
    input logic       rst_ni,
    // Picker: one command per cycle while the engine lets it
    input logic       pick_valid_i,
    input logic [1:0] pick_kind_i,
    input logic       pick_bank_i,
    input logic       pick_row_i,
    input logic       pick_write_i,
    // Stack: fail the command in this slot
    input logic       fail_i,
    input logic [1:0] fail_slot_i,
    // Column commands to follow
    input logic       watch_first_i,
    input logic       watch_second_i
);

  localparam int unsigned NumBanks = NUM_SID * BANKS_PER_SID;
  localparam int unsigned SeqW = 5;
  localparam int unsigned ListW = 2;
  localparam int unsigned ListDepth = 2 ** ListW;
  localparam int unsigned WaitW = 7;

  // Formal runs start in reset
`ifdef FORMAL
  logic started_q = 1'b0;
  always_ff @(posedge clk_i) started_q <= 1'b1;
  always_comb if (!started_q) assume (!rst_ni);
`endif

  typedef enum logic [1:0] {
    PICK_PRE = 2'd0,
    PICK_ACT = 2'd1,
    PICK_COL = 2'd2
  } pick_e;

  // Every spacing at one cycle and the alert and write-parity latencies at
  // one cycle, so that a whole recovery fits in the depth of the proof
  timing_cfg_t timing;

  always_comb begin
    timing           = '0;
    timing.t_rcd     = 8'd1;
    timing.t_rp      = 8'd1;
    timing.t_ras     = 8'd1;
    timing.t_rc      = 8'd1;
    timing.t_rtp     = 8'd1;
    timing.t_wr      = 8'd1;
    timing.t_ccd_s   = 8'd1;
    timing.t_ccd_l   = 8'd1;
    timing.t_rrd_s   = 8'd1;
    timing.t_rrd_l   = 8'd1;
    timing.t_faw     = 8'd1;
    timing.t_wtr_s   = 8'd1;
    timing.t_wtr_l   = 8'd1;
    timing.t_rtw     = 8'd1;
    timing.t_rfc_pb  = 8'd1;
    timing.t_rfc_ab  = 10'd1;
    timing.t_rrefd   = 8'd1;
    timing.t_mrd     = 8'd1;
    timing.t_refi    = 16'd1560;
    timing.rl        = 5'd2;
    timing.wl        = 5'd2;
    timing.alert_lat = 5'd1;
    timing.wpe_lat   = 5'd1;
  end

  // Controller's bank state, from the slot registers, and the state after
  // the commands now in them, against which the issue stage checks a grant
  phy_cmd_slots_t      slots_q;
  col_issue_t          col_issue_q;
  logic [1:0]          open_q;
  logic [1:0]          row_q;
  logic [1:0]          open_next;
  logic [1:0]          row_next;
  logic [NumBanks-1:0] bank_open;
  row_t [NumBanks-1:0] bank_row;
  logic [NumBanks-1:0] act_legal;
  logic [NumBanks-1:0] col_legal;

  always_comb begin
    open_next = open_q;
    row_next  = row_q;
    if (slots_q[SLOT_PRE].valid) begin
      if (slots_q[SLOT_PRE].cmd == CMD_PREA) open_next = '0;
      else open_next[slots_q[SLOT_PRE].bank[0]] = 1'b0;
    end
    if (slots_q[SLOT_ACT].valid) begin
      open_next[slots_q[SLOT_ACT].bank[0]] = 1'b1;
      row_next[slots_q[SLOT_ACT].bank[0]]  = slots_q[SLOT_ACT].row[0];
    end
  end

  always_comb begin
    bank_open = '0;
    bank_row  = '0;
    act_legal = '1;
    col_legal = '0;
    for (int unsigned b = 0; b < 2; b++) begin
      bank_open[b] = open_q[b];
      bank_row[b]  = row_t'(row_q[b]);
      act_legal[b] = !open_next[b];
      col_legal[b] = open_next[b];
    end
  end

  wr_confirm_t wr_confirm;
  logic        win_room;
  logic        win_empty;
  logic        busy;
  logic        ref_wait;
  logic        fatal;
  cmd_event_t  cmd_event;
  wr_tag_t     wpe_entry;
  logic        owed_hit;
  logic        rty_valid;
  phy_cmd_t    rty_cmd;
  col_issue_t  rty_col;
  logic        recovery_block;
  phy_cmd_t    owed_back;
  logic [NumBanks-1:0] ref_cancel;
  logic        refab_cancel;
  phy_alert_t  alert_q;
  logic        rty_grant;

  ilo_retry #(
      .NUM_SID  (NUM_SID),
      .WIN_DEPTH(WIN_DEPTH)
  ) u_dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .timing_i        (timing),
      .alert_fatal_i   (4'd0),
      .slots_i         (slots_q),
      .col_issue_i     (col_issue_q),
      .bank_open_i     (bank_open),
      .bank_row_i      (bank_row),
      .phy_alert_i     (alert_q),
      .alert_enable_i  (1'b1),
      .phy_wpe_i       (1'b0),
      .wr_confirm_o    (wr_confirm),
      .win_room_o      (win_room),
      .win_empty_o     (win_empty),
      .busy_o          (busy),
      .ref_wait_o      (ref_wait),
      .fatal_o         (fatal),
      .cmd_event_o     (cmd_event),
      .wpe_entry_o     (wpe_entry),
      .wpe_line_i      ('0),
      .owed_query_i    ('0),
      .owed_hit_o      (owed_hit),
      .bank_act_legal_i(act_legal),
      .bank_col_legal_i(col_legal),
      .act_legal_i     ('1),
      .rd_legal_i      ('1),
      .wr_legal_i      ('1),
      .rty_valid_o     (rty_valid),
      .rty_cmd_o       (rty_cmd),
      .rty_col_o       (rty_col),
      .rty_gnt_i       (rty_grant),
      .recovery_block_o(recovery_block),
      .owed_back_o     (owed_back),
      .ref_cancel_o    (ref_cancel),
      .refab_cancel_o  (refab_cancel)
  );

  // The retry engine goes first at the issue stage, so its request is
  // granted whenever the bank state allows it, and with every spacing at one
  // cycle the timers allow it too. Like the issue stage, we check the bank
  // state after the commands in the slot registers, which the bank state
  // that the engine reads does not have yet.
  logic rty_bank;
  logic rty_legal;

  assign rty_bank = rty_cmd.bank[0];

  always_comb begin
    rty_legal = rty_cmd.bank[BANK_W-1:1] == '0 || rty_cmd.cmd inside {CMD_PREA, CMD_MRW};
    case (rty_cmd.cmd)
      CMD_PRE:  rty_legal = rty_legal && open_next[rty_bank];
      CMD_ACT:  rty_legal = rty_legal && !open_next[rty_bank];
      // A replayed column command carries no row. The issue stage checks
      // only that its bank is open, and the engine compares the row itself.
      CMD_RD, CMD_WR: rty_legal = rty_legal && open_next[rty_bank];
      CMD_PREA, CMD_MRW: ;
      default:  rty_legal = 1'b0;
    endcase
  end

  assign rty_grant = rty_valid && rty_legal;

  // Picker commands, held while the engine is busy or requests
  logic    pick;
  logic    pick_ok;
  logic [SeqW-1:0] seq_q;
  phy_cmd_t pick_cmd;

  always_comb begin
    pick_cmd      = '0;
    pick_cmd.valid = 1'b1;
    pick_cmd.bank = bank_addr_t'(pick_bank_i);
    case (pick_e'(pick_kind_i))
      PICK_PRE: pick_cmd.cmd = CMD_PRE;
      PICK_ACT: begin
        pick_cmd.cmd = CMD_ACT;
        pick_cmd.row = row_t'(pick_row_i);
      end
      default: begin
        pick_cmd.cmd = pick_write_i ? CMD_WR : CMD_RD;
        pick_cmd.row = row_t'(row_next[pick_bank_i]);
      end
    endcase
    pick_cmd.par = cmd_parity(pick_cmd);
    case (pick_e'(pick_kind_i))
      PICK_PRE: pick_ok = open_next[pick_bank_i];
      PICK_ACT: pick_ok = !open_next[pick_bank_i];
      PICK_COL: pick_ok = open_next[pick_bank_i] && win_room;
      default:  pick_ok = 1'b0;
    endcase
  end

  assign pick = pick_valid_i && pick_ok && !busy && !rty_valid;


  // The two followed commands carry a mark in the reorder-slot field of their
  // tag, which a replay keeps, because sequence numbers wrap
  logic [1:0] chosen_q;
  logic [1:0] mark;

  always_comb begin
    mark = 2'd0;
    if (chosen_q == 2'd0 && watch_first_i) mark = 2'd1;
    else if (chosen_q == 2'd1 && watch_second_i) mark = 2'd2;
  end

  // Slot registers and the column tag beside them
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slots_q     <= '0;
      col_issue_q <= '0;
      seq_q       <= '0;
    end else begin
      phy_cmd_t   cmd;
      col_issue_t tag;
      slots_q     <= '0;
      col_issue_q <= '0;
      cmd = '0;
      tag = '0;
      if (rty_grant) begin
        cmd = rty_cmd;
        if (rty_cmd.cmd inside {CMD_RD, CMD_WR}) tag = rty_col;
      end else if (pick) begin
        cmd = pick_cmd;
        if (pick_e'(pick_kind_i) == PICK_COL) begin
          tag.valid    = 1'b1;
          tag.write    = pick_write_i;
          tag.rd.entry = rd_tag_t'(seq_q);
          tag.rd.dest  = DEST_AXI;
          tag.rd.rob   = rob_tag_t'(mark);
          tag.wr       = wr_tag_t'(seq_q);
          seq_q       <= seq_q + 1'b1;
        end
      end
      // Column commands leave the issue stage without their row
      if (cmd.cmd inside {CMD_RD, CMD_WR}) cmd.row = '0;
      cmd.par = cmd_parity(cmd);
      case (cmd.cmd)
        CMD_PRE, CMD_PREA: slots_q[SLOT_PRE] <= cmd;
        CMD_ACT:           slots_q[SLOT_ACT] <= cmd;
        CMD_RD, CMD_WR:    slots_q[SLOT_COL] <= cmd;
        CMD_REFPB, CMD_REFAB, CMD_MRW: slots_q[SLOT_MNT] <= cmd;
        default: ;
      endcase
      col_issue_q <= tag;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= '0;
      row_q  <= '0;
    end else begin
      open_q <= open_next;
      row_q  <= row_next;
    end
  end

  // Stack: a failing command and every later one are dropped until a good
  // clearing write, and the alert names the failing slot one cycle later
  logic                 error_q;
  logic [NUM_SLOTS-1:0] executed;
  logic [NUM_SLOTS-1:0] dropped;
  logic                 failing;
  logic                 error;

  always_comb begin
    error    = error_q;
    executed = '0;
    dropped  = '0;
    failing  = 1'b0;
    for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
      if (slots_q[s].valid) begin
        if (fail_i && fail_slot_i == 2'(s) && (!error || (slots_q[s].cmd == CMD_MRW
                                                          && slots_q[s].mr_addr == MR_CLEAR_ADDR
                                                          && slots_q[s].mr_data == MR_CLEAR_DATA))) begin
          dropped[s] = 1'b1;
          failing    = 1'b1;
          error      = 1'b1;
        end else if (error) begin
          dropped[s] = 1'b1;
          if (slots_q[s].cmd == CMD_MRW && slots_q[s].mr_addr == MR_CLEAR_ADDR
              && slots_q[s].mr_data == MR_CLEAR_DATA) begin
            dropped[s]  = 1'b0;
            executed[s] = 1'b1;
            error       = 1'b0;
          end
        end else begin
          executed[s] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_q <= 1'b0;
      alert_q <= '0;
    end else begin
      error_q <= error;
      alert_q.valid <= failing;
      alert_q.slot  <= failing ? fail_slot_i : '0;
    end
  end

  // A failure only where a command is
  ret_env_fail: assume property (@(posedge clk_i) disable iff (!rst_ni)
                                (!fail_i || slots_q[fail_slot_i].valid));

  // Two picker column commands, the first issued before the second
  logic col_pick;

  assign col_pick = pick && pick_e'(pick_kind_i) == PICK_COL && !rty_grant;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) chosen_q <= '0;
    else if (col_pick && mark != 2'd0) chosen_q <= mark;
  end

  // Executions and drops of the two commands
  logic       col_first;
  logic       col_second;
  logic [1:0] first_runs_q;
  logic [1:0] second_runs_q;
  logic       first_owed_q;
  logic       second_owed_q;

  assign col_first  = slots_q[SLOT_COL].valid && col_issue_q.rd.rob == rob_tag_t'(1);
  assign col_second = slots_q[SLOT_COL].valid && col_issue_q.rd.rob == rob_tag_t'(2);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_runs_q  <= '0;
      second_runs_q <= '0;
      first_owed_q  <= 1'b0;
      second_owed_q <= 1'b0;
    end else begin
      if (col_first && executed[SLOT_COL]) begin
        first_runs_q <= first_runs_q + (first_runs_q != 2'd3 ? 2'd1 : 2'd0);
        first_owed_q <= 1'b0;
      end
      if (col_first && dropped[SLOT_COL]) first_owed_q <= 1'b1;
      if (col_second && executed[SLOT_COL]) begin
        second_runs_q <= second_runs_q + (second_runs_q != 2'd3 ? 2'd1 : 2'd0);
        second_owed_q <= 1'b0;
      end
      if (col_second && dropped[SLOT_COL]) second_owed_q <= 1'b1;
    end
  end

  // Cycles since the last failure. A command dropped in the cycles after
  // the failure is counted from the failure too.
  logic [WaitW-1:0] fail_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fail_wait_q <= '0;
    end else if (failing) begin
      fail_wait_q <= '0;
    end else if (fail_wait_q != '1) begin
      fail_wait_q <= fail_wait_q + 1'b1;
    end
  end

  // The last four picker column commands by sequence number: their bank,
  // the row they need, and whether the stack owes them. A replay keeps its
  // sequence number in the tag. One failure drops at most the three picks on
  // the PHY before the engine holds the picker, which stays held until
  // nothing is owed, so four picks hold every owed command (ret_rank_list
  // proves that the owed ones are among the last three).
  logic [ListDepth-1:0] list_owed_q;
  logic [ListDepth-1:0] list_owed;
  logic [ListDepth-1:0] list_bank_q;
  logic [ListDepth-1:0] list_row_q;
  logic [ListW-1:0] first_seq_q;
  logic [ListW-1:0] col_seq;
  logic [ListW-1:0] pick_seq;

  assign col_seq  = col_issue_q.rd.entry[ListW-1:0];
  assign pick_seq = seq_q[ListW-1:0];

  always_comb begin
    list_owed = list_owed_q;
    if (slots_q[SLOT_COL].valid && dropped[SLOT_COL]) list_owed[col_seq] = 1'b1;
    if (slots_q[SLOT_COL].valid && executed[SLOT_COL]) list_owed[col_seq] = 1'b0;
    if (col_pick) list_owed[pick_seq] = 1'b0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      list_owed_q <= '0;
      list_bank_q <= '0;
      list_row_q  <= '0;
      first_seq_q <= '0;
    end else begin
      list_owed_q <= list_owed;
      if (col_pick) begin
        list_bank_q[pick_seq] <= pick_bank_i;
        list_row_q[pick_seq]  <= row_next[pick_bank_i];
        if (mark == 2'd1) first_seq_q <= pick_seq;
      end
    end
  end

  // Replay limit of the first command, from the replay rule of the interface
  // specification (Error recovery, Alert recovery) with every spacing at one
  // cycle. After the last failure in cycle F the alert is on the pins in
  // F + 1, the clearing write on the PHY in F + 4 (three cycles after the
  // alert, retry engine document, Tests) and the precharge-all in F + 5. The
  // owed column commands then go out oldest first with one request per
  // cycle: one cycle for a command whose row an older replay has opened, two
  // for an activate and the command, three for a precharge, an activate and
  // the command where an older replay left its bank on another row. So the
  // first command is due in F + 5 plus the cost of every owed command up to
  // and including it, and it is late once the wait reaches 5 plus that cost.
  localparam int unsigned ReplayBase = 5;

  // Cost of the owed commands up to and including the first command, oldest
  // first, from a bank state: each bank open or closed, and its open row
  function automatic logic [WaitW-1:0] owed_cost(logic [ListDepth-1:0] owed,
                                                 logic [ListDepth-1:0] bank,
                                                 logic [ListDepth-1:0] bank_row,
                                                 logic [ListW-1:0] first,
                                                 logic [ListW-1:0] next,
                                                 logic [1:0] open,
                                                 logic [1:0] open_row);
    logic [WaitW-1:0] cost;
    logic [1:0]       seen;
    logic [1:0]       last_row;
    logic [ListW-1:0] younger;
    logic [ListW-1:0] seq;
    cost     = '0;
    seen     = open;
    last_row = open_row;
    // Picks after the first command are younger and never ahead of it
    younger  = next - first - 1'b1;
    for (int k = ListDepth - 1; k >= 0; k--) begin
      seq = first - ListW'(k);
      if (32'(k) + 32'(younger) < ListDepth && owed[seq]) begin
        if (!seen[bank[seq]]) cost = cost + WaitW'(2);
        else if (last_row[bank[seq]] == bank_row[seq]) cost = cost + WaitW'(1);
        else cost = cost + WaitW'(3);
        seen[bank[seq]]     = 1'b1;
        last_row[bank[seq]] = bank_row[seq];
      end
    end
    return cost;
  endfunction

  logic [WaitW-1:0] replay_cost;
  logic [WaitW-1:0] replay_limit_q;

  // With every bank closed, as after the precharge-all
  assign replay_cost = owed_cost(list_owed, list_bank_q, list_row_q, first_seq_q, pick_seq, '0, '0);

  // The owed set is complete once the stack has seen the clearing write,
  // and nothing runs while it is in its error state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) replay_limit_q <= '0;
    else if (failing || error_q) replay_limit_q <= WaitW'(ReplayBase) + replay_cost;
  end

  // The stack runs each column command at most once, so an executed command
  // is never replayed and a replay never runs twice
  ret_once: assert property (@(posedge clk_i) disable iff (!rst_ni)
                             (first_runs_q <= 2'd1 && second_runs_q <= 2'd1));

  // The younger command never runs while the older one is owed
  ret_order: assert property (@(posedge clk_i) disable iff (!rst_ni)
                              (!(col_second && executed[SLOT_COL] && first_owed_q)));

  // An owed command is replayed within the limit once the failures stop
  ret_replay: assert property (@(posedge clk_i) disable iff (!rst_ni)
                               (!first_owed_q || fail_wait_q < replay_limit_q));

  // Invariants over the state of the retry engine, proved with the
  // properties so that they are inductive: the window is a ring of valid
  // rows, each followed command has at most one row, the older one first,
  // the window owes a followed command only while the stack does, and an
  // alert on its way marks a followed command only if the stack dropped it
  localparam int unsigned PtrW = $clog2(WIN_DEPTH);
  localparam int unsigned CountW = $clog2(WIN_DEPTH + 1);
  localparam int unsigned AgeW = 3;

  typedef logic [PtrW-1:0] ptr_t;

  // Recovery states of ilo_retry (its rty_state_e)
  localparam logic [2:0] StateIdle = 3'd0;
  localparam logic [2:0] StateClear = 3'd1;
  localparam logic [2:0] StatePrea = 3'd2;
  localparam logic [2:0] StateReplay = 3'd3;

  // Cycles since each followed command was last on the PHY
  logic [1:0]           seen_q;
  logic [1:0][AgeW-1:0] age_q;
  logic [1:0]           on_phy;
  logic [1:0]           owed;
  logic [1:0][1:0]      runs;

  assign on_phy = {col_second, col_first};
  assign owed   = {second_owed_q, first_owed_q};
  assign runs   = {second_runs_q, first_runs_q};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_q <= '0;
      age_q  <= '0;
    end else begin
      for (int unsigned m = 0; m < 2; m++) begin
        if (on_phy[m]) begin
          seen_q[m] <= 1'b1;
          age_q[m]  <= AgeW'(1);
        end else if (age_q[m] != '1) begin
          age_q[m] <= age_q[m] + 1'b1;
        end
      end
    end
  end

  // Rows of the window and those of the followed commands
  logic [WIN_DEPTH-1:0]  row_valid;
  logic [WIN_DEPTH-1:0]  col_valid;
  logic [WIN_DEPTH-1:0]  col_owed;
  logic [WIN_DEPTH-1:0]  col_old;
  ptr_t                  head;
  ptr_t                  tail;
  logic [CountW-1:0]     count;
  stamp_t                now;
  logic [1:0]            here;
  ptr_t [1:0]            row;
  logic [1:0][CountW-1:0] offset;
  logic [1:0]            live;
  logic [1:0]            replaying;
  stamp_t [1:0]          row_age;
  logic                  window_ok;
  logic                  rows_ok;

  assign row_valid = u_dut.u_window.row_valid_q;
  assign col_valid = u_dut.u_window.col_valid_q;
  assign col_owed  = u_dut.u_window.col_owed;
  assign col_old   = u_dut.u_window.col_old;
  assign head      = u_dut.u_window.head_q;
  assign tail      = u_dut.u_window.tail_q;
  assign count     = u_dut.u_window.count_q;
  assign now       = u_dut.u_window.now_q;

  function automatic logic [CountW-1:0] row_offset(ptr_t index, ptr_t first);
    return (index >= first) ? CountW'(index - first) : CountW'(32'(index) + WIN_DEPTH - 32'(first));
  endfunction

  always_comb begin
    int unsigned copies [2];
    window_ok = 32'(head) < WIN_DEPTH && 32'(tail) < WIN_DEPTH && 32'(count) <= WIN_DEPTH
                && (32'(head) + 32'(count)) % WIN_DEPTH == 32'(tail)
                && u_dut.u_window.mnt_owed_q == '0
                && u_dut.u_window.room_q == (32'(count) < WIN_DEPTH - u_dut.u_window.Reserve);
    rows_ok   = 1'b1;
    here      = '0;
    row       = '0;
    copies    = '{0, 0};
    for (int unsigned i = 0; i < WIN_DEPTH; i++) begin
      if (row_valid[i] != (row_offset(ptr_t'(i), head) < count)) window_ok = 1'b0;
      if ((col_valid[i] || u_dut.u_window.mnt_valid_q[i]) && !row_valid[i]) window_ok = 1'b0;
      if (col_owed[i] && !col_valid[i]) window_ok = 1'b0;
      if (col_valid[i] && !(u_dut.u_window.rows_q[i].col_cmd.cmd inside {CMD_RD, CMD_WR}
                            && u_dut.u_window.rows_q[i].col_cmd.bank[BANK_W-1:1] == '0))
        window_ok = 1'b0;
      // Clearing writes, the only maintenance commands here, take no row
      if (u_dut.u_window.mnt_valid_q[i]) window_ok = 1'b0;
      if (row_valid[i] && col_valid[i]) begin
        for (int unsigned m = 0; m < 2; m++) begin
          if (u_dut.u_window.rows_q[i].col_tag.rd.rob == rob_tag_t'(m + 1)) begin
            here[m] = 1'b1;
            row[m]  = ptr_t'(i);
            copies[m]++;
          end
        end
        if (u_dut.u_window.rows_q[i].col_tag.rd.rob > rob_tag_t'(chosen_q)) rows_ok = 1'b0;
      end
    end
    for (int unsigned m = 0; m < 2; m++) begin
      if (copies[m] > 1) rows_ok = 1'b0;
      offset[m]    = row_offset(row[m], head);
      live[m]      = here[m] && !col_old[row[m]];
      replaying[m] = here[m] && u_dut.rep_col_q && u_dut.rep_ptr_q == row[m];
      // The window restamps a replayed row in the cycle after its replay and
      // reads it as age zero until then
      row_age[m]   = replaying[m] ? '0 : now - u_dut.u_window.rows_q[row[m]].col_stamp;
    end
    // The older command's row comes first
    if (here[0] && here[1] && offset[0] >= offset[1]) rows_ok = 1'b0;
    // A command on the PHY for the first time has no row yet
    if (on_phy[0] && !u_dut.rep_col_q && (here[0] || seen_q[0])) rows_ok = 1'b0;
    if (on_phy[1] && !u_dut.rep_col_q && (here[1] || seen_q[1] || !seen_q[0])) rows_ok = 1'b0;
    if (chosen_q == 2'd3) rows_ok = 1'b0;
    for (int unsigned m = 0; m < 2; m++) begin
      if (32'(chosen_q) > m && !seen_q[m] && !on_phy[m]) rows_ok = 1'b0;
    end
  end

  // The window against the stack for each followed command
  logic [1:0] covered;
  logic [1:0] owed_bad;

  // Reads are live for three cycles and writes for four, which is WL plus
  // the margin of the window
  logic [1:0][AgeW-1:0] live_age;

  always_comb begin
    for (int unsigned m = 0; m < 2; m++) begin
      live_age[m] = (u_dut.u_window.rows_q[row[m]].col_cmd.cmd == CMD_WR) ? AgeW'(4) : AgeW'(3);
      // An alert on its way covers the command's last cycle on the PHY
      covered[m] = seen_q[m] && ((alert_q.valid && age_q[m] == AgeW'(1)
                                  && alert_q.slot <= 2'(SLOT_COL))
                                 || (u_dut.alert_q.valid && (age_q[m] == AgeW'(1)
                                                             || (age_q[m] == AgeW'(2)
                                                                 && u_dut.alert_q.slot <= 2'(SLOT_COL)))));
      owed_bad[m] = (covered[m] && !owed[m])
                    || (here[m] && col_owed[row[m]] && !owed[m])
                    || (owed[m] && !(here[m] && (col_owed[row[m]] || replaying[m] || covered[m])))
                    || runs[m] > 2'd1 || (runs[m] != '0 && owed[m])
                    || (!seen_q[m] && (owed[m] || runs[m] != '0 || here[m]))
                    || (seen_q[m] && 32'(chosen_q) < m + 1)
                    // A live row's age is the time since the command was last on the PHY
                    || (here[m] && !replaying[m] && live[m] != (age_q[m] <= live_age[m]))
                    || (live[m] && !replaying[m] && row_age[m] != stamp_t'(age_q[m]))
                    || (replaying[m] && (row_age[m] != '0 || !live[m]));
    end
  end

  logic owed_ok;
  assign owed_ok = owed_bad == '0;

  // The engine against the stack: no fatal state or write-parity work, the
  // stack drops commands only while an alert is on its way or the window
  // drops them too, and the window drops them only before the clearing
  // write is on the PHY. The PHY slots hold column commands and clearing
  // writes only.
  logic engine_ok;
  logic stack_ok;

  assign engine_ok = !u_dut.fatal_q && !u_dut.wpe_q && !u_dut.mark_pending_q
                     && !u_dut.fatal_out_q && u_dut.live_q
                     && (u_dut.act_count_q[0] <= 8'd1) && (u_dut.act_count_q[1] <= 8'd1)
                     && (u_dut.act_count_q[2] <= 8'd1) && (u_dut.act_count_q[3] <= 8'd1)
                     && u_dut.busy_q == (u_dut.alert_q.valid || u_dut.state_q != StateIdle)
                     && u_dut.state_q inside {StateIdle, StateClear, StatePrea, StateReplay}
                     && (!slots_q[SLOT_MNT].valid || is_clear(slots_q[SLOT_MNT]))
                     && (!slots_q[SLOT_COL].valid || slots_q[SLOT_COL].cmd inside {CMD_RD, CMD_WR});

  assign stack_ok = (!error_q || u_dut.u_window.dropping_q || alert_q.valid || u_dut.alert_q.valid)
                    && (error_q || !(alert_q.valid || u_dut.alert_q.valid))
                    && (!u_dut.u_window.dropping_q || (error_q && u_dut.state_q inside {StateClear, StatePrea}))
                    && (u_dut.state_q != StatePrea || (slots_q[SLOT_MNT].valid && is_clear(slots_q[SLOT_MNT])))
                    && (u_dut.state_q != StateClear || !(slots_q[0].valid || slots_q[1].valid
                                                   || slots_q[2].valid || slots_q[3].valid));

  // Replay picks: the current pick is the oldest owed row whenever the
  // engine may replay it, and a replay on the PHY has its row
  logic replay_pick_ok;

  always_comb begin
    replay_pick_ok = 32'(u_dut.cur_ptr) < WIN_DEPTH && 32'(u_dut.rep_ptr_q) < WIN_DEPTH;
    if (u_dut.cur_valid && !(u_dut.cur_col && col_owed[u_dut.cur_ptr])) replay_pick_ok = 1'b0;
    if (u_dut.rep_col_q && !(col_valid[u_dut.rep_ptr_q] && !col_owed[u_dut.rep_ptr_q]
                             && slots_q[SLOT_COL].valid
                             && col_issue_q == u_dut.u_window.rows_q[u_dut.rep_ptr_q].col_tag))
      replay_pick_ok = 1'b0;
    if (u_dut.rep_mnt_q) replay_pick_ok = 1'b0;
    for (int unsigned i = 0; i < WIN_DEPTH; i++) begin
      if (u_dut.cur_valid && u_dut.state_q inside {StateIdle, StateReplay} && col_owed[i]
          && row_offset(ptr_t'(i), head) < row_offset(u_dut.cur_ptr, head))
        replay_pick_ok = 1'b0;
    end
  end

  ret_inv_pick: assert property (@(posedge clk_i) disable iff (!rst_ni) (replay_pick_ok));
  ret_inv_engine: assert property (@(posedge clk_i) disable iff (!rst_ni) (engine_ok));
  ret_inv_stack: assert property (@(posedge clk_i) disable iff (!rst_ni) (stack_ok));
  ret_inv_window: assert property (@(posedge clk_i) disable iff (!rst_ni) (window_ok));
  ret_inv_rows: assert property (@(posedge clk_i) disable iff (!rst_ni) (rows_ok));
  ret_inv_owed: assert property (@(posedge clk_i) disable iff (!rst_ni) (owed_ok));
  // The engine's own copy of the open banks
  ret_inv_open: assert property (@(posedge clk_i) disable iff (!rst_ni) (u_dut.open_q == bank_open));

  // Invariants of the replay limit, proved with ret_replay so that it is
  // inductive. They follow every owed command of the list, not only the
  // marked ones: the window row of each, the phase of the recovery by the
  // cycles since the last failure, and a ranking of the replays still ahead
  // of the first marked command.
  localparam int unsigned RankW = WaitW + 1;

  // A failure since reset, and the window row of each list entry, taken
  // when the pick is first on the PHY and is written to the tail row
  logic                 failed_q;
  ptr_t [ListDepth-1:0] list_ptr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      failed_q   <= 1'b0;
      list_ptr_q <= '0;
    end else begin
      if (failing) failed_q <= 1'b1;
      if (slots_q[SLOT_COL].valid && !u_dut.rep_col_q) list_ptr_q[col_seq] <= tail;
    end
  end

  // Rows that the window will mark owed for an alert on its way: on the PHY
  // in the failing cycle at or after the failing slot, or in the cycle after
  // it. These are the rows whose commands the stack dropped and the window
  // does not owe yet.
  logic [WIN_DEPTH-1:0] row_replaying;
  logic [WIN_DEPTH-1:0] row_covered;
  logic [WIN_DEPTH-1:0] row_owes;

  always_comb begin
    for (int unsigned i = 0; i < WIN_DEPTH; i++) begin
      stamp_t age;
      row_replaying[i] = u_dut.rep_col_q && u_dut.rep_ptr_q == ptr_t'(i);
      age = row_replaying[i] ? '0 : now - u_dut.u_window.rows_q[i].col_stamp;
      row_covered[i] = row_valid[i] && col_valid[i] && !col_old[i]
                       && ((alert_q.valid && age == stamp_t'(1) && alert_q.slot <= 2'(SLOT_COL))
                           || (u_dut.alert_q.valid && (age == stamp_t'(1)
                                                       || (age == stamp_t'(2)
                                                           && u_dut.alert_q.slot <= 2'(SLOT_COL)))));
      row_owes[i] = row_valid[i] && col_valid[i] && (col_owed[i] || row_replaying[i] || row_covered[i]);
    end
  end

  // The list against the window: an owed list entry sits in the row taken
  // for it, with its bank, row and sequence number, and that row is owed, on
  // the PHY as a replay, or covered by an alert on its way. Every such row
  // is the row of an owed list entry. Owed entries are among the last three
  // picks, and their rows are in the order of their picks.
  logic                 list_ok;
  logic [ListDepth-1:0][ListW-1:0] list_dist;

  always_comb begin
    list_ok = 1'b1;
    for (int unsigned j = 0; j < ListDepth; j++) begin
      ptr_t p;
      p = list_ptr_q[j];
      list_dist[j] = pick_seq - ListW'(j) - 1'b1;
      if (list_owed_q[j]) begin
        if (32'(p) >= WIN_DEPTH || !row_owes[p]) list_ok = 1'b0;
        if (u_dut.u_window.rows_q[p].col_tag.rd.entry[ListW-1:0] != ListW'(j)) list_ok = 1'b0;
        if (u_dut.u_window.rows_q[p].col_cmd.bank[0] != list_bank_q[j]) list_ok = 1'b0;
        if (u_dut.u_window.rows_q[p].col_row != row_t'(list_row_q[j])) list_ok = 1'b0;
        if (list_dist[j] > ListW'(2)) list_ok = 1'b0;
      end
    end
    // Every pick after an owed one is owed too, or is on the PHY for the
    // first time and is dropped there
    for (int unsigned j = 0; j < ListDepth; j++) begin
      for (int unsigned l = 0; l < ListDepth; l++) begin
        if (list_owed_q[j] && list_owed_q[l] && list_dist[j] > list_dist[l]
            && row_offset(list_ptr_q[j], head) >= row_offset(list_ptr_q[l], head))
          list_ok = 1'b0;
        if (list_owed_q[j] && !list_owed_q[l] && list_dist[j] > list_dist[l]
            && !(slots_q[SLOT_COL].valid && !u_dut.rep_col_q && col_seq == ListW'(l)))
          list_ok = 1'b0;
      end
    end
    for (int unsigned i = 0; i < WIN_DEPTH; i++) begin
      logic [ListW-1:0] e;
      stamp_t           age;
      e = u_dut.u_window.rows_q[i].col_tag.rd.entry[ListW-1:0];
      age = now - u_dut.u_window.rows_q[i].col_stamp;
      // A live row was on the PHY one to three cycles ago (four for a
      // write), or is now as a replay
      if (row_valid[i] && col_valid[i] && !col_old[i] && !row_replaying[i]
          && !(age >= stamp_t'(1)
               && age <= ((u_dut.u_window.rows_q[i].col_cmd.cmd == CMD_WR) ? stamp_t'(4) : stamp_t'(3))))
        list_ok = 1'b0;
      // Owed rows are among the last three picks by their whole sequence number
      if (row_owes[i]
          && SeqW'(seq_q - u_dut.u_window.rows_q[i].col_tag.rd.entry[SeqW-1:0] - 1'b1) > SeqW'(2))
        list_ok = 1'b0;
      if (row_owes[i] && !(list_owed_q[e] && list_ptr_q[e] == ptr_t'(i))) list_ok = 1'b0;
      // Rows of column commands hold the open row of their bank
      if (row_valid[i] && col_valid[i] && u_dut.u_window.rows_q[i].col_row[ROW_W-1:1] != '0)
        list_ok = 1'b0;
    end
    // The first marked command keeps the list entry it was picked into
    if (col_first && !u_dut.rep_col_q && col_seq != first_seq_q) list_ok = 1'b0;
    if (here[0] && u_dut.u_window.rows_q[row[0]].col_tag.rd.entry[ListW-1:0] != first_seq_q)
      list_ok = 1'b0;
    // A picker column command on the PHY matches its list entry
    if (slots_q[SLOT_COL].valid && !u_dut.rep_col_q
        && (slots_q[SLOT_COL].bank[0] != list_bank_q[col_seq]
            || row_q[slots_q[SLOT_COL].bank[0]] != list_row_q[col_seq]))
      list_ok = 1'b0;
    // The picker runs while anything is owed only in the cycle after a
    // failure, which dropped the one command on the PHY
    if (u_dut.state_q == StateIdle && !u_dut.alert_q.valid && list_owed_q != '0
        && !(fail_wait_q == '0 && (list_owed_q & (list_owed_q - 1'b1)) == '0))
      list_ok = 1'b0;
    // The first marked command, while owed, is its list entry
    if (first_owed_q && !(list_owed_q[first_seq_q] && here[0] && list_ptr_q[first_seq_q] == row[0]))
      list_ok = 1'b0;
  end

  // One command per cycle on the PHY, each in its slot, to bank 0 or 1
  logic slots_ok;

  always_comb begin
    slots_ok = 1'b1;
    if (32'(slots_q[0].valid) + 32'(slots_q[1].valid) + 32'(slots_q[2].valid)
        + 32'(slots_q[3].valid) > 1)
      slots_ok = 1'b0;
    if (slots_q[SLOT_PRE].valid && !(slots_q[SLOT_PRE].cmd == CMD_PREA
                                     || (slots_q[SLOT_PRE].cmd == CMD_PRE
                                         && slots_q[SLOT_PRE].bank[BANK_W-1:1] == '0)))
      slots_ok = 1'b0;
    if (slots_q[SLOT_ACT].valid && !(slots_q[SLOT_ACT].cmd == CMD_ACT
                                     && slots_q[SLOT_ACT].bank[BANK_W-1:1] == '0
                                     && slots_q[SLOT_ACT].row[ROW_W-1:1] == '0))
      slots_ok = 1'b0;
    if (slots_q[SLOT_COL].valid && slots_q[SLOT_COL].bank[BANK_W-1:1] != '0) slots_ok = 1'b0;
    // Registered picks and look-aheads of the engine hold banks 0 and 1 and
    // one-bit rows, as the window rows that they were taken from
    if (u_dut.cur_valid && (u_dut.cur_cmd.bank[BANK_W-1:1] != '0
                              || u_dut.cur_row[ROW_W-1:1] != '0))
      slots_ok = 1'b0;
    if (u_dut.next_valid && (u_dut.next_bank_q[BANK_W-1:1] != '0
                               || u_dut.next_row_q[ROW_W-1:1] != '0))
      slots_ok = 1'b0;
    if (u_dut.chk_valid_q && (u_dut.chk_bank_q[BANK_W-1:1] != '0
                              || u_dut.chk_row_q[ROW_W-1:1] != '0))
      slots_ok = 1'b0;
    if (u_dut.far_valid_q && (u_dut.far_bank_q[BANK_W-1:1] != '0
                              || u_dut.far_row_q[ROW_W-1:1] != '0))
      slots_ok = 1'b0;
    // A picker column command on the PHY was picked in the last cycle, while
    // the engine was idle
    if (slots_q[SLOT_COL].valid && !u_dut.rep_col_q
        && (col_issue_q.rd.entry != rd_tag_t'(SeqW'(seq_q - 1'b1))
            || u_dut.state_q != StateIdle))
      slots_ok = 1'b0;
  end

  // Phase of the recovery, by the cycles since the last failure F: the
  // alert in the stack's register in F + 1 and in the engine's in F + 2,
  // the clearing write requested in F + 3, on the PHY in F + 4 with the
  // precharge-all requested, and the precharge-all on the PHY in F + 5 with
  // the engine replaying.
  logic phase_ok;
  logic replay_any;

  assign replay_any = (row_valid & col_valid & col_owed) != '0;

  always_comb begin
    phase_ok = 1'b1;
    if (failed_q) begin
      if (alert_q.valid != (fail_wait_q == WaitW'(0))) phase_ok = 1'b0;
      if (u_dut.alert_q.valid && fail_wait_q > WaitW'(1)) phase_ok = 1'b0;
      if (fail_wait_q == WaitW'(1) && !u_dut.alert_q.valid) phase_ok = 1'b0;
      if (fail_wait_q == WaitW'(2) && u_dut.state_q != StateClear) phase_ok = 1'b0;
      if (fail_wait_q == WaitW'(3) && u_dut.state_q != StatePrea) phase_ok = 1'b0;
      if (fail_wait_q == WaitW'(4) && !(u_dut.state_q == StateReplay && slots_q[SLOT_PRE].valid
                                        && slots_q[SLOT_PRE].cmd == CMD_PREA))
        phase_ok = 1'b0;
      if (fail_wait_q >= WaitW'(4) && (error_q || u_dut.u_window.dropping_q)) phase_ok = 1'b0;
      if (fail_wait_q >= WaitW'(4) && list_owed_q != '0 && u_dut.state_q != StateReplay)
        phase_ok = 1'b0;
      if (fail_wait_q >= WaitW'(3) && u_dut.cur_valid != replay_any) phase_ok = 1'b0;
      // The engine is idle only with nothing owed and no replay under way
      if (u_dut.state_q == StateIdle && (replay_any || u_dut.cur_valid || u_dut.rep_col_q))
        phase_ok = 1'b0;
    end else begin
      if (alert_q.valid || u_dut.alert_q.valid || error_q || list_owed_q != '0 || first_owed_q)
        phase_ok = 1'b0;
      if (u_dut.state_q != StateIdle) phase_ok = 1'b0;
    end
  end

  // Ranking: until the engine replays, the limit is at least the base plus
  // the cost of the owed commands from closed banks. From the precharge-all
  // on, the cycles since the failure plus the cost of the commands still
  // ahead, from the bank state after the commands on the PHY, stay below the
  // limit. Each command of the engine takes one off that cost.
  logic [ListDepth-1:0] rank_owed;
  logic [WaitW-1:0]     closed_cost;
  logic [WaitW-1:0]     rank_cost;
  logic                 rank_ok;

  always_comb begin
    rank_owed = list_owed_q;
    if (slots_q[SLOT_COL].valid) rank_owed[col_seq] = 1'b0;
  end

  assign closed_cost = owed_cost(list_owed_q, list_bank_q, list_row_q, first_seq_q, pick_seq, '0, '0);
  assign rank_cost = owed_cost(rank_owed, list_bank_q, list_row_q, first_seq_q, pick_seq,
                               open_next, row_next);

  always_comb begin
    rank_ok = 1'b1;
    if (first_owed_q) begin
      if (fail_wait_q <= WaitW'(3)
          && RankW'(replay_limit_q) < RankW'(ReplayBase) + RankW'(closed_cost))
        rank_ok = 1'b0;
      if (fail_wait_q >= WaitW'(4)
          && RankW'(fail_wait_q) + RankW'(rank_cost) >= RankW'(replay_limit_q))
        rank_ok = 1'b0;
    end
  end

  ret_rank_slots: assert property (@(posedge clk_i) disable iff (!rst_ni) (slots_ok));
  ret_rank_list: assert property (@(posedge clk_i) disable iff (!rst_ni) (list_ok));
  ret_rank_phase: assert property (@(posedge clk_i) disable iff (!rst_ni) (phase_ok));
  ret_rank_limit: assert property (@(posedge clk_i) disable iff (!rst_ni) (rank_ok));

endmodule
