// Unit testbench of ilo_phy_seq against the PHY sequencer section of the register map
module ilo_phy_seq_tb;
  import ilo_pkg::*;

`ifdef SMALL
  localparam int unsigned NUM_PC = 1;
`else
  localparam int unsigned NUM_PC = 2;
`endif
  localparam int GRANT_LIMIT = 16384;
  localparam int unsigned RL = 8;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = !clk;

  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // DUT connections
  timing_cfg_t timing;
  sched_cfg_t sched_cfg;
  mr_table_t mr_table;
  logic [15:0] settle_cycles;
  logic mrw_req;
  mr_addr_t mrw_addr;
  mr_data_t mrw_data;
  logic [NUM_PC-1:0] mrw_pc_mask;
  logic mrw_done;
  logic train_req;
  logic train_done;
  logic train_timeout;
  logic align_fail;
  logic seq_timeout;
  logic rd_delay_valid;
  logic [2:0] rd_delay;
  logic init_done;
  logic [NUM_PC-1:0] pc_cleared;
  logic [NUM_PC-1:0] pc_refresh_on;
  logic busy;
  logic train_busy;
  phy_cmd_t [NUM_PC-1:0] seq_cmd;
  logic [NUM_PC-1:0] seq_valid;
  logic [NUM_PC-1:0] seq_gnt;
  logic [NUM_PC-1:0] seq_busy;
  logic [NUM_PC-1:0] ref_hold;
  logic [NUM_PC-1:0] issue_hold;
  logic [NUM_PC-1:0] ref_owed;
  logic [NUM_PC-1:0] rd_data_valid;
  phy_cmd_slots_t [NUM_PC-1:0] phy_slots;
  phy_alert_t [NUM_PC-1:0] phy_alert;
  logic phy_init_start;
  logic phy_init_done;
  logic phy_train_req;
  logic phy_train_ack;

  ilo_phy_seq #(
      .NUM_PC(NUM_PC)
  ) u_seq (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .timing_i        (timing),
      .sched_cfg_i     (sched_cfg),
      .mr_table_i      (mr_table),
      .settle_cycles_i (settle_cycles),
      .mrw_req_i       (mrw_req),
      .mrw_addr_i      (mrw_addr),
      .mrw_data_i      (mrw_data),
      .mrw_pc_mask_i   (mrw_pc_mask),
      .mrw_done_o      (mrw_done),
      .train_req_i     (train_req),
      .train_done_o    (train_done),
      .train_timeout_o (train_timeout),
      .align_fail_o    (align_fail),
      .seq_timeout_o   (seq_timeout),
      .rd_delay_valid_o(rd_delay_valid),
      .rd_delay_o      (rd_delay),
      .init_done_o     (init_done),
      .pc_cleared_o    (pc_cleared),
      .pc_refresh_on_o (pc_refresh_on),
      .busy_o          (busy),
      .train_busy_o    (train_busy),
      .seq_cmd_o       (seq_cmd),
      .seq_valid_o     (seq_valid),
      .seq_gnt_i       (seq_gnt),
      .seq_busy_o      (seq_busy),
      .ref_hold_o      (ref_hold),
      .issue_hold_o    (issue_hold),
      .ref_owed_i      (ref_owed),
      .rd_data_valid_i (rd_data_valid),
      .phy_cmd_i       (phy_slots),
      .phy_alert_i     (phy_alert),
      .phy_init_start_o(phy_init_start),
      .phy_init_done_i (phy_init_done),
      .phy_train_req_o (phy_train_req),
      .phy_train_ack_i (phy_train_ack)
  );

  int errors = 0;
  int checks = 0;

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors <= 30) $display("ERROR @%0d: %s", cycle, what);
    end
  endfunction

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic wait_for(ref logic sig, input int limit, input string what);
    int waited = 0;
    while (sig !== 1'b1 && waited < limit) begin
      @(negedge clk);
      waited++;
    end
    check(sig === 1'b1, what);
  endtask

  // Issue stage model. The sequencer is granted when the test allows it and
  // the hold is low, and never in the cycle of an alert or while the test
  // holds a recovery. Other sources (a replayed read, a refresh precharge) are
  // queued by the test and go out in the first cycle without hold.
  bit grants_on = 1'b1;
  bit random_grants = 1'b1;
  logic [NUM_PC-1:0] pc_grants = '1;
  logic [NUM_PC-1:0] recovery = '0;
  logic [NUM_PC-1:0] alert_now;
  logic [NUM_PC-1:0] grant_roll;
  phy_cmd_t other_queue[NUM_PC][$];
  phy_cmd_t cmd_log[NUM_PC][$];

  for (genvar pc = 0; pc < NUM_PC; pc++) begin : g_alert_now
    assign alert_now[pc] = phy_alert[pc].valid;
  end

  assign seq_gnt = seq_valid & ~issue_hold & {NUM_PC{grants_on}} & pc_grants & ~recovery &
                   ~alert_now & (random_grants ? grant_roll : {NUM_PC{1'b1}});

  function automatic int slot_of(cmd_e kind);
    case (kind)
      CMD_PRE, CMD_PREA: return SLOT_PRE;
      CMD_ACT:           return SLOT_ACT;
      CMD_RD, CMD_WR:    return SLOT_COL;
      default:           return SLOT_MNT;
    endcase
  endfunction

  phy_cmd_slots_t next_slots[NUM_PC];
  bit take_other[NUM_PC];

  always_comb begin
    for (int pc = 0; pc < NUM_PC; pc++) begin
      next_slots[pc] = '0;
      take_other[pc] = 1'b0;
      if (seq_gnt[pc]) next_slots[pc][slot_of(seq_cmd[pc].cmd)] = seq_cmd[pc];
      if (!issue_hold[pc] && other_queue[pc].size() != 0) begin
        if (!next_slots[pc][slot_of(other_queue[pc][0].cmd)].valid) begin
          next_slots[pc][slot_of(other_queue[pc][0].cmd)] = other_queue[pc][0];
          take_other[pc] = 1'b1;
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phy_slots <= '0;
      grant_roll <= '0;
    end else begin
      grant_roll <= NUM_PC'($urandom);
      for (int pc = 0; pc < NUM_PC; pc++) begin
        if (seq_gnt[pc]) cmd_log[pc].push_back(seq_cmd[pc]);
        if (take_other[pc]) void'(other_queue[pc].pop_front());
        phy_slots[pc] <= next_slots[pc];
      end
    end
  end

  // Stack model: read data RL plus the PHY delay after each read on the PHY
  int phy_delay[NUM_PC];
  bit drop_reads = 1'b0;
  longint data_due[NUM_PC][$];
  longint last_rd_cycle[NUM_PC];

  always @(posedge clk) begin
    for (int pc = 0; pc < NUM_PC; pc++) begin
      if (phy_slots[pc][SLOT_COL].valid && phy_slots[pc][SLOT_COL].cmd == CMD_RD) begin
        last_rd_cycle[pc] = cycle;
        if (!drop_reads) data_due[pc].push_back(cycle + RL + phy_delay[pc]);
      end
    end
  end

  // Data for cycle c is due when the clock edge that starts c comes
  always @(posedge clk) begin
    for (int pc = 0; pc < NUM_PC; pc++) begin
      rd_data_valid[pc] <= data_due[pc].size() != 0 && data_due[pc][0] == cycle + 1;
      while (data_due[pc].size() != 0 && data_due[pc][0] <= cycle + 1) begin
        void'(data_due[pc].pop_front());
      end
    end
  end

  // PHY control model
  int init_done_after = 4;
  int ack_after = 5;
  bit ack_stuck = 1'b0;
  int init_start_cycles = 0;
  int req_cycles = 0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phy_init_done <= 1'b0;
      init_start_cycles <= 0;
    end else begin
      init_start_cycles <= phy_init_start ? init_start_cycles + 1 : 0;
      if (phy_init_start && init_start_cycles == init_done_after) phy_init_done <= 1'b1;
      else if (!phy_init_start) phy_init_done <= 1'b0;
    end
  end

  // The acknowledge is not reset with the controller, like a real PHY's
  always @(posedge clk) begin
    req_cycles <= phy_train_req ? req_cycles + 1 : 0;
    if (ack_stuck) phy_train_ack <= 1'b1;
    else if (phy_train_req && ack_after >= 0 && req_cycles == ack_after) phy_train_ack <= 1'b1;
    else if (!phy_train_req) phy_train_ack <= 1'b0;
  end

  // Handshake monitors
  logic req_q;
  logic ack_q;
  logic ack_qq;
  longint rise_cycle;
  longint fall_cycle;
  int rises = 0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_q  <= 1'b0;
      ack_q  <= 1'b0;
      ack_qq <= 1'b0;
    end else begin
      req_q  <= phy_train_req;
      ack_q  <= phy_train_ack;
      ack_qq <= ack_q;
    end
  end

  always @(negedge clk) begin
    if (rst_n) begin
      for (int pc = 0; pc < NUM_PC; pc++) begin
        for (int s = 0; s < NUM_SLOTS; s++) begin
          check(!((phy_train_req || req_q) && phy_slots[pc][s].valid),
                $sformatf("PC%0d slot %0d valid around the training request", pc, s));
        end
      end
      if (phy_train_req && !req_q) begin
        rises++;
        rise_cycle = cycle;
        check(!ack_q && !ack_qq, "request rises only after two cycles of acknowledge low");
        check(ref_owed == '0, "request rises with a refresh owed");
      end
      if (!phy_train_req && req_q) fall_cycle = cycle;
      if (req_q && ack_q && phy_train_req) check(0, "request still high after an acknowledge");
      check(seq_busy == {NUM_PC{busy}}, "seq_busy on every PC");
    end
  end

  function automatic phy_cmd_t make_cmd(cmd_e kind, int addr, int data);
    phy_cmd_t cmd = '0;
    cmd.valid = 1'b1;
    cmd.cmd = kind;
    cmd.mr_addr = mr_addr_t'(addr);
    cmd.mr_data = mr_data_t'(data);
    cmd.par = ^{cmd.cmd, cmd.bank, cmd.row, cmd.col, cmd.mr_addr, cmd.mr_data};
    return cmd;
  endfunction

  task automatic check_log(int pc, phy_cmd_t expected[$], string what);
    check(cmd_log[pc].size() == expected.size(), $sformatf(
          "%s PC%0d: %0d commands, expected %0d", what, pc, cmd_log[pc].size(), expected.size()));
    for (int i = 0; i < expected.size() && i < cmd_log[pc].size(); i++) begin
      check(cmd_log[pc][i] === expected[i], $sformatf(
            "%s PC%0d command %0d: %s, expected %s", what, pc, i, cmd_log[pc][i].cmd.name(),
            expected[i].cmd.name()));
    end
    cmd_log[pc].delete();
  endtask

  task automatic clear_logs();
    for (int pc = 0; pc < NUM_PC; pc++) cmd_log[pc].delete();
  endtask

  // Clearing write, PREA, catch-up, mode registers, then the alignment
  function automatic phy_cmd_t init_expected(int index, int postpone);
    int table_end = 2 + postpone + 1 + 16;
    if (index == 0) return make_cmd(CMD_MRW, 15, 1);
    if (index == 1) return make_cmd(CMD_PREA, 0, 0);
    if (index < 2 + postpone + 1) return make_cmd(CMD_REFAB, 0, 0);
    if (index < table_end)
      return make_cmd(CMD_MRW, index - 3 - postpone, (index - 3 - postpone == 15) ? 1 : 0);
    if (index == table_end) return make_cmd(CMD_ACT, 0, 0);
    if (index == table_end + 1) return make_cmd(CMD_RD, 0, 0);
    return make_cmd(CMD_PREA, 0, 0);
  endfunction

  // Results seen in the cycle initialization ends
  logic init_fail;
  logic init_written;
  logic init_train_done;
  logic [2:0] init_delay;

  always @(negedge clk) begin
    if (init_done === 1'b0) begin
      init_fail = 1'b0;
      init_written = 1'b0;
      init_train_done = 1'b0;
    end
    if (busy && !init_done && u_seq.init_done_d) begin
      init_fail = align_fail;
      init_written = rd_delay_valid;
      init_delay = rd_delay;
      init_train_done = train_done;
    end
  end

  // Reset released between clock edges, then the init sequence
  task automatic reset_and_init(string what);
    phy_cmd_t expected[$];
    longint release_cycle;
    longint done_cycle;
    @(negedge clk);
    rst_n = 1'b1;
    release_cycle = cycle;
    // The top adds its two-stage reset synchronizer to the one edge seen here
    while (!phy_init_start) @(negedge clk);
    check(cycle == release_cycle + 1, $sformatf(
          "%s: init start at edge %0d after reset, expected 1", what, cycle - release_cycle));
    while (!phy_init_done) @(negedge clk);
    done_cycle = cycle;
    @(negedge clk);
    check(!phy_init_start, $sformatf("%s: init start falls after done", what));
    wait_for(init_done, 2000, {what, ": init done"});
    for (int pc = 0; pc < NUM_PC; pc++) begin
      expected.delete();
      for (int i = 0; i < 2 + 8 + 1 + 16 + 3; i++) expected.push_back(init_expected(i, 8));
      check_log(pc, expected, what);
    end
    check(init_settle_ok, $sformatf("%s: clearing write before the settle time", what));
    check(!busy && !seq_timeout, $sformatf("%s: ready", what));
    check(!init_train_done, $sformatf("%s: no train_done at the end of initialization", what));
  endtask

  // Alignment at initialization: every delay found, and failures reported
  // without a write while initialization still ends
  task automatic test_init_alignment();
    int order[8] = '{0, 1, 2, 3, 4, 5, 6, 7};
    order.shuffle();
    foreach (order[i]) begin
      rst_n = 1'b0;
      wait_cycles(3);
      for (int pc = 0; pc < NUM_PC; pc++) phy_delay[pc] = order[i];
      clear_logs();
      reset_and_init($sformatf("init at delay %0d", order[i]));
      check(init_written && !init_fail && init_delay == 3'(order[i]), $sformatf(
            "init at delay %0d: written %0d value %0d fail %0d", order[i], init_written,
            init_delay, init_fail));
    end

    // No data: initialization ends with the failure and no delay
    rst_n = 1'b0;
    wait_cycles(3);
    drop_reads = 1'b1;
    @(negedge clk);
    rst_n = 1'b1;
    wait_for(init_done, 3000, "init without alignment data ends");
    drop_reads = 1'b0;
    check(init_fail && !init_written, "init without alignment data fails its alignment");
    wait_cycles(2);
    check(!busy, "ready after a failed init alignment");

    // Out of range
    rst_n = 1'b0;
    wait_cycles(3);
    for (int pc = 0; pc < NUM_PC; pc++) phy_delay[pc] = 9;
    @(negedge clk);
    rst_n = 1'b1;
    wait_for(init_done, 3000, "init at delay 9 ends");
    check(init_fail && !init_written, "init at delay 9 fails its alignment");

    // An alert while the read waits
    rst_n = 1'b0;
    wait_cycles(3);
    for (int pc = 0; pc < NUM_PC; pc++) phy_delay[pc] = 3;
    fork
      begin
        @(negedge clk);
        rst_n = 1'b1;
        wait_for(init_done, 3000, "init with an alert ends");
      end
      begin
        while (u_seq.step_q[NUM_PC-1].name() != "STEP_WAIT_DATA") @(negedge clk);
        phy_alert[NUM_PC-1].valid = 1'b1;
        @(posedge clk);
        #1;
        phy_alert[NUM_PC-1].valid = 1'b0;
      end
    join
    check(init_fail && !init_written, "alert in the init alignment fails it");

    // A retraining after a failed init alignment finds the delay
    retrain(2000);
    check(!end_fail && end_written && end_delay == 3'd3, "retraining after a failed init alignment");
    clear_logs();

    // Leave the delay at 0 for the tests that follow
    rst_n = 1'b0;
    wait_cycles(3);
    for (int pc = 0; pc < NUM_PC; pc++) phy_delay[pc] = 0;
    clear_logs();
    reset_and_init("init at delay 0");
    check(init_written && !init_fail && init_delay == 3'd0, "init at delay 0");
  endtask

  // Earliest cycle of the clearing write against the settle wait
  bit init_settle_ok = 1'b1;
  longint init_done_seen;

  always @(negedge clk) begin
    if (!rst_n) begin
      init_done_seen = -1;
    end else begin
      if (phy_init_done && init_done_seen < 0) init_done_seen = cycle;
      for (int pc = 0; pc < NUM_PC; pc++) begin
        if (phy_slots[pc][SLOT_MNT].valid && !init_done && init_done_seen >= 0 &&
            cycle < init_done_seen + settle_cycles + 3) begin
          init_settle_ok = 1'b0;
        end
      end
    end
  end

  // One retraining, requested as the register block does, until it ends
  task automatic retrain(int limit);
    train_req = 1'b1;
    wait_for(train_done, limit, "retraining ends");
    @(posedge clk);
    #1;
    train_req = 1'b0;
  endtask

  // Results seen in the cycle the retraining ends
  logic end_timeout;
  logic end_fail;
  logic end_written;
  logic [2:0] end_delay;

  always @(negedge clk) begin
    if (train_done) begin
      end_timeout = train_timeout;
      end_fail = align_fail;
      end_written = rd_delay_valid;
      end_delay = rd_delay;
    end
  end

  function automatic phy_cmd_t align_cmd(cmd_e kind);
    return make_cmd(kind, 0, 0);
  endfunction

  task automatic test_alignment_delays();
    for (int delay = 0; delay < 8; delay++) begin
      for (int pc = 0; pc < NUM_PC; pc++) phy_delay[pc] = delay;
      clear_logs();
      retrain(2000);
      check(!end_timeout && !end_fail && end_written && end_delay == 3'(delay),
            $sformatf("delay %0d: written %0d value %0d fail %0d", delay, end_written, end_delay,
                      end_fail));
      for (int pc = 0; pc < NUM_PC; pc++) begin
        check_log(pc, '{align_cmd(CMD_PREA), align_cmd(CMD_ACT), align_cmd(CMD_RD),
                        align_cmd(CMD_PREA)}, "alignment");
      end
      check(fall_cycle - rise_cycle == ack_after + 2, $sformatf(
            "request held %0d cycles for an acknowledge after %0d", fall_cycle - rise_cycle,
            ack_after));
    end
  endtask

  task automatic test_alignment_failures();
    // Out of range
    for (int pc = 0; pc < NUM_PC; pc++) phy_delay[pc] = 9;
    retrain(2000);
    check(end_fail && !end_written && !end_timeout, "delay 9 fails");

    // No data
    for (int pc = 0; pc < NUM_PC; pc++) phy_delay[pc] = 2;
    drop_reads = 1'b1;
    retrain(2000);
    drop_reads = 1'b0;
    check(end_fail && !end_written, "missing alignment data fails");

    // Pseudo-channels that disagree
    if (NUM_PC == 2) begin
      phy_delay[0] = 1;
      phy_delay[NUM_PC-1] = 2;
      retrain(2000);
      check(end_fail && !end_written, "disagreeing delays fail");
      phy_delay[NUM_PC-1] = 1;
    end

    // An alert while the last PC measures
    for (int pc = 0; pc < NUM_PC; pc++) phy_delay[pc] = 4;
    fork
      retrain(2000);
      begin
        while (!(u_seq.state_q.name() == "SEQ_ALIGN" && phy_slots[NUM_PC-1][SLOT_COL].valid)) begin
          @(negedge clk);
        end
        phy_alert[NUM_PC-1].valid = 1'b1;
        @(posedge clk);
        #1;
        phy_alert[NUM_PC-1].valid = 1'b0;
      end
    join
    check(end_fail && !end_written, "alert in alignment fails");

    // Clean again
    retrain(2000);
    check(!end_fail && end_written && end_delay == 3'd4, "alignment after failures");
    clear_logs();
  endtask

  // A precharge of bank 0 between the activate and the read: activate again
  task automatic test_alignment_reopen();
    phy_cmd_t pre;
    pre = make_cmd(CMD_PRE, 0, 0);
    for (int pc = 0; pc < NUM_PC; pc++) phy_delay[pc] = 6;
    clear_logs();
    fork
      retrain(2000);
      begin
        while (!(u_seq.state_q.name() == "SEQ_ALIGN" && u_seq.step_q[0].name() == "STEP_RD")) begin
          @(negedge clk);
        end
        grants_on = 1'b0;
        other_queue[0].push_back(pre);
        wait_cycles(4);
        #1;
        grants_on = 1'b1;
      end
    join
    check(!end_fail && end_written && end_delay == 3'd6, "alignment after a reopened bank");
    check_log(0, '{align_cmd(CMD_PREA), align_cmd(CMD_ACT), align_cmd(CMD_ACT), align_cmd(CMD_RD),
                   align_cmd(CMD_PREA)}, "reopened alignment");
    clear_logs();
  endtask

  // A read replayed just before the request: the request waits for its data
  task automatic test_read_drain();
    phy_cmd_t rd;
    longint rd_cycle;
    rd = make_cmd(CMD_RD, 0, 0);
    for (int pc = 0; pc < NUM_PC; pc++) phy_delay[pc] = 7;
    timing.phy_rd_delay = 3'd7;
    ref_owed = '1;
    fork
      retrain(2000);
      begin
        while (u_seq.state_q.name() != "SEQ_TRAIN_WAIT") @(negedge clk);
        other_queue[NUM_PC-1].push_back(rd);
        while (!(phy_slots[NUM_PC-1][SLOT_COL].valid)) @(negedge clk);
        rd_cycle = cycle;
        ref_owed = '0;
      end
    join
    check(rise_cycle >= rd_cycle + RL + 7 + 2, $sformatf(
          "request at %0d, read on the PHY at %0d", rise_cycle, rd_cycle));
    check(!end_fail && end_written && end_delay == 3'd7, "alignment after a drained read");
    timing.phy_rd_delay = 3'd0;
    clear_logs();
  endtask

  // No request while a refresh is owed or the acknowledge is high
  task automatic test_request_conditions();
    int rises_before;
    rises_before = rises;
    ref_owed[NUM_PC-1] = 1'b1;
    train_req = 1'b1;
    wait_cycles(300);
    check(rises == rises_before, "no request while a refresh is owed");
    check(!ref_hold[0], "refresh runs while the request waits");
    ref_owed = '0;
    wait_for(train_done, 2000, "retraining ends once no refresh is owed");
    @(posedge clk);
    #1;
    train_req = 1'b0;
    check(rises == rises_before + 1, "one request");
    clear_logs();
  endtask

  // A refresh that falls owed in the hold cycle keeps the request down
  task automatic test_request_retried();
    int rises_before;
    rises_before = rises;
    fork
      retrain(2000);
      begin
        while (u_seq.state_q.name() != "SEQ_TRAIN_HOLD") @(negedge clk);
        ref_owed[0] = 1'b1;
        wait_cycles(50);
        check(rises == rises_before, "no request while the refresh owed since the hold cycle waits");
        ref_owed = '0;
      end
    join
    check(rises == rises_before + 1, "one request once the refresh is paid");
    check(!end_timeout, "no time-out after a retried request");
    clear_logs();
  endtask

  // Budget of REF_POSTPONE - 1 intervals, or half an interval for a
  // postponement of 1 (0 is taken as 1)
  function automatic longint request_length(int postpone, int refi);
    return postpone >= 2 ? longint'((postpone - 1) * refi) : longint'(refi / 2);
  endfunction

  task automatic test_request_timeout(int postpone, int refi);
    sched_cfg.ref_postpone = 4'(postpone);
    timing.t_refi = 16'(refi);
    ack_after = -1;
    clear_logs();
    retrain(20000);
    wait_cycles(2);
    check(end_timeout && !end_fail && !end_written, "request times out");
    check(fall_cycle - rise_cycle == request_length(postpone, refi),
          $sformatf("postpone %0d refi %0d: request held %0d cycles", postpone, refi,
                    fall_cycle - rise_cycle));
    for (int pc = 0; pc < NUM_PC; pc++) check_log(pc, '{align_cmd(CMD_PREA)}, "time-out");
    ack_after = 5;
    sched_cfg.ref_postpone = 4'd8;
    timing.t_refi = 16'd1560;
  endtask

  // Acknowledge stuck high: no request, a time-out after the wait limit
  task automatic test_ack_stuck();
    int rises_before;
    longint start;
    rises_before = rises;
    ack_stuck = 1'b1;
    wait_cycles(2);
    start = cycle;
    retrain(GRANT_LIMIT + 100);
    check(rises == rises_before && end_timeout && !end_written, "stuck acknowledge times out");
    check(cycle - start > GRANT_LIMIT, "stuck acknowledge waits the limit");
    ack_stuck = 1'b0;
    wait_cycles(2);
    clear_logs();
  endtask

  // A command that is never granted
  task automatic test_grant_timeout();
    phy_cmd_t nothing[$];
    longint start;
    longint seen;
    int waited;
    mrw_addr = 4'd3;
    mrw_data = 8'h5A;
    mrw_pc_mask = '1;
    random_grants = 1'b0;
    grants_on = 1'b0;
    @(negedge clk);
    mrw_req = 1'b1;
    while (!(|seq_valid)) @(negedge clk);
    start = cycle;
    while (!seq_timeout && cycle < start + GRANT_LIMIT + 10) @(negedge clk);
    seen = cycle;
    check(seq_timeout && mrw_done, "MRW abandoned with a time-out");
    waited = int'(seen - start) + 1;
    check(waited == GRANT_LIMIT, $sformatf("time-out after %0d cycles of waiting", waited));
    @(negedge clk);
    check(!(|seq_valid) && !busy, "command withdrawn");
    mrw_req = 1'b0;
    grants_on = 1'b1;
    random_grants = 1'b1;
    for (int pc = 0; pc < NUM_PC; pc++) check_log(pc, nothing, "abandoned MRW");

    // The next operation runs normally
    @(negedge clk);
    mrw_req = 1'b1;
    wait_for(mrw_done, 200, "MRW after a time-out");
    @(posedge clk);
    #1;
    mrw_req = 1'b0;
    check(!seq_timeout, "no time-out");
    for (int pc = 0; pc < NUM_PC; pc++) begin
      check_log(pc, '{align_cmd(CMD_PREA), make_cmd(CMD_MRW, 3, 'h5A)}, "MRW");
    end

    // An abandoned alignment fails
    for (int pc = 0; pc < NUM_PC; pc++) phy_delay[pc] = 1;
    fork
      retrain(GRANT_LIMIT + 2000);
      begin
        while (!(u_seq.state_q.name() == "SEQ_ALIGN")) @(negedge clk);
        grants_on = 1'b0;
        wait_cycles(GRANT_LIMIT + 2);
        #1;
        grants_on = 1'b1;
      end
    join
    check(end_fail && !end_written && !end_timeout, "abandoned alignment fails");
    clear_logs();
  endtask

  // Reset with the request high: it falls at once, and init runs with the acknowledge high
  task automatic test_reset_mid_training();
    ack_after = -1;
    train_req = 1'b1;
    wait_for(phy_train_req, 2000, "request before reset");
    wait_cycles(30);
    #3;
    ack_stuck = 1'b1;
    rst_n = 1'b0;
    #1;
    check(!phy_train_req && !phy_init_start, "request falls with reset");
    train_req = 1'b0;
    wait_cycles(5);
    check(!phy_train_req && !init_done && busy, "outputs in reset");
    clear_logs();
    fork
      reset_and_init("init after reset in training");
      begin
        wait_cycles(400);
        ack_stuck = 1'b0;
      end
    join
    check(!phy_train_req, "no request after reset");
    ack_after = 5;
    wait_cycles(5);
    for (int pc = 0; pc < NUM_PC; pc++) phy_delay[pc] = 5;
    retrain(2000);
    check(!end_fail && end_written && end_delay == 3'd5, "alignment after reset");
    clear_logs();
  endtask

  // Initialization stopped by a command that is never granted
  task automatic test_init_timeout();
    rst_n = 1'b0;
    wait_cycles(3);
    grants_on = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
    while (!seq_timeout) @(negedge clk);
    wait_cycles(100);
    check(!init_done && busy && !(|seq_valid), "initialization stops after a time-out");
    grants_on = 1'b1;
    wait_cycles(100);
    check(!init_done && busy, "initialization stays stopped");
    clear_logs();
  endtask

  // Per-PC levels: the clearing write and the precharge-all that ends the
  // initialization of each PC, seen on the PHY, with the other PC held up in
  // its clearing write (last_refab holds the last PREA before refresh is on)
  longint cleared_at[NUM_PC];
  longint clear_on_phy[NUM_PC];
  longint refresh_on_at[NUM_PC];
  longint last_refab[NUM_PC];

  always @(negedge clk) begin
    if (!rst_n) begin
      for (int pc = 0; pc < NUM_PC; pc++) begin
        cleared_at[pc] = -1;
        clear_on_phy[pc] = -1;
        refresh_on_at[pc] = -1;
        last_refab[pc] = -1;
      end
    end else begin
      for (int pc = 0; pc < NUM_PC; pc++) begin
        if (pc_cleared[pc] && cleared_at[pc] < 0) cleared_at[pc] = cycle;
        if (phy_slots[pc][SLOT_MNT].valid && phy_slots[pc][SLOT_MNT].cmd == CMD_MRW &&
            phy_slots[pc][SLOT_MNT].mr_addr == MR_CLEAR_ADDR && clear_on_phy[pc] < 0) begin
          clear_on_phy[pc] = cycle;
        end
        for (int slot = 0; slot < NUM_SLOTS; slot++) begin
          if (phy_slots[pc][slot].valid && phy_slots[pc][slot].cmd == CMD_PREA &&
              refresh_on_at[pc] < 0) begin
            last_refab[pc] = cycle;
          end
        end
        if (pc_refresh_on[pc] && refresh_on_at[pc] < 0) refresh_on_at[pc] = cycle;
      end
    end
  end

  task automatic test_pc_levels();
    for (int stuck = -1; stuck < NUM_PC; stuck++) begin
      rst_n = 1'b0;
      wait_cycles(3);
      clear_logs();
      if (stuck >= 0) pc_grants[stuck] = 1'b0;
      @(negedge clk);
      rst_n = 1'b1;
      wait_cycles(5);
      check(pc_cleared == '0 && pc_refresh_on == '0, "levels low after reset");
      wait_cycles(1500);
      for (int pc = 0; pc < NUM_PC; pc++) begin
        if (pc == stuck) begin
          check(!pc_cleared[pc] && !pc_refresh_on[pc], $sformatf(
                "PC%0d held in its clearing write has neither level", pc));
        end else begin
          check(cleared_at[pc] >= 0 && cleared_at[pc] == clear_on_phy[pc], $sformatf(
                "PC%0d cleared from %0d, clearing write on the PHY at %0d", pc, cleared_at[pc],
                clear_on_phy[pc]));
          check(refresh_on_at[pc] >= 0 && refresh_on_at[pc] == last_refab[pc], $sformatf(
                "PC%0d refresh on from %0d, closing PREA at %0d", pc, refresh_on_at[pc],
                last_refab[pc]));
        end
      end
      if (stuck >= 0) begin
        check(!init_done, "initialization waits for the held PC");
        pc_grants[stuck] = 1'b1;
      end
      wait_for(init_done, 2000, "initialization ends");
      check(pc_cleared == '1 && pc_refresh_on == '1, "both levels on every PC after init");
      for (int pc = 0; pc < NUM_PC; pc++) begin
        check(refresh_on_at[pc] < cycle, "refresh on before init done");
      end
    end
    clear_logs();

    // A reset drops both levels
    rst_n = 1'b0;
    #1;
    check(pc_cleared == '0 && pc_refresh_on == '0, "levels fall with reset");
    wait_cycles(3);
    reset_and_init("init after the level checks");
  endtask

  // An alert while a step waits: the PC precharges all once the recovery is
  // over and goes back to where its dropped commands began
  task automatic alert_in_step(int pc, string step, int hold);
    while (u_seq.step_q[pc].name() != step) @(negedge clk);
    phy_alert[pc].valid = 1'b1;
    recovery[pc] = 1'b1;
    @(posedge clk);
    #1;
    phy_alert[pc].valid = 1'b0;
    wait_cycles(hold);
    #1;
    recovery[pc] = 1'b0;
  endtask

  task automatic test_alert_redo();
    phy_cmd_t expected[$];
    string train_alert_states[$] = '{"SEQ_TRAIN_WAIT", "SEQ_TRAIN_REQ"};
    int pc;
    pc = NUM_PC - 1;

    // In the catch-up, after three REFABs: all nine again after a PREA
    rst_n = 1'b0;
    wait_cycles(3);
    clear_logs();
    fork
      begin
        @(negedge clk);
        rst_n = 1'b1;
        wait_for(init_done, 4000, "init with an alert in the catch-up");
      end
      begin
        while (u_seq.refs_left_q[pc] != 4'd5 || u_seq.step_q[pc].name() != "STEP_REFAB") begin
          @(negedge clk);
        end
        alert_in_step(pc, "STEP_REFAB", 20);
      end
    join
    expected.delete();
    for (int i = 0; i < 2 + 3; i++) expected.push_back(init_expected(i, 8));
    expected.push_back(make_cmd(CMD_PREA, 0, 0));
    for (int i = 2; i < 2 + 8 + 1 + 16 + 3; i++) expected.push_back(init_expected(i, 8));
    check_log(pc, expected, "alert in the catch-up");
    check(pc_refresh_on[pc] && refresh_on_at[pc] == last_refab[pc], $sformatf(
          "refresh on from %0d after the redone catch-up, closing PREA at %0d", refresh_on_at[pc],
          last_refab[pc]));
    clear_logs();

    // Between the alignment ACT and RD: PREA, ACT and RD again, and the
    // alignment fails
    for (int p = 0; p < NUM_PC; p++) phy_delay[p] = 2;
    fork
      retrain(2000);
      begin
        while (u_seq.state_q.name() != "SEQ_ALIGN") @(negedge clk);
        alert_in_step(pc, "STEP_RD", 12);
      end
    join
    check(end_fail && !end_written, "alert before the alignment RD fails the alignment");
    check_log(pc, '{align_cmd(CMD_PREA), align_cmd(CMD_ACT), align_cmd(CMD_PREA),
                    align_cmd(CMD_ACT), align_cmd(CMD_RD), align_cmd(CMD_PREA)},
              "alert between ACT and RD");
    clear_logs();

    // Before the request rises and while it is held: the alignment starts
    // with a PREA of its own, and only on the PC of the alert
    foreach (train_alert_states[i]) begin
      ref_owed = '1;
      fork
        retrain(2000);
        begin
          while (u_seq.state_q.name() != train_alert_states[i]) @(negedge clk);
          phy_alert[pc].valid = 1'b1;
          recovery[pc] = 1'b1;
          @(posedge clk);
          #1;
          phy_alert[pc].valid = 1'b0;
          ref_owed = '0;
          wait_cycles(10);
          #1;
          recovery[pc] = 1'b0;
        end
        begin
          while (u_seq.state_q.name() != "SEQ_TRAIN_WAIT") @(negedge clk);
          wait_cycles(6);
          #1;
          ref_owed = '0;
        end
      join
      check(end_written && !end_fail, $sformatf("alert in %s, alignment written",
                                                train_alert_states[i]));
      check_log(pc, '{align_cmd(CMD_PREA), align_cmd(CMD_PREA), align_cmd(CMD_ACT),
                      align_cmd(CMD_RD), align_cmd(CMD_PREA)},
                $sformatf("alert in %s", train_alert_states[i]));
      for (int other = 0; other < pc; other++) begin
        check_log(other, '{align_cmd(CMD_PREA), align_cmd(CMD_ACT), align_cmd(CMD_RD),
                           align_cmd(CMD_PREA)}, $sformatf("other PC, alert in %s",
                                                           train_alert_states[i]));
      end
      clear_logs();
    end

    // A mode-register write that waits for its grant: PREA before it again
    mrw_addr = 4'd6;
    mrw_data = 8'h33;
    mrw_pc_mask = '1;
    fork
      begin
        @(negedge clk);
        mrw_req = 1'b1;
        wait_for(mrw_done, 400, "MRW with an alert");
        @(posedge clk);
        #1;
        mrw_req = 1'b0;
      end
      alert_in_step(pc, "STEP_MR_SINGLE", 30);
    join
    check(!seq_timeout, "MRW after an alert ends normally");
    check_log(pc, '{align_cmd(CMD_PREA), align_cmd(CMD_PREA), make_cmd(CMD_MRW, 6, 'h33)},
              "alert before the MRW");
    clear_logs();

    // Nothing is granted while the recovery runs, so a long one still ends
    // the operation without a time-out
    fork
      begin
        @(negedge clk);
        mrw_req = 1'b1;
        wait_for(mrw_done, 3000, "MRW after a long recovery");
        @(posedge clk);
        #1;
        mrw_req = 1'b0;
      end
      alert_in_step(0, "STEP_MR_SINGLE", 2000);
    join
    check(!seq_timeout, "MRW after a long recovery ends normally");
    clear_logs();
  endtask

  initial begin
    timing = '0;
    timing.rl = 5'(RL);
    timing.t_refi = 16'd1560;
    sched_cfg = '0;
    sched_cfg.ref_postpone = 4'd8;
    mr_table = '0;
    mr_table[15] = 8'h01;
    settle_cycles = 16'd40;
    mrw_req = 1'b0;
    mrw_addr = '0;
    mrw_data = '0;
    mrw_pc_mask = '1;
    train_req = 1'b0;
    ref_owed = '0;
    phy_alert = '0;
    for (int pc = 0; pc < NUM_PC; pc++) phy_delay[pc] = 0;
    wait_cycles(3);
    #3;
    reset_and_init("init");
    test_init_alignment();
    test_alignment_delays();
    test_alignment_failures();
    test_alignment_reopen();
    test_read_drain();
    test_request_conditions();
    test_request_retried();
    test_request_timeout(3, 40);
    test_request_timeout(1, 50);
    test_request_timeout(2, 37);
    for (int postpone = 0; postpone <= 8; postpone++) test_request_timeout(postpone, 61);
    test_pc_levels();
    test_alert_redo();
    test_ack_stuck();
    test_grant_timeout();
    test_reset_mid_training();
    test_init_timeout();
    check(rises > 0, "requests were seen");
    if (errors == 0) $display("PASS ilo_phy_seq_tb NUM_PC=%0d: %0d checks", NUM_PC, checks);
    else $display("FAIL ilo_phy_seq_tb NUM_PC=%0d: %0d errors", NUM_PC, errors);
    $finish;
  end

endmodule
