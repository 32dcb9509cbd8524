// Top-level tests: refresh limits and what refresh does to reads, replays and locked writes

localparam int unsigned RF_STATUS_SEQ_BUSY = 2;
localparam int unsigned RF_STATUS_SEQ_TIMEOUT = 6;

// Refresh debt of every bank as the stack models count it, sampled each
// cycle on the PCs being watched
bit              debt_watch[NUM_PC] = '{default: 1'b0};
int              debt_limit[NUM_PC];
int              debt_worst[NUM_PC];
int              debt_worst_bank[NUM_PC];
longint unsigned debt_worst_cycle[NUM_PC];
longint unsigned debt_first_over[NUM_PC];

always @(posedge clk) begin : refresh_debt_watch
  for (int p = 0; p < NUM_PC; p++) begin
    if (!debt_watch[p]) continue;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      int debt;
      debt = p == 0 ? u_stack0.ref_debt(bank) : u_stack1.ref_debt(bank);
      if (debt > debt_worst[p]) begin
        debt_worst[p]       = debt;
        debt_worst_bank[p]  = bank;
        debt_worst_cycle[p] = cycle;
      end
      if (debt > debt_limit[p] + 1 && debt_first_over[p] == 0) begin
        debt_first_over[p] = cycle;
        $display("ERROR tb @%0d: PC%0d bank %0d owes %0d refreshes, limit %0d + 1", cycle, p, bank, debt,
                 debt_limit[p]);
      end
    end
  end
end

function automatic void debt_watch_start(int unsigned pc, int unsigned postpone);
  debt_watch[pc]       = 1;
  debt_limit[pc]       = int'(postpone);
  debt_worst[pc]       = -1000;
  debt_worst_bank[pc]  = -1;
  debt_worst_cycle[pc] = 0;
  debt_first_over[pc]  = 0;
endfunction

function automatic void debt_watch_check(int unsigned pc, string when);
  bit started = pc == 0 ? u_stack0.ref_accounting() : u_stack1.ref_accounting();
  debt_watch[pc] = 0;
  $display("PC%0d: worst refresh debt %0d on bank %0d at cycle %0d, limit %0d + 1 (%s)", pc, debt_worst[pc],
           debt_worst_bank[pc], debt_worst_cycle[pc], debt_limit[pc], when);
  require(started, $sformatf("PC%0d: the stack counts refreshes %s", pc, when));
  require(debt_worst[pc] <= debt_limit[pc] + 1,
          $sformatf("PC%0d: no bank owes more than REF_POSTPONE + 1 refreshes %s", pc, when));
endfunction

// The per-bank rotation as seen on the PHY: the last two REFPB of each bank
longint unsigned rotation_last[NUM_PC][NUM_BANKS];
longint unsigned rotation_prev[NUM_PC][NUM_BANKS];

always @(posedge clk) begin : refresh_rotation
  for (int p = 0; p < NUM_PC; p++) begin
    phy_cmd_t mnt;
    int       bank;
    mnt = phy_cmd[p][SLOT_MNT];
    if (rst_n && mnt.valid && mnt.cmd == CMD_REFPB) begin
      bank = int'(mnt.bank) % NUM_BANKS;
      rotation_prev[p][bank] = rotation_last[p][bank];
      rotation_last[p][bank] = cycle;
    end
  end
end

function automatic bit rotation_known(int unsigned pc);
  for (int bank = 0; bank < NUM_BANKS; bank++) if (rotation_prev[pc][bank] == 0) return 0;
  return 1;
endfunction

// Cycle at which the rotation brings the bank's next REFPB, from its last two
function automatic longint unsigned rotation_next(int unsigned pc, int unsigned bank);
  return 2 * rotation_last[pc][bank] - rotation_prev[pc][bank];
endfunction

// A REFPB or REFAB started at or before `at` still runs on the bank
function automatic bit refresh_at(int unsigned pc, int unsigned bank, longint unsigned at, timing_cfg_t timing);
  longint unsigned started = rotation_last[pc][bank] <= at ? rotation_last[pc][bank] : rotation_prev[pc][bank];
  if (started != 0 && started <= at && started + timing.t_rfc_pb > at) return 1;
  return refab_seen[pc] && refab_cycle[pc] <= at && refab_cycle[pc] + timing.t_rfc_ab > at;
endfunction

task automatic wait_rotation(int unsigned pc);
  for (int n = 0; n < 3 * 1600 * 4 && !rotation_known(pc); n++) @(posedge clk);
  if (!rotation_known(pc)) begin
    string missing = "";
    for (int bank = 0; bank < NUM_BANKS; bank++)
      if (rotation_prev[pc][bank] == 0) missing = {missing, $sformatf(" %0d@%0d", bank, rotation_last[pc][bank])};
    tb_error($sformatf("PC%0d: per-bank rotation not seen on the PHY, banks without two REFPB (last):%s", pc,
                       missing));
  end
endtask

// Retrainings with REF_POSTPONE 1 or 2 (odd and even seeds) whose acknowledge
// comes late in the request or never. The request is long enough for every
// bank to fall due once more, and the stack must still never see a bank
// owe more than REF_POSTPONE + 1.
task automatic test_train_postpone1();
  localparam int unsigned ROUNDS = 16;
  timing_cfg_t timing = test_timing();
  int unsigned postpone = (seed % 2 == 1) ? 1 : 2;
  int unsigned timeouts = 0;
  int unsigned late = 0;
  int          worst;
  int unsigned request;
  logic [31:0] value;

  apb.write_ok(REG_CTRL, ctrl_word(1'b1, 1'b0, postpone));
  for (int p = 0; p < NUM_PC; p++) stack_setup(p, timing, postpone);
  wait_init();
  for (int p = 0; p < NUM_PC; p++) debt_watch_start(p, postpone);
  apb.write_ok(REG_CTRL, ctrl_word(1'b0, 1'b0, postpone));
  // Request length of the handshake rules (Retraining)
  request = (postpone >= 2) ? (postpone - 1) * timing.t_refi : timing.t_refi / 2;
  $display("REF_POSTPONE %0d, training requests of %0d cycles", postpone, request);

  for (int round = 0; round < ROUNDS; round++) begin
    bit              never = rng.chance(50);
    int unsigned     acks = train_acks;
    longint unsigned start;

    train_ack_on   = !never;
    train_delay    = never ? 5 : request - rng.range(5, request / 4);
    train_rd_delay = -1;
    apb.write_ok(REG_INT_STATUS, 32'h1F);
    write_quiesced(REG_CMD, 32'h1 << CMD_BIT_RETRAIN);
    start = cycle;
    do begin
      wait_cycles(16);
      apb.read_ok(REG_CMD, value);
    end while (value[CMD_BIT_RETRAIN] && cycle - start < 20000);
    if (value[CMD_BIT_RETRAIN]) tb_error("CMD.RETRAIN still set 20,000 cycles after the request");
    apb.read_ok(REG_STATUS, value);
    if (value[STATUS_TRAIN_TIMEOUT]) timeouts++;
    if (train_acks != acks) late++;
    worst = -1000;
    for (int p = 0; p < NUM_PC; p++) if (debt_worst[p] > worst) worst = debt_worst[p];
    $display("round %0d: %s, request high %0d cycles, worst stack debt so far %0d", round,
             never ? "no acknowledge" : $sformatf("acknowledge after %0d cycles", train_delay),
             train_fall - train_rise, worst);
    wait_cycles(rng.range(0, timing.t_refi));
  end
  train_ack_on = 1;
  train_delay  = 5;

  // Two more intervals, so that debt built up by the last request is seen
  wait_cycles(2 * timing.t_refi);
  for (int p = 0; p < NUM_PC; p++) debt_watch_check(p, "around the training requests");
  $display("%0d retrainings timed out, %0d acknowledged late", timeouts, late);
  require(timeouts > 0 && late > 0, "retrainings that time out and retrainings acknowledged late");
  cov_train_postpone1: cover (timeouts > 0 && late > 0);
  apb.write_ok(REG_CTRL, ctrl_word(1'b1, 1'b0, postpone));
  check_traffic(40);
endtask

// An idle read whose AR handshake comes 0 to 4 cycles before the next REFPB
// of its stack ID, to that refresh's own bank and to another bank of the
// stack ID. No refresh is under way on the read's bank at the handshake, so
// the idle latency of 12 + t_rcd + RL applies. The refreshed bank starts at
// 1 cycle, because a REFPB due in the handshake cycle was granted before the
// AR could be seen and is then under way at the handshake.
task automatic test_idle_ar_refresh();
  localparam int unsigned OFFSETS = 5;
  localparam int unsigned TRIES = 4;
  timing_cfg_t timing = test_timing();
  int unsigned target = 12 + timing.t_rcd + timing.rl;
  int unsigned lag = 2;
  int unsigned reached[2][OFFSETS];
  int unsigned worst[2];

  wait_init();
  for (int p = 0; p < NUM_PC; p++) axi[p].set_shape(0, 0);
  foreach (worst[kind]) worst[kind] = 0;
  foreach (reached[kind, offset]) reached[kind][offset] = 0;

  for (int p = 0; p < NUM_PC; p++) begin
    wait_rotation(p);
    for (int kind = 0; kind < 2; kind++) begin
      for (int offset = kind == 0 ? 1 : 0; offset < OFFSETS; offset++) begin
        for (int attempt = 0; attempt < TRIES && reached[kind][offset] <= p; attempt++) begin
          int unsigned     sid = rng.range(0, NUM_SID - 1);
          int unsigned     first = sid * BANKS_PER_SID;
          int              refresh_bank = -1;
          int              read_bank = -1;
          longint unsigned due = 0;
          longint unsigned push_at;
          longint unsigned addr;
          ilo_axi_txn      rd;
          int unsigned     latency;
          int              lead;

          // The stack ID's next REFPB, far enough ahead to aim at
          for (int bank = first; bank < first + BANKS_PER_SID; bank++) begin
            longint unsigned next = rotation_next(p, bank);
            if (next < cycle + 100) next += rotation_last[p][bank] - rotation_prev[p][bank];
            if (refresh_bank < 0 || next < due) begin
              refresh_bank = bank;
              due          = next;
            end
          end
          if (kind == 0) begin
            read_bank = refresh_bank;
          end else begin
            int unsigned candidates[$];
            for (int bank = first; bank < first + BANKS_PER_SID; bank++) begin
              longint unsigned next = rotation_next(p, bank);
              if (bank == refresh_bank) continue;
              if (rotation_last[p][bank] + timing.t_rfc_pb + 8 > due - offset) continue;
              if (next > due - 100 && next < due + 100) continue;
              candidates.push_back(bank);
            end
            if (candidates.size() == 0) continue;
            read_bank = candidates[rng.range(0, candidates.size() - 1)];
          end
          addr = bank_line(read_bank, rng.range(0, 4095), rng.range(0, 15));
          rd   = line_read(axi_id_t'(rng.range(0, 15)), addr);

          push_at = due - offset - lag;
          while (cycle < push_at) @(posedge clk);
          axi[p].push(rd);
          wait_done(rd, 1000, "idle read");
          lead    = int'(due) - int'(rd.addr_cycle);
          latency = int'(rd.first_resp_cycle - rd.addr_cycle);
          lag     = int'(rd.addr_cycle - push_at);

          // Aim again with the lag just seen when the handshake missed its cycle
          if (lead != int'(offset)) begin
            $display("PC%0d: AR %0d cycles before the refresh of bank %0d instead of %0d, aiming again", p,
                     lead, refresh_bank, offset);
            wait_cycles(64);
            continue;
          end
          if (refresh_at(p, read_bank, rd.addr_cycle, timing)) begin
            $display("PC%0d: bank %0d refreshing at the AR handshake, aiming again", p, read_bank);
            wait_cycles(64);
            continue;
          end
          $display("PC%0d: read of bank %0d (%s) with AR @%0d, %0d cycles before the REFPB of bank %0d due @%0d: latency %0d cycles",
                   p, read_bank, kind == 0 ? "the refreshed bank" : "another bank of the stack ID",
                   rd.addr_cycle, offset, refresh_bank, due, latency);
          reached[kind][offset]++;
          if (latency > worst[kind]) worst[kind] = latency;
          if (latency > target)
            tb_error($sformatf("PC%0d: idle read of bank %0d with AR @%0d took %0d cycles, bound 12 + t_rcd + RL = %0d",
                               p, read_bank, rd.addr_cycle, latency, target));
          requirements++;
          wait_cycles(64);
        end
      end
    end
  end

  foreach (reached[kind, offset])
    if (kind != 0 || offset != 0)
      require(reached[kind][offset] == NUM_PC, $sformatf("AR %0d cycles before the refresh, %s, on every PC", offset,
                                                        kind == 0 ? "the refreshed bank" : "another bank"));
  perf("idle read latency, AR just before a REFPB of its bank", 0, real'(worst[0]), "cycles", "<=", real'(target));
  perf("idle read latency, AR just before a REFPB of its stack ID", 0, real'(worst[1]), "cycles", "<=",
       real'(target));
  cov_idle_ar_refresh: cover (reached[0][1] > 0 && reached[0][OFFSETS-1] > 0 && reached[1][0] > 0 &&
                              reached[1][OFFSETS-1] > 0);
endtask

// A write that fails write parity, the next write failing command parity and
// the first clearing write failing too, while writes stream over two pages
// whose banks owe a refresh. The first replay must still come within 64
// cycles of the last alert, and each replayed column command whose row is
// open must be on the PHY in the first cycle the stack rules allow after the
// replayed column command before it.
// Static, because the forked stream and the test body share them
bit         wpe_stream_on;
ilo_axi_txn wpe_written[$];

task automatic wpe_stream(int unsigned pc, int unsigned bank_a, int unsigned row_a, int unsigned bank_b,
                          int unsigned row_b);
  int unsigned count = 0;

  // Runs of eight columns on each page in turn, so most neighbours on the PHY share a bank
  while (wpe_stream_on) begin
    if (axi[pc].aw_queue.size() < 6) begin
      bit          page = (count / 8) % 2;
      int unsigned column = count % 8 + 8 * ((count / 16) % 2);
      ilo_axi_txn  wr = line_write(axi_id_t'(48 + rng.range(0, 7)),
                                   bank_line(page ? bank_b : bank_a, page ? row_b : row_a, column));
      axi[pc].push(wr);
      wpe_written.push_back(wr);
      count++;
    end
    @(posedge clk);
  end
endtask

// Replayed column commands of one recovery, paired in replay order; returns
// the pairs checked and counts those that follow a write-parity resend
function automatic int unsigned replay_pairs(int unsigned pc, int unsigned round, ilo_stack_pkg::recovery_t first,
                                             longint resend_cycle, int resend_bank, col_t resend_col,
                                             timing_cfg_t t, ref int unsigned after_resend);
  tight_cmd_t log[$] = tight_log[pc];
  tight_cmd_t owed[$];
  tight_cmd_t history[$];
  int         fail = -1;
  int         clear = -1;
  int         next = 0;
  int         prev_index = -1;
  int unsigned checked = 0;
  longint     failing_clears[$];
  tight_cmd_t first_write;
  bit         first_found = 0;
  bit         resend_placed = 0;

  for (int i = 0; i < stk_recoveries(pc); i++) begin
    ilo_stack_pkg::recovery_t rec = stk_recovery(pc, i);
    if (rec.fail_cycle >= first.fail_cycle) failing_clears.push_back(rec.fail_cycle);
  end
  foreach (log[i]) begin
    bit failed = 0;
    if (fail < 0 && log[i].cycle == first.fail_cycle && log[i].slot == first.slot) fail = i;
    foreach (failing_clears[k]) failed |= failing_clears[k] == log[i].cycle;
    if (fail >= 0 && i > fail && log[i].clear && !failed) begin
      clear = i;
      break;
    end
  end
  if (fail < 0 || clear < 0) begin
    tb_error($sformatf("PC%0d round %0d: the failing command @%0d or the good clearing write not in the PHY log",
                       pc, round, first.fail_cycle));
    return 0;
  end

  // A dropped resend keeps the window place of its first WR, ahead of the failing command
  for (int i = fail; i < clear; i++) begin
    if (!(log[i].cmd inside {CMD_RD, CMD_WR})) continue;
    if (log[i].cmd == CMD_WR && log[i].bank == resend_bank && log[i].col == resend_col &&
        resend_cycle < log[fail].cycle) begin
      owed.push_front(log[i]);
      resend_placed = 1;
    end else begin
      owed.push_back(log[i]);
    end
  end

  // So does a resend that was not sent before the alert
  for (int i = 0; i < fail; i++) begin
    if (log[i].cmd != CMD_WR || log[i].bank != resend_bank || log[i].col != resend_col) continue;
    if (log[i].cycle == resend_cycle) begin
      first_write = log[i];
      first_found = 1;
    end else if (log[i].cycle > resend_cycle) begin
      resend_placed = 1;
    end
  end
  if (first_found && !resend_placed && resend_cycle < log[fail].cycle) owed.push_front(first_write);
  for (int i = 0; i < log.size(); i++) if (i < fail || i >= clear) history.push_back(log[i]);

  for (int i = clear + 1; i < log.size() && next < owed.size(); i++) begin
    tight_cmd_t c = log[i];
    if (!(c.cmd inside {CMD_RD, CMD_WR})) continue;
    if (c.cmd != owed[next].cmd || c.bank != owed[next].bank || c.row != owed[next].row ||
        c.col != owed[next].col) begin
      $display("NOTE PC%0d round %0d: %s @%0d between replays", pc, round, tight_text(c.cmd, c.bank, c.row, c.col),
               c.cycle);
      prev_index = -1;
      continue;
    end

    // The pair needs the row open when the previous replay went out
    if (prev_index >= 0) begin
      tight_cmd_t prior = log[prev_index];
      tight_cmd_t probe = '{cycle: prior.cycle, slot: SLOT_COL, cmd: c.cmd, bank: c.bank, row: c.row,
                            col: c.col, clear: 0};
      tight_cmd_t rest[$];
      string      why;
      bit         open = 0;
      foreach (history[k]) begin
        if (history[k].cycle > prior.cycle) break;
        if (history[k].bank == c.bank && history[k].cmd == CMD_ACT) open = history[k].row == c.row;
        if (history[k].bank == c.bank && history[k].cmd == CMD_PRE) open = 0;
        if (history[k].cmd == CMD_PREA) open = 0;
      end
      foreach (history[k]) if (!(history[k].cycle == c.cycle && history[k].slot == SLOT_COL)) rest.push_back(history[k]);
      if (open) begin
        bit follows_resend = prior.cmd == CMD_WR && prior.bank == resend_bank && prior.col == resend_col;
        probe.cycle = prior.cycle + 1;
        while (!tight_legal(rest, probe, t, why) && probe.cycle < c.cycle) probe.cycle++;
        checked++;
        if (follows_resend) after_resend++;
        $display("PC%0d round %0d: replay %s after %s @%0d, first legal @%0d, seen @%0d%s", pc, round,
                 tight_text(c.cmd, c.bank, c.row, c.col), tight_text(prior.cmd, prior.bank, prior.row, prior.col),
                 prior.cycle, probe.cycle, c.cycle, follows_resend ? " (after the resend)" : "");
        if (probe.cycle != c.cycle)
          tb_error($sformatf("PC%0d round %0d: replayed %s @%0d, the stack rules allow @%0d after the replay @%0d",
                             pc, round, tight_text(c.cmd, c.bank, c.row, c.col), c.cycle, probe.cycle,
                             prior.cycle));
      end
    end
    prev_index = i;
    next++;
  end
  if (next < owed.size())
    tb_error($sformatf("PC%0d round %0d: %0d of %0d owed column commands not replayed", pc, round,
                       owed.size() - next, owed.size()));
  return checked;
endfunction

task automatic test_alert_wpe_refresh();
  localparam int unsigned ROUNDS = 3;
  timing_cfg_t timing = test_timing();
  int unsigned pairs = 0;
  int unsigned after_resend = 0;
  int unsigned owed_refreshes = 0;

  recovery_start();
  for (int p = 0; p < NUM_PC; p++) begin
    wait_rotation(p);
    if (p == 0) u_stack0.set_cmd_log(1);
    else u_stack1.set_cmd_log(1);
  end

  for (int p = NUM_PC - 1; p >= 0; p--) begin
    for (int round = 0; round < ROUNDS; round++) begin
      int unsigned              bank_a = rng.range(0, NUM_BANKS - 1);
      int unsigned              bank_b = bank_a ^ 1;
      int unsigned              row_a = rng.range(0, 4095);
      int unsigned              row_b = rng.range(0, 4095);
      longint unsigned          due_a = rotation_next(p, bank_a);
      longint unsigned          due_b = rotation_next(p, bank_b);
      longint unsigned          seen_a = rotation_last[p][bank_a];
      longint unsigned          seen_b = rotation_last[p][bank_b];
      longint unsigned          ready_at;
      int unsigned              start = stk_recoveries(p);
      int unsigned              refreshes0 = stk_owed_refreshes(p);
      int unsigned              wpe0 = stk_wpe(p);
      int unsigned              drops_before;
      ilo_stack_pkg::cmd_record_t record;
      longint                   resend_cycle = -1;
      int                       resend_bank = -1;
      col_t                     resend_col = '0;

      // Both banks open with hits past their rotation slot, so both owe a refresh
      while (p == 0 ? u_stack0.next_cmd_record(record) : u_stack1.next_cmd_record(record)) ;
      if (due_a < cycle + 200) due_a += rotation_last[p][bank_a] - rotation_prev[p][bank_a];
      if (due_b < cycle + 200) due_b += rotation_last[p][bank_b] - rotation_prev[p][bank_b];
      ready_at = (due_a < due_b ? due_a : due_b) - 200;
      while (cycle < ready_at) @(posedge clk);
      wpe_written.delete();
      wpe_stream_on = 1;
      fork
        wpe_stream(p, bank_a, row_a, bank_b, row_b);
      join_none
      for (int n = 0; n < 2 * timing.t_refi && (cycle < due_a + 40 || cycle < due_b + 40); n++) @(posedge clk);
      $display("PC%0d round %0d: banks %0d and %0d streaming, REFPB since the stream started: %0d and %0d", p, round,
               bank_a, bank_b, rotation_last[p][bank_a] != seen_a, rotation_last[p][bank_b] != seen_b);

      @(negedge clk);
      tight_snapshot(p);
      tight_log[p].delete();
      tight_log_on[p] = 1;
      drops_before = stk_dropped(p, CMD_WR);
      if (p == 0) u_stack0.write_parity_error(-1, rng.range(0, RS_K - 1), rng.range(0, 3));
      else u_stack1.write_parity_error(-1, rng.range(0, RS_K - 1), rng.range(0, 3));
      stk_fault(p, SLOT_COL, int'(CMD_WR), 1);
      stk_clear_fault(p);
      wait_alert(p, start + 1, 3000, "the write and clearing-write faults");
      wait_recovered(p, 3000);
      wpe_stream_on = 0;
      foreach (wpe_written[i]) wait_done(wpe_written[i], 3000, "streamed write");
      wait_cycles(60);
      tight_log_on[p] = 0;
      stk_clear_faults(p);

      // The write that failed write parity, from the stack's log
      while (p == 0 ? u_stack0.next_cmd_record(record) : u_stack1.next_cmd_record(record)) begin
        if (record.kind == CMD_NOP && resend_cycle < 0) resend_cycle = record.cmd_cycle;
      end
      foreach (tight_log[p][i]) begin
        if (tight_log[p][i].cycle == resend_cycle && tight_log[p][i].cmd == CMD_WR) begin
          resend_bank = tight_log[p][i].bank;
          resend_col  = tight_log[p][i].col;
        end
      end
      $display("PC%0d round %0d: WR @%0d of bank %0d column %0d failed write parity, %0d alerts, %0d WR dropped, %0d refreshes of owed banks",
               p, round, resend_cycle, resend_bank, resend_col, stk_recoveries(p) - start,
               stk_dropped(p, CMD_WR) - drops_before, stk_owed_refreshes(p) - refreshes0);
      require(stk_wpe(p) > wpe0, "the write-parity error was raised");
      require(stk_recoveries(p) - start == 2, "two alerts, on the write and on the first clearing write");
      owed_refreshes += stk_owed_refreshes(p) - refreshes0;
      if (stk_recoveries(p) - start >= 1)
        pairs += replay_pairs(p, round, stk_recovery(p, start), resend_cycle, resend_bank, resend_col, timing,
                              after_resend);
      foreach (wpe_written[i]) if (i % 4 == 0) axi[p].push(line_read(62, wpe_written[i].ax.addr));
      wait_idle();
      wait_cycles(rng.range(0, 200));
    end
    collect_latency(p, rec_base[p]);
  end

  $display("%0d replay pairs checked, %0d after a replayed resend, %0d refreshes of owed banks", pairs,
           after_resend, owed_refreshes);
  require(pairs > 0, "replayed column commands to open rows checked");
  require(after_resend > 0, "a replayed column command after a replayed write-parity resend");
  cov_alert_wpe_refresh: cover (after_resend > 0);
  recovery_finish("alert_replay_wpe_refresh");
endtask

// PC0's link fails every command from one MRW of the mode-register table on,
// so its initialization never completes. PC1 has finished its own steps and
// must keep its refresh limit while the sequencer waits and after it gives
// up. The stack keeps its refresh count across all of it, so we watch PC1's
// debt until well after the sequencer has ended.
task automatic test_init_stuck_pc();
  timing_cfg_t     timing = test_timing();
  int unsigned     postpone = (seed % 2 == 1) ? 2 : 8;
  int unsigned     entry = rng.range(0, NUM_MR - 1);
  int unsigned     clear_fails = 0;
  int unsigned     other = NUM_PC - 1;
  longint unsigned ended = 0;
  logic [31:0]     value;

  if (NUM_PC < 2) begin
    tb_error("init_stuck_pc needs two PCs");
    return;
  end

  // The catch-up count is taken from CTRL when the settle wait ends. PC0's
  // stack gets no limit at all, because nothing reaches it once its link
  // has failed.
  apb.write_ok(REG_CTRL, ctrl_word(1'b1, 1'b0, postpone));
  stack_setup(0, timing, 1000);
  stack_setup(other, timing, postpone);
  u_stack0.cmd_parity_error_nth(SLOT_MNT, int'(CMD_MRW), 1 + entry);
  $display("PC0 fails from MRW %0d of the table on, REF_POSTPONE %0d", entry, postpone);

  // Every clearing write fails as well
  fork
    forever begin
      @(negedge clk);
      if (u_stack0.faults_pending() == 0) begin
        u_stack0.clear_write_error();
        clear_fails++;
      end
    end
  join_none

  wait_cycles(200);
  debt_watch_start(other, postpone);
  for (int n = 0; n < 40000 && ended == 0; n += 64) begin
    wait_cycles(64);
    apb.read_ok(REG_STATUS, value);
    if (!value[RF_STATUS_SEQ_BUSY] || value[RF_STATUS_SEQ_TIMEOUT] || value[STATUS_INIT_DONE]) ended = cycle;
  end
  $display("sequencer ended @%0d, STATUS 0x%08h, %0d clearing writes failed, %0d alerts on PC0", ended, value,
           clear_fails, u_stack0.alert_count());
  wait_cycles(12 * timing.t_refi);
  debt_watch_check(other, "while PC0's initialization is stuck and after");
  require(u_stack0.alert_count() > 1 && u_stack0.in_error_state(), "PC0's link failed from the MRW on");
  require(ended != 0, "the sequencer ended its wait");
  cov_init_stuck_pc: cover (ended != 0 && u_stack0.in_error_state());
endtask

// Locked writes with REF_POSTPONE 1 and per-bank refreshes closer together
// than the alert horizon, ENABLE clear and nothing outstanding. Odd seeds
// refresh a bank every 15 cycles with ALERT_LAT 25, even seeds every 24
// cycles (the reset T_REFI on the large build) with ALERT_LAT 23 to 31.
task automatic test_lock_postpone1();
  localparam int unsigned WRITES = 8;
  timing_cfg_t timing = test_timing();
  int unsigned spacing = (seed % 2 == 1) ? 15 : 24;
  int unsigned refused = 0;
  int unsigned worst = 0;
  logic [31:0] own;

  if (seed % 2 == 1) timing.alert_lat = 25;
  else timing.alert_lat = lat_t'(rng.range(23, 31));
  timing.t_refi = (NUM_PC == 2 && seed % 2 == 0) ? 16'd1560 : 16'(spacing * NUM_BANKS);
  wait_init();
  apb.write_ok(REG_CTRL, ctrl_word(1'b0, 1'b0, 8));
  write_quiesced(REG_TIMING5, timing_word(timing, 5));
  write_quiesced(REG_LATENCY, timing_word(timing, 6));
  for (int p = 0; p < NUM_PC; p++) stack_setup(p, timing, 8);
  wait_cycles(2 * timing.t_refi);
  apb.write_ok(REG_CTRL, ctrl_word(1'b0, 1'b0, 1));
  for (int p = 0; p < NUM_PC; p++) stack_setup(p, timing, 1);
  $display("T_REFI %0d, ALERT_LAT %0d, REF_POSTPONE 1", timing.t_refi, timing.alert_lat);
  wait_cycles(timing.t_refi);

  apb.read_ok(REG_TIMING0, own);
  for (int n = 0; n < WRITES; n++) begin
    bit          slverr;
    int unsigned refreshes = 0;
    for (int p = 0; p < NUM_PC; p++) refreshes -= commands(p, CMD_REFPB);
    apb.write(REG_TIMING0, own, slverr);
    for (int p = 0; p < NUM_PC; p++) refreshes += commands(p, CMD_REFPB);
    $display("locked write %0d: %s after %0d wait states, %0d REFPB during the wait", n,
             slverr ? "refused" : "performed", apb.last_wait, refreshes);
    if (apb.last_wait > worst) worst = apb.last_wait;
    if (slverr) begin
      refused++;
      tb_error($sformatf("locked write of TIMING0 refused after %0d wait states with ENABLE clear and nothing outstanding",
                         apb.last_wait));
    end
    requirements++;
    wait_cycles(rng.range(0, 40));
  end
  $display("%0d locked writes, %0d refused, longest wait %0d cycles", WRITES, refused, worst);
  cov_lock_postpone1: cover (refused == 0);

endtask

`ILO_TEST("train_postpone1", test_train_postpone1())
`ILO_TEST("idle_ar_refresh", test_idle_ar_refresh())
`ILO_TEST("alert_wpe_refresh", test_alert_wpe_refresh())
`ILO_TEST("init_stuck_pc", test_init_stuck_pc())
`ILO_TEST("lock_postpone1", test_lock_postpone1())
