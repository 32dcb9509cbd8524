// Top-level tests: the fatal state, and alerts around training and reset

// B of a write sent by the cycle of the fatal alert keeps OKAY. The PC may
// take a few cycles to act on the alert, so a B in the next FATAL_GRACE
// cycles may be either, and every later one must be SLVERR.
localparam int unsigned FATAL_GRACE = 4;
localparam int unsigned FATAL_BOUND = 2000;

// Stack hooks

function automatic longint stk_now(int unsigned pc);
  return pc == 0 ? u_stack0.now() : u_stack1.now();
endfunction

function automatic void stk_replay_fault_at(int unsigned pc, int skip);
  if (pc == 0) u_stack0.replay_error(skip);
  else u_stack1.replay_error(skip);
endfunction

// Alerts on the PHY, in testbench cycles
longint unsigned alert_seen[NUM_PC][$];

always @(posedge clk) begin : fatal_alert_log
  for (int p = 0; p < NUM_PC; p++) if (rst_n && phy_alert[p].valid) alert_seen[p].push_back(cycle);
end

// First alert of the PC from record `from` on, 0 when none has come
function automatic longint unsigned alert_after(int unsigned pc, int unsigned from);
  return alert_seen[pc].size() > from ? alert_seen[pc][from] : 0;
endfunction

task automatic wait_alert_seen(int unsigned pc, int unsigned from, int unsigned limit, string what);
  for (int unsigned waited = 0; waited < limit && alert_seen[pc].size() <= from; waited++) @(posedge clk);
  if (alert_seen[pc].size() <= from) begin
    tb_error($sformatf("PC%0d: %s never came", pc, what));
    report_open();
    test_end(1);
  end
endtask

// A fatal PC takes no new work, so bursts whose AW or AR was never taken are
// removed from the master, or they would hold the run open. An AW, AR or W
// beat already on the port stays valid until the end of the run, because AXI
// does not let a master withdraw it, and the PC must never take it.
function automatic int unsigned drop_unaccepted(int unsigned pc);
  int unsigned dropped = axi[pc].aw_queue.size() + axi[pc].ar_queue.size();
  axi[pc].aw_queue.delete();
  axi[pc].ar_queue.delete();
  for (int i = axi[pc].w_queue.size() - 1; i >= 0; i--)
    if (!axi[pc].w_queue[i].accepted) axi[pc].w_queue.delete(i);
  return dropped;
endfunction

function automatic int unsigned open_in(ilo_axi_txn list[$]);
  int unsigned count = 0;
  foreach (list[i]) if (list[i].accepted && !list[i].done) count++;
  return count;
endfunction

// Every accepted burst of `list` answered once after the fatal alert at
// `alert_at`. A burst left without its answer ends the run at once.
task automatic fatal_answers(int unsigned pc, longint unsigned alert_at, ilo_axi_txn list[$]);
  longint unsigned due = alert_at + FATAL_BOUND;
  int unsigned     missing = 0;
  int unsigned     late_okay = 0;
  int unsigned     owed = 0;
  int unsigned     dropped;

  while (open_in(list) > 0 && cycle <= due) @(posedge clk);
  dropped = drop_unaccepted(pc);

  foreach (list[i]) begin
    ilo_axi_txn t = list[i];
    if (!t.accepted) continue;
    if (t.addr_cycle > alert_at + FATAL_GRACE)
      tb_error($sformatf("PC%0d: %s accepted @%0d, after the fatal alert @%0d", pc, t.describe(), t.addr_cycle,
                         alert_at));
    if (!t.done || t.done_cycle > alert_at) owed++;
    if (!t.done) begin
      missing++;
      if (t.write)
        tb_error($sformatf("PC%0d: %s, AW @%0d, %0d of %0d W beats taken, no B by cycle %0d (fatal alert @%0d)", pc,
                           t.describe(), t.addr_cycle, t.w_beats, t.beats(), cycle, alert_at));
      else
        tb_error($sformatf("PC%0d: %s, AR @%0d, %0d of %0d R beats, not answered by cycle %0d (fatal alert @%0d)",
                           pc, t.describe(), t.addr_cycle, t.beats_seen, t.beats(), cycle, alert_at));
      continue;
    end
    if (!t.write) continue;
    if (t.w_beats != t.beats())
      tb_error($sformatf("PC%0d: %s answered with %0d of %0d W beats taken", pc, t.describe(), t.w_beats, t.beats()));
    if (t.done_cycle <= alert_at && t.slverr_beats != 0)
      tb_error($sformatf("PC%0d: %s, B @%0d SLVERR before the fatal alert @%0d", pc, t.describe(), t.done_cycle,
                         alert_at));
    if (t.done_cycle > alert_at + FATAL_GRACE && t.slverr_beats == 0) begin
      late_okay++;
      tb_error($sformatf("PC%0d: %s, B @%0d OKAY after the fatal alert @%0d, expected SLVERR", pc, t.describe(),
                         t.done_cycle, alert_at));
    end
  end
  $display("PC%0d: fatal alert @%0d, %0d bursts owed an answer then, %0d unanswered by cycle %0d, %0d never taken",
           pc, alert_at, owed, missing, cycle, dropped);
  require(owed > 0, "bursts still owed an answer at the fatal alert");
  if (missing > 0) begin
    report_open();
    test_end(1);
  end
endtask

// Twelve 16-beat full-line write bursts with W offered in 30 % of cycles,
// and a command failing 20 to 200 cycles in with ALERT_FATAL 1
task automatic test_fatal_writes();
  localparam int unsigned BURSTS = 12;
  int unsigned     p = rng.range(0, NUM_PC - 1);
  int unsigned     delay = rng.range(20, 200);
  longint unsigned base = 64'h0500_0000 + 64'h1_0000 * rng.range(0, 255);
  int unsigned     from;
  longint unsigned alert_at;
  logic [31:0]     status;
  ilo_axi_txn      bursts[$];

  recovery_start(8, 1);
  hold_check = 0;
  axi[p].aw_gap  = 0;
  axi[p].w_gap   = 70;
  axi[p].b_stall = 0;
  sb[p].fatal_bresp = 1;

  for (int i = 0; i < BURSTS; i++) begin
    ilo_axi_txn wr = make_burst(1'b1, axi_id_t'(i), base + 64'h400 * i, 15, 6, BURST_INCR);
    bursts.push_back(wr);
    axi[p].push(wr);
  end
  from = alert_seen[p].size();
  stk_fault(p, -1, -1, 0, -1, stk_now(p) + longint'(delay));
  $display("PC%0d: %0d bursts, a command fails %0d cycles in", p, BURSTS, delay);

  wait_alert_seen(p, from, 4000, "the fatal alert");
  alert_at = alert_after(p, from);
  fatal_answers(p, alert_at, bursts);

  apb.read_ok(REG_STATUS, status);
  require(status[STATUS_FATAL+p], "STATUS.FATAL of the PC");
  cov_fatal_writes: cover (tb_errors == 0 && sb[p].cov_fatal_bresp > 0);
endtask

// ALERT_FATAL 1 or 2: 40 reads streaming, the first RD fails command parity
// and every clearing write fails until the PC is fatal. No read lost its data
// on the link, so nothing may count as a link retry.
task automatic test_fatal_link_count();
  localparam int unsigned READS = 40;
  int unsigned     fatal = (seed % 2 == 1) ? 1 : 2;
  int unsigned     p = rng.range(0, NUM_PC - 1);
  longint unsigned base = 64'h0600_0000 + 64'h1_0000 * rng.range(0, 255);
  longint unsigned lines[$];
  ilo_axi_txn      reads[$];
  ilo_errlog_t     log;
  logic [31:0]     value;
  int unsigned     count;
  int unsigned     from;

  $display("PC%0d: ALERT_FATAL %0d", p, fatal);
  recovery_start(8, fatal);
  hold_check = 0;
  for (int i = 0; i < READS; i++) lines.push_back(base + 64'h40 * i);
  write_lines(p, lines);
  log_clear(p);

  axi[p].set_shape(0, 0);
  sb[p].fatal_slverr = 1;
  from = alert_seen[p].size();
  stk_fault(p, SLOT_COL, int'(CMD_RD));
  repeat (fatal - 1) stk_clear_fault(p);
  foreach (lines[i]) begin
    ilo_axi_txn rd = line_read(axi_id_t'(i % 8), lines[i]);
    reads.push_back(rd);
    axi[p].push(rd);
  end

  wait_alert_seen(p, from + fatal - 1, 4000, "the fatal alert");
  fatal_answers(p, alert_after(p, from + fatal - 1), reads);
  wait_status(STATUS_FATAL + p, 1'b1, 2000);
  $display("PC%0d: %0d reads answered SLVERR after the fatal error", p, sb[p].cov_fatal_slverr);
  require(sb[p].cov_fatal_slverr > 0, "reads answered SLVERR after the fatal error");

  errlog_read(p, log);
  require(log.link_retry == 0, "CNT_LINK_RETRY 0 with no link error");
  require(log.link_exhausted == 0, "CNT_LINK_EXHAUSTED 0 with no link error");
  apb.read_ok(errlog_reg(p, LOG_INT_STATUS), value);
  $display("PC%0d: PC_INT_STATUS 0x%08h", p, value);
  require(!value[2], "PC_INT_STATUS.LINK_RETRY clear");
  require(value[INT_FATAL], "PC_INT_STATUS.FATAL set");
  log_count(p, LOG_ALERT, count);
  require(count == fatal, "CNT_ALERT counts the alerts up to the fatal one");
  cov_fatal_link_count: cover (tb_errors == 0);
endtask

// ALERT_FATAL 2: a WR in a write stream fails, and then the replay of the last
// owed write fails too. Four-beat bursts keep coming until the fatal alert,
// so bursts are still owed their B when the PC turns fatal, and the replay
// just before the failing one reaches its alert horizon in the first fatal
// cycle or the one after.
bit         replay_stream_on;
ilo_axi_txn replay_stream[$];

task automatic replay_write_stream(int unsigned pc, longint unsigned base);
  int unsigned count = 0;
  while (replay_stream_on) begin
    if (axi[pc].aw_queue.size() < 4) begin
      longint unsigned addr = base + 64'h100 * (count % 16) + 64'h2000 * ((count / 16) % 3);
      ilo_axi_txn      wr = make_burst(1'b1, axi_id_t'(count % 4), addr, 3, 6, BURST_INCR);
      axi[pc].push(wr);
      replay_stream.push_back(wr);
      count++;
    end
    @(posedge clk);
  end
endtask

function automatic void stk_cmd_log(int unsigned pc, bit on);
  if (pc == 0) u_stack0.set_cmd_log(on);
  else u_stack1.set_cmd_log(on);
endfunction

function automatic bit stk_next_record(int unsigned pc, output ilo_stack_pkg::cmd_record_t record);
  return pc == 0 ? u_stack0.next_cmd_record(record) : u_stack1.next_cmd_record(record);
endfunction

task automatic test_fatal_assert_replay();
  timing_cfg_t     timing = test_timing();
  int unsigned     horizon_lat = (timing.alert_lat > timing.wpe_lat ? timing.alert_lat : timing.wpe_lat) + 2;
  int unsigned     p = rng.range(0, NUM_PC - 1);
  longint unsigned base = 64'h0700_0000 + 64'h1_0000 * rng.range(0, 255);
  int unsigned     start;
  int unsigned     from;
  int unsigned     owed;
  longint          last_write = -1;
  longint          horizon;
  ilo_stack_pkg::recovery_t   fatal_rec;
  ilo_stack_pkg::cmd_record_t record;

  recovery_start(8, 2);
  hold_check = 0;
  axi[p].set_shape(0, 0);
  sb[p].fatal_bresp = 1;
  start = stk_recoveries(p);
  from  = alert_seen[p].size();
  stk_cmd_log(p, 1'b1);
  stk_fault(p, SLOT_COL, int'(CMD_WR), rng.range(2, 8));
  replay_stream.delete();
  replay_stream_on = 1;
  fork
    replay_write_stream(p, base);
  join_none

  // The owed list is complete once the clearing write is through
  wait_alert_seen(p, from, 4000, "the alert on a WR");
  for (int waited = 0; waited < 500 && stk_in_error(p); waited++) @(posedge clk);
  owed = stk_owed(p);
  $display("PC%0d: alert @%0d, %0d commands owed", p, alert_after(p, from), owed);
  require(owed > 0, "writes owed by the first alert");
  stk_replay_fault_at(p, owed > 0 ? int'(owed) - 1 : 0);

  wait_alert_seen(p, from + 1, 2000, "the alert on the last owed replay");
  replay_stream_on = 0;

  // The last WR the stack executed before the failing replay
  if (stk_recoveries(p) > start + 1) begin
    fatal_rec = stk_recovery(p, start + 1);
    while (stk_next_record(p, record))
      if (record.kind == CMD_WR && record.cycle < fatal_rec.fail_cycle) last_write = record.cycle;
    horizon = last_write + longint'(horizon_lat);
    $display("PC%0d: last owed replay failed @%0d, fatal alert @%0d, WR before it @%0d with its horizon @%0d", p,
             fatal_rec.fail_cycle, fatal_rec.alert_cycle, last_write, horizon);
    require(last_write >= 0 && horizon >= fatal_rec.alert_cycle && horizon <= fatal_rec.alert_cycle + 1,
            "a replayed write at its alert horizon in the first or second fatal cycle");
  end else begin
    tb_error($sformatf("PC%0d: the stack has no record of the fatal alert", p));
  end
  stk_cmd_log(p, 1'b0);

  fatal_answers(p, alert_after(p, from + 1), replay_stream);
  wait_status(STATUS_FATAL + p, 1'b1, 2000);
  cov_fatal_assert_replay: cover (tb_errors == 0);
endtask

// ALERT_FATAL 1 with reads of up to 16 lines waiting for the enqueue port,
// which narrow partial writes and the scrubber keep busy
task automatic test_fatal_assert_enq();
  localparam int unsigned BURSTS = 160;
  int unsigned     p = rng.range(0, NUM_PC - 1);
  int unsigned     delay = rng.range(100, 400);
  ilo_traffic_t    shape = default_shape();
  ilo_axi_txn      traffic[$];
  int unsigned     from;
  longint unsigned alert_at;
  int unsigned     reads_open;

  recovery_start(8, 1);
  hold_check = 0;
  scrub_setup(1'b1, 16);
  shape.read_pct    = 50;
  shape.full_pct    = 0;
  shape.narrow_pct  = 70;
  shape.partial_pct = 80;
  shape.hot_pct     = 40;
  shape.hot_lines   = 64;
  shape.ids         = 16;
  for (int q = 0; q < NUM_PC; q++) axi[q].set_shape(0, 20);
  sb[p].fatal_slverr = 1;
  sb[p].fatal_bresp  = 1;

  for (int i = 0; i < BURSTS; i++) begin
    ilo_axi_txn txn;
    if (i % 4 == 0) txn = make_burst(1'b0, axi_id_t'(rng.range(0, 15)), 64'h0080_0000 + 64'h1000 * rng.range(0, 4095),
                                     rng.range(7, 15), 6, BURST_INCR);
    else txn = make_txn(!rng.chance(shape.read_pct), shape);
    traffic.push_back(txn);
    axi[p].push(txn);
  end
  from = alert_seen[p].size();
  stk_fault(p, -1, -1, 0, -1, stk_now(p) + longint'(delay));

  wait_alert_seen(p, from, 4000, "the fatal alert");
  alert_at   = alert_after(p, from);
  reads_open = 0;
  foreach (traffic[i]) if (!traffic[i].write && traffic[i].accepted && !traffic[i].done) reads_open++;
  $display("PC%0d: fatal alert @%0d %0d cycles in, %0d reads open", p, alert_at, delay, reads_open);
  require(reads_open > 0, "reads open at the fatal alert");
  fatal_answers(p, alert_at, traffic);
  scrub_setup(1'b0, 16);
  cov_fatal_assert_enq: cover (tb_errors == 0 && reads_open > 0);
endtask

// Sequencer commands between an alert and its recovery. From the second cycle
// after an alert the PHY may carry only the clearing write, alone in its
// cycle, and then the precharge-all, alone in its cycle. A command in the
// cycle right after the alert was granted before the alert could be seen and
// is only printed.
bit              order_watch = 0;
int unsigned     order_state   [NUM_PC];
longint unsigned order_alert   [NUM_PC];
int unsigned     order_errors = 0;

function automatic string slot_text(int unsigned pc);
  string text = "";
  for (int s = 0; s < NUM_SLOTS; s++)
    if (phy_cmd[pc][s].valid)
      text = {text, $sformatf(" %s bank %0d row %0d col %0d", phy_cmd[pc][s].cmd.name(), phy_cmd[pc][s].bank,
                              phy_cmd[pc][s].row, phy_cmd[pc][s].col)};
  return text;
endfunction

always @(posedge clk) begin : alert_order
  for (int p = 0; p < NUM_PC; p++) begin
    if (!rst_n || !order_watch) begin
      order_state[p] = 0;
    end else begin
      int unsigned valid;
      bit          clear;
      bit          prea;
      valid = 0;
      for (int s = 0; s < NUM_SLOTS; s++) valid += phy_cmd[p][s].valid;
      clear = phy_cmd[p][SLOT_MNT].valid && ilo_stack_pkg::is_clear(phy_cmd[p][SLOT_MNT]);
      prea  = phy_cmd[p][SLOT_PRE].valid && phy_cmd[p][SLOT_PRE].cmd == CMD_PREA;
      if (order_state[p] != 0 && valid != 0) begin
        if (clear && valid == 1) begin
          order_state[p] = 2;
        end else if (order_state[p] == 2 && prea && valid == 1) begin
          order_state[p] = 0;
        end else if (cycle == order_alert[p] + 1) begin
          $display("NOTE @%0d: PC%0d%s in the cycle after the alert", cycle, p, slot_text(p));
        end else begin
          order_errors++;
          tb_error($sformatf("PC%0d%s after the alert @%0d, before the recovery's %s", p, slot_text(p),
                             order_alert[p], order_state[p] == 1 ? "clearing write" : "precharge-all"));
        end
      end
      if (phy_alert[p].valid) begin
        order_state[p] = 1;
        order_alert[p] = cycle;
      end
    end
  end
end

// Last REFPB on the PHY of each PC
longint unsigned last_refpb[NUM_PC];

always @(posedge clk) begin : refpb_log
  for (int p = 0; p < NUM_PC; p++)
    if (phy_cmd[p][SLOT_MNT].valid && phy_cmd[p][SLOT_MNT].cmd == CMD_REFPB) last_refpb[p] = cycle;
end

function automatic longint unsigned refpb_last(int unsigned pc);
  return last_refpb[pc];
endfunction

// ENABLE clear, ALERT_FATAL 0, and retrainings with a PHY that acknowledges
// at once. A REFPB of one PC fails in each round, in some of them during the
// handshake wait. T_REFI is set to 24 cycles per bank so that a refresh falls
// due every 24 cycles on either build, and the training request goes out a
// swept number of cycles before the next one.
task automatic test_train_alert_seq();
  localparam int unsigned ROUNDS = 12;
  localparam int unsigned TICK = 24;
  timing_cfg_t     timing = test_timing();
  int unsigned     p = rng.range(0, NUM_PC - 1);
  int unsigned     hits = 0;
  int unsigned     align_fails = 0;
  logic [31:0]     value;

  recovery_start();
  apb.write_ok(REG_CTRL, ctrl_fatal(1'b0, 8, 0));
  timing.t_refi = 16'(TICK * NUM_BANKS);
  write_quiesced(REG_TIMING5, timing_word(timing, 5));
  for (int q = 0; q < NUM_PC; q++) stack_setup(q, timing, 8);
  train_delay    = 0;
  train_rd_delay = -1;
  order_watch    = 1;

  for (int round = 0; round < ROUNDS && hits < 2; round++) begin
    int unsigned     start = stk_recoveries(p);
    int unsigned     from = alert_seen[p].size();
    int unsigned     lead = rng.range(0, TICK - 1);
    longint unsigned refpb_seen = refpb_last(p);
    longint unsigned requested;
    longint unsigned fail_at;
    longint unsigned alert_at;
    bit              hit;
    bit              in_window;

    // Line the request up against the refresh rotation
    for (int waited = 0; waited < 4 * TICK && refpb_last(p) == refpb_seen; waited++) @(posedge clk);
    wait_cycles(TICK - 1 - lead);
    apb.write_ok(REG_INT_STATUS, 32'h1F);
    write_quiesced(REG_CMD, 32'h1 << CMD_BIT_RETRAIN);
    requested = cycle;
    stk_fault(p, SLOT_MNT, int'(CMD_REFPB));
    do begin
      wait_cycles(8);
      apb.read_ok(REG_CMD, value);
    end while (value[CMD_BIT_RETRAIN] && cycle - requested < 4000);
    if (value[CMD_BIT_RETRAIN]) tb_error($sformatf("round %0d: CMD.RETRAIN still set after 4000 cycles", round));

    wait_alert(p, start, 4 * TICK * NUM_BANKS, "the fault on a REFPB");
    if (stk_recoveries(p) <= start) break;
    if (alert_seen[p].size() <= from) wait_alert_seen(p, from, 100, "the alert of the failing REFPB");
    fail_at  = stk_recovery(p, start).fail_cycle;
    alert_at = alert_after(p, from);
    hit = fail_at > requested && fail_at < train_rise && train_rise > requested;
    in_window = alert_at >= train_fall && train_fall > requested;
    hits += hit;
    $display("round %0d: PC%0d REFPB failed @%0d, alert @%0d, request @%0d to @%0d%s", round, p, fail_at, alert_at,
             train_rise, train_fall, hit ? ", during the handshake wait" : "");

    // Status of a retraining that ended normally. An alert from the fall of
    // the request on may fail the alignment.
    apb.read_ok(REG_STATUS, value);
    require(!value[STATUS_TRAIN_TIMEOUT] && !value[STATUS_TRAIN_BUSY], "no training time-out");
    if (value[STATUS_ALIGN_FAIL]) begin
      align_fails++;
      require(in_window, "ALIGN_FAIL only for an alert from the fall of the request on");
    end
    apb.read_ok(REG_INT_STATUS, value);
    require(value[INT_TRAIN_DONE] && !value[INT_TRAIN_TIMEOUT], "INT_STATUS.TRAIN_DONE");
    apb.read_ok(REG_PHY_RD_DELAY, value);
    require(value == 0, "PHY_RD_DELAY kept");
    wait_recovered(p, 2000);
    wait_cycles(rng.range(1, TICK));
  end
  $display("PC%0d: %0d rounds with the REFPB failing during the handshake wait, %0d alignments failed", p, hits,
           align_fails);
  require(hits > 0, "a refresh paid during the handshake wait failed command parity");

  order_watch = 0;
  train_delay = 5;
  ctrl_enable(1'b1);
  check_traffic(100);
  cov_train_alert_seq: cover (hits > 0 && order_errors == 0 && tb_errors == 0);
  recovery_finish("");
endtask

// The first command on each PHY after a reset, and the first cycle of
// phy_init_done_i
bit              init_watch_armed = 0;
longint unsigned reset_rise = 0;
longint unsigned init_rise = 0;
longint unsigned init_first_at [NUM_PC];
string           init_first    [NUM_PC];
bit              init_first_clear[NUM_PC];
bit              init_seen = 0;
bit              rst_q = 1;

always @(posedge clk) begin : init_watch
  if (rst_n && !rst_q) begin
    reset_rise = cycle;
    init_seen  = 0;
    foreach (init_first_at[p]) init_first_at[p] = 0;
  end
  if (rst_n && init_watch_armed) begin
    if (phy_init_done && !init_seen) begin
      init_seen = 1;
      init_rise = cycle;
    end
    for (int p = 0; p < NUM_PC; p++) begin
      if (init_first_at[p] == 0 && slot_text(p) != "") begin
        init_first_at[p]    = cycle;
        init_first[p]       = slot_text(p);
        init_first_clear[p] = phy_cmd[p][SLOT_MNT].valid && ilo_stack_pkg::is_clear(phy_cmd[p][SLOT_MNT]);
        for (int s = 0; s < SLOT_MNT; s++) if (phy_cmd[p][s].valid) init_first_clear[p] = 0;
      end
    end
  end
  rst_q = rst_n;
end

// A column command fails, rst_ni falls 0 to 4 cycles later for 1 or 2 cycles,
// and the alert comes 3 to 8 cycles after rst_ni rises. ALERT_LAT is set to
// give that gap and goes back to its reset value with the reset, so the stack
// takes the test timing set again once its alert is out.
task automatic test_reset_alert_init();
  localparam logic [APB_ADDR_W-1:0] REG_INIT_SETTLE = 12'h018;
  timing_cfg_t     timing = test_timing();
  ilo_traffic_t    shape = default_shape();
  int unsigned     p = rng.range(0, NUM_PC - 1);
  int unsigned     fall = rng.range(0, 4);
  int unsigned     low = rng.range(1, 2);
  int unsigned     gap = rng.range(3, 8);
  int unsigned     start;
  int unsigned     from;
  longint          fail_at;
  longint unsigned alert_at;
  logic [31:0]     settle;

  recovery_start();
  hold_check = 0;
  timing.alert_lat = lat_t'(fall + 1 + low + gap);
  $display("PC%0d: rst_ni falls %0d cycles after the failing command for %0d cycles, ALERT_LAT %0d", p, fall, low,
           timing.alert_lat);
  apb.write_ok(REG_CTRL, ctrl_word(1'b0, 1'b0, 8));
  write_quiesced(REG_LATENCY, timing_word(timing, 6));
  for (int q = 0; q < NUM_PC; q++) stack_setup(q, timing, 8);
  apb.write_ok(REG_CTRL, ctrl_word(1'b1, 1'b0, 8));

  shape.hot_pct   = 60;
  shape.hot_lines = 64;
  for (int q = 0; q < NUM_PC; q++) begin
    sb[q].model.track_reset = 1;
    feed_shape[q]           = shape;
    feed_on[q]              = 1;
  end
  wait_cycles(rng.range(200, 600));

  // The reset, timed from the failing command
  start = stk_recoveries(p);
  from  = alert_seen[p].size();
  stk_fault(p, SLOT_COL, -1);
  // Polled 0.2 ns after each edge, once the stack model has taken it
  for (int waited = 0; waited < 4000 && stk_recoveries(p) == start; waited++) begin
    @(posedge clk);
    #0.2;
  end
  if (stk_recoveries(p) == start) begin
    tb_error($sformatf("PC%0d: the fault on a column command never hit", p));
    test_end(1);
  end
  fail_at = stk_recovery(p, start).fail_cycle;
  while (stk_now(p) < fail_at + fall + 1) begin
    @(posedge clk);
    #0.2;
  end
  rst_n = 1'b0;
  stack_listen(1'b0);
  for (int q = 0; q < NUM_PC; q++) begin
    feed_on[q] = 0;
    sb[q].controller_reset();
    stk_forget_owed(q);
    reset_refab[q] = stk_executed(q, CMD_REFAB);
    reset_mrw[q]   = stk_executed(q, CMD_MRW);
    reset_drops[q] = all_drops(q);
  end
  init_watch_armed = 1;
  first_armed      = 1;
  repeat (low) @(posedge clk);
  #0.2;
  stack_listen(1'b1);
  rst_n = 1'b1;

  apb.read_ok(REG_INIT_SETTLE, settle);
  wait_alert_seen(p, from, 200, "the alert of the failing command");
  alert_at = alert_after(p, from);
  for (int q = 0; q < NUM_PC; q++) stack_setup(q, test_timing(), 8);
  $display("PC%0d: command failed @%0d, rst_ni low from %0d cycles later, high again @%0d, alert @%0d (%0d after)",
           p, fail_at, fall, reset_rise, alert_at, longint'(alert_at) - longint'(reset_rise));
  $display("PC%0d: %0d executed WR cut by the reset", p, p == 0 ? u_stack0.writes_cut() : u_stack1.writes_cut());
  require(alert_at > reset_rise, "the alert came after the reset");

  check_reset_sequence(8);
  for (int q = 0; q < NUM_PC; q++) begin
    $display("PC%0d: phy_init_done_i @%0d, INIT_SETTLE %0d, first command @%0d:%s", q, init_rise, settle[15:0],
             init_first_at[q], init_first[q]);
    require(init_first_at[q] != 0 && init_first_clear[q], "the clearing write alone is the first command");
    require(init_seen && init_first_at[q] >= init_rise + settle[15:0] + 3,
            "the clearing write no earlier than INIT_SETTLE + 3 cycles after phy_init_done_i");
  end
  init_watch_armed = 0;

  // The channel works after initialization. The error log is cleared first,
  // because the specification does not say whether that alert is counted.
  for (int q = 0; q < NUM_PC; q++) begin
    log_clear(q);
    alert_base[q] = stk_alerts(q);
    feed_on[q]    = 1;
  end
  wait_cycles(1500);
  for (int q = 0; q < NUM_PC; q++) feed_on[q] = 0;
  wait_idle();
  for (int q = 0; q < NUM_PC; q++) read_back(q, shape.hot_base, shape.hot_lines, shape.hot_stride);
  wait_idle();
  cov_reset_alert_init: cover (tb_errors == 0);
  recovery_finish("");
endtask

`ILO_TEST("fatal_writes", test_fatal_writes())
`ILO_TEST("fatal_link_count", test_fatal_link_count())
`ILO_TEST("fatal_assert_replay", test_fatal_assert_replay())
`ILO_TEST("fatal_assert_enq", test_fatal_assert_enq())
`ILO_TEST("train_alert_seq", test_train_alert_seq())
`ILO_TEST("reset_alert_init", test_reset_alert_init())
