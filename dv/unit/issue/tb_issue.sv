// Unit testbench of the bank state, timing, issue, refresh, window and read
// return units
module tb_issue
  import ilo_pkg::*;
#(
    parameter int unsigned NUM_SID = 4
);

  localparam int unsigned NumBanks = NUM_SID * BANKS_PER_SID;

  // Test selection
  string       test_name;
  int unsigned seed;
  int unsigned run_cycles;
  int unsigned postpone;
  bit          all_bank;
  bit          random_timing;
  int unsigned act_rate;
  int unsigned pre_rate;
  int unsigned wr_rate;

  logic        clk = 1'b0;
  logic        rst_n = 1'b0;

  always #1 clk = !clk;

  timing_cfg_t                   timing;
  sched_cfg_t                    sched_cfg;

  // Design under test
  phy_cmd_slots_t                slots;
  col_issue_t                    col_issue;
  logic           [NumBanks-1:0] bank_open;
  row_t           [NumBanks-1:0] bank_row;
  logic           [NumBanks-1:0] idle_expired;
  logic [NumBanks-1:0] b_act_ok, b_act_ok_now, b_act_legal;
  logic [NumBanks-1:0] b_col_ok, b_col_ok_now, b_col_legal;
  logic [NumBanks-1:0] b_pre_ok, b_pre_ok_now, b_pre_legal;
  logic b_prea_legal, b_settled;
  logic [NumBanks-1:0] act_ok, pre_ok, rd_ok, wr_ok;
  slot_hold_t slot_hold;
  logic [NumBanks-1:0] act_ok_now, pre_ok_now, rd_ok_now, wr_ok_now;
  logic [NumBanks-1:0] act_legal, rd_legal, wr_legal, refpb_legal;
  logic quiet_legal, clear_legal;
  logic [NumBanks-1:0] ref_block, ref_claim, ref_cancel, bank_pending;
  logic ref_owed, refab_cancel;
  logic ref_wait, issue_ref_wait;
  logic ref_pre_valid, ref_pre_urgent, ref_pre_gnt;
  logic ref_valid, ref_urgent, ref_gnt;
  phy_cmd_t ref_pre_cmd, ref_cmd, owed_back;
  logic seq_valid, seq_gnt;
  phy_cmd_t seq_cmd;
  logic rty_valid, rty_gnt;
  phy_cmd_t   rty_cmd;
  col_issue_t rty_col;
  logic win_room, win_empty, rty_busy, rty_ref_wait, rty_fatal, recovery_block;
  cmd_event_t rty_event;
  rd_tag_t     owed_query;
  logic        owed_hit;
  wr_tag_t     wpe_entry;
  line_addr_t  wpe_line;
  phy_data_t   phy_rdata;
  rob_wr_t     rob_wr;
  merge_data_t merge_data;
  rd_done_t    rd_done;
  line_addr_t  rd_done_line;
  rd_event_t   rd_event;
  pin_obs_t    pin_obs;
  dead_pin_t   dead_pin;
  logic [3:0]  alert_fatal;
  wr_confirm_t wr_confirm;
  phy_alert_t  phy_alert;
  logic        phy_wpe;
  col_pick_t   col_pick;
  act_pick_t   act_pick;
  pre_pick_t   pre_pick;
  pick_block_t pick_block;
  logic        col_block;
  logic        act_block;
  logic        pre_block;
  logic [NumBanks-1:0] bank_block;
  logic [NUM_SID-1:0] act_sid_block;
  logic [NumBanks-1:0] claim_q;
  logic col_gnt, act_gnt, pre_gnt;
  logic hold;
  logic seq_busy;
  logic init_done;

  ilo_bank_state #(
      .NUM_SID(NUM_SID)
  ) u_bank_state (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .timing_i      (timing),
      .idle_close_i  (sched_cfg.idle_close),
      .slots_i       (slots),
      .ref_cancel_i  (ref_cancel),
      .bank_open_o   (bank_open),
      .bank_row_o    (bank_row),
      .idle_expired_o(idle_expired),
      .act_ok_o      (b_act_ok),
      .act_ok_now_o  (b_act_ok_now),
      .act_legal_o   (b_act_legal),
      .col_ok_o      (b_col_ok),
      .col_ok_now_o  (b_col_ok_now),
      .col_legal_o   (b_col_legal),
      .pre_ok_o      (b_pre_ok),
      .pre_ok_now_o  (b_pre_ok_now),
      .pre_legal_o   (b_pre_legal),
      .prea_legal_o  (b_prea_legal),
      .settled_o     (b_settled)
  );

  ilo_timing #(
      .NUM_SID(NUM_SID)
  ) u_timing (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .timing_i         (timing),
      .slots_i          (slots),
      .refab_cancel_i   (refab_cancel),
      .bank_act_ok_i    (b_act_ok),
      .bank_act_ok_now_i(b_act_ok_now),
      .bank_col_ok_i    (b_col_ok),
      .bank_col_ok_now_i(b_col_ok_now),
      .bank_pre_ok_i    (b_pre_ok),
      .bank_pre_ok_now_i(b_pre_ok_now),
      .act_ok_o         (act_ok),
      .pre_ok_o         (pre_ok),
      .rd_ok_o          (rd_ok),
      .wr_ok_o          (wr_ok),
      .hold_o           (slot_hold),
      .act_legal_o      (act_legal),
      .rd_legal_o       (rd_legal),
      .wr_legal_o       (wr_legal),
      .refpb_legal_o    (refpb_legal),
      .quiet_legal_o    (quiet_legal),
      .clear_legal_o    (clear_legal)
  );

  ilo_refresh #(
      .NUM_SID(NUM_SID)
  ) u_refresh (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .timing_i         (timing),
      .sched_cfg_i      (sched_cfg),
      .slots_i          (slots),
      .bank_pending_i   (bank_pending),
      .bank_ready_i     (b_act_legal),
      .bank_pre_legal_i (b_pre_legal),
      .bank_prea_legal_i(b_prea_legal),
      .bank_settled_i   (b_settled),
      .refpb_legal_i    (refpb_legal),
      .quiet_legal_i    (quiet_legal),
      .init_done_i      (init_done),
      .hold_i           (ref_wait),
      .ref_hold_i       (1'b0),
      .recovery_block_i (recovery_block),
      .owed_back_i      (owed_back),
      .ref_block_o      (ref_block),
      .ref_claim_o      (ref_claim),
      .ref_owed_o       (ref_owed),
      .ref_pre_valid_o  (ref_pre_valid),
      .ref_pre_urgent_o (ref_pre_urgent),
      .ref_pre_o        (ref_pre_cmd),
      .ref_pre_gnt_i    (ref_pre_gnt),
      .ref_valid_o      (ref_valid),
      .ref_urgent_o     (ref_urgent),
      .ref_cmd_o        (ref_cmd),
      .ref_gnt_i        (ref_gnt)
  );

  // Refresh-port requests of the alert_refresh test. Each is offered in place
  // of the refresh manager's, which waits meanwhile, and like the refresh
  // manager's it is held back while the recovery blocks refresh. The refresh
  // wait does not hold an injected request, so while one is offered the
  // wait is applied here to the refresh manager's other request.
  phy_cmd_t inj_ref = '0;
  phy_cmd_t inj_pre = '0;
  logic issue_ref_pre_valid, issue_ref_pre_urgent, issue_ref_pre_gnt;
  logic issue_ref_valid, issue_ref_urgent, issue_ref_gnt;
  phy_cmd_t issue_ref_pre_cmd, issue_ref_cmd;

  assign ref_wait = hold || rty_ref_wait;
  assign issue_ref_wait = ref_wait && !inj_pre.valid && !inj_ref.valid;

  always_comb begin
    issue_ref_pre_valid  = ref_pre_valid;
    issue_ref_pre_urgent = ref_pre_urgent;
    issue_ref_pre_cmd    = ref_pre_cmd;
    issue_ref_valid      = ref_valid;
    issue_ref_urgent     = ref_urgent;
    issue_ref_cmd        = ref_cmd;
    if (ref_wait && !issue_ref_wait) begin
      if (!ref_pre_urgent) issue_ref_pre_valid = 1'b0;
      if (!ref_urgent) issue_ref_valid = 1'b0;
    end
    if (inj_pre.valid) begin
      issue_ref_pre_valid  = !recovery_block;
      issue_ref_pre_urgent = 1'b0;
      issue_ref_pre_cmd    = inj_pre;
    end
    if (inj_ref.valid) begin
      issue_ref_valid  = !recovery_block;
      issue_ref_urgent = 1'b0;
      issue_ref_cmd    = inj_ref;
    end
  end

  assign ref_pre_gnt = issue_ref_pre_gnt && !inj_pre.valid;
  assign ref_gnt     = issue_ref_gnt && !inj_ref.valid;

  always @(posedge clk) begin
    if (inj_pre.valid && issue_ref_pre_gnt) inj_pre.valid <= 1'b0;
    if (inj_ref.valid && issue_ref_gnt) inj_ref.valid <= 1'b0;
  end

  ilo_cmd_issue #(
      .NUM_SID(NUM_SID)
  ) u_cmd_issue (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .col_pick_i       (col_pick),
      .col_gnt_o        (col_gnt),
      .act_pick_i       (act_pick),
      .act_gnt_o        (act_gnt),
      .pre_pick_i       (pre_pick),
      .pre_gnt_o        (pre_gnt),
      .ref_pre_valid_i  (issue_ref_pre_valid),
      .ref_pre_urgent_i (issue_ref_pre_urgent),
      .ref_pre_i        (issue_ref_pre_cmd),
      .ref_pre_gnt_o    (issue_ref_pre_gnt),
      .ref_valid_i      (issue_ref_valid),
      .ref_urgent_i     (issue_ref_urgent),
      .ref_cmd_i        (issue_ref_cmd),
      .ref_gnt_o        (issue_ref_gnt),
      .ref_wait_i       (issue_ref_wait),
      .seq_valid_i      (seq_valid),
      .seq_cmd_i        (seq_cmd),
      .seq_gnt_o        (seq_gnt),
      .rty_valid_i      (rty_valid),
      .rty_cmd_i        (rty_cmd),
      .rty_col_i        (rty_col),
      .rty_gnt_o        (rty_gnt),
      .win_room_i       (win_room),
      .issue_hold_i     (1'b0),
      .alert_i          (phy_alert.valid),
      .recovery_busy_i  (rty_busy),
      .bank_act_legal_i (b_act_legal),
      .bank_col_legal_i (b_col_legal),
      .bank_pre_legal_i (b_pre_legal),
      .bank_prea_legal_i(b_prea_legal),
      .bank_settled_i   (b_settled),
      .act_legal_i      (act_legal),
      .rd_legal_i       (rd_legal),
      .wr_legal_i       (wr_legal),
      .refpb_legal_i    (refpb_legal),
      .quiet_legal_i    (quiet_legal),
      .clear_legal_i    (clear_legal),
      .ref_claim_i      (ref_claim),
      .block_o          (pick_block),
      .slots_o          (slots),
      .col_issue_o      (col_issue)
  );

  ilo_retry #(
      .NUM_SID(NUM_SID)
  ) u_retry (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .timing_i        (timing),
      .alert_fatal_i   (alert_fatal),
      .slots_i         (slots),
      .col_issue_i     (col_issue),
      .bank_open_i     (bank_open),
      .bank_row_i      (bank_row),
      .phy_alert_i     (phy_alert),
      .alert_enable_i  (1'b1),
      .phy_wpe_i       (phy_wpe),
      .wr_confirm_o    (wr_confirm),
      .win_room_o      (win_room),
      .win_empty_o     (win_empty),
      .busy_o          (rty_busy),
      .ref_wait_o      (rty_ref_wait),
      .fatal_o         (rty_fatal),
      .cmd_event_o     (rty_event),
      .wpe_entry_o     (wpe_entry),
      .wpe_line_i      (wpe_line),
      .owed_query_i    (owed_query),
      .owed_hit_o      (owed_hit),
      .bank_act_legal_i(b_act_legal),
      .bank_col_legal_i(b_col_legal),
      .act_legal_i     (act_legal),
      .rd_legal_i      (rd_legal),
      .wr_legal_i      (wr_legal),
      .rty_valid_o     (rty_valid),
      .rty_cmd_o       (rty_cmd),
      .rty_col_o       (rty_col),
      .rty_gnt_i       (rty_gnt),
      .recovery_block_o(recovery_block),
      .owed_back_o     (owed_back),
      .ref_cancel_o    (ref_cancel),
      .refab_cancel_o  (refab_cancel)
  );

  ilo_rd_return u_rd_return (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .col_issue_i   (col_issue),
      .timing_i      (timing),
      .phy_rdata_i   (phy_rdata),
      .dead_pin_i    (dead_pin),
      .owed_query_o  (owed_query),
      .owed_hit_i    (owed_hit),
      .rob_wr_o      (rob_wr),
      .merge_data_o  (merge_data),
      .rd_done_o     (rd_done),
      .rd_done_line_i(rd_done_line),
      .rd_event_o    (rd_event),
      .pin_obs_o     (pin_obs)
  );

  // Lines are a fixed function of the entry, so that events can be checked
  function automatic line_addr_t rd_line_of(rd_tag_t entry);
    return line_addr_t'({8'h5A, entry});
  endfunction

  function automatic line_addr_t wr_line_of(wr_tag_t entry);
    return line_addr_t'({8'hA5, entry});
  endfunction

  assign wpe_line     = wr_line_of(wpe_entry);
  assign rd_done_line = rd_line_of(rd_done.entry);
  assign dead_pin     = '0;

  issue_rule_checker #(
      .NUM_SID(NUM_SID)
  ) u_checker (
      .clk_i      (clk),
      .slots_i    (slots),
      .col_issue_i(col_issue),
      .timing_i   (timing),
      .postpone_i (postpone),
      .alert_o    (phy_alert),
      .wpe_o      (phy_wpe),
      .rdata_o    (phy_rdata)
  );

  assign hold = seq_busy || rty_busy;

  // Sequencer model: settle, clearing write, precharge-all, refresh
  // catch-up, then a few mode-register writes
  phy_cmd_t init_list[$];
  int unsigned settle_left = 0;

  function automatic phy_cmd_t make_pre(int bank);
    phy_cmd_t c;
    c = '0;
    c.valid = 1'b1;
    c.cmd = CMD_PRE;
    c.bank = bank_addr_t'(bank);
    return c;
  endfunction

  function automatic phy_cmd_t mk(cmd_e cmd, mr_addr_t mr_addr = '0, mr_data_t mr_data = '0);
    phy_cmd_t c;
    c = '0;
    c.valid = 1'b1;
    c.cmd = cmd;
    c.mr_addr = mr_addr;
    c.mr_data = mr_data;
    return c;
  endfunction

  task automatic load_init();
    init_list.delete();
    init_list.push_back(mk(CMD_MRW, MR_CLEAR_ADDR, MR_CLEAR_DATA));
    init_list.push_back(mk(CMD_PREA));
    for (int i = 0; i <= int'(postpone); i++) init_list.push_back(mk(CMD_REFAB));
    for (int i = 0; i < 3; i++)
      init_list.push_back(mk(CMD_MRW, mr_addr_t'(i), mr_data_t'(8'h10 + i)));
    settle_left = 300;
  endtask

  assign seq_busy = (init_list.size() != 0);

  always @(posedge clk) begin
    if (!rst_n) init_done <= 1'b0;
    else if (!seq_busy) init_done <= 1'b1;
  end
  assign seq_valid = seq_busy && (settle_left == 0);
  assign seq_cmd   = seq_busy ? init_list[0] : '0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (settle_left != 0) settle_left <= settle_left - 1;
      else if (seq_valid && seq_gnt) void'(init_list.pop_front());
    end
  end

  // Scheduler model, stage one: eligibility from the bank state it tracks
  // from the slots and the stage-one checks
  bit tb_open[NumBanks];
  logic [NumBanks-1:0] want_act, want_pre, want_wr;
  logic [NumBanks-1:0] elig_rd_q, elig_wr_q, elig_act_q, elig_pre_q;
  int unsigned pick_start_q;
  row_t        pick_row_q;
  wr_tag_t     wr_tag_q;
  bit          wr_busy       [WBUF_DEPTH];

  // Read and write phases of random length, as a scheduler drains writes
  bit          write_mode;
  int unsigned mode_left = 0;

  always @(posedge clk) begin
    if (mode_left == 0) begin
      write_mode <= ($urandom_range(99) < wr_rate);
      mode_left  <= $urandom_range(10, 120);
    end else begin
      mode_left <= mode_left - 1;
    end
    for (int b = 0; b < NumBanks; b++) begin
      want_act[b] <= ($urandom_range(99) < act_rate);
      want_pre[b] <= ($urandom_range(99) < pre_rate);
      want_wr[b]  <= write_mode;
    end
    bank_pending <= want_act | {NumBanks{test_name == "hot"}};
    pick_start_q <= $urandom_range(NumBanks - 1);
    pick_row_q   <= row_t'($urandom);
  end

  always @(posedge clk) begin
    for (int b = 0; b < NumBanks; b++) begin
      elig_rd_q[b]  <= tb_open[b] && !want_wr[b] && rd_ok[b] && !ref_claim[b];
      elig_wr_q[b]  <= tb_open[b] && want_wr[b] && wr_ok[b] && !ref_claim[b];
      elig_act_q[b] <= !tb_open[b] && want_act[b] && act_ok[b] && !ref_block[b] && !ref_claim[b];
      elig_pre_q[b] <= tb_open[b] && want_pre[b] && pre_ok[b] && !ref_claim[b];
    end
    if (!rst_n) begin
      for (int b = 0; b < NumBanks; b++) tb_open[b] = 0;
    end else begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (slots[s].valid) begin
          int b;
          b = int'(slots[s].bank) % NumBanks;
          case (slots[s].cmd)
            CMD_ACT:  tb_open[b] = 1;
            CMD_PRE:  tb_open[b] = 0;
            CMD_PREA: for (int i = 0; i < NumBanks; i++) tb_open[i] = 0;
            default:  ;
          endcase
        end
      end
    end
  end

  // Stage two: one random pick per picker among the registered
  // eligibility masked by the checks against the slots now
  function automatic int pick_from(logic [NumBanks-1:0] cand, int unsigned start);
    for (int i = 0; i < NumBanks; i++) begin
      int b;
      b = (int'(start) + i) % NumBanks;
      if (cand[b]) return b;
    end
    return -1;
  endfunction

  function automatic bank_addr_t bank_addr(int b);
    return bank_addr_t'(b);
  endfunction

  int col_bank, act_bank, pre_bank;
  logic [NumBanks-1:0] col_cand;
  logic [NumBanks-1:0] act_free;

  // Per-bank stage-two checks: the same-bank part of ilo_bank_state and the
  // channel holds of ilo_timing, decoded by their scope as the issue document
  // states it
  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      bank_addr_t bank;
      logic same_col_group;
      logic same_act_group;
      bank = bank_addr(b);
      same_col_group = slots[SLOT_COL].bank.sid == bank.sid && slots[SLOT_COL].bank.bg == bank.bg;
      same_act_group = slots[SLOT_ACT].bank.sid == bank.sid && slots[SLOT_ACT].bank.bg == bank.bg;
      rd_ok_now[b] = b_col_ok_now[b] && !slot_hold.rd_all &&
          !(slot_hold.rd_group && same_col_group);
      wr_ok_now[b] = b_col_ok_now[b] && !slot_hold.wr_all &&
          !(slot_hold.wr_group && same_col_group);
      act_ok_now[b] = b_act_ok_now[b] && !slot_hold.act_all &&
          !(slot_hold.act_group && same_act_group) &&
          !(slot_hold.act_sid && slots[SLOT_ACT].bank.sid == bank.sid) &&
          !(slot_hold.ref_sid && slots[SLOT_MNT].bank.sid == bank.sid);
      pre_ok_now[b] = b_pre_ok_now[b] && !slot_hold.pre_all &&
          !(slot_hold.pre_col_bank && slots[SLOT_COL].bank == bank);
    end
  end

  // Blocked banks and stack IDs of the issue stage. The banks are those of
  // the refresh claims of the cycle before, which urgent refreshes may take.
  function automatic logic [NumBanks+NUM_SID-1:0] block_vectors(pick_block_t block,
                                                                logic [NumBanks-1:0] claim);
    logic [NUM_SID-1:0] sids;
    for (int s = 0; s < NUM_SID; s++) sids[s] = block.act_sid[s];
    return {claim, sids};
  endfunction

  always @(posedge clk) claim_q <= rst_n ? ref_claim : '0;

  always_comb begin
    {col_block, act_block, pre_block} = {pick_block.col, pick_block.act, pick_block.pre};
    {bank_block, act_sid_block} = block_vectors(pick_block, claim_q);
  end

  // The issue stage grants every pick, so stage two leaves out what it blocks
  function automatic logic [NumBanks-1:0] sid_free(logic [NUM_SID-1:0] block);
    logic [NumBanks-1:0] free;
    for (int b = 0; b < NumBanks; b++) free[b] = !block[b/16];
    return free;
  endfunction

  // Reads carry a running entry number, so that every read is known by its
  // tag. A read that fails on the link is read again first, with its entry.
  rd_tag_t rd_tag_q;
  bit      draining = 0;
  rd_tag_t rd_retry_q[$];
  int unsigned link_failures = 0;

  always_comb begin
    col_cand = ((elig_rd_q & rd_ok_now) | (elig_wr_q & wr_ok_now)) & ~bank_block &
        {NumBanks{!col_block}};
    act_free = ~bank_block & sid_free(act_sid_block) & {NumBanks{!act_block}};
    col_bank = (hold || draining) ? -1 : pick_from(col_cand, pick_start_q);
    act_bank = (hold || draining) ? -1 : pick_from(elig_act_q & act_ok_now & act_free,
                                                   pick_start_q + 7);
    // Like stage one, no precharge to a bank with a column candidate, because
    // the issue stage grants both picks without a clash check
    pre_bank = hold ? -1 : pick_from(elig_pre_q & ~elig_rd_q & ~elig_wr_q & pre_ok_now &
                                     ~bank_block & {NumBanks{!pre_block}}, pick_start_q + 13);

    col_pick = '0;
    if (col_bank >= 0) begin
      col_pick.valid = 1'b1;
      col_pick.write = elig_wr_q[col_bank];
      col_pick.bank  = bank_addr(col_bank);
      col_pick.row   = bank_row[col_bank];
      col_pick.col   = col_t'(pick_start_q);
      col_pick.rd.entry = (rd_retry_q.size() != 0) ? rd_retry_q[0] : rd_tag_q;
      col_pick.wr    = wr_tag_q;
      col_pick.valid = !elig_wr_q[col_bank] || !wr_busy[wr_tag_q];
    end
    act_pick = '0;
    if (act_bank >= 0) begin
      act_pick.valid = 1'b1;
      act_pick.bank  = bank_addr(act_bank);
      act_pick.row   = pick_row_q;
    end
    pre_pick = '0;
    if (pre_bank >= 0) begin
      pre_pick.valid = 1'b1;
      pre_pick.bank  = bank_addr(pre_bank);
    end
  end

  // Idle close: open and no ACT, RD or WR for idle_close cycles
  longint last_use [NumBanks];
  bit     idle_open[NumBanks];

  always @(posedge clk) begin
    for (int b = 0; b < NumBanks; b++) begin
      bit expired;
      expired = idle_open[b] && (cycle - last_use[b] >= longint'(sched_cfg.idle_close));
      if (rst_n && cycle > 2 && idle_expired[b] != expired)
        tb_fail($sformatf(
                "idle_expired of bank %0d is %0d, expected %0d", b, idle_expired[b], expired));
    end
    for (int s = 0; s < NUM_SLOTS; s++) begin
      if (slots[s].valid) begin
        int b;
        b = int'(slots[s].bank) % NumBanks;
        case (slots[s].cmd)
          CMD_ACT: begin
            idle_open[b] = 1;
            last_use[b]  = cycle;
          end
          CMD_RD, CMD_WR: last_use[b] = cycle;
          CMD_PRE: idle_open[b] = 0;
          CMD_PREA: for (int i = 0; i < NumBanks; i++) idle_open[i] = 0;
          default: ;
        endcase
      end
    end
    if (!rst_n) begin
      for (int b = 0; b < NumBanks; b++) idle_open[b] = 0;
    end
  end

  // An urgent refresh finishes within the spacings that can hold it
  int unsigned claim_len[NumBanks];
  int unsigned claim_worst = 0;
  int unsigned claim_bound;

  always @(posedge clk) begin
    claim_bound = timing.t_ras + timing.t_wr + timing.t_rtp + timing.t_rp + 3 * timing.t_rrefd + 24;
    for (int b = 0; b < NumBanks; b++) begin
      if (!rst_n || !ref_claim[b]) begin
        claim_len[b] = 0;
      end else begin
        claim_len[b]++;
        if (claim_len[b] > claim_worst) claim_worst = claim_len[b];
        if (claim_len[b] == claim_bound + 1)
          tb_fail($sformatf("urgent refresh of bank %0d takes more than %0d cycles", b, claim_bound
                  ));
      end
    end
  end

  // Write tags in flight until confirmed, in the order the pickers issued them
  wr_tag_t     writes           [$];
  longint      wr_sent          [wr_tag_t];
  longint      cycle = 0;
  int unsigned errors = 0;
  int unsigned confirms = 0;
  longint      fatal_cycle = -1;
  longint      last_replay = -1000;
  longint      last_error = -1000;
  int unsigned reads_checked = 0;
  int unsigned wpe_events = 0;
  int unsigned exhausted_events = 0;
  int unsigned alert_events = 0;
  int unsigned fatal_events = 0;

  // +TRACE prints every command on the PHY with the engine's state
  bit trace_on = 0;

  initial trace_on = $test$plusargs("TRACE");

  always @(posedge clk) begin
    if (trace_on && rst_n) begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (slots[s].valid)
          $display("PHY @%0d %-9s bank %0d row %h col %0d%s", cycle, slots[s].cmd.name(),
                   int'(slots[s].bank) % NumBanks, slots[s].row, slots[s].col,
                   (s == SLOT_COL && u_retry.rep_col_q) ? " replay" : "");
      end
      if (phy_alert.valid) $display("PHY @%0d alert slot %0d", cycle, phy_alert.slot);
      if (phy_wpe) $display("PHY @%0d write-parity error", cycle);
    end
  end

  always @(negedge clk) begin
    if (trace_on && rst_n && u_cmd_issue.gnt != '0)
      $display("GNT @%0d sources %b legal %b pre bank %0d", cycle, u_cmd_issue.gnt,
               u_cmd_issue.req_legal, int'(pre_pick.bank) % NumBanks);
  end

  task automatic tb_fail(string msg);
    errors++;
    $display("ERROR: cycle %0d: %s", cycle, msg);
  endtask

  function automatic int unsigned lost_of(rd_tag_t entry);
    return u_checker.rd_lost.exists(entry) ? u_checker.rd_lost[entry] : 0;
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      // A reset drops every command not yet on the PHY
      writes.delete();
      wr_sent.delete();
      u_checker.rd_exec.delete();
      u_checker.rd_lost.delete();
      u_checker.rd_results.delete();
      u_checker.cmd_expect.delete();
      u_checker.order_key.delete();
      u_checker.owed_key.delete();
      u_checker.owed_drop.delete();
      rd_retry_q.delete();
      for (int i = 0; i < WBUF_DEPTH; i++) wr_busy[i] = 0;
      wr_tag_q <= '0;
      rd_tag_q <= '0;
    end else begin
      // Grants only for requests, and every granted pick on the PHY next cycle
      if (col_gnt && !col_pick.valid) tb_fail("column grant without a pick");
      if (col_gnt)
        u_checker.order_key.delete(col_pick.write ? (1 << 16) | int'(col_pick.wr) :
                                                    int'(col_pick.rd.entry));
      if (col_gnt && col_pick.write) begin
        wr_busy[col_pick.wr] = 1;
        writes.push_back(col_pick.wr);
        u_checker.wr_exec[col_pick.wr] = 0;
        u_checker.wr_fails[col_pick.wr] = 0;
        u_checker.wr_last_ok.delete(col_pick.wr);
        wr_tag_q <= wr_tag_q + 1'b1;
      end else if (wr_busy[wr_tag_q]) begin
        wr_tag_q <= wr_tag_q + 1'b1;
      end

      // A new read takes its entry over from a read that must have executed
      // once plus once per link loss
      if (col_gnt && !col_pick.write && rd_retry_q.size() != 0) begin
        void'(rd_retry_q.pop_front());
      end else if (col_gnt && !col_pick.write) begin
        if (u_checker.rd_exec.exists(col_pick.rd.entry)) begin
          if (u_checker.rd_exec[col_pick.rd.entry] != 1 + lost_of(col_pick.rd.entry))
            tb_fail($sformatf("read entry %0d executed %0d times, lost %0d", col_pick.rd.entry,
                              u_checker.rd_exec[col_pick.rd.entry], lost_of(col_pick.rd.entry)));
          reads_checked++;
        end
        u_checker.rd_exec[col_pick.rd.entry] = 0;
        u_checker.rd_lost.delete(col_pick.rd.entry);
        rd_tag_q <= rd_tag_q + 1'b1;
      end

      if (col_issue.valid && col_issue.write) wr_sent[col_issue.wr] = cycle;
      if (col_issue.valid != slots[SLOT_COL].valid) tb_fail("col_issue not aligned with slot 2");

      // Confirmations in issue order, after the last send is past both
      // horizons, once per send that failed write parity plus one, at most four
      if (wr_confirm.valid) begin
        confirms++;
        if (writes.size() == 0) begin
          tb_fail("confirmation without a write");
        end else begin
          wr_tag_t w;
          int unsigned fails, expect_exec;
          w = writes.pop_front();
          if (w != wr_confirm.entry)
            tb_fail($sformatf("confirmed entry %0d, expected %0d", wr_confirm.entry, w));
          if (cycle - wr_sent[w] <= longint'(timing.alert_lat) ||
              cycle - wr_sent[w] <= longint'(timing.wpe_lat))
            tb_fail($sformatf("write of cycle %0d confirmed inside the error horizon", wr_sent[w]));
          fails = u_checker.wr_fails[w];
          expect_exec = (fails > 3 ? 3 : fails) + 1;
          if (fails > 4 || u_checker.wr_exec[w] != expect_exec)
            tb_fail($sformatf("write %0d confirmed after %0d executions and %0d parity failures",
                              w, u_checker.wr_exec[w], fails));
          if (fatal_cycle >= 0) tb_fail("confirmation after a fatal error");
          wr_busy[w] = 0;
        end
      end

      // A write whose last send executed cleanly is confirmed within the
      // horizon plus the rows queued ahead of it. An older command that is
      // owed holds the window, so the bound counts from the last replay, and
      // a resend that needs its row reopened may take up to 120 cycles after
      // the error.
      if (u_retry.rep_col_q || u_retry.rep_mnt_q) last_replay = cycle;
      if (phy_alert.valid || phy_wpe) last_error = cycle;
      if (writes.size() != 0 && u_checker.wr_last_ok.exists(writes[0]) &&
          cycle - u_checker.wr_last_ok[writes[0]] > longint'(timing.alert_lat) +
          longint'(timing.wpe_lat) + 56 && cycle - last_replay > longint'(timing.alert_lat) +
          longint'(timing.wpe_lat) + 56 && cycle - last_error > 120 && fatal_cycle < 0) begin
        tb_fail($sformatf("write %0d sent at cycle %0d never confirmed", writes[0],
                          u_checker.wr_last_ok[writes[0]]));
        void'(writes.pop_front());
      end

      if (rty_fatal && fatal_cycle < 0) fatal_cycle = cycle;
      if (rty_event.wpe_replay) wpe_events++;
      if (rty_event.wpe_exhausted) exhausted_events++;
      if (rty_event.alert) alert_events++;
      if (rty_event.fatal) fatal_events++;
      check_cmd_events();
      check_read_results();

      // The design's own owed count stays within the limit while nothing
      // holds refresh back, and one more across a recovery
      if (init_done) begin
        int unsigned allowed;
        allowed = (postpone == 0 ? 1 : postpone) + (u_checker.alerts != 0 ? 1 : 0);
        for (int b = 0; b < NumBanks; b++) begin
          if (u_refresh.owed_q[b] > 4'(allowed))
            tb_fail($sformatf(
                    "bank %0d owes %0d refreshes in the refresh manager", b, u_refresh.owed_q[b]));
        end
        if (u_refresh.owed_all_q > 4'(allowed))
          tb_fail($sformatf("the channel owes %0d all-bank refreshes", u_refresh.owed_all_q));
      end
    end
  end

  // Events of the retry engine: each return on the pins gives its flag three
  // cycles later, with the failing command's address or the write's line
  task automatic check_cmd_events();
    bit want_alert, want_wpe, want_spent;
    dram_addr_t want_addr;
    int want_slot;
    wr_tag_t want_entry;
    want_alert = 0;
    want_wpe = 0;
    want_spent = 0;
    want_addr = '0;
    want_slot = 0;
    want_entry = '0;
    while (u_checker.cmd_expect.size() != 0 && u_checker.cmd_expect[0].due <= cycle) begin
      if (u_checker.cmd_expect[0].due < cycle) begin
        tb_fail($sformatf("event due at cycle %0d never came", u_checker.cmd_expect[0].due));
      end else if (u_checker.cmd_expect[0].alert) begin
        want_alert = 1;
        want_addr  = u_checker.cmd_expect[0].addr;
        want_slot  = u_checker.cmd_expect[0].slot;
      end else if (fatal_cycle < 0) begin
        want_entry = u_checker.cmd_expect[0].entry;
        if (u_checker.cmd_expect[0].exhausted) want_spent = 1;
        else want_wpe = 1;
      end
      void'(u_checker.cmd_expect.pop_front());
    end
    if (rty_event.alert != want_alert || rty_event.wpe_replay != want_wpe ||
        rty_event.wpe_exhausted != want_spent)
      tb_fail($sformatf("events alert %0d wpe %0d exhausted %0d, expected %0d %0d %0d",
                        rty_event.alert, rty_event.wpe_replay, rty_event.wpe_exhausted,
                        want_alert, want_wpe, want_spent));
    if (want_alert && (rty_event.alert_addr != want_addr || int'(rty_event.alert_slot) != want_slot))
      tb_fail($sformatf("alert names slot %0d address %h, expected slot %0d address %h",
                        rty_event.alert_slot, rty_event.alert_addr, want_slot, want_addr));
    if (!want_alert && (rty_event.alert_addr != '0 || rty_event.alert_slot != '0))
      tb_fail("alert fields set without an alert");
    if ((want_wpe || want_spent) && rty_event.line != wr_line_of(want_entry))
      tb_fail($sformatf("write-parity event names line %h, expected %h", rty_event.line,
                        wr_line_of(want_entry)));
    if (!(want_wpe || want_spent) && rty_event.line != '0)
      tb_fail("line set without a write-parity event");
  endtask

  // Results of the read data path: one per read that the stack executed, in
  // order, at the decision point plus two, and a link failure exactly for a
  // lost read, which is then read again. A read event follows one cycle
  // later with the read's line.
  rd_done_t rd_done_q;

  task automatic check_read_results();
    int unsigned decision;
    decision = int'(timing.rl) + int'(timing.phy_rd_delay) + 1;
    if (int'(timing.alert_lat) + 2 > decision) decision = int'(timing.alert_lat) + 2;
    if (rd_done.valid) begin
      if (u_checker.rd_results.size() == 0) begin
        tb_fail($sformatf("read result for entry %0d without an executed read", rd_done.entry));
      end else begin
        rd_status_e status;
        rd_tag_t want_entry;
        longint want_at;
        want_entry = u_checker.rd_results[0].entry;
        want_at = u_checker.rd_results[0].at;
        status = u_checker.rd_results[0].lost ? RD_LINK_FAIL : RD_CLEAN;
        void'(u_checker.rd_results.pop_front());
        if (rd_done.entry != want_entry || rd_done.status != status)
          tb_fail($sformatf("read result entry %0d %s, expected entry %0d %s (read of cycle %0d)",
                            rd_done.entry, rd_done.status.name(), want_entry, status.name(),
                            want_at));
        else if (cycle - want_at != longint'(decision) + 2)
          tb_fail($sformatf("read of cycle %0d has its result after %0d cycles, expected %0d",
                            want_at, cycle - want_at, decision + 2));
        if (rd_done.status == RD_LINK_FAIL) begin
          link_failures++;
          rd_retry_q.push_back(rd_done.entry);
        end
        if (rob_wr.valid != (rd_done.status == RD_CLEAN) || (rob_wr.valid && rob_wr.poison))
          tb_fail("reorder-buffer write does not match the result");
      end
    end
    if (u_checker.rd_results.size() != 0 &&
        cycle - u_checker.rd_results[0].at > longint'(decision) + 2)
      tb_fail($sformatf("read of cycle %0d has no result", u_checker.rd_results[0].at));

    if (rd_done_q.valid) begin
      if (rd_event.link_retry != (rd_done_q.status == RD_LINK_FAIL) || rd_event.corrected ||
          rd_event.uncorrectable || rd_event.link_exhausted ||
          rd_event.line != (rd_event.link_retry ? rd_line_of(rd_done_q.entry) : '0))
        tb_fail($sformatf("read event %p for result %p", rd_event, rd_done_q));
    end else if (rd_event != '0) begin
      tb_fail("read event without a result");
    end
    rd_done_q <= rd_done;
  endtask

  // A second issue stage takes random requests from every source against
  // random legality, and its grants are checked against the grant rules
  col_pick_t r_col_pick;
  act_pick_t r_act_pick;
  pre_pick_t r_pre_pick;
  col_pick_t r_col_pick_raw;
  act_pick_t r_act_pick_raw;
  pre_pick_t r_pre_pick_raw;
  pick_block_t r_pick_block;
  logic r_col_block, r_act_block, r_pre_block;
  logic [NumBanks-1:0] r_bank_block;
  logic [NUM_SID-1:0] r_act_sid_block;
  logic [NumBanks-1:0] r_ref_claim;
  logic [NumBanks-1:0] r_claim_q;

  always_comb begin
    {r_col_block, r_act_block, r_pre_block} =
        {r_pick_block.col, r_pick_block.act, r_pick_block.pre};
    {r_bank_block, r_act_sid_block} = block_vectors(r_pick_block, r_claim_q);
  end
  logic r_col_gnt, r_act_gnt, r_pre_gnt;
  logic r_ref_pre_valid, r_ref_pre_urgent, r_ref_pre_gnt;
  logic r_ref_valid, r_ref_urgent, r_ref_gnt;
  phy_cmd_t r_ref_pre, r_ref_cmd, r_seq_cmd, r_rty_cmd;
  logic r_seq_valid, r_seq_gnt, r_rty_valid, r_rty_gnt, r_room;
  logic r_alert, r_recovery;
  logic r_ref_wait;
  col_issue_t r_rty_col, r_col_issue;
  logic [NumBanks-1:0] r_bank_act_legal, r_bank_col_legal, r_bank_pre_legal;
  logic r_bank_prea_legal, r_bank_settled;
  logic [NumBanks-1:0] r_act_legal, r_rd_legal, r_wr_legal, r_refpb_legal;
  logic r_quiet_legal, r_clear_legal;
  phy_cmd_slots_t r_slots;
  int unsigned    r_grants = 0;
  int unsigned    r_refusals = 0;

  ilo_cmd_issue #(
      .NUM_SID(NUM_SID)
  ) u_issue_rand (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .col_pick_i       (r_col_pick),
      .col_gnt_o        (r_col_gnt),
      .act_pick_i       (r_act_pick),
      .act_gnt_o        (r_act_gnt),
      .pre_pick_i       (r_pre_pick),
      .pre_gnt_o        (r_pre_gnt),
      .ref_pre_valid_i  (r_ref_pre_valid),
      .ref_pre_urgent_i (r_ref_pre_urgent),
      .ref_pre_i        (r_ref_pre),
      .ref_pre_gnt_o    (r_ref_pre_gnt),
      .ref_valid_i      (r_ref_valid),
      .ref_urgent_i     (r_ref_urgent),
      .ref_cmd_i        (r_ref_cmd),
      .ref_gnt_o        (r_ref_gnt),
      .ref_wait_i       (r_ref_wait),
      .seq_valid_i      (r_seq_valid),
      .seq_cmd_i        (r_seq_cmd),
      .seq_gnt_o        (r_seq_gnt),
      .rty_valid_i      (r_rty_valid),
      .rty_cmd_i        (r_rty_cmd),
      .rty_col_i        (r_rty_col),
      .rty_gnt_o        (r_rty_gnt),
      .win_room_i       (r_room),
      .alert_i          (r_alert),
      .recovery_busy_i  (r_recovery),
      .bank_act_legal_i (r_bank_act_legal),
      .bank_col_legal_i (r_bank_col_legal),
      .bank_pre_legal_i (r_bank_pre_legal),
      .bank_prea_legal_i(r_bank_prea_legal),
      .bank_settled_i   (r_bank_settled),
      .act_legal_i      (r_act_legal),
      .rd_legal_i       (r_rd_legal),
      .wr_legal_i       (r_wr_legal),
      .refpb_legal_i    (r_refpb_legal),
      .quiet_legal_i    (r_quiet_legal),
      .clear_legal_i    (r_clear_legal),
      .ref_claim_i      (r_ref_claim),
      .block_o          (r_pick_block),
      .slots_o          (r_slots),
      .col_issue_o      (r_col_issue)
  );

  // Random picks keep out of the blocks, as stage two does, and out of each
  // other's banks
  always_comb begin
    int cb, ab, pb;
    cb = int'(r_col_pick_raw.bank) % NumBanks;
    ab = int'(r_act_pick_raw.bank) % NumBanks;
    pb = int'(r_pre_pick_raw.bank) % NumBanks;
    r_col_pick = r_col_pick_raw;
    r_act_pick = r_act_pick_raw;
    r_pre_pick = r_pre_pick_raw;
    if (r_col_block || r_bank_block[cb]) r_col_pick.valid = 1'b0;
    if (r_act_block || r_bank_block[ab] || r_act_sid_block[ab/16]) r_act_pick.valid = 1'b0;
    if (r_pre_block || r_bank_block[pb]) r_pre_pick.valid = 1'b0;
    // Stage one never offers two picks to one bank: activates need a closed
    // bank, and precharges an open one without a hit
    if (r_col_pick.valid && (r_act_pick.bank == r_col_pick.bank)) r_act_pick.valid = 1'b0;
    if ((r_col_pick.valid && (r_pre_pick.bank == r_col_pick.bank)) ||
        (r_act_pick.valid && (r_pre_pick.bank == r_act_pick.bank)))
      r_pre_pick.valid = 1'b0;
  end

  // Few banks, so that requests meet on one bank or stack ID often
  function automatic bank_addr_t rand_bank();
    int b;
    b = $urandom_range(3);
    if (NUM_SID > 1) b += 16 * $urandom_range(1);
    return bank_addr_t'(b);
  endfunction

  function automatic phy_cmd_t rand_cmd(cmd_e choices[$]);
    phy_cmd_t c;
    c = phy_cmd_t'({$urandom, $urandom});
    c.cmd = choices[$urandom_range(choices.size()-1)];
    c.bank = rand_bank();
    if ($urandom_range(3) == 0) begin
      c.mr_addr = MR_CLEAR_ADDR;
      c.mr_data = MR_CLEAR_DATA;
    end
    return c;
  endfunction

  cmd_e any_cmd[$] = '{CMD_PRE, CMD_PREA, CMD_ACT, CMD_RD, CMD_WR, CMD_REFPB, CMD_REFAB, CMD_MRW};
  cmd_e no_refresh[$] = '{CMD_PRE, CMD_PREA, CMD_ACT, CMD_RD, CMD_WR, CMD_MRW};

  always @(posedge clk) begin
    bank_addr_t col_bank_r, act_bank_r, pre_bank_r;
    phy_cmd_t   rty_cmd_r;
    col_issue_t rty_col_r;
    bit         alert_r;
    bit         pre_valid_r;
    col_bank_r = rand_bank();
    act_bank_r = rand_bank();
    pre_bank_r = rand_bank();
    r_col_pick_raw       <= col_pick_t'({$urandom, $urandom, $urandom});
    r_col_pick_raw.valid <= $urandom_range(1);
    r_col_pick_raw.bank  <= col_bank_r;
    pre_valid_r = 1'($urandom_range(1));
    r_act_pick_raw       <= '{valid: 1'($urandom_range(1)), bank: act_bank_r, row: row_t'($urandom)};
    r_pre_pick_raw       <= '{valid: pre_valid_r, bank: pre_bank_r};
    r_ref_pre_valid  <= ($urandom_range(3) == 0);
    r_ref_pre_urgent <= $urandom_range(1);
    r_ref_pre        <= rand_cmd('{CMD_PRE, CMD_PREA});
    r_ref_valid      <= ($urandom_range(3) == 0);
    r_ref_urgent     <= $urandom_range(1);
    r_ref_cmd        <= rand_cmd('{CMD_REFPB, CMD_REFAB});
    r_ref_wait       <= ($urandom_range(3) == 0);
    // The sequencer holds its command until granted
    if (!r_seq_valid || r_seq_gnt) begin
      r_seq_valid <= ($urandom_range(3) == 0);
      r_seq_cmd   <= rand_cmd(any_cmd);
    end
    // The retry engine sends no refresh of its own, so none is drawn in the
    // cycle of an alert, where it would break no_refresh_after_alert
    alert_r         = ($urandom_range(7) == 0);
    if (alert_r) rty_cmd_r = rand_cmd(no_refresh);
    else rty_cmd_r = rand_cmd(any_cmd);
    rty_col_r       = col_issue_t'($urandom);
    rty_col_r.write = (rty_cmd_r.cmd == CMD_WR);
    r_rty_valid <= ($urandom_range(3) == 0);
    r_rty_cmd   <= rty_cmd_r;
    r_rty_col   <= rty_col_r;
    r_room      <= ($urandom_range(7) != 0);
    r_alert     <= alert_r;
    r_recovery  <= ($urandom_range(3) == 0);
    for (int b = 0; b < NumBanks; b++) begin
      r_bank_act_legal[b] <= ($urandom_range(7) != 0);
      r_bank_col_legal[b] <= ($urandom_range(7) != 0);
      r_bank_pre_legal[b] <= ($urandom_range(7) != 0);
      r_act_legal[b]      <= ($urandom_range(3) != 0);
      r_rd_legal[b]       <= ($urandom_range(3) != 0);
      r_wr_legal[b]       <= ($urandom_range(3) != 0);
      r_refpb_legal[b]    <= ($urandom_range(3) != 0);
    end

    // Picks arrive legal, as the two-stage check makes them
    r_bank_col_legal[int'(col_bank_r)%NumBanks] <= 1'b1;
    r_rd_legal[int'(col_bank_r)%NumBanks] <= 1'b1;
    r_wr_legal[int'(col_bank_r)%NumBanks] <= 1'b1;
    r_bank_act_legal[int'(act_bank_r)%NumBanks] <= 1'b1;
    r_act_legal[int'(act_bank_r)%NumBanks] <= 1'b1;
    r_bank_pre_legal[int'(pre_bank_r)%NumBanks] <= 1'b1;
    r_quiet_legal <= pre_valid_r || ($urandom_range(3) != 0);
    r_bank_prea_legal <= $urandom_range(1);
    r_bank_settled <= $urandom_range(1);
    r_clear_legal <= $urandom_range(1);
    for (int b = 0; b < NumBanks; b++) r_ref_claim[b] <= $urandom_range(1);
  end

  // Blocks of the cycle before, as the unit document states them: any retry,
  // sequencer or urgent all-bank request blocks every pick, an urgent
  // precharge blocks the precharge picker, and urgent per-bank refreshes
  // block activates of their stack IDs while they are requested.
  logic               m_all_q;
  logic               m_pre_q;
  logic [NUM_SID-1:0] m_sid_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      r_claim_q <= '0;
      m_all_q   <= 1'b0;
      m_pre_q   <= 1'b0;
      m_sid_q   <= '0;
    end else begin
      bit urgent_refpb;
      r_claim_q <= r_ref_claim;
      m_all_q <= r_rty_valid || r_seq_valid ||
          (r_ref_pre_valid && r_ref_pre_urgent && r_ref_pre.cmd == CMD_PREA) ||
          (r_ref_valid && r_ref_urgent && r_ref_cmd.cmd == CMD_REFAB);
      m_pre_q <= r_ref_pre_valid && r_ref_pre_urgent;
      urgent_refpb = r_ref_valid && r_ref_urgent && r_ref_cmd.cmd == CMD_REFPB;
      if (!urgent_refpb) m_sid_q <= '0;
      else m_sid_q[int'(r_ref_cmd.bank.sid) % NUM_SID] <= 1'b1;
    end
  end

  // The grant rules, written from the unit document
  typedef struct {
    bit       valid;
    bit       checked;
    phy_cmd_t cmd;
    bit       gnt;
  } request_t;

  function automatic int slot_class(cmd_e c);
    case (c)
      CMD_PRE, CMD_PREA: return 0;
      CMD_ACT: return 1;
      CMD_RD, CMD_WR: return 2;
      default: return 3;
    endcase
  endfunction

  function automatic bit is_all_bank(cmd_e c);
    return c inside {CMD_PREA, CMD_REFAB, CMD_MRW};
  endfunction

  function automatic bit clashes(phy_cmd_t a, phy_cmd_t b);
    if (slot_class(a.cmd) == slot_class(b.cmd)) return 1;
    if (is_all_bank(a.cmd) || is_all_bank(b.cmd)) return 1;
    if (a.bank == b.bank) return 1;
    if (((a.cmd == CMD_ACT && b.cmd == CMD_REFPB) || (a.cmd == CMD_REFPB && b.cmd == CMD_ACT)) &&
        a.bank.sid == b.bank.sid)
      return 1;
    return 0;
  endfunction

  function automatic bit legal_now(phy_cmd_t c);
    int b;
    b = int'(c.bank) % NumBanks;
    case (c.cmd)
      CMD_PRE: return r_bank_pre_legal[b] && r_quiet_legal;
      CMD_PREA: return r_bank_prea_legal && r_quiet_legal;
      CMD_ACT: return r_bank_act_legal[b] && r_act_legal[b];
      CMD_RD: return r_bank_col_legal[b] && r_rd_legal[b];
      CMD_WR: return r_bank_col_legal[b] && r_wr_legal[b];
      CMD_REFPB: return r_bank_act_legal[b] && r_refpb_legal[b];
      CMD_REFAB: return r_bank_settled && r_quiet_legal;
      CMD_MRW:
      return (c.mr_addr == MR_CLEAR_ADDR && c.mr_data == MR_CLEAR_DATA) ? r_clear_legal :
             (r_bank_settled && r_quiet_legal);
      default: return 0;
    endcase
  endfunction

  phy_cmd_t r_expect[NUM_SLOTS];

  always @(negedge clk) begin
    request_t req[9];
    bit got[9];
    bit kept[9];

    // Slots granted in the cycle before
    if (rst_n && cycle > 2) begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (r_slots[s] != r_expect[s])
          tb_fail($sformatf(
                  "random issue slot %0d holds %h, expected %h", s, r_slots[s], r_expect[s]));
      end
    end
    if (!rst_n) begin
      for (int s = 0; s < NUM_SLOTS; s++) r_expect[s] = '0;
    end

    if (rst_n) begin
      req[0] = '{r_rty_valid, 1, r_rty_cmd, 0};
      req[1] = '{r_ref_pre_valid && r_ref_pre_urgent, 1, r_ref_pre, 0};
      req[2] = '{r_ref_valid && r_ref_urgent, 1, r_ref_cmd, 0};
      req[3] = '{r_seq_valid, 1, r_seq_cmd, 0};
      req[4] = '{r_col_pick.valid, 0, '0, 0};
      req[4].cmd.cmd = r_col_pick.write ? CMD_WR : CMD_RD;
      req[4].cmd.bank = r_col_pick.bank;
      req[4].cmd.col = r_col_pick.col;
      req[5] = '{r_act_pick.valid, 0, '0, 0};
      req[5].cmd.cmd = CMD_ACT;
      req[5].cmd.bank = r_act_pick.bank;
      req[5].cmd.row = r_act_pick.row;
      req[6] = '{r_pre_pick.valid, 0, '0, 0};
      req[6].cmd.cmd = CMD_PRE;
      req[6].cmd.bank = r_pre_pick.bank;
      req[7] = '{r_ref_pre_valid && !r_ref_pre_urgent && !r_ref_wait, 1, r_ref_pre, 0};
      req[8] = '{r_ref_valid && !r_ref_urgent && !r_ref_wait, 1, r_ref_cmd, 0};

      // Ready: legal when checked, and window room for slots 2 and 3 except
      // for the retry engine
      for (int i = 0; i < 9; i++) begin
        if (req[i].checked && !legal_now(req[i].cmd)) req[i].valid = 0;
        if (slot_class(req[i].cmd.cmd) >= 2 && !r_room && i != 0) req[i].valid = 0;
      end
      // No sequencer command while a recovery runs
      if (r_recovery) req[3].valid = 0;
      // Sources ahead of the pickers only under the blocks of the cycle before
      if (!m_all_q) begin
        req[0].valid = 0;
        req[3].valid = 0;
      end
      if (r_ref_pre.cmd == CMD_PREA ? !m_all_q :
          !(m_pre_q && r_claim_q[int'(r_ref_pre.bank) % NumBanks]))
        req[1].valid = 0;
      if (r_ref_cmd.cmd == CMD_REFAB ? !m_all_q :
          !(r_claim_q[int'(r_ref_cmd.bank) % NumBanks] &&
            m_sid_q[int'(r_ref_cmd.bank.sid) % NUM_SID]))
        req[2].valid = 0;

      for (int i = 0; i < 9; i++) begin
        req[i].gnt = req[i].valid;
        for (int j = 0; j < i; j++)
        if (req[j].gnt && clashes(req[i].cmd, req[j].cmd)) req[i].gnt = 0;
      end

      got = '{
          r_rty_gnt,
          r_ref_pre_gnt && r_ref_pre_urgent,
          r_ref_gnt && r_ref_urgent,
          r_seq_gnt,
          r_col_gnt,
          r_act_gnt,
          r_pre_gnt,
          r_ref_pre_gnt && !r_ref_pre_urgent,
          r_ref_gnt && !r_ref_urgent
      };
      // In the cycle of an alert the refresh and sequencer grants are dropped
      // at the slot register, and they still keep later requests out
      for (int i = 0; i < 9; i++) begin
        kept[i] = req[i].gnt && !(r_alert && i inside {1, 2, 3, 7, 8});
        if (got[i] != kept[i])
          tb_fail($sformatf("request %0d grant %0d, expected %0d (alert %0d)", i, got[i], kept[i],
                            r_alert));
        if (req[i].gnt) r_grants++;
        else if (req[i].valid) r_refusals++;
      end

      for (int s = 0; s < NUM_SLOTS; s++) r_expect[s] = '0;
      for (int i = 0; i < 9; i++) begin
        if (kept[i]) begin
          phy_cmd_t c;
          c = '0;
          c.valid = 1;
          c.cmd = req[i].cmd.cmd;
          if (c.cmd inside {CMD_PRE, CMD_ACT, CMD_RD, CMD_WR, CMD_REFPB}) c.bank = req[i].cmd.bank;
          if (c.cmd == CMD_ACT) c.row = req[i].cmd.row;
          if (c.cmd inside {CMD_RD, CMD_WR}) c.col = req[i].cmd.col;
          if (c.cmd == CMD_MRW) begin
            c.mr_addr = req[i].cmd.mr_addr;
            c.mr_data = req[i].cmd.mr_data;
          end
          c.par = cmd_parity(c);
          r_expect[slot_class(c.cmd)] = c;
        end
      end
    end
  end

  // Timing sets
  task automatic set_test_timing();
    timing = '0;
    timing.t_rcd = 6;
    timing.t_rp = 6;
    timing.t_ras = 14;
    timing.t_rc = 20;
    timing.t_rtp = 2;
    timing.t_wr = 10;
    timing.t_ccd_s = 1;
    timing.t_ccd_l = 2;
    timing.t_rrd_s = 2;
    timing.t_rrd_l = 3;
    timing.t_faw = 8;
    timing.t_wtr_s = 5;
    timing.t_wtr_l = 7;
    timing.t_rtw = 6;
    timing.t_rfc_pb = 64;
    timing.t_rfc_ab = 140;
    timing.t_rrefd = 4;
    timing.t_mrd = 6;
    timing.t_refi = 1560;
    timing.rl = 8;
    timing.wl = 3;
    timing.alert_lat = 6;
    timing.wpe_lat = 6;
    timing.phy_rd_delay = 0;
  endtask

  // Short random spacings, so that spacings of zero to two cycles meet
  // the one- and two-cycle-ahead checks
  task automatic set_random_timing();
    set_test_timing();
    timing.t_rcd = timer_t'($urandom_range(6));
    timing.t_rp = timer_t'($urandom_range(6));
    timing.t_ras = timer_t'($urandom_range(12));
    timing.t_rc = timer_t'($urandom_range(16));
    timing.t_rtp = timer_t'($urandom_range(4));
    timing.t_wr = timer_t'($urandom_range(8));
    timing.t_ccd_s = timer_t'($urandom_range(3));
    timing.t_ccd_l = timer_t'($urandom_range(4));
    timing.t_rrd_s = timer_t'($urandom_range(3));
    timing.t_rrd_l = timer_t'($urandom_range(4));
    timing.t_faw = timer_t'($urandom_range(12));
    timing.t_wtr_s = timer_t'($urandom_range(6));
    timing.t_wtr_l = timer_t'($urandom_range(8));
    timing.t_rtw = timer_t'($urandom_range(6));
    timing.t_rfc_pb = timer_t'($urandom_range(1, 30));
    timing.t_rfc_ab = 10'($urandom_range(1, 60));
    timing.t_rrefd = timer_t'($urandom_range(5));
    timing.t_mrd = timer_t'($urandom_range(5));
    timing.t_refi = 16'($urandom_range(600, 1560));
    timing.alert_lat = lat_t'($urandom_range(2, 31));
    timing.wpe_lat = lat_t'($urandom_range(2, 31));
  endtask

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("CYCLES=%d", run_cycles)) run_cycles = 20000;
    if (!$value$plusargs("POSTPONE=%d", postpone)) postpone = 8;
    if (!$value$plusargs("FAILS=%d", wpe_fails)) wpe_fails = 1;
    process::self().srandom(seed);
    void'($urandom(seed));

    all_bank = (test_name == "allbank");
    random_timing = (test_name == "timing");
    act_rate = 30;
    pre_rate = 10;
    wr_rate = 30;

    // Banks stay open on row hits, so only urgent refreshes close them
    if (test_name == "hot") begin
      act_rate = 60;
      pre_rate = 0;
    end
    if (random_timing) set_random_timing();
    else set_test_timing();

    // The alert comes at the very end of the window, and reads wait for it
    if (test_name == "alert_edge") begin
      timing.alert_lat = 31;
      timing.wpe_lat = 4;
      timing.rl = 31;
    end
    if (test_name == "alert_ref") begin
      wr_rate = 100;
      act_rate = 60;
    end

    // The alert comes long after the read data, so missing reads wait for it
    if (test_name inside {"alert_late", "recover_late"}) begin
      timing.alert_lat = 20;
      timing.rl = 3;
      timing.phy_rd_delay = 2;
    end

    // A long alert latency and busy banks fill the window with column commands
    if (test_name == "replay_full") begin
      timing.alert_lat = 31;
      timing.wpe_lat = 4;
      act_rate = 90;
      pre_rate = 0;
    end

    sched_cfg = '0;
    sched_cfg.enable = 1'b1;
    sched_cfg.ref_enable = 1'b1;
    sched_cfg.ref_mode = all_bank ? REF_ALL_BANK : REF_PER_BANK;
    sched_cfg.ref_postpone = 4'(postpone);
    sched_cfg.idle_close = 8'd32;

    alert_fatal = 4'd8;
    load_init();

    $display("tb_issue: test %s seed %0d sids %0d postpone %0d", test_name, seed, NUM_SID,
             postpone);
    if (random_timing) begin
      $display(
          "  timing rcd %0d rp %0d ras %0d rc %0d rtp %0d wr %0d ccd %0d/%0d rrd %0d/%0d faw %0d",
          timing.t_rcd, timing.t_rp, timing.t_ras, timing.t_rc, timing.t_rtp, timing.t_wr,
          timing.t_ccd_s, timing.t_ccd_l, timing.t_rrd_s, timing.t_rrd_l, timing.t_faw);
      $display(
          "  timing wtr %0d/%0d rtw %0d rfc %0d/%0d rrefd %0d mrd %0d refi %0d alert %0d wpe %0d",
          timing.t_wtr_s, timing.t_wtr_l, timing.t_rtw, timing.t_rfc_pb, timing.t_rfc_ab,
          timing.t_rrefd, timing.t_mrd, timing.t_refi, timing.alert_lat, timing.wpe_lat);
    end

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    case (test_name)
      "random", "allbank", "timing", "hot": begin
        repeat (run_cycles) @(posedge clk);
      end
      "reset": begin
        repeat (run_cycles / 2) @(posedge clk);
        rst_n <= 1'b0;
        repeat (2) @(posedge clk);
        load_init();
        rst_n <= 1'b1;
        repeat (run_cycles / 2) @(posedge clk);
      end
      "alert_wpe": begin
        repeat (run_cycles / 10) @(posedge clk);
        for (int i = 0; i < 20 && u_checker.order_split == 0; i++) begin
          run_alert(test_name, 3);
          repeat (200) @(posedge clk);
        end
        repeat (run_cycles / 4) @(posedge clk);
      end
      "alert", "alert_clear", "alert_replay", "alert_edge", "alert_ref", "alert_late",
          "replay_full": begin
        repeat (run_cycles / 4) @(posedge clk);
        run_alert(test_name, 3);
        repeat (run_cycles / 4) @(posedge clk);
        run_alert(test_name, 3);
        repeat (run_cycles / 2) @(posedge clk);
      end
      "wpe": begin
        repeat (run_cycles / 4) @(posedge clk);
        for (int i = 0; i < 6; i++) begin
          run_wpe(wpe_fails);
          repeat (run_cycles / 16) @(posedge clk);
        end
        repeat (run_cycles / 4) @(posedge clk);
      end
      "recover", "recover_late": begin
        // Random parity faults, write-parity errors and lost read data all
        // through the run
        repeat (run_cycles / 10) @(posedge clk);
        u_checker.fault_rate = 0.002;
        u_checker.wpe_rate = 0.02;
        u_checker.lose_rate = 0.01;
        repeat (run_cycles * 8 / 10) @(posedge clk);
        u_checker.fault_rate = 0.0;
        u_checker.wpe_rate = 0.0;
        u_checker.lose_rate = 0.0;
        repeat (run_cycles / 10) @(posedge clk);
      end
      "alert_refresh": begin
        repeat (run_cycles / 10) @(posedge clk);
        run_alert_refresh();
        repeat (run_cycles / 4) @(posedge clk);
      end
      "fatal": begin
        repeat (run_cycles / 4) @(posedge clk);
        run_fatal();
        repeat (run_cycles * 3 / 4) @(posedge clk);
      end
      default: begin
        $display("FAIL: unknown test %s", test_name);
        $fatal(1);
      end
    endcase

    drain();
    report();
  end

  // Stimulus of the recovery tests
  int unsigned wpe_fails;
  longint      alert_at[$];
  longint      replay_at[$];
  int unsigned worst_replay = 0;

  // Time from an alert on the pins to the first replayed read or write. A
  // write-parity resend granted in the alert cycle is not a replay.
  always @(posedge clk) begin
    if (phy_alert.valid) alert_at.push_back(cycle);
    if (u_retry.rep_col_q && u_retry.state_q == 3'd3 && alert_at.size() != 0) begin
      int unsigned took;
      took = int'(cycle - alert_at[$]);
      replay_at.push_back(cycle);
      if (took > worst_replay) worst_replay = took;
      alert_at.delete();
    end
  end

  // Replay bursts: the replayed column commands of one recovery, from the
  // first to the last, and the most column commands owed at once
  longint      burst_first = -1;
  longint      burst_last = 0;
  int unsigned burst_count = 0;
  int unsigned burst_owed = 0;
  int unsigned best_burst_count = 0;
  longint      best_burst_span = 0;
  int unsigned best_burst_owed = 0;

  always @(posedge clk) begin
    int unsigned owed_now;
    owed_now = $countones(u_retry.col_owed_q & u_retry.col_valid_q & u_retry.row_valid_q);
    if (owed_now > burst_owed) burst_owed = owed_now;
    if (u_retry.rep_col_q && u_retry.state_q == 3'd3) begin
      if (burst_first < 0) burst_first = cycle;
      burst_last = cycle;
      burst_count++;
    end
    if (!rty_busy) begin
      if (burst_first >= 0 && burst_count > best_burst_count) begin
        best_burst_count = burst_count;
        best_burst_span  = burst_last - burst_first + 1;
        best_burst_owed  = burst_owed;
      end
      burst_first = -1;
      burst_count = 0;
      burst_owed  = 0;
    end
  end

  task automatic wait_column(cmd_e cmd);
    do @(posedge clk); while (!(slots[SLOT_COL].valid && slots[SLOT_COL].cmd == cmd && !rty_busy));
  endtask

  // One recovery: a fault on a command in mid-traffic, then whatever the test adds
  task automatic run_alert(string kind, int unsigned budget_slack);
    longint t0;
    int unsigned alerts_before;
    alerts_before = u_checker.alerts;
    case (kind)
      "alert_edge": begin
        // The failing command is a refresh in slot 3 beside a column command
        // of the same cycle, which executed and must not come back
        do @(posedge clk);
        while (!(slots[SLOT_COL].valid && !rty_busy && ref_valid && !ref_urgent && !ref_wait &&
                 ref_cmd.cmd == CMD_REFPB));
        u_checker.faults.push_back('{at: cycle + 1, slot: SLOT_MNT, cmd: int'(CMD_REFPB)});
      end
      "alert_late": begin
        // A read loses its data on the link, and the next read fails command
        // parity, so the lost read is decided after an alert that does not
        // cover it, and the failing read after the alert that does
        int unsigned lost_before;
        wait_column(CMD_RD);
        lost_before = u_checker.reads_lost;
        u_checker.lose_reads = 1;
        do @(posedge clk); while (u_checker.reads_lost == lost_before);
        u_checker.faults.push_back('{at: cycle + 1, slot: SLOT_COL, cmd: int'(CMD_RD)});
      end
      "alert_wpe": begin
        // A write takes a write-parity error, and a column command between
        // it and its resend fails command parity, so the resend is dropped
        // behind younger owed commands and must still replay first
        do @(posedge clk); while (!(col_gnt && col_pick.write && !rty_busy));
        u_checker.wr_plan[col_pick.wr] = 1;
        u_checker.faults.push_back('{at: cycle + 5, slot: SLOT_COL, cmd: -1});
      end
      "alert_ref": begin
        // Either the refresh itself fails, or the column command after it
        do @(posedge clk); while (!(slots[SLOT_MNT].valid && slots[SLOT_MNT].cmd == CMD_REFPB));
        if (seed % 2 == 1) u_checker.faults.push_back('{at: cycle + 1, slot: SLOT_MNT, cmd: -1});
        else u_checker.faults.push_back('{at: cycle + 1, slot: SLOT_COL, cmd: -1});
      end
      default: begin
        wait_column(CMD_WR);
        u_checker.faults.push_back('{at: cycle + 1, slot: SLOT_COL, cmd: -1});
      end
    endcase
    t0 = cycle;

    if (kind == "alert_clear") begin
      // The clearing write of the recovery fails as well
      u_checker.faults.push_back('{at: cycle, slot: SLOT_MNT, cmd: int'(CMD_MRW)});
    end
    if (kind == "alert_replay") begin
      // The first replayed column command fails
      wait (u_checker.alerts != alerts_before);
      do @(posedge clk); while (!u_retry.rep_col_q);
      u_checker.faults.push_back('{at: cycle + 1, slot: SLOT_COL, cmd: -1});
    end

    // Back to normal issue with nothing owed
    wait (u_checker.alerts != alerts_before);
    repeat (int'(timing.alert_lat) + 30) @(posedge clk);
    wait (!rty_busy);
    if (u_checker.alerts == alerts_before) tb_fail("no alert was raised");
    if (u_checker.in_error) tb_fail("the stack is still in its error state");
    $display("  %s: %0d alerts, recovered %0d cycles after the fault", kind,
             u_checker.alerts - alerts_before, cycle - t0);
  endtask

  // Design review finding 10: the stack is running a per-bank refresh of the
  // bank of the oldest owed command when an alert comes. A first alert makes
  // column commands owed. As its replay starts, the refresh port sends a
  // per-bank refresh to the closed bank of the youngest owed command, which
  // no other owed command uses. Once that command is the oldest owed one and
  // waits for its bank, a precharge of another open bank from the refresh
  // port fails command parity, so the recovery restarts with the refresh
  // still running. The sequencer port cannot serve here, because the issue
  // stage grants it nothing during a recovery. Requests change at the falling
  // edge, away from the grants.
  int unsigned refresh_case_replay = 0;
  longint      refresh_case_gap = 0;

  function automatic int youngest_owed_bank();
    int found;
    found = -1;
    for (int k = 0; k < u_retry.WIN_DEPTH; k++) begin
      int i, b;
      bit alone;
      i = (int'(u_retry.head_q) + k) % u_retry.WIN_DEPTH;
      b = int'(u_retry.rows_q[i].col_cmd.bank) % NumBanks;
      if (!(u_retry.row_valid_q[i] && u_retry.col_valid_q[i] && u_retry.col_owed_q[i])) continue;
      alone = 1;
      for (int j = 0; j < u_retry.WIN_DEPTH; j++) begin
        if (j != i && u_retry.row_valid_q[j] && u_retry.col_valid_q[j] && u_retry.col_owed_q[j] &&
            int'(u_retry.rows_q[j].col_cmd.bank) % NumBanks == b)
          alone = 0;
      end
      found = (alone && !u_checker.open[b] && !bank_open[b]) ? b : -1;
    end
    return found;
  endfunction

  function automatic int open_bank_other(int other);
    for (int b = 0; b < NumBanks; b++) if (b != other && u_checker.open[b] && bank_open[b]) return b;
    return -1;
  endfunction

  function automatic phy_cmd_t make_refpb(int bank);
    phy_cmd_t c;
    c = '0;
    c.valid = 1'b1;
    c.cmd = CMD_REFPB;
    c.bank = bank_addr_t'(bank);
    return c;
  endfunction

  task automatic run_alert_refresh();
    bit reached;
    int attempts;
    reached = 0;
    attempts = 0;
    for (int attempt = 0; attempt < 40 && !reached; attempt++) begin
      int target, victim;
      longint ref_at, limit;
      int unsigned alerts_before;
      attempts++;
      alerts_before = u_checker.alerts;
      wait_column(CMD_WR);
      u_checker.faults.push_back('{at: cycle + 1, slot: SLOT_COL, cmd: -1});
      limit = cycle + 200;
      do @(posedge clk); while (u_checker.alerts == alerts_before && cycle < limit);
      limit = cycle + 200;
      do @(posedge clk); while (!(u_retry.state_q == 3'd3 && u_retry.cur_valid) && cycle < limit);
      @(negedge clk);
      target = youngest_owed_bank();
      if (target >= 0 && target != int'(u_retry.cur_cmd.bank) % NumBanks) begin
        inj_ref = make_refpb(target);
        limit = cycle + 60;
        do @(posedge clk);
        while (!(slots[SLOT_MNT].valid && slots[SLOT_MNT].cmd == CMD_REFPB &&
                 int'(slots[SLOT_MNT].bank) % NumBanks == target) && cycle < limit);
        ref_at = cycle;
        @(negedge clk);
        if (ref_at >= limit) begin
          inj_ref = '0;
        end else begin
          // Wait until the refreshed bank's command is the oldest owed one
          limit = ref_at + longint'(timing.t_rfc_pb) - 24;
          do @(negedge clk);
          while (!(u_retry.cur_valid && u_retry.cur_col && !inj_ref.valid &&
                   int'(u_retry.cur_cmd.bank) % NumBanks == target) && cycle < limit);
          victim = open_bank_other(target);
          if (cycle < limit && victim >= 0) begin
            inj_pre = make_pre(victim);
            u_checker.faults.push_back('{at: cycle + 1, slot: SLOT_PRE, cmd: int'(CMD_PRE)});
            alerts_before = u_checker.alerts;
            limit = cycle + 40;
            do @(posedge clk); while (u_checker.alerts == alerts_before && cycle < limit);
            if (u_checker.alerts != alerts_before) begin
              longint alert_cycle;
              while (!phy_alert.valid) @(posedge clk);
              alert_cycle = cycle;
              refresh_case_gap = cycle - ref_at;
              limit = cycle + 400;
              do @(posedge clk); while (!u_retry.rep_col_q && cycle < limit);
              refresh_case_replay = int'(cycle - alert_cycle);
              $display("  refresh case: refresh of bank %0d %0d cycles before the alert, attempt %0d",
                       target, refresh_case_gap, attempts);
              reached = 1;
            end else begin
              @(negedge clk);
              inj_pre = '0;
              u_checker.faults.delete();
            end
          end
        end
      end
      limit = cycle + 2000;
      do @(posedge clk); while (rty_busy && cycle < limit);
      repeat (50) @(posedge clk);
    end
    if (!reached) tb_fail($sformatf("the refresh case was never reached in %0d attempts", attempts));
  endtask

  // A write that fails write parity a given number of times
  task automatic run_wpe(int unsigned fails);
    do @(posedge clk); while (!(col_gnt && col_pick.write && !rty_busy));
    u_checker.wr_plan[col_pick.wr] = fails;
  endtask

  // Alerts on the clearing write until the consecutive-alert limit is reached
  task automatic run_fatal();
    longint t0;
    int unsigned clears;
    alert_fatal = 4'd3;
    wait_column(CMD_WR);
    u_checker.faults.push_back('{at: cycle + 1, slot: SLOT_COL, cmd: -1});
    u_checker.faults.push_back('{at: cycle + 1, slot: SLOT_MNT, cmd: int'(CMD_MRW)});
    u_checker.faults.push_back('{at: cycle + 1, slot: SLOT_MNT, cmd: int'(CMD_MRW)});
    t0 = cycle;
    repeat (200) @(posedge clk);
    if (!rty_fatal) tb_fail("three consecutive alerts did not make the channel fatal");
    if (!hold) tb_fail("pickers not held after a fatal error");
    clears = u_checker.clears_executed;
    repeat (20 * int'(timing.t_refi >> $clog2(NumBanks))) @(posedge clk);
    if (u_checker.clears_executed < clears + 10)
      tb_fail("the clearing write is not repeated after a fatal error");
    if (u_checker.in_error) tb_fail("the stack is still in its error state");
    $display("  fatal after %0d alerts, %0d clearing writes since", u_checker.alerts,
             u_checker.clears_executed - clears);
  endtask

  // Traffic stops, and every write must then be confirmed and every read
  // have executed exactly once
  task automatic drain();
    // At the falling edge, so that the picks do not change under the grant
    @(negedge clk);
    draining = 1;
    repeat (400) @(posedge clk);
    if (rty_busy && fatal_cycle < 0) tb_fail("the retry engine is still busy after the drain");
    if (fatal_cycle < 0 && writes.size() != 0)
      tb_fail($sformatf("%0d writes never confirmed, the first is entry %0d", writes.size(),
                        writes[0]));
    foreach (u_checker.rd_exec[e]) begin
      if (u_checker.rd_exec[e] != 1 && fatal_cycle < 0)
        tb_fail($sformatf("read entry %0d executed %0d times", e, u_checker.rd_exec[e]));
      else reads_checked++;
    end
  endtask

  task automatic report();
    int unsigned min_columns;
    $display("  commands: PRE %0d PREA %0d ACT %0d RD %0d WR %0d REFPB %0d REFAB %0d MRW %0d",
             u_checker.commands[CMD_PRE], u_checker.commands[CMD_PREA], u_checker.commands[CMD_ACT],
             u_checker.commands[CMD_RD], u_checker.commands[CMD_WR], u_checker.commands[CMD_REFPB],
             u_checker.commands[CMD_REFAB], u_checker.commands[CMD_MRW]);
    $display("  column cycles %0d of %0d, confirms %0d, worst refresh debt %0d (limit %0d)",
             u_checker.column_cycles, cycle, confirms, u_checker.worst_debt, postpone + 1);
    $display("  longest urgent refresh %0d cycles (bound %0d)", claim_worst, claim_bound);
    $display("  random issue stage: %0d grants, %0d ready requests refused", r_grants, r_refusals);

    // Traffic must have flowed, refresh must have run
    min_columns = (fatal_cycle >= 0) ? run_cycles / 50 : run_cycles / 10;
    if (u_checker.column_cycles < min_columns) tb_fail("too few column commands, issue stalled");
    if (!all_bank && u_checker.commands[CMD_REFPB] < NumBanks)
      tb_fail("too few per-bank refreshes");
    if (all_bank && u_checker.commands[CMD_REFAB] < postpone + 2)
      tb_fail("too few all-bank refreshes");
    if (confirms == 0) tb_fail("no write confirmed");
    $display("  alerts %0d, dropped RD %0d WR %0d REFPB %0d REFAB %0d MRW %0d, parity failures on writes %0d",
             u_checker.alerts, u_checker.dropped[CMD_RD], u_checker.dropped[CMD_WR],
             u_checker.dropped[CMD_REFPB], u_checker.dropped[CMD_REFAB], u_checker.dropped[CMD_MRW],
             u_checker.wpe_injected);
    $display("  reads checked %0d, reads dropped by the stack %0d, replays %0d",
             reads_checked, u_checker.dropped[CMD_RD], replay_at.size());
    $display("  events: alert %0d wpe_replay %0d exhausted %0d fatal %0d", alert_events, wpe_events,
             exhausted_events, fatal_events);
    $display("  read results checked, link failures retried %0d, reads lost %0d", link_failures,
             u_checker.reads_lost);
    if (u_checker.alerts != 0 && replay_at.size() != 0) begin
      $display("  alert to first replayed column command: worst %0d cycles", worst_replay);
      $display("PERF alert_to_first_replay %0d cycles (test %s, alert_lat %0d)", worst_replay,
               test_name, timing.alert_lat);
    end
    if (best_burst_count != 0)
      $display("PERF replay_burst %0d column commands in %0d cycles, %0d owed at most (test %s)",
               best_burst_count, best_burst_span, best_burst_owed, test_name);
    if (test_name == "alert_refresh") begin
      $display("PERF alert_to_first_replay_refreshing_bank %0d cycles (refresh %0d cycles before the alert)",
               refresh_case_replay, refresh_case_gap);
      if (refresh_case_replay > 64)
        tb_fail($sformatf("first replay %0d cycles after the alert, more than 64", refresh_case_replay));
    end
    $display("  replay order: %0d owed commands executed, %0d out of window order, %0d with drop order different",
             u_checker.order_checked, u_checker.order_errors, u_checker.order_split);
    if (u_checker.order_errors != 0) tb_fail("owed commands replayed out of window order");
    if (test_name == "alert_wpe" && u_checker.order_split == 0)
      tb_fail("no dropped resend was replayed ahead of commands dropped before it");
    if (test_name inside {"alert_late", "recover_late"} && link_failures == 0)
      tb_fail("no read was lost on the link");
    if (test_name == "alert_late" && u_checker.dropped[CMD_RD] == 0)
      tb_fail("no read was dropped");

    // Recovery figures
    if (alert_events != u_checker.alerts) tb_fail("alert events do not match the alerts raised");
    if (fatal_events != (fatal_cycle >= 0 ? 1 : 0)) tb_fail("fatal event count");
    if (test_name inside {"alert", "alert_clear", "alert_replay", "alert_edge", "alert_late", "alert_wpe"} &&
        worst_replay > 64)
      tb_fail($sformatf("first replay %0d cycles after the alert, more than 64", worst_replay));
    if (test_name == "wpe" && wpe_fails > 3 && exhausted_events == 0)
      tb_fail("no exhausted event for a write that failed four times");
    if (test_name == "wpe" && wpe_events == 0) tb_fail("no write-parity resend");
    if (test_name == "fatal" && fatal_cycle < 0) tb_fail("never fatal");

    if (u_checker.violations != 0 || errors != 0) begin
      $display("FAIL: %s seed %0d, %0d rule violations, %0d testbench errors", test_name, seed,
               u_checker.violations, errors);
      $fatal(1);
    end
    $display("PASS: %s seed %0d", test_name, seed);
    $finish;
  endtask

  // Unused command fields, checked in the runs started with +FIELDS. Every
  // field that a command does not use must be zero on the PHY.
  bit          check_fields;
  int unsigned fields_checked;
  int unsigned fields_prea;

  initial check_fields = $test$plusargs("FIELDS");

  always @(posedge clk) begin
    if (check_fields && rst_n) begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (slots[s].valid) begin
          phy_cmd_t unused;
          unused = slots[s];
          unused.valid = 1'b0;
          unused.cmd = cmd_e'(0);
          unused.par = 1'b0;
          case (slots[s].cmd)
            CMD_PRE, CMD_REFPB: unused.bank = '0;
            CMD_ACT: begin
              unused.bank = '0;
              unused.row  = '0;
            end
            CMD_RD, CMD_WR: begin
              unused.bank = '0;
              unused.col  = '0;
            end
            CMD_MRW: begin
              unused.mr_addr = '0;
              unused.mr_data = '0;
            end
            default: ;
          endcase
          if (unused != '0)
            tb_fail($sformatf("slot %0d command %s with unused fields set: %h", s,
                              slots[s].cmd.name(), unused));
          fields_checked++;
          if (slots[s].cmd == CMD_PREA) fields_prea++;
        end
      end
    end
  end

  final begin
    if (check_fields) begin
      $display("fields: %0d commands checked, %0d all-bank precharges", fields_checked,
               fields_prea);
      if (errors != 0 || fields_checked == 0 || (all_bank && fields_prea == 0))
        $error("FAIL: unused command fields");
    end
  end

endmodule
