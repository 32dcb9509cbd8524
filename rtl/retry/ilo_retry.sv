// Retry engine of one pseudo-channel. Its command window marks the commands
// that the stack dropped after an alert, or the write of a write-parity error,
// owed. After an alert we send the clearing write and a precharge-all, then
// replay the owed entries oldest first and back to back, each behind its own
// precharge and activate where the bank needs them. Write-parity resends go
// out the same way while normal issue goes on.
`include "ilo_assert.svh"

module ilo_retry
  import ilo_pkg::*;
  import ilo_retry_pkg::*;
#(
    parameter  int unsigned NUM_SID   = 4,
    parameter  int unsigned WIN_DEPTH = 48,
    localparam int unsigned NumBanks  = NUM_SID * BANKS_PER_SID
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    // verilator lint_off UNUSEDSIGNAL
    // Shared configuration struct, of which the latencies, tRCD and tREFI are used
    input  timing_cfg_t                   timing_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic           [         3:0] alert_fatal_i,
    input  phy_cmd_slots_t                slots_i,
    input  col_issue_t                    col_issue_i,
    input  logic           [NumBanks-1:0] bank_open_i,
    input  row_t           [NumBanks-1:0] bank_row_i,
    input  phy_alert_t                    phy_alert_i,
    input  logic                          alert_enable_i,
    input  logic                          phy_wpe_i,
    output wr_confirm_t                   wr_confirm_o,
    output logic                          win_room_o,
    output logic                          win_empty_o,
    output logic                          busy_o,
    output logic                          ref_wait_o,
    output logic                          fatal_o,
    output cmd_event_t                    cmd_event_o,
    // Line of the write of a write-parity event, from the hazard table
    output wr_tag_t                       wpe_entry_o,
    input  line_addr_t                    wpe_line_i,
    // Missing read data: was this read dropped by the stack, answered next cycle
    input  rd_tag_t                       owed_query_i,
    output logic                          owed_hit_o,
    // Legality, to open the next replay's bank while one waits: the bank
    // state's part and the channel rules, ANDed here. The column legality is
    // only checked by the assertions.
    input  logic           [NumBanks-1:0] bank_act_legal_i,
    input  logic           [NumBanks-1:0] bank_col_legal_i,
    input  logic           [NumBanks-1:0] act_legal_i,
    input  logic           [NumBanks-1:0] rd_legal_i,
    input  logic           [NumBanks-1:0] wr_legal_i,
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

  localparam int unsigned HorizonW = LAT_W + 1;
  // Cycles past the later latency: one for the registered error inputs, one spare
  localparam int unsigned Margin = 2;
  localparam int PtrW = $clog2(WIN_DEPTH);
  localparam int BankIdxW = $clog2(NumBanks);

  typedef logic [PtrW-1:0] ptr_t;
  typedef logic [HorizonW-1:0] horizon_t;
  typedef logic [BankIdxW-1:0] bank_idx_t;

  typedef enum logic [2:0] {
    RTY_IDLE   = 3'd0,
    RTY_CLEAR  = 3'd1,
    RTY_PREA   = 3'd2,
    RTY_REPLAY = 3'd3,
    RTY_HALT   = 3'd4
  } rty_state_e;

  function automatic phy_cmd_t make_cmd(cmd_e cmd, bank_addr_t bank, row_t row);
    phy_cmd_t out;
    out       = '0;
    out.valid = 1'b1;
    out.cmd   = cmd;
    out.bank  = bank;
    out.row   = row;
    return out;
  endfunction

  // Horizons in cycles after the command. A write also waits for its data
  // to be read from the buffer, WL - 2 cycles after it.
  horizon_t horizon;
  horizon_t write_horizon;
  horizon_t alert_age;
  horizon_t wpe_age;
  lat_t     error_lat;
  lat_t     write_lat;

  assign error_lat = (timing_i.alert_lat > timing_i.wpe_lat) ? timing_i.alert_lat :
                                                               timing_i.wpe_lat;
  assign write_lat = (timing_i.wl > error_lat) ? timing_i.wl : error_lat;
  assign horizon = HorizonW'(error_lat) + HorizonW'(Margin);
  assign write_horizon = HorizonW'(write_lat) + HorizonW'(Margin);
  assign alert_age = HorizonW'(timing_i.alert_lat) + 1'b1;
  assign wpe_age = HorizonW'(timing_i.wpe_lat) + 1'b1;

  // Error inputs, registered before the window looks at them
  phy_alert_t alert_q;
  logic       wpe_q;
  logic       fatal_q;
  logic       fatal_now;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alert_q <= '0;
      wpe_q   <= 1'b0;
    end else begin
      alert_q <= alert_enable_i ? phy_alert_i : '0;
      wpe_q   <= phy_wpe_i;
    end
  end

  // Replayed commands now on the PHY, which update their own window row
  logic req_is_replay;
  logic gnt_replay;
  logic cur_col;
  ptr_t cur_ptr;
  logic rep_col_q;
  logic rep_mnt_q;
  ptr_t rep_ptr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rep_col_q <= 1'b0;
      rep_mnt_q <= 1'b0;
      rep_ptr_q <= '0;
    end else begin
      rep_col_q <= gnt_replay && cur_col;
      rep_mnt_q <= gnt_replay && !cur_col;
      rep_ptr_q <= cur_ptr;
    end
  end

  // Command window
  row_t                     col_row;
  logic                     cur_valid;
  win_row_t [WIN_DEPTH-1:0] rows_q;
  logic     [WIN_DEPTH-1:0] row_valid_q;
  logic     [WIN_DEPTH-1:0] col_valid_q;
  logic     [WIN_DEPTH-1:0] col_owed_q;
  logic     [WIN_DEPTH-1:0] replay_owed;
  ptr_t                     head_q;
  logic                     ref_back;
  logic                     wpe_mark;
  logic                     wpe_spent;
  wr_tag_t                  wpe_write;

  assign col_row = bank_row_i[slots_i[SLOT_COL].bank[BankIdxW-1:0]];

  ilo_retry_window #(
      .WIN_DEPTH(WIN_DEPTH),
      .NUM_BANKS(NumBanks)
  ) u_window (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .horizon_i      (horizon),
      .write_horizon_i(write_horizon),
      .alert_age_i    (alert_age),
      .wpe_age_i      (wpe_age),
      .alert_i        (alert_q),
      .wpe_i          (wpe_q),
      .fatal_i        (fatal_q),
      .fatal_now_i    (fatal_now),
      .col_cmd_i      (slots_i[SLOT_COL]),
      .mnt_cmd_i      (slots_i[SLOT_MNT]),
      .col_row_i      (col_row),
      .col_issue_i    (col_issue_i),
      .replayed_col_i (rep_col_q),
      .replayed_mnt_i (rep_mnt_q),
      .replayed_ptr_i (rep_ptr_q),
      .rows_o         (rows_q),
      .row_valid_o    (row_valid_q),
      .col_valid_o    (col_valid_q),
      .col_owed_o     (col_owed_q),
      .replay_owed_o  (replay_owed),
      .head_o         (head_q),
      .ref_back_o     (ref_back),
      .wpe_mark_o     (wpe_mark),
      .wpe_spent_o    (wpe_spent),
      .wpe_write_o    (wpe_write),
      .room_o         (win_room_o),
      .empty_o        (win_empty_o),
      .wr_confirm_o   (wr_confirm_o),
      .owed_query_i   (owed_query_i),
      .owed_hit_o     (owed_hit_o),
      .owed_back_o    (owed_back_o),
      .ref_cancel_o   (ref_cancel_o),
      .refab_cancel_o (refab_cancel_o)
  );

  // Bank state with the commands now on the PHY. The bank state registers
  // take them one cycle later, and without them the engine asks again for
  // the precharge or activate it was just granted, which costs a cycle
  // whenever tRP or tRCD is one cycle. Each looked-up bank compares its
  // index with the slots beside the select of the bank state, so the
  // bypass adds little to the request path.
  logic                     phy_act;
  logic                     phy_pre;
  logic                     phy_prea;
  bank_idx_t                act_bank;
  bank_idx_t                pre_bank;
  logic      [NumBanks-1:0] pre_vec;
  logic                     any_open_now;

  assign phy_act  = slots_i[SLOT_ACT].valid && (slots_i[SLOT_ACT].cmd == CMD_ACT);
  assign phy_pre  = slots_i[SLOT_PRE].valid && (slots_i[SLOT_PRE].cmd == CMD_PRE);
  assign phy_prea = slots_i[SLOT_PRE].valid && (slots_i[SLOT_PRE].cmd == CMD_PREA);
  assign act_bank = slots_i[SLOT_ACT].bank[BankIdxW-1:0];
  assign pre_bank = slots_i[SLOT_PRE].bank[BankIdxW-1:0];

  function automatic logic act_now(logic act, bank_idx_t act_at, bank_idx_t bank);
    return act && (act_at == bank);
  endfunction

  function automatic logic pre_now(logic pre, logic prea, bank_idx_t pre_at, bank_idx_t bank);
    return prea || (pre && (pre_at == bank));
  endfunction

  always_comb begin
    pre_vec = '0;
    if (phy_pre) pre_vec[pre_bank] = 1'b1;
  end

  // Open banks, a copy of the bank state taken from its next value, so that
  // the request path starts at our own flops. It equals bank_open_i in every
  // cycle.
  logic [NumBanks-1:0] act_vec;
  logic [NumBanks-1:0] open_q;

  always_comb begin
    act_vec = '0;
    if (phy_act) act_vec[act_bank] = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= '0;
    end else begin
      open_q <= act_vec | (bank_open_i & ~pre_vec & ~{NumBanks{phy_prea}});
    end
  end

  `ILO_ASSERT(open_copy_exact, open_q == bank_open_i)

  assign any_open_now = !phy_prea && (phy_act || ((open_q & ~pre_vec) != '0));

  // The two oldest owed reads, writes or mode-register writes. The current
  // pick is registered, and the second search masks it out, so that a grant
  // of the current pick only selects the second result for the next cycle.
  logic       [WIN_DEPTH-1:0] second_owed;
  logic                       replay_any;
  logic                       second_any;
  ptr_t                       replay_ptr;
  ptr_t                       second_ptr;

  phy_cmd_t                   cur_cmd;
  row_t                       cur_row;
  col_issue_t                 cur_tag;
  logic                       next_valid;
  bank_addr_t                 next_bank_q;
  row_t                       next_row_q;
  ptr_t                       next_ptr_q;
  logic                       next_any_q;
  logic                       mark_pending_q;

  assign replay_any = (replay_owed != '0);

  ilo_retry_search #(
      .WIDTH(WIN_DEPTH)
  ) u_replay_search (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .vec_i  (replay_owed),
      .start_i(head_q),
      .index_o(replay_ptr)
  );

  always_comb begin
    second_owed = replay_owed;
    if (cur_valid) second_owed[cur_ptr] = 1'b0;
  end

  assign second_any = (second_owed != '0);

  ilo_retry_search #(
      .WIDTH(WIN_DEPTH)
  ) u_second_search (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .vec_i  (second_owed),
      .start_i(head_q),
      .index_o(second_ptr)
  );

  // Pick registers. Both picks that the next cycle can need are
  // registered, the oldest owed part and the one after it. The grant comes
  // late in the cycle, so it is registered alone and chooses between them
  // after the flops.
  typedef struct packed {
    logic       valid;
    logic       col;
    ptr_t       ptr;
    logic       next_valid;
    phy_cmd_t   cmd;
    row_t       row;
    col_issue_t tag;
  } pick_t;

  pick_t first_pick;
  pick_t second_pick;
  pick_t first_q;
  pick_t second_q;
  pick_t cur_pick;
  logic  took_second_q;

  function automatic pick_t pick_of(logic valid, ptr_t ptr, logic col, col_part_t col_cmd,
                                    mnt_part_t mnt_cmd, row_t row, col_issue_t tag);
    pick_t out;
    out.valid      = valid;
    out.col        = col;
    out.ptr        = ptr;
    out.next_valid = 1'b0;
    out.cmd        = col ? col_command(col_cmd) : mnt_command(mnt_cmd);
    out.row        = row;
    out.tag        = tag;
    return out;
  endfunction

  always_comb begin
    first_pick = pick_of(replay_any, replay_ptr, col_valid_q[replay_ptr] && col_owed_q[replay_ptr],
                         rows_q[replay_ptr].col_cmd, rows_q[replay_ptr].mnt_cmd,
                         rows_q[replay_ptr].col_row, rows_q[replay_ptr].col_tag);
    first_pick.next_valid = cur_valid && second_any && (replay_ptr == cur_ptr) &&
                            col_valid_q[second_ptr] && col_owed_q[second_ptr];
    second_pick = pick_of(second_any, second_ptr, col_valid_q[second_ptr] && col_owed_q[second_ptr],
                          rows_q[second_ptr].col_cmd, rows_q[second_ptr].mnt_cmd,
                          rows_q[second_ptr].col_row, rows_q[second_ptr].col_tag);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_q       <= '0;
      second_q      <= '0;
      took_second_q <= 1'b0;
    end else begin
      first_q       <= first_pick;
      second_q      <= second_pick;
      took_second_q <= gnt_replay;
    end
  end

  assign cur_pick   = took_second_q ? second_q : first_q;
  assign cur_valid  = cur_pick.valid;
  assign cur_col    = cur_pick.col;
  assign cur_ptr    = cur_pick.ptr;
  assign next_valid = cur_pick.next_valid;
  assign cur_cmd    = cur_pick.cmd;
  assign cur_row    = cur_pick.row;
  assign cur_tag    = cur_pick.tag;

  always_ff @(posedge clk_i) begin
    next_bank_q <= rows_q[second_ptr].col_cmd.bank;
    next_row_q  <= rows_q[second_ptr].col_row;
    next_ptr_q  <= second_ptr;
    next_any_q  <= second_any;
  end

  rty_state_e                 state_q;
  rty_state_e                 state_d;

  // Deeper look-ahead. Past the second pick, owed column commands are
  // found one per cycle from the head, checked against every older owed
  // column command for their bank, and held until the engine has a free
  // cycle to open their bank. Each stage takes registered inputs only.
  // An entry is searched once per recovery (its scanned bit), and the
  // pipeline is flushed whenever the owed set may have grown older.
  logic       [WIN_DEPTH-1:0] scanned_q;
  logic       [WIN_DEPTH-1:0] scan_owed;
  logic                       scan_any;
  ptr_t                       scan_ptr;
  logic                       chk_valid_q;
  ptr_t                       chk_ptr_q;
  bank_addr_t                 chk_bank_q;
  row_t                       chk_row_q;
  logic       [WIN_DEPTH-1:0] chk_older;
  logic                       chk_clash;
  logic                       far_valid_q;
  ptr_t                       far_ptr_q;
  bank_addr_t                 far_bank_q;
  row_t                       far_row_q;
  bank_idx_t                  far_bank;
  logic                       far_drop;
  logic                       far_free;
  logic                       chk_move;
  logic                       ahead_flush;

  always_comb begin
    scan_owed = row_valid_q & col_valid_q & col_owed_q & ~scanned_q;
    if (cur_valid) scan_owed[cur_ptr] = 1'b0;
    if (next_any_q) scan_owed[next_ptr_q] = 1'b0;
    if (chk_valid_q) scan_owed[chk_ptr_q] = 1'b0;
    if (far_valid_q) scan_owed[far_ptr_q] = 1'b0;
  end

  assign scan_any = (scan_owed != '0);

  ilo_retry_search #(
      .WIDTH(WIN_DEPTH)
  ) u_scan_search (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .vec_i  (scan_owed),
      .start_i(head_q),
      .index_o(scan_ptr)
  );

  // Older owed column commands to the bank of the checked one
  for (genvar i = 0; i < WIN_DEPTH; i++) begin : g_chk
    logic older;
    assign older = (head_q <= chk_ptr_q) ? (ptr_t'(i) >= head_q) && (ptr_t'(i) < chk_ptr_q) :
                                           (ptr_t'(i) >= head_q) || (ptr_t'(i) < chk_ptr_q);
    assign chk_older[i] = older && row_valid_q[i] && col_valid_q[i] && col_owed_q[i] &&
                          (rows_q[i].col_cmd.bank == chk_bank_q);
  end

  assign chk_clash = (chk_older != '0);
  assign far_bank = far_bank_q[BankIdxW-1:0];
  assign far_drop = !col_owed_q[far_ptr_q] || ((open_q[far_bank] || act_now(
      phy_act, act_bank, far_bank
  )) && !pre_now(
      phy_pre, phy_prea, pre_bank, far_bank
  ));
  assign far_free = !far_valid_q || far_drop;
  assign chk_move = chk_valid_q && !chk_clash && far_free;
  assign ahead_flush = (state_q != RTY_REPLAY) || alert_q.valid || mark_pending_q || wpe_mark;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scanned_q   <= '0;
      chk_valid_q <= 1'b0;
      far_valid_q <= 1'b0;
    end else if (ahead_flush) begin
      if (state_q != RTY_REPLAY) scanned_q <= '0;
      chk_valid_q <= 1'b0;
      far_valid_q <= 1'b0;
    end else begin
      if (far_valid_q && far_drop) scanned_q[far_ptr_q] <= 1'b1;
      if (chk_valid_q && chk_clash) scanned_q[chk_ptr_q] <= 1'b1;
      if (chk_move) far_valid_q <= 1'b1;
      else if (far_free) far_valid_q <= 1'b0;
      if (!chk_valid_q || chk_clash || chk_move) chk_valid_q <= scan_any;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!chk_valid_q || chk_clash || chk_move) begin
      chk_ptr_q  <= scan_ptr;
      chk_bank_q <= rows_q[scan_ptr].col_cmd.bank;
      chk_row_q  <= rows_q[scan_ptr].col_row;
    end
    if (chk_move) begin
      far_ptr_q  <= chk_ptr_q;
      far_bank_q <= chk_bank_q;
      far_row_q  <= chk_row_q;
    end
  end

  // Recovery sequence
  logic [3:0] alerts_q;
  horizon_t quiet_q;
  logic [REFI_W-1:0] halt_wait_q;

  assign fatal_now = alert_q.valid && !fatal_q && (alert_fatal_i != '0) &&
                     ((alerts_q + 1'b1) >= alert_fatal_i);

  // Next command of the engine. The bank state arrives late in the cycle, so
  // we build the request for both outcomes of the row compare and let the
  // compare pick one at the end.
  bank_idx_t cur_bank;
  logic      cur_open;
  logic      cur_act_now;
  logic      cur_pre_now;
  logic      cur_keep;
  logic      cur_hit;
  logic      req_replay;
  logic      req_valid;
  logic      base_is_replay;
  phy_cmd_t  req_cmd;
  bank_idx_t next_bank;
  logic      cur_col_legal;
  logic      ahead_ready;
  logic      far_ready;
  logic      look_ready;
  logic      look;
  logic      look_ahead;
  logic      look_far;
  phy_cmd_t  look_cmd;
  phy_cmd_t  hit_cmd;
  logic      hit_is_replay;
  phy_cmd_t  miss_cmd;
  logic      miss_is_replay;

  assign cur_bank = cur_cmd.bank[BankIdxW-1:0];
  assign cur_act_now = act_now(phy_act, act_bank, cur_bank);
  assign cur_pre_now = pre_now(phy_pre, phy_prea, pre_bank, cur_bank);
  assign cur_open = (open_q[cur_bank] || cur_act_now) && !cur_pre_now;

  // The slot terms are early, so the late compare only meets one AND-OR
  assign cur_keep = !cur_act_now && !cur_pre_now;
  assign cur_hit = (cur_act_now && (slots_i[SLOT_ACT].row == cur_row)) ||
                   (cur_keep && open_q[cur_bank] && (bank_row_i[cur_bank] == cur_row));
  assign next_bank = next_bank_q[BankIdxW-1:0];

  // The last four activates on the PHY, each with the tRCD count that the
  // bank state keeps for its bank. While the count of the current pick's bank is
  // above two, its column command cannot be legal in this cycle, so the
  // engine can open another bank instead. The channel's own column legality
  // arrives too late for the request, and is only checked against this.
  localparam int unsigned ActDepth = 4;

  bank_idx_t [ActDepth-1:0] act_bank_q;
  timer_t    [ActDepth-1:0] act_count_q;
  logic                     cur_wait;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      act_bank_q  <= '0;
      act_count_q <= '0;
    end else begin
      for (int unsigned k = 0; k < ActDepth; k++) begin
        if (act_count_q[k] != '0) act_count_q[k] <= act_count_q[k] - 1'b1;
      end
      if (phy_act) begin
        for (int unsigned k = ActDepth - 1; k > 0; k--) begin
          act_bank_q[k]  <= act_bank_q[k-1];
          act_count_q[k] <= (act_count_q[k-1] != '0) ? act_count_q[k-1] - 1'b1 : '0;
        end
        act_bank_q[0]  <= act_bank;
        act_count_q[0] <= timing_i.t_rcd;
      end
    end
  end

  always_comb begin
    cur_wait = cur_act_now && (timing_i.t_rcd > timer_t'(1));
    for (int unsigned k = 0; k < ActDepth; k++) begin
      if ((act_bank_q[k] == cur_bank) && (act_count_q[k] > timer_t'(2))) cur_wait = 1'b1;
    end
  end

  // Column legality of the current pick, for the assertions
  logic [NumBanks-1:0] rd_select;
  logic [NumBanks-1:0] wr_select;

  always_comb begin
    rd_select = '0;
    wr_select = '0;
    if (cur_cmd.cmd == CMD_WR) wr_select[cur_bank] = 1'b1;
    else rd_select[cur_bank] = 1'b1;
  end

  assign cur_col_legal = (((rd_select & rd_legal_i) | (wr_select & wr_legal_i)) & bank_col_legal_i) != '0;

  // Activate legality of the cycle before, which keeps the channel timers
  // off the request path. An activate that has just become legal therefore
  // waits a cycle. The activate now on the PHY is not in it yet, so we ask
  // for none behind it, and the issue stage checks every request again.
  logic [NumBanks-1:0] act_legal_q;
  logic                act_free;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) act_legal_q <= '0;
    else act_legal_q <= bank_act_legal_i & act_legal_i;
  end

  assign act_free = !phy_act;

  // While the current column command waits for its timing, the bank of the
  // next one is opened, if it is closed and another bank
  assign ahead_ready = cur_col && next_valid && (next_bank != cur_bank) && act_free &&
                       act_legal_q[next_bank];

  // Failing that, the bank of a later owed command is opened
  assign far_ready = (state_q == RTY_REPLAY) && cur_col && !ahead_ready && far_valid_q &&
                     !far_drop && act_free && act_legal_q[far_bank];

  assign look_cmd = ahead_ready ? make_cmd(CMD_ACT, next_bank_q, next_row_q) :
                                  make_cmd(CMD_ACT, far_bank_q, far_row_q);

  // Owed entries go out in recovery, and write-parity resends in normal issue.
  // A write-parity mark taken in this cycle or the one before may be older
  // than the pick, so we request nothing until the pick has seen it.
  assign req_replay = ((state_q == RTY_REPLAY) || ((state_q == RTY_IDLE) && !fatal_q)) &&
                      cur_valid && !wpe_q && !mark_pending_q;

  assign look_ready = req_replay && cur_hit && (ahead_ready || far_ready);
  assign look = look_ready && cur_wait;
  assign look_ahead = look && ahead_ready;
  assign look_far = look && !ahead_ready;

  always_comb begin
    hit_cmd        = cur_cmd;
    hit_is_replay  = 1'b1;
    miss_cmd       = cur_cmd;
    miss_is_replay = 1'b1;
    if (!cur_col) begin
      if (any_open_now) begin
        hit_cmd        = make_cmd(CMD_PREA, '0, '0);
        hit_is_replay  = 1'b0;
        miss_cmd       = make_cmd(CMD_PREA, '0, '0);
        miss_is_replay = 1'b0;
      end
    end else begin
      miss_is_replay = 1'b0;
      if (cur_open) miss_cmd = make_cmd(CMD_PRE, cur_cmd.bank, '0);
      else miss_cmd = make_cmd(CMD_ACT, cur_cmd.bank, cur_row);
    end
  end

  always_comb begin
    req_valid      = 1'b0;
    base_is_replay = 1'b0;
    req_cmd        = '0;
    case (state_q)
      RTY_CLEAR: begin
        req_valid       = 1'b1;
        req_cmd         = make_cmd(CMD_MRW, '0, '0);
        req_cmd.mr_addr = MR_CLEAR_ADDR;
        req_cmd.mr_data = MR_CLEAR_DATA;
      end
      RTY_PREA: begin
        // Refresh timers of dropped refreshes are cancelled first
        req_valid = !ref_back && !owed_back_o.valid;
        req_cmd   = make_cmd(CMD_PREA, '0, '0);
      end
      RTY_IDLE, RTY_REPLAY: begin
        req_valid = req_replay;
        if (req_replay) begin
          req_cmd        = cur_hit ? hit_cmd : miss_cmd;
          base_is_replay = cur_hit ? hit_is_replay : miss_is_replay;
        end
      end
      RTY_HALT: ;
      default:  ;
    endcase
  end

  // Nothing is sent in the cycle an alert is taken
  assign req_is_replay = base_is_replay && !look;
  assign rty_valid_o = req_valid && !alert_q.valid;
  assign rty_cmd_o   = look ? look_cmd : req_cmd;
  assign rty_col_o   = (req_is_replay && cur_col) ? cur_tag : '0;
  assign gnt_replay  = rty_gnt_i && req_is_replay;

  always_comb begin
    state_d = state_q;
    case (state_q)
      RTY_IDLE:   ;
      RTY_CLEAR:  if (rty_gnt_i) state_d = RTY_PREA;
      RTY_PREA:   if (rty_gnt_i) state_d = fatal_q ? RTY_HALT : RTY_REPLAY;
      RTY_REPLAY: if (!replay_any && !cur_valid) state_d = RTY_IDLE;
      RTY_HALT:   if (halt_wait_q == '0) state_d = RTY_CLEAR;
      default:    state_d = RTY_IDLE;
    endcase
    if (alert_q.valid) state_d = RTY_CLEAR;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= RTY_IDLE;
      alerts_q       <= '0;
      quiet_q        <= '0;
      halt_wait_q    <= '0;
      fatal_q        <= 1'b0;
      mark_pending_q <= 1'b0;
    end else begin
      state_q        <= state_d;
      mark_pending_q <= wpe_mark;
      if (fatal_now) fatal_q <= 1'b1;

      // Consecutive alerts, forgotten one horizon into normal issue
      if (alert_q.valid) begin
        alerts_q <= (alerts_q == '1) ? alerts_q : alerts_q + 1'b1;
        quiet_q  <= '0;
      end else if (state_q != RTY_IDLE) begin
        quiet_q <= '0;
      end else if (quiet_q < horizon) begin
        quiet_q <= quiet_q + 1'b1;
      end else begin
        alerts_q <= '0;
      end

      // After a fatal error the clearing write goes out once per refresh tick
      if (state_q != RTY_HALT) halt_wait_q <= timing_i.t_refi >> BankIdxW;
      else if (halt_wait_q != '0) halt_wait_q <= halt_wait_q - 1'b1;
    end
  end

  // Events, three cycles after their return on the pins
  ilo_retry_events u_events (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .alert_lat_i(timing_i.alert_lat),
      .slots_i    (slots_i),
      .col_row_i  (col_row),
      .alert_now_i(phy_alert_i.valid && alert_enable_i),
      .alert_i    (alert_q),
      .fatal_now_i(fatal_now),
      .wpe_mark_i (wpe_mark),
      .wpe_spent_i(wpe_spent),
      .wpe_write_i(wpe_write),
      .wpe_entry_o(wpe_entry_o),
      .wpe_line_i (wpe_line_i),
      .event_o    (cmd_event_o)
  );

  // Port copies of the busy and fatal state. fatal_q and alert_q drive the
  // whole window, so the ports get flops of their own, each with the next
  // value of its state. fatal_out_q takes its input from fatal_q rather than
  // from itself, so that synthesis does not merge it back into fatal_q.
  logic busy_d;
  logic busy_q;
  logic fatal_out_q;
  logic live_q;

  always_comb begin
    case (state_q)
      RTY_CLEAR, RTY_PREA, RTY_HALT: busy_d = 1'b1;
      RTY_REPLAY:                    busy_d = replay_any || cur_valid;
      RTY_IDLE:                      busy_d = 1'b0;
      default:                       busy_d = 1'b0;
    endcase
    if (alert_q.valid || (alert_enable_i && phy_alert_i.valid)) busy_d = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q      <= 1'b0;
      fatal_out_q <= 1'b0;
      live_q      <= 1'b1;
    end else begin
      busy_q      <= busy_d;
      fatal_out_q <= fatal_q || fatal_now;
      live_q      <= !(fatal_q || fatal_now);
    end
  end

  assign busy_o  = busy_q;
  assign fatal_o = fatal_out_q;

  // Non-urgent refreshes wait from an alert or write-parity error until
  // nothing is owed. After the precharge-all a refresh would otherwise take
  // the closed bank of an owed command, and every replay behind it would
  // wait t_rfc_pb. Urgent refreshes do not wait.
  assign ref_wait_o = live_q && (busy_q || wpe_q || mark_pending_q || cur_valid);

  // No refresh from the alert until the recovery precharge-all is on the PHY.
  // The issue stage drops refreshes of the alert cycle itself.
  assign recovery_block_o = alert_q.valid || (state_q == RTY_CLEAR) || (state_q == RTY_PREA);

  // Replays go out oldest first: the replayed row is the first owed one from the head
  for (genvar i = 0; i < WIN_DEPTH; i++) begin : g_order
    logic older;
    assign older = (head_q <= cur_ptr) ? (ptr_t'(i) >= head_q) && (ptr_t'(i) < cur_ptr) :
                                           (ptr_t'(i) >= head_q) || (ptr_t'(i) < cur_ptr);
    `ILO_ASSERT(replay_oldest_first, gnt_replay |-> !(older && replay_owed[i]))
  end

  // Requests and look-aheads go where the engine means them to
  `ILO_ASSERT(rty_gnt_requested, rty_gnt_i |-> rty_valid_o)
  `ILO_ASSERT(look_ahead_other_bank, look_ahead |-> next_bank != cur_bank)
  `ILO_ASSERT(look_far_other_bank, look_far |-> far_bank != cur_bank)
  `ILO_ASSERT(look_only_while_waiting, look |-> !cur_col_legal)
  `ILO_ASSERT(look_far_owed, far_valid_q |-> row_valid_q[far_ptr_q] && col_valid_q[far_ptr_q])
  `ILO_ASSERT(rty_no_replay_when_fatal, fatal_q |-> !gnt_replay)
  `ILO_ASSERT(refresh_blocked, $past(recovery_block_o) |-> !(slots_i[SLOT_MNT].valid && is_refresh(
                               slots_i[SLOT_MNT])))
  `ILO_ASSERT(busy_copy, busy_q == (alert_q.valid || (state_q != RTY_IDLE)))
  `ILO_ASSERT(fatal_copy, (fatal_out_q == fatal_q) && (live_q == !fatal_q))
  `ILO_ASSERT_KNOWN(rty_valid_known, rty_valid_o)
  `ILO_ASSERT_KNOWN(state_known, state_q)
  `ILO_COVER(cover_restart_in_replay, alert_q.valid && (state_q == RTY_REPLAY))
  `ILO_COVER(cover_alert_on_clear, alert_q.valid && (state_q == RTY_PREA))
  `ILO_COVER(cover_back_to_back, gnt_replay && $past(gnt_replay))
  `ILO_COVER(cover_look_ahead, look_ahead && rty_gnt_i)
  `ILO_COVER(cover_look_far, look_far && rty_gnt_i)

endmodule
