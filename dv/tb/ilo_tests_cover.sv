// Top-level tests: recovery cases that need an unusual latency set

// PHY read monitor. It keeps the row of every bank from its ACT, dropped ACTs
// included, so that a RD names the line the controller meant. It samples on
// the falling edge and takes the cycle number from the stack, which executes
// these commands at the next rising edge, so that both count alike.
typedef struct {
  longint cycle;
  int     bank;
  row_t   row;
  col_t   col;
} late_read_t;

bit         late_watch = 0;
bit         late_trace = 0;
late_read_t late_sent   [NUM_PC][$];
row_t       late_row    [NUM_PC][NUM_BANKS];

initial late_trace = $test$plusargs("LATE_TRACE");

always @(negedge clk) begin : late_read_watch
  for (int p = 0; p < NUM_PC; p++) begin
    phy_cmd_t act;
    phy_cmd_t column;
    longint   now;
    int       bank;
    act    = phy_cmd[p][SLOT_ACT];
    column = phy_cmd[p][SLOT_COL];
    now    = p == 0 ? u_stack0.now() : u_stack1.now();
    if (act.valid && act.cmd == CMD_ACT) late_row[p][int'(act.bank) % NUM_BANKS] = act.row;
    bank   = int'(column.bank) % NUM_BANKS;
    if (late_watch && rst_n && column.valid && column.cmd == CMD_RD)
      late_sent[p].push_back('{cycle: now, bank: bank, row: late_row[p][bank], col: column.col});
  end
end

function automatic void late_log(int unsigned pc, bit on);
  if (pc == 0) u_stack0.set_cmd_log(on);
  else u_stack1.set_cmd_log(on);
endfunction

function automatic bit late_record(int unsigned pc, output ilo_stack_pkg::cmd_record_t record);
  return pc == 0 ? u_stack0.next_cmd_record(record) : u_stack1.next_cmd_record(record);
endfunction

// Match the RDs sent in a round against the RDs the stack executed. A RD that
// the stack did not execute in its own cycle was dropped. It counts as late
// when the stack executed a RD to the same bank, row and column after it and
// before its data slot, `data_slot` cycles after it.
function automatic void late_match(int unsigned pc, int unsigned data_slot, output int unsigned sent_reads,
                                   output int unsigned dropped, output int unsigned late, output int largest_lead);
  ilo_stack_pkg::cmd_record_t record;
  ilo_stack_pkg::cmd_record_t executed[$];
  sent_reads   = late_sent[pc].size();
  dropped      = 0;
  late         = 0;
  largest_lead = -1;
  while (late_record(pc, record)) if (record.kind == CMD_RD) executed.push_back(record);
  if (late_trace) begin
    foreach (late_sent[pc][i])
      $display("LATE sent @%0d bank %0d row 0x%04h col %0d", late_sent[pc][i].cycle, late_sent[pc][i].bank,
               late_sent[pc][i].row, late_sent[pc][i].col);
    foreach (executed[j])
      $display("LATE executed @%0d bank %0d row 0x%04h col %0d", executed[j].cycle, executed[j].bank, executed[j].row,
               executed[j].col);
  end

  for (int i = 0; i < late_sent[pc].size(); i++) begin
    late_read_t sent = late_sent[pc][i];
    bit         ran = 0;
    foreach (executed[j]) begin
      if (executed[j].cycle == sent.cycle && executed[j].bank == sent.bank && executed[j].col == sent.col) ran = 1;
    end
    if (ran) continue;
    dropped++;
    foreach (executed[j]) begin
      if (executed[j].bank == sent.bank && executed[j].row == sent.row && executed[j].col == sent.col &&
          executed[j].cycle > sent.cycle && executed[j].cycle < sent.cycle + longint'(data_slot)) begin
        int lead = int'(sent.cycle + longint'(data_slot) - executed[j].cycle);
        late++;
        if (lead > largest_lead) largest_lead = lead;
        $display("PC%0d: RD bank %0d row 0x%04h col %0d dropped @%0d, replayed @%0d, %0d cycles before its data slot",
                 pc, sent.bank, sent.row, sent.col, sent.cycle, executed[j].cycle, lead);
        break;
      end
    end
  end
  late_sent[pc].delete();
endfunction

// Latency set, changed while the channel is quiesced
task automatic late_latency(timing_cfg_t timing);
  apb.write_ok(REG_CTRL, ctrl_word(1'b0, 1'b0, 8));
  write_quiesced(REG_LATENCY, {3'd0, 5'(timing.wpe_lat), 3'd0, 5'(timing.alert_lat), 3'd0, 5'(timing.wl), 3'd0,
                               5'(timing.rl)});
  write_quiesced(REG_PHY_RD_DELAY, 32'(timing.phy_rd_delay));
  for (int p = 0; p < NUM_PC; p++) stack_setup(p, timing, 8);
  apb.write_ok(REG_CTRL, ctrl_word(1'b1, 1'b0, 8));
endtask

// RL 31 and a PHY read delay of 7 put the data slot of a read 38 cycles
// after its RD, so with a short ALERT_LAT the recovery replays a dropped read
// before that slot. ALERT_LAT runs up to 16, where the replays come around
// the data slot, and the failing read moves through the first four.
task automatic test_alert_rd_late();
  localparam int unsigned RL_LONG = 31;
  localparam int unsigned DELAY_LONG = 7;
  localparam int unsigned BANKS = 4;
  localparam int unsigned READS = 8;
  localparam int unsigned SKIPS = 4;
  localparam int unsigned IDS = 3;
  int unsigned alert_lats[5] = '{1, 4, 8, 12, 16};
  timing_cfg_t timing = test_timing();
  int unsigned data_slot = RL_LONG + DELAY_LONG;
  int unsigned reached[NUM_PC];
  int unsigned rounds_reached[NUM_PC];
  int unsigned rounds[NUM_PC];

  wait_init();
  timing.rl           = RL_LONG;
  timing.phy_rd_delay = DELAY_LONG;
  timing.alert_lat    = alert_lats[0];
  late_latency(timing);
  recovery_start();
  foreach (reached[p]) begin
    reached[p]        = 0;
    rounds_reached[p] = 0;
    rounds[p]         = 0;
  end

  foreach (alert_lats[a]) begin
    if (a > 0) begin
      wait_idle();
      timing.alert_lat = alert_lats[a];
      late_latency(timing);
    end
    for (int skip = 0; skip < int'(SKIPS); skip++) begin
      for (int p = 0; p < NUM_PC; p++) begin
        int unsigned     banks[BANKS];
        longint unsigned reads[READS];
        longint unsigned writes[2];
        longint unsigned lines[$];
        int unsigned     executed0[READS];
        int unsigned     retries0;
        int unsigned     exhausted0;
        int unsigned     retries;
        int unsigned     exhausted;
        int unsigned     start = stk_recoveries(p);
        int unsigned     dropped0;
        int unsigned     sent;
        int unsigned     dropped;
        int unsigned     late;
        int              lead;
        ilo_axi_txn      rd[READS];
        ilo_axi_txn      wr[2];

        // One bank in each bank group, one row each
        for (int b = 0; b < int'(BANKS); b++)
          banks[b] = BANKS_PER_SID * rng.range(0, NUM_SID - 1) + 4 * b + rng.range(0, 3);
        begin
          int unsigned row[BANKS];
          int unsigned col = rng.range(0, 7);
          foreach (row[b]) row[b] = rng.range(0, 4095);
          foreach (reads[i]) reads[i] = bank_line(banks[i % BANKS], row[i % BANKS], col + 8 * (i / BANKS));
          writes[0] = bank_line(banks[1], row[1], (col + 1) % 8);
          writes[1] = bank_line(banks[2], row[2], (col + 1) % 8 + 8);
        end
        foreach (reads[i]) lines.push_back(reads[i]);
        write_lines(p, lines);
        foreach (reads[i]) executed0[i] = stk_line(p, stack_addr(p, reads[i]), CMD_RD);
        log_count(p, REG_CNT_LINK_RETRY, retries0);
        log_count(p, REG_CNT_LINK_EXHAUSTED, exhausted0);

        // The reads go out back to back, two writes among them, and the
        // fault takes the read after `skip` others
        late_log(p, 1'b1);
        late_sent[p].delete();
        dropped0 = stk_dropped(p, CMD_RD);
        late_watch = 1;
        stk_fault(p, SLOT_COL, int'(CMD_RD), skip);
        foreach (rd[i]) begin
          rd[i] = line_read(axi_id_t'(i % IDS), reads[i]);
          axi[p].push(rd[i]);
          if (i == 2 || i == 5) begin
            wr[i / 3] = line_write(axi_id_t'(4 + i / 3), writes[i / 3]);
            axi[p].push(wr[i / 3]);
          end
        end
        wait_alert(p, start, 3000, "the fault on a RD");
        foreach (rd[i]) wait_done(rd[i], 4000, "read around an alert with a long read latency");
        foreach (wr[i]) wait_done(wr[i], 4000, "write around an alert with a long read latency");
        wait_recovered(p, 3000);
        wait_cycles(2 * data_slot);
        late_watch = 0;
        late_match(p, data_slot, sent, dropped, late, lead);
        late_log(p, 1'b0);
        log_count(p, REG_CNT_LINK_RETRY, retries);
        log_count(p, REG_CNT_LINK_EXHAUSTED, exhausted);
        $display("PC%0d ALERT_LAT %0d skip %0d: %0d RD sent, %0d dropped, %0d replayed before the data slot%s", p,
                 alert_lats[a], skip, sent, dropped, late, late > 0 ? $sformatf(" (largest lead %0d)", lead) : "");

        // Checks
        rounds[p]++;
        reached[p] += late;
        if (late > 0) rounds_reached[p]++;
        require(stk_recoveries(p) - start == 1, "the stack raised one alert");
        if (stk_recoveries(p) > start) require(stk_recovery(p, start).kind == CMD_RD, "the alert names a RD");
        require(dropped > 0, "the alert dropped at least the failing RD");
        require(dropped == stk_dropped(p, CMD_RD) - dropped0, "the monitor finds every RD the stack dropped");
        require(retries == retries0, "no link retry counted");
        require(exhausted == exhausted0, "no read counted as link exhausted");
        foreach (rd[i]) begin
          int unsigned executed = stk_line(p, stack_addr(p, reads[i]), CMD_RD) - executed0[i];
          require(rd[i].slverr_beats == 0, "every read answers OKAY");
          // A dropped read runs once in the replay and a read the stack
          // executed is never read again, so every line is read exactly once
          if (executed != 1)
            tb_error($sformatf("PC%0d: read of 0x%0h executed %0d times", p, reads[i], executed));
        end

        // Read back the two writes
        lines.delete();
        foreach (writes[i]) lines.push_back(writes[i]);
        foreach (lines[i]) axi[p].push(line_read(axi_id_t'(6), lines[i]));
        wait_idle();
      end
    end
  end

  for (int p = 0; p < NUM_PC; p++) begin
    $display("PC%0d: %0d of %0d rounds replayed a dropped RD before its data slot, %0d such replays in all", p,
             rounds_reached[p], rounds[p], reached[p]);
    require(reached[p] > 0, "a dropped RD was replayed before its data slot");
    cov_alert_rd_late: cover (reached[p] > 0 && tb_errors == 0);
  end
  recovery_finish("");
endtask

`ILO_TEST("alert_rd_late", test_alert_rd_late())
