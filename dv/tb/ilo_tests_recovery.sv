// Top-level tests: alert recovery, write-parity resends and the fatal state

// Error-log offsets within a PC block
localparam logic [APB_ADDR_W-1:0] LOG_WPE_REPLAY = 12'h00C;
localparam logic [APB_ADDR_W-1:0] LOG_ALERT = 12'h010;
localparam logic [APB_ADDR_W-1:0] LOG_FATAL = 12'h020;
localparam logic [APB_ADDR_W-1:0] LOG_WPE_EXHAUSTED = 12'h028;
localparam logic [APB_ADDR_W-1:0] LOG_INT_STATUS = 12'h050;
localparam logic [APB_ADDR_W-1:0] LOG_FIRST_ALERT = 12'h05C;
localparam int unsigned LOG_COUNTERS = 9;

localparam int unsigned STATUS_FATAL = 8;
localparam int unsigned INT_ALERT = 4;
localparam int unsigned INT_FATAL = 8;
localparam int unsigned INT_WPE_EXHAUSTED = 10;

localparam int unsigned ALERT_TARGET = 64;

// Stack hooks by PC

function automatic void stk_fault(int unsigned pc, int slot, int kind, int skip = 0, int bank = -1,
                                  longint at = -1);
  if (pc == 0) u_stack0.cmd_parity_error_nth(slot, kind, skip, bank, at);
  else u_stack1.cmd_parity_error_nth(slot, kind, skip, bank, at);
endfunction

function automatic void stk_clear_fault(int unsigned pc);
  if (pc == 0) u_stack0.clear_write_error();
  else u_stack1.clear_write_error();
endfunction

function automatic void stk_replay_fault(int unsigned pc);
  if (pc == 0) u_stack0.replay_error();
  else u_stack1.replay_error();
endfunction

function automatic void stk_beside_fault(int unsigned pc, int kind);
  if (pc == 0) u_stack0.beside_column_error(kind);
  else u_stack1.beside_column_error(kind);
endfunction

function automatic void stk_wpe_fault(int unsigned pc, int symbol, int bit_index);
  if (pc == 0) u_stack0.write_parity_error(-1, symbol, bit_index);
  else u_stack1.write_parity_error(-1, symbol, bit_index);
endfunction

function automatic void stk_rates(int unsigned pc, real cmd_rate, real wpe_rate);
  if (pc == 0) begin
    u_stack0.set_cmd_parity_rate(cmd_rate);
    u_stack0.set_write_parity_rate(wpe_rate);
  end else begin
    u_stack1.set_cmd_parity_rate(cmd_rate);
    u_stack1.set_write_parity_rate(wpe_rate);
  end
endfunction

function automatic void stk_clear_faults(int unsigned pc);
  if (pc == 0) u_stack0.clear_faults();
  else u_stack1.clear_faults();
endfunction

function automatic int unsigned stk_recoveries(int unsigned pc);
  return pc == 0 ? u_stack0.recovery_count() : u_stack1.recovery_count();
endfunction

function automatic ilo_stack_pkg::recovery_t stk_recovery(int unsigned pc, int unsigned index);
  return pc == 0 ? u_stack0.recovery(index) : u_stack1.recovery(index);
endfunction

function automatic int unsigned stk_owed(int unsigned pc);
  return pc == 0 ? u_stack0.owed_left() : u_stack1.owed_left();
endfunction

function automatic void stk_forget_owed(int unsigned pc);
  if (pc == 0) u_stack0.forget_owed();
  else u_stack1.forget_owed();
endfunction

function automatic int unsigned stk_owed_refreshes(int unsigned pc);
  return pc == 0 ? u_stack0.owed_refresh_count() : u_stack1.owed_refresh_count();
endfunction

function automatic int unsigned stk_order_errors(int unsigned pc);
  return pc == 0 ? u_stack0.replay_order_errors() : u_stack1.replay_order_errors();
endfunction

function automatic bit stk_in_error(int unsigned pc);
  return pc == 0 ? u_stack0.in_error_state() : u_stack1.in_error_state();
endfunction

function automatic int unsigned stk_alerts(int unsigned pc);
  return pc == 0 ? u_stack0.alert_count() : u_stack1.alert_count();
endfunction

function automatic int unsigned stk_wpe(int unsigned pc);
  return pc == 0 ? u_stack0.wpe_raised() : u_stack1.wpe_raised();
endfunction

function automatic int unsigned stk_executed(int unsigned pc, cmd_e kind);
  return pc == 0 ? u_stack0.cmd_count(kind) : u_stack1.cmd_count(kind);
endfunction

function automatic int unsigned stk_dropped(int unsigned pc, cmd_e kind);
  return pc == 0 ? u_stack0.dropped_count(kind) : u_stack1.dropped_count(kind);
endfunction

function automatic int unsigned stk_line(int unsigned pc, dram_addr_t addr, cmd_e kind);
  if (kind == CMD_NOP) return pc == 0 ? u_stack0.line_drops(addr) : u_stack1.line_drops(addr);
  if (kind == CMD_RD) return pc == 0 ? u_stack0.line_reads(addr) : u_stack1.line_reads(addr);
  return pc == 0 ? u_stack0.line_writes(addr) : u_stack1.line_writes(addr);
endfunction

function automatic int unsigned stk_refresh_owed(int unsigned pc, int bank);
  return pc == 0 ? u_stack0.refresh_owed(bank) : u_stack1.refresh_owed(bank);
endfunction

// Addresses

// AXI address of a line in bank {sid, bg, ba}, with the map of the interface
// specification and no bank hash
function automatic longint unsigned bank_line(int unsigned bank, int unsigned row, int unsigned col);
  int unsigned     sid_w = (NUM_SID > 1) ? $clog2(NUM_SID) : 0;
  bank_addr_t      b = bank_addr_t'(bank);
  longint unsigned line;
  line = longint'(b.bg) | (longint'(col) << 2) | (longint'(b.ba) << 6) | (longint'(b.sid) << 8) |
         (longint'(row) << (8 + sid_w));
  return line << LINE_OFFSET_W;
endfunction

function automatic int unsigned bank_of(int unsigned pc, longint unsigned addr);
  dram_addr_t where = stack_addr(pc, addr);
  return int'(where.bank);
endfunction

// Recovery monitor at the PHY. No refresh may follow an alert until the
// recovery's precharge-all has issued and t_rp has passed.

bit              hold_check = 0;
// Without hold_strict a refresh in the cycle right after the alert, which
// was in the slot registers before the alert could be registered, is only
// counted. The two tests of the refresh-hold counterexamples keep it strict.
bit              hold_strict = 0;
int unsigned     refresh_after_alert = 0;
longint unsigned last_alert[NUM_PC];
longint unsigned prea_after[NUM_PC];
bit              alert_open[NUM_PC];
int unsigned     hold_errors = 0;
int unsigned     refresh_held[NUM_PC];
longint unsigned refpb_at[NUM_PC][NUM_BANKS];
int unsigned     wr_per_bank[NUM_PC][NUM_BANKS];
bit              first_armed = 0;
cmd_e            first_cmd[NUM_PC];
bit              first_clear[NUM_PC];
bit              first_seen[NUM_PC];
int unsigned     t_rp_now = 6;

always @(posedge clk) begin : recovery_monitor
  for (int p = 0; p < NUM_PC; p++) begin
    phy_cmd_t pre;
    phy_cmd_t mnt;
    pre = phy_cmd[p][SLOT_PRE];
    mnt = phy_cmd[p][SLOT_MNT];
    if (rst_n && mnt.valid && mnt.cmd inside {CMD_REFPB, CMD_REFAB} && alert_open[p] &&
        cycle > last_alert[p]) begin
      if (prea_after[p] == 0 || cycle < prea_after[p] + t_rp_now) begin
        refresh_held[p]++;
        if (cycle == last_alert[p] + 1 && !hold_strict) begin
          refresh_after_alert++;
          $display("NOTE @%0d: PC%0d %s in the cycle after the alert", cycle, p, mnt.cmd.name());
        end else if (hold_check) begin
          hold_errors++;
          tb_error($sformatf("PC%0d %s @%0d after the alert @%0d, %s", p, mnt.cmd.name(), cycle,
                             last_alert[p], prea_after[p] == 0 ? "before the recovery PREA" :
                             $sformatf("within t_rp of the PREA @%0d", prea_after[p])));
        end
      end
    end
    if (rst_n && pre.valid && pre.cmd == CMD_PREA && alert_open[p] && prea_after[p] == 0 &&
        cycle > last_alert[p])
      prea_after[p] = cycle;
    if (rst_n && phy_alert[p].valid) begin
      last_alert[p] = cycle;
      prea_after[p] = 0;
      alert_open[p] = 1;
    end
    if (!rst_n) alert_open[p] = 0;
    if (mnt.valid && mnt.cmd == CMD_REFPB) refpb_at[p][int'(mnt.bank) % NUM_BANKS] = cycle;
    if (phy_cmd[p][SLOT_COL].valid && phy_cmd[p][SLOT_COL].cmd == CMD_WR)
      wr_per_bank[p][int'(phy_cmd[p][SLOT_COL].bank) % NUM_BANKS]++;

    // First command after a reset, lowest slot first
    if (!rst_n) first_seen[p] = 0;
    else if (first_armed && !first_seen[p]) begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (phy_cmd[p][s].valid && !first_seen[p]) begin
          first_seen[p]  = 1;
          first_cmd[p]   = phy_cmd[p][s].cmd;
          first_clear[p] = phy_cmd[p][s].cmd == CMD_MRW && phy_cmd[p][s].mr_addr == MR_CLEAR_ADDR &&
                           phy_cmd[p][s].mr_data == MR_CLEAR_DATA;
        end
      end
    end
  end
end

// Error log

function automatic logic [31:0] ctrl_fatal(bit enable, int unsigned postpone, int unsigned fatal);
  return {20'd0, 4'(fatal), 4'(postpone), 1'b0, 1'b0, 1'b1, enable};
endfunction

task automatic log_clear(int unsigned pc);
  bit slverr;
  for (int unsigned i = 0; i < LOG_COUNTERS; i++) apb.write_ok(errlog_reg(pc, 12'(4 * i)), 32'h0);
  // The tests that read these two check their answers themselves
  apb.write(errlog_reg(pc, LOG_WPE_EXHAUSTED), 32'h0, slverr);
  apb.write(errlog_reg(pc, LOG_FIRST_ALERT), 32'h0, slverr);
  apb.write_ok(errlog_reg(pc, REG_FIRST_CE_ADDR), 32'h0);
  apb.write_ok(errlog_reg(pc, REG_FIRST_UE_ADDR), 32'h0);
  apb.write_ok(errlog_reg(pc, LOG_INT_STATUS), 32'hFFFF_FFFF);
endtask

task automatic log_count(int unsigned pc, logic [APB_ADDR_W-1:0] offset, output int unsigned count);
  logic [31:0] value;
  apb.read_ok(errlog_reg(pc, offset), value);
  count = value[15:0];
endtask

// FIRST_ALERT against the command the stack failed. Fields a command does not
// carry read as zero, the row of a RD or WR included.
task automatic check_first_alert(int unsigned pc, int unsigned index);
  ilo_stack_pkg::recovery_t rec = stk_recovery(pc, index);
  logic [31:0] value;
  logic [31:0] expect_value = '0;
  apb.read_ok(errlog_reg(pc, LOG_FIRST_ALERT), value);
  expect_value[31]    = 1'b1;
  expect_value[29:28] = 2'(rec.slot);
  if (ilo_stack_pkg::per_bank(rec.command.cmd)) begin
    expect_value[25:24] = rec.command.bank.sid;
    expect_value[23:22] = rec.command.bank.bg;
    expect_value[21:20] = rec.command.bank.ba;
  end
  if (rec.command.cmd inside {CMD_RD, CMD_WR}) expect_value[19:16] = rec.command.col;
  if (rec.command.cmd == CMD_ACT) expect_value[14:0] = rec.command.row;
  $display("PC%0d: FIRST_ALERT 0x%08h, expected 0x%08h for %s in slot %0d @%0d", pc, value, expect_value,
           rec.command.cmd.name(), rec.slot, rec.fail_cycle);
  require(value == expect_value, "FIRST_ALERT holds the command of the first alert");
endtask

// Recovery bookkeeping

int unsigned     rec_base[NUM_PC];
int unsigned     alert_base[NUM_PC];
int              worst_latency[NUM_PC];
int unsigned     measured[NUM_PC];
int unsigned     column_drops[NUM_PC];

task automatic recovery_start(int unsigned postpone = 8, int unsigned fatal = 8);
  timing_cfg_t timing = test_timing();
  if (postpone != 8 || fatal != 8) begin
    apb.write_ok(REG_CTRL, ctrl_fatal(1'b1, postpone, fatal));
    for (int p = 0; p < NUM_PC; p++) stack_setup(p, timing, postpone);
  end
  wait_init();
  t_rp_now = timing.t_rp;
  for (int p = 0; p < NUM_PC; p++) begin
    log_clear(p);
    rec_base[p]      = stk_recoveries(p);
    alert_base[p]    = stk_alerts(p);
    worst_latency[p] = -1;
    measured[p]      = 0;
    column_drops[p]  = 0;
  end
  hold_check = 1;
endtask

// Nothing in the stack's error state and nothing owed
task automatic wait_recovered(int unsigned pc, int unsigned limit);
  int unsigned waited = 0;
  while ((stk_in_error(pc) || stk_owed(pc) != 0) && waited < limit) begin
    @(posedge clk);
    waited++;
  end
  if (stk_in_error(pc) || stk_owed(pc) != 0)
    tb_error($sformatf("PC%0d: %0d commands still owed %0d cycles after the alert%s", pc, stk_owed(pc), limit,
                       stk_in_error(pc) ? ", stack still in its error state" : ""));
endtask

// Wait for the next alert of the PC after `start` records
task automatic wait_alert(int unsigned pc, int unsigned start, int unsigned limit, string what);
  int unsigned waited = 0;
  while (stk_recoveries(pc) <= start && waited < limit) begin
    @(posedge clk);
    waited++;
  end
  if (stk_recoveries(pc) <= start) tb_error($sformatf("PC%0d: %s never hit a command", pc, what));
endtask

// Alert-to-first-replay of one recovery, from the stack's record. The replay
// counted is the first dropped read or write that the stack executes again.
function automatic int recovery_latency(int unsigned pc, int unsigned index, output bit refresh_wait);
  ilo_stack_pkg::recovery_t rec = stk_recovery(pc, index);
  refresh_wait = rec.refresh_wait;
  if (rec.first_column < 0) return -1;
  return int'(rec.first_column - rec.alert_cycle);
endfunction

// Every record from `from` on whose recovery ran to a replay
function automatic void collect_latency(int unsigned pc, int unsigned from);
  for (int unsigned i = from; i < stk_recoveries(pc); i++) begin
    bit                       waited;
    int                       latency = recovery_latency(pc, i, waited);
    ilo_stack_pkg::recovery_t rec = stk_recovery(pc, i);
    string                    note = "";
    if (latency < 0) continue;
    if (waited) note = " (its bank was refreshing)";
    $display("PC%0d: alert @%0d on %s, first replay after %0d cycles%s", pc, rec.alert_cycle,
             ilo_stack_pkg::cmd_name(rec.kind), latency, note);
    measured[pc]++;
    if (latency > worst_latency[pc]) worst_latency[pc] = latency;
  end
endfunction

// Common end checks of a recovery test. The 64-cycle bound of the first
// replay is given for the test timing set only, so a test that changes
// ALERT_LAT reports its figure without a target (bounded 0).
task automatic recovery_finish(string perf_name, bit bounded = 1);
  hold_check = 0;
  for (int p = 0; p < NUM_PC; p++) begin
    int unsigned alerts;
    int unsigned raised = stk_alerts(p) - alert_base[p];
    wait_recovered(p, 3000);
    log_count(p, LOG_ALERT, alerts);
    $display("PC%0d: %0d alerts raised by the stack, CNT_ALERT %0d, %0d replays out of order", p, raised, alerts,
             stk_order_errors(p));
    require(alerts == raised, "CNT_ALERT counts every alert");
    require(stk_order_errors(p) == 0, "owed commands replayed oldest first");
    require(stk_owed(p) == 0, "nothing owed is lost");
    if (perf_name != "") begin
      require(measured[p] > 0, "at least one recovery replayed a read or write");
      if (measured[p] > 0 && bounded) begin
        perf(perf_name, p, real'(worst_latency[p]), "cycles", "<=", real'(ALERT_TARGET));
        require(worst_latency[p] <= int'(ALERT_TARGET),
                $sformatf("first replay within %0d cycles of every alert", ALERT_TARGET));
      end else if (measured[p] > 0) begin
        $display("PERF %s %s pc%0d %0d cycles, no target outside the test timing set", BUILD, perf_name, p,
                 worst_latency[p]);
      end
    end
  end
endtask

// Read back a set of lines after the traffic has stopped
task automatic read_back(int unsigned pc, longint unsigned base, int unsigned lines, int unsigned stride);
  for (int unsigned l = 0; l < lines; l++) axi[pc].push(line_read(63, base + longint'(l) * stride * LINE_BYTES));
endtask

// Tests

// Alerts on reads, writes or refreshes, one at a time, under random traffic
task automatic test_alert_kind(cmd_e kind);
  localparam int unsigned ROUNDS = 6;
  ilo_traffic_t shape = default_shape();
  int           slot = (kind == CMD_REFPB) ? SLOT_MNT : SLOT_COL;
  recovery_start();
  shape.hot_pct   = 70;
  shape.hot_lines = 64;
  shape.max_len   = 7;
  for (int p = 0; p < NUM_PC; p++) begin
    feed_shape[p] = shape;
    feed_on[p]    = 1;
  end
  for (int round = 0; round < ROUNDS; round++) begin
    for (int p = 0; p < NUM_PC; p++) begin
      int unsigned start = stk_recoveries(p);
      int unsigned drops = stk_dropped(p, CMD_RD) + stk_dropped(p, CMD_WR);
      wait_cycles(rng.range(100, 400));
      stk_fault(p, slot, int'(kind));
      wait_alert(p, start, 6000, $sformatf("the fault on a %s", kind.name()));
      wait_recovered(p, 3000);
      if (stk_recoveries(p) > start) begin
        ilo_stack_pkg::recovery_t rec = stk_recovery(p, start);
        require(rec.kind == kind && rec.slot == slot, "the alert names the faulted command");
      end
      if (stk_dropped(p, CMD_RD) + stk_dropped(p, CMD_WR) > drops) column_drops[p]++;
    end
  end
  for (int p = 0; p < NUM_PC; p++) feed_on[p] = 0;
  wait_idle();
  for (int p = 0; p < NUM_PC; p++) begin
    read_back(p, shape.hot_base, shape.hot_lines, shape.hot_stride);
    collect_latency(p, rec_base[p]);
    require(column_drops[p] > 0, "an alert dropped reads or writes in flight");
    case (kind)
      CMD_RD:  cov_alert_read: cover (column_drops[p] > 0 && tb_errors == 0);
      CMD_WR:  cov_alert_write: cover (column_drops[p] > 0 && tb_errors == 0);
      default: cov_alert_refresh: cover (column_drops[p] > 0 && tb_errors == 0);
    endcase
  end
  wait_idle();
  recovery_finish("alert_replay");
endtask

// A full window of column commands dropped by one alert, replayed in order
task automatic test_alert_window();
  localparam int unsigned ROUNDS = 4;
  ilo_traffic_t shape = default_shape();
  recovery_start();
  shape.read_pct   = 100;
  shape.full_pct   = 0;
  shape.hot_pct    = 0;
  shape.narrow_pct = 0;
  shape.max_len    = 31;
  shape.ids        = 16;
  feed_depth       = 16;
  for (int p = 0; p < NUM_PC; p++) begin
    axi[p].set_shape(0, 0);
    feed_shape[p] = shape;
    feed_on[p]    = 1;
  end
  wait_cycles(600);
  for (int round = 0; round < ROUNDS; round++) begin
    for (int p = 0; p < NUM_PC; p++) begin
      int unsigned start = stk_recoveries(p);
      int unsigned drops = stk_dropped(p, CMD_RD) + stk_dropped(p, CMD_WR);
      ilo_stack_pkg::recovery_t rec;
      wait_cycles(rng.range(200, 400));
      stk_fault(p, SLOT_COL, int'(CMD_RD));
      wait_alert(p, start, 3000, "the fault on a streaming read");
      wait_recovered(p, 3000);
      if (stk_recoveries(p) <= start) continue;
      rec   = stk_recovery(p, start);
      drops = stk_dropped(p, CMD_RD) + stk_dropped(p, CMD_WR) - drops;
      $display("PC%0d: %0d column commands dropped, replayed from %0d to %0d cycles after the alert", p, drops,
               rec.first_column - rec.alert_cycle, rec.last_column - rec.alert_cycle);
      if (drops >= test_timing().alert_lat && rec.last_column > 0) begin
        real span = real'(rec.last_column - rec.alert_cycle);
        $display("PERF %s replay_window pc%0d %0.1f cycles for %0d column commands, %0.2f cycles each, no target",
                 BUILD, p, span, drops, real'(rec.last_column - rec.first_column) / real'(drops - 1));
        column_drops[p]++;
      end
    end
  end
  for (int p = 0; p < NUM_PC; p++) feed_on[p] = 0;
  wait_idle();
  for (int p = 0; p < NUM_PC; p++) begin
    collect_latency(p, rec_base[p]);
    require(column_drops[p] > 0, "an alert dropped a full window of column commands");
    cov_alert_window: cover (column_drops[p] > 0);
  end
  recovery_finish("alert_replay_stream");
endtask

// Alerts during recovery: on the clearing write, the precharge-all, the
// replay's activate or the replayed command itself. Each restart must resume
// from the oldest owed command.
task automatic test_alert_restart(string variant);
  localparam int unsigned ROUNDS = 4;
  ilo_traffic_t shape = default_shape();
  recovery_start();
  shape.hot_pct   = 70;
  shape.hot_lines = 64;
  shape.max_len   = 7;
  for (int p = 0; p < NUM_PC; p++) begin
    feed_shape[p] = shape;
    feed_on[p]    = 1;
  end
  for (int round = 0; round < ROUNDS; round++) begin
    for (int p = 0; p < NUM_PC; p++) begin
      int unsigned start = stk_recoveries(p);
      cmd_e        first = (round % 2 == 0) ? CMD_WR : CMD_RD;
      string       steps[$];
      if (variant == "clear") steps = '{"clear"};
      else if (variant == "clear_ref") begin
        first = CMD_REFPB;
        steps = '{"clear"};
      end else if (variant == "replay") steps = '{"replay"};
      else if (variant == "prea") steps = '{"prea"};
      else if (variant == "act") steps = '{"act"};
      else steps = '{"clear", "prea", "act", "replay"};

      wait_cycles(rng.range(100, 400));
      stk_fault(p, first == CMD_REFPB ? SLOT_MNT : SLOT_COL, int'(first));
      wait_alert(p, start, 6000, $sformatf("the fault on a %s", first.name()));
      foreach (steps[i]) begin
        int unsigned seen = stk_recoveries(p);
        case (steps[i])
          "clear":  stk_clear_fault(p);
          "prea":   stk_fault(p, SLOT_PRE, int'(CMD_PREA));
          "act":    stk_fault(p, SLOT_ACT, int'(CMD_ACT));
          default:  stk_replay_fault(p);
        endcase
        wait_alert(p, seen, 2000, $sformatf("the fault on the recovery's %s", steps[i]));
        if (stk_recoveries(p) > seen) begin
          ilo_stack_pkg::recovery_t rec = stk_recovery(p, seen);
          case (steps[i])
            "clear": require(rec.kind == CMD_MRW && rec.slot == SLOT_MNT, "the second alert names the clearing write");
            "prea":  require(rec.kind == CMD_PREA, "the alert names the recovery's PREA");
            "act":   require(rec.kind == CMD_ACT, "the alert names the replay's ACT");
            default: require(rec.kind inside {CMD_RD, CMD_WR}, "the alert names a replayed column command");
          endcase
        end
      end
      wait_recovered(p, 3000);
      require(stk_recoveries(p) - start == steps.size() + 1, "one alert per injected fault");
      case (variant)
        "clear":     cov_alert_clear_parity: cover (stk_recoveries(p) - start == 2 && tb_errors == 0);
        "clear_ref": cov_alert_clear_ref: cover (stk_recoveries(p) - start == 2 && tb_errors == 0);
        "replay":    cov_alert_replayed: cover (stk_recoveries(p) - start == 2 && tb_errors == 0);
        "chain":     cov_alert_recovery: cover (stk_recoveries(p) - start == 5 && stk_owed(p) == 0);
        default: ;
      endcase
    end
  end
  for (int p = 0; p < NUM_PC; p++) feed_on[p] = 0;
  wait_idle();
  for (int p = 0; p < NUM_PC; p++) begin
    read_back(p, shape.hot_base, shape.hot_lines, shape.hot_stride);
    collect_latency(p, rec_base[p]);
  end
  wait_idle();
  recovery_finish("alert_replay_restart");
endtask

// Window edge: a refresh in slot 3 fails beside a column command that the
// stack executed in slot 2 of the same cycle. That command is not owed.
task automatic test_alert_edge();
  localparam int unsigned ROUNDS = 5;
  ilo_traffic_t shape = default_shape();
  int unsigned  beside[NUM_PC];
  recovery_start();
  shape.hot_pct    = 0;
  shape.full_pct   = 100;
  shape.read_pct   = 60;
  shape.ids        = 32;
  feed_depth       = 16;
  for (int p = 0; p < NUM_PC; p++) begin
    axi[p].set_shape(0, 0);
    feed_shape[p] = shape;
    feed_on[p]    = 1;
    beside[p]     = 0;
  end
  wait_cycles(300);
  for (int round = 0; round < ROUNDS; round++) begin
    for (int p = 0; p < NUM_PC; p++) begin
      int unsigned start = stk_recoveries(p);
      ilo_stack_pkg::recovery_t rec;
      stk_beside_fault(p, int'(CMD_REFPB));
      wait_alert(p, start, 8000, "the fault on a refresh beside a column command");
      wait_recovered(p, 3000);
      if (stk_recoveries(p) <= start) continue;
      rec = stk_recovery(p, start);
      require(rec.kind == CMD_REFPB && rec.slot == SLOT_MNT && rec.beside_valid, "refresh failed beside a column command");
      if (rec.beside_valid) begin
        int unsigned count = stk_line(p, rec.beside, rec.beside_kind);
        $display("PC%0d: REFPB failed @%0d beside %s bank %0d row 0x%0h col %0d, executed %0d times", p,
                 rec.fail_cycle, rec.beside_kind.name(), rec.beside.bank, rec.beside.row, rec.beside.col, count);
        require(count == 1, "the column command beside the failing refresh is not replayed");
        beside[p]++;
      end
    end
  end
  for (int p = 0; p < NUM_PC; p++) feed_on[p] = 0;
  wait_idle();
  for (int p = 0; p < NUM_PC; p++) begin
    collect_latency(p, rec_base[p]);
    require(beside[p] == ROUNDS, "every round failed a refresh beside a column command");
    cov_alert_edge: cover (beside[p] == ROUNDS && tb_errors == 0);
  end
  recovery_finish("");
endtask

// The sequence after a reset: the clearing write start anything else, then
// PREA, the refresh catch-up and the mode-register table, with nothing dropped
int unsigned reset_refab[NUM_PC];
int unsigned reset_mrw[NUM_PC];
int unsigned reset_drops[NUM_PC];

function automatic int unsigned all_drops(int unsigned pc);
  int unsigned total = 0;
  cmd_e kinds[8] = '{CMD_PRE, CMD_PREA, CMD_ACT, CMD_RD, CMD_WR, CMD_REFPB, CMD_REFAB, CMD_MRW};
  foreach (kinds[i]) total += stk_dropped(pc, kinds[i]);
  return total;
endfunction

task automatic controller_reset(bit assert_reset);
  if (assert_reset) begin
    for (int p = 0; p < NUM_PC; p++) feed_on[p] = 0;
    set_reset(1'b0);
    stack_listen(1'b0);
    for (int p = 0; p < NUM_PC; p++) begin
      sb[p].controller_reset();
      sb[p].fatal_slverr = 0;
      stk_forget_owed(p);
    end
    hold_check = 0;
  end else begin
    for (int p = 0; p < NUM_PC; p++) begin
      reset_refab[p] = stk_executed(p, CMD_REFAB);
      reset_mrw[p]   = stk_executed(p, CMD_MRW);
      reset_drops[p] = all_drops(p);
    end
    first_armed = 1;
    stack_listen(1'b1);
    set_reset(1'b1);
  end
endtask

task automatic check_reset_sequence(int unsigned postpone);
  wait_init();
  for (int p = 0; p < NUM_PC; p++) begin
    $display("PC%0d: after the reset first %s%s, %0d REFAB, %0d MRW, %0d dropped", p, first_cmd[p].name(),
             first_clear[p] ? " (clearing write)" : "", stk_executed(p, CMD_REFAB) - reset_refab[p],
             stk_executed(p, CMD_MRW) - reset_mrw[p], all_drops(p) - reset_drops[p]);
    require(first_seen[p] && first_clear[p], "the clearing write is the first command after reset");
    require(!stk_in_error(p), "the stack left its error state");
    require(all_drops(p) == reset_drops[p], "the stack dropped nothing after the reset");
    require(stk_executed(p, CMD_REFAB) - reset_refab[p] == postpone + 1, "refresh catch-up of REF_POSTPONE + 1");
    require(stk_executed(p, CMD_MRW) - reset_mrw[p] == NUM_MR + 1, "clearing write and the mode-register table");
  end
  first_armed = 0;
  hold_check  = 1;
  // The reset cleared the error log
  for (int p = 0; p < NUM_PC; p++) alert_base[p] = stk_alerts(p);
endtask

// A reset between an alert and its clearing write
task automatic test_alert_reset();
  localparam int unsigned ROUNDS = 2;
  ilo_traffic_t shape = default_shape();
  int unsigned  hits = 0;
  recovery_start();
  shape.hot_pct   = 70;
  shape.hot_lines = 64;
  for (int p = 0; p < NUM_PC; p++) begin
    sb[p].model.track_reset = 1;
    feed_shape[p]           = shape;
    feed_on[p]              = 1;
  end
  for (int round = 0; round < ROUNDS; round++) begin
    int unsigned p = round % NUM_PC;
    int unsigned waited = 0;
    bit          caught;
    wait_cycles(rng.range(300, 800));
    stk_fault(p, SLOT_COL, int'(rng.chance(50) ? CMD_RD : CMD_WR));
    while (!stk_in_error(p) && waited < 6000) begin
      @(posedge clk);
      waited++;
    end
    wait_cycles(rng.range(0, test_timing().alert_lat));
    caught = stk_in_error(p);
    controller_reset(1'b1);
    $display("PC%0d: reset %s", p, caught ? "with the stack in its error state" : "after the clearing write");
    hits += caught;
    wait_cycles(rng.range(4, 12));
    controller_reset(1'b0);
    check_reset_sequence(8);
    for (int q = 0; q < NUM_PC; q++) feed_on[q] = 1;
  end
  require(hits > 0, "a reset came between an alert and its clearing write");
  cov_alert_reset: cover (hits > 0 && tb_errors == 0);
  wait_cycles(1500);
  for (int p = 0; p < NUM_PC; p++) feed_on[p] = 0;
  wait_idle();
  for (int p = 0; p < NUM_PC; p++) read_back(p, shape.hot_base, shape.hot_lines, shape.hot_stride);
  wait_idle();
  recovery_finish("");
endtask

// ALERT_FATAL consecutive alerts: a read fails and then two clearing writes
task automatic test_fatal();
  localparam int unsigned FATAL_LIMIT = 3;
  localparam int unsigned LINES = 24;
  int unsigned     p = 0;
  longint unsigned base = 64'h0300_0000 + 64'h1_0000 * rng.range(0, 255);
  longint unsigned lines[$];
  ilo_axi_txn      reads[$];
  ilo_axi_txn      late_read;
  ilo_axi_txn      late_write;
  ilo_traffic_t    shape = default_shape();
  logic [31:0]     status;
  int unsigned     count;
  int unsigned     start;
  int unsigned     mrw0;
  int unsigned     refpb0;
  int unsigned     other_reads;
  longint unsigned window = 2 * test_timing().t_refi;

  recovery_start(8, FATAL_LIMIT);
  for (int q = 0; q < NUM_PC; q++) sb[q].model.track_reset = 1;
  for (int i = 0; i < LINES; i++) lines.push_back(base + 64'h40 * (3 * i + 1));
  write_lines(p, lines);

  // The other PC keeps working through the fatal state
  for (int q = 1; q < NUM_PC; q++) begin
    feed_shape[q] = shape;
    feed_on[q]    = 1;
  end

  sb[p].fatal_slverr = 1;
  start = stk_recoveries(p);
  stk_fault(p, SLOT_COL, int'(CMD_RD), 4);
  stk_clear_fault(p);
  stk_clear_fault(p);
  foreach (lines[i]) begin
    ilo_axi_txn rd = line_read(axi_id_t'(i % 8), lines[i]);
    reads.push_back(rd);
    axi[p].push(rd);
  end
  wait_alert(p, start + 2, 4000, "the third fault");
  wait_status(STATUS_FATAL + p, 1'b1, 2000);
  foreach (reads[i]) wait_done(reads[i], 3000, "read outstanding at the fatal error");
  $display("PC%0d: %0d reads answered SLVERR after the fatal error", p, sb[p].cov_fatal_slverr);
  require(sb[p].cov_fatal_slverr > 0, "outstanding reads answered SLVERR");

  // No new work, and the clearing write and refresh go on
  mrw0        = stk_executed(p, CMD_MRW);
  refpb0      = stk_executed(p, CMD_REFPB);
  other_reads = (NUM_PC > 1) ? sb[NUM_PC-1].reads_done : 0;
  late_read   = line_read(9, lines[0]);
  late_write  = line_write(10, lines[1]);
  axi[p].push(late_read);
  axi[p].push(late_write);
  wait_cycles(int'(window));
  $display("PC%0d: in %0d fatal cycles %0d MRW and %0d REFPB executed", p, window, stk_executed(p, CMD_MRW) - mrw0,
           stk_executed(p, CMD_REFPB) - refpb0);
  require(!late_read.accepted && !late_write.accepted, "no new work accepted after the fatal error");
  require(stk_executed(p, CMD_MRW) - mrw0 >= 2, "the clearing write keeps going");
  require(stk_executed(p, CMD_REFPB) - refpb0 >= NUM_BANKS, "refresh keeps going");
  if (NUM_PC > 1) require(sb[NUM_PC-1].reads_done > other_reads, "the other PC keeps working");

  apb.read_ok(REG_STATUS, status);
  require(status[STATUS_FATAL+p] && status[9:8] == 2'(1 << p), "STATUS.FATAL names the PC");
  log_count(p, LOG_FATAL, count);
  require(count == 1, "CNT_FATAL counts the fatal event");
  log_count(p, LOG_ALERT, count);
  require(count == FATAL_LIMIT, "CNT_ALERT counts the alerts up to the fatal one");
  apb.read_ok(errlog_reg(p, LOG_INT_STATUS), status);
  require(status[INT_FATAL] && status[INT_ALERT], "PC_INT_STATUS shows the alert and the fatal error");

  // Reset with the stack in its error state: the next clearing write fails
  stk_clear_fault(p);
  for (int waited = 0; waited < 4000 && !stk_in_error(p); waited++) @(posedge clk);
  require(stk_in_error(p), "the stack is in its error state at the reset");
  controller_reset(1'b1);
  wait_cycles(8);
  controller_reset(1'b0);
  check_reset_sequence(8);
  apb.read_ok(REG_STATUS, status);
  require(status[9:8] == 2'b00, "STATUS.FATAL clear after reset");
  cov_fatal: cover (tb_errors == 0);
  foreach (lines[i]) axi[p].push(line_read(axi_id_t'(i % 8), lines[i]));
  write_lines(p, lines);
  foreach (lines[i]) axi[p].push(line_read(axi_id_t'(i % 8), lines[i]));
  for (int q = 1; q < NUM_PC; q++) feed_on[q] = 0;
  wait_idle();
  recovery_finish("");
endtask

// Write-parity errors: each line's write fails `fails` times in a row. Up to
// three failures cost one resend each; the fourth is confirmed as stored.
task automatic test_wpe(bit exhaust);
  int failures[$];
  if (exhaust) failures = '{4, 4, 3};
  else failures = '{1, 1, 2, 3};
  recovery_start();
  for (int p = 0; p < NUM_PC; p++) begin
    longint unsigned base = 64'h0400_0000 + 64'h1000 * rng.range(0, 1023);
    int unsigned     replays = 0;
    int unsigned     exhausted = 0;
    int unsigned     symbol[$];
    longint unsigned first_exhausted = 0;
    int unsigned     count;
    logic [31:0]     value;
    foreach (failures[i]) begin
      longint unsigned addr = base + 64'h40 * (5 * i + 1);
      dram_addr_t      where = stack_addr(p, addr);
      int unsigned     writes = (failures[i] > 3) ? 4 : failures[i] + 1;
      int unsigned     wpe0 = stk_wpe(p);
      int unsigned     start = stk_line(p, where, CMD_WR);
      ilo_axi_txn      wr = line_write(axi_id_t'(i), addr);
      symbol.push_back(rng.range(0, RS_K - 1));
      for (int f = 0; f < failures[i]; f++) begin
        if (p == 0) u_stack0.write_parity_error(0, symbol[i], rng.range(0, 3));
        else u_stack1.write_parity_error(0, symbol[i], rng.range(0, 3));
      end
      axi[p].push(wr);
      wait_done(wr, 2000, "write with parity errors");
      for (int waited = 0; waited < 2000 && stk_line(p, where, CMD_WR) - start < writes; waited++) @(posedge clk);
      wait_cycles(60);
      $display("PC%0d: write of 0x%08h with %0d parity failures: %0d WR, %0d write-parity errors", p, addr,
               failures[i], stk_line(p, where, CMD_WR) - start, stk_wpe(p) - wpe0);
      require(stk_line(p, where, CMD_WR) - start == writes, "one resend per failure, three at most");
      require(stk_wpe(p) - wpe0 == failures[i], "every injected write-parity error raised");
      stk_clear_faults(p);
      replays += writes - 1;
      if (failures[i] > 3) begin
        if (exhausted == 0) first_exhausted = sb[p].line_of(addr);
        exhausted++;
      end
    end
    log_count(p, LOG_WPE_REPLAY, count);
    require(count == replays, "CNT_WPE_REPLAY counts every resend");
    if (!exhaust) cov_wpe_resend: cover (replays > 0 && count == replays);
    if (exhaust) begin
      log_count(p, LOG_WPE_EXHAUSTED, count);
      require(count == exhausted, "CNT_WPE_EXHAUSTED counts writes confirmed after the third resend failed");
      apb.read_ok(errlog_reg(p, LOG_INT_STATUS), value);
      require(value[INT_WPE_EXHAUSTED], "PC_INT_STATUS.WPE_EXHAUSTED set");
      cov_wpe_exhaust: cover (exhausted > 0 && value[INT_WPE_EXHAUSTED]);
    end
    log_count(p, REG_CNT_LINK_EXHAUSTED, count);
    require(count == 0, "CNT_LINK_EXHAUSTED does not count writes");

    // Later reads decide by ECC: the exhausted line holds one bad symbol
    foreach (failures[i]) begin
      ilo_axi_txn rd = line_read(axi_id_t'(8 + i), base + 64'h40 * (5 * i + 1));
      axi[p].push(rd);
      wait_done(rd, 2000, "read after write-parity errors");
      require(rd.slverr_beats == 0, "read after write-parity errors answers OKAY");
    end
    wait_cycles(20);
    log_count(p, REG_CNT_CORRECTED, count);
    require(count == exhausted, "CNT_CORRECTED counts the exhausted lines read back");
    if (exhausted > 0) begin
      apb.read_ok(errlog_reg(p, REG_FIRST_CE_ADDR), value);
      require(value[31] && value[24:0] == 25'(first_exhausted), "FIRST_CE_ADDR holds the first exhausted line");
      apb.read_ok(errlog_reg(p, REG_FIRST_CE_SYM0), value);
      require(value == 32'(1) << symbol[0], "FIRST_CE_SYM0 names the symbol the stack stored wrong");
    end
  end
  recovery_finish("");
endtask

// Requirement corner case: an alert while bank B refreshes and writes to B
// wait in the queue. Half the rounds fail another command during B's
// refresh, half fail B's own REFPB.
// Static because a forked feeder clears it and Verilator mishandles a wait on
// an automatic variable that a forked process shares
bit ref_writes_feeding;

task automatic test_alert_ref_writes();
  localparam int unsigned ROUNDS = 4;
  localparam int unsigned ROWS = 8;
  ilo_traffic_t shape = default_shape();
  int unsigned  queued_rounds[NUM_PC];
  int unsigned  target[NUM_PC];
  ilo_axi_txn   bank_writes[NUM_PC][$];
  recovery_start();
  shape.hot_pct  = 0;
  shape.read_pct = 70;
  shape.max_len  = 3;
  for (int p = 0; p < NUM_PC; p++) begin
    target[p]        = rng.range(0, NUM_BANKS - 1);
    queued_rounds[p] = 0;
    feed_shape[p]    = shape;
    feed_on[p]       = 1;
  end

  for (int round = 0; round < ROUNDS; round++) begin
    for (int p = 0; p < NUM_PC; p++) begin
      int unsigned     bank = target[p];
      int unsigned     start = stk_recoveries(p);
      longint unsigned seen_ref = refpb_at[p][bank];
      int unsigned     waited = 0;
      int              queued = 0;
      bit              own_refresh = round % 2 == 1;

      // Keep writes to bank B coming, on rows that miss each other
      ref_writes_feeding = 1'b1;
      fork
        begin
          for (int fed = 0; stk_recoveries(p) == start && fed < 6000; fed++) begin
            if (axi[p].aw_queue.size() < 4) begin
              ilo_axi_txn wr = line_write(axi_id_t'(40 + rng.range(0, 7)),
                                          bank_line(bank, rng.range(0, ROWS - 1), rng.range(0, 15)));
              axi[p].push(wr);
              bank_writes[p].push_back(wr);
            end
            @(posedge clk);
          end
          ref_writes_feeding = 1'b0;
        end
      join_none

      if (own_refresh) begin
        wait_cycles(100);
        stk_fault(p, SLOT_MNT, int'(CMD_REFPB), 0, int'(bank));
      end else begin
        while (refpb_at[p][bank] == seen_ref && waited < 4000) begin
          @(posedge clk);
          waited++;
        end
        stk_fault(p, -1, -1);
      end
      wait_alert(p, start, 4000, own_refresh ? "the fault on bank B's REFPB" : "the fault during bank B's refresh");

      // Writes to B that have their B response but no WR yet are queued
      foreach (bank_writes[p][i]) queued += bank_writes[p][i].done;
      queued -= int'(wr_per_bank[p][bank]);
      $display("PC%0d: alert during %s of bank %0d with at least %0d writes to it queued", p,
               own_refresh ? "the failing REFPB" : "the refresh", bank, queued);
      if (queued > 0) queued_rounds[p]++;
      if (stk_recoveries(p) > start) begin
        ilo_stack_pkg::recovery_t rec = stk_recovery(p, start);
        if (own_refresh) require(rec.kind == CMD_REFPB, "the alert names bank B's REFPB");
      end
      wait_recovered(p, 3000);
      wait (!ref_writes_feeding);
    end
  end
  for (int p = 0; p < NUM_PC; p++) feed_on[p] = 0;
  wait_idle();
  for (int p = 0; p < NUM_PC; p++) begin
    require(queued_rounds[p] > 0, "writes to the refreshing bank queued at the alert");
    cov_alert_ref_writes: cover (queued_rounds[p] > 0);
    foreach (bank_writes[p][i]) axi[p].push(line_read(63, bank_writes[p][i].ax.addr));
    collect_latency(p, rec_base[p]);
  end
  wait_idle();
  recovery_finish("");
endtask

// Counterexample of the message model: an urgent REFPB fails. It is owed
// again and must not issue start the recovery's PREA and t_rp after it.
task automatic test_alert_ref_before_clear();
  localparam int unsigned ROUNDS = 4;
  localparam int unsigned POSTPONE = 1;
  ilo_traffic_t shape = default_shape();
  recovery_start(POSTPONE, 8);
  hold_strict    = 1;
  shape.hot_pct  = 50;
  shape.read_pct = 60;
  for (int p = 0; p < NUM_PC; p++) begin
    feed_shape[p] = shape;
    feed_on[p]    = 1;
  end
  for (int round = 0; round < ROUNDS; round++) begin
    for (int p = 0; p < NUM_PC; p++) begin
      int unsigned start = stk_recoveries(p);
      ilo_stack_pkg::recovery_t rec;
      wait_cycles(rng.range(100, 300));
      stk_fault(p, SLOT_MNT, int'(CMD_REFPB));
      wait_alert(p, start, 4000, "the fault on an urgent REFPB");
      wait_recovered(p, 3000);
      if (stk_recoveries(p) <= start) continue;
      rec = stk_recovery(p, start);
      require(rec.kind == CMD_REFPB, "the alert names the REFPB");
      // The dropped refresh is owed again and paid within one interval
      for (int waited = 0; waited < int'(test_timing().t_refi) && stk_refresh_owed(p, -1) == 0 &&
           !all_refreshes_paid(p); waited++) @(posedge clk);
      require(all_refreshes_paid(p), "the dropped refresh issues again");
      cov_alert_ref_before_clear: cover (rec.kind == CMD_REFPB && all_refreshes_paid(p));
    end
  end
  for (int p = 0; p < NUM_PC; p++) feed_on[p] = 0;
  wait_idle();
  for (int p = 0; p < NUM_PC; p++) collect_latency(p, rec_base[p]);
  recovery_finish("");
endtask

function automatic bit all_refreshes_paid(int unsigned pc);
  for (int b = 0; b < NUM_BANKS; b++) if (stk_refresh_owed(pc, b) != 0) return 0;
  return 1;
endfunction

// Counterexample of the cycle model, also design review finding 10: a read to
// bank B fails while B's refresh is urgent. B's REFPB follows the recovery's
// PREA by t_rp, and where the stack is then refreshing B the replay of the
// read waits out t_rfc_pb.
task automatic test_alert_ref_open_bank();
  localparam int unsigned POSTPONE = 1;
  localparam int unsigned ATTEMPTS = 12;
  timing_cfg_t timing = test_timing();
  recovery_start(POSTPONE, 8);
  hold_strict = 1;
  // One full rotation of per-bank refreshes shows when each bank is due
  wait_cycles(timing.t_refi + 100);
  for (int p = 0; p < NUM_PC; p++) begin
    int unsigned during = 0;
    int unsigned waits = 0;
    int          worst_wait = -1;
    for (int attempt = 0; attempt < ATTEMPTS; attempt++) begin
      int unsigned     offset = 10 + 10 * attempt;
      int unsigned     bank = 0;
      longint unsigned due = 0;
      int unsigned     start = stk_recoveries(p);
      ilo_axi_txn      rd[2];
      bit              waited;
      int              latency;

      // The bank whose refresh falls due next, far enough away for the offset
      for (int b = 0; b < NUM_BANKS; b++) begin
        longint unsigned next = refpb_at[p][b] + timing.t_refi;
        while (next < cycle + offset + 20) next += timing.t_refi;
        if (due == 0 || next < due) begin
          due  = next;
          bank = b;
        end
      end
      while (cycle + offset + 12 < due) @(posedge clk);
      stk_fault(p, SLOT_COL, int'(CMD_RD), 0, int'(bank));
      for (int i = 0; i < 2; i++) begin
        rd[i] = line_read(axi_id_t'(i), bank_line(bank, rng.range(0, 255), 2 * i + 1));
        axi[p].push(rd[i]);
      end
      wait_alert(p, start, 2000, "the fault on the read to bank B");
      wait_recovered(p, 3000);
      foreach (rd[i]) wait_done(rd[i], 2000, "read of bank B after the alert");
      stk_clear_faults(p);
      if (stk_recoveries(p) <= start) continue;
      latency = recovery_latency(p, start, waited);
      if (refpb_at[p][bank] > stk_recovery(p, start).alert_cycle) during++;
      $display("PC%0d: read to bank %0d failed %0d cycles before its refresh was due, first replay after %0d cycles%s",
               p, bank, int'(due) - int'(stk_recovery(p, start).fail_cycle), latency,
               waited ? ", behind a refresh of its bank" : ".");
      if (waited && latency >= 0) begin
        waits++;
        if (latency > worst_wait) worst_wait = latency;
      end
    end
    require(during > 0, "bank B's refresh issued during a recovery");
    cov_alert_ref_open_bank: cover (during > 0);
    if (waits > 0) begin
      perf("alert_replay_refresh", p, real'(worst_wait), "cycles", "<=", real'(ALERT_TARGET));
      require(worst_wait <= int'(ALERT_TARGET),
              $sformatf("first replay within %0d cycles behind a refresh of its bank", ALERT_TARGET));
    end else
      $display("NOTE PC%0d: in %0d attempts no replay waited behind a refresh of its bank", p, ATTEMPTS);
    collect_latency(p, rec_base[p]);
  end
  recovery_finish("alert_replay");
endtask

// Counterexample of the cycle model: read R1 of line L retires in the cycle
// in which a write W to L is compared at enqueue. The delay of W after R1's
// RD is swept, so that one of them lands on that cycle.
task automatic test_hazard_retire_same_cycle();
  localparam int unsigned SWEEP = 24;
  wait_init();
  for (int p = 0; p < NUM_PC; p++) begin
    axi[p].set_shape(0, 0);
    for (int delay = 0; delay < SWEEP; delay++) begin
      longint unsigned addr = 64'h0500_0000 + 64'h40 * rng.range(0, 65535);
      dram_addr_t      where = stack_addr(p, addr);
      int unsigned     reads;
      ilo_axi_txn      r1 = line_read(1, addr);
      ilo_axi_txn      wr = line_write(2, addr);
      ilo_axi_txn      r2 = line_read(3, addr);
      begin
        longint unsigned one[$] = '{addr};
        write_lines(p, one);
      end
      reads = stk_line(p, where, CMD_RD);
      axi[p].push(r1);
      for (int waited = 0; waited < 1000 && stk_line(p, where, CMD_RD) == reads; waited++) @(posedge clk);
      wait_cycles(delay);
      axi[p].push(wr);
      wait_done(wr, 1000, "write behind the first read");
      axi[p].push(r2);
      wait_done(r1, 1000, "first read");
      wait_done(r2, 1000, "second read");
      require(r1.done && wr.done && r2.done, "R1, W and R2 complete");
      cov_hazard_retire_same_cycle: cover (r1.done && wr.done && r2.done);
    end
  end
endtask

// Random command-parity and write-parity errors under random traffic
task automatic test_random_recovery();
  localparam real CMD_RATE = 0.0015;
  localparam real WPE_RATE = 0.01;
  ilo_traffic_t shape = default_shape();
  int unsigned  wpe0[NUM_PC];
  recovery_start();
  shape.hot_lines = 128;
  for (int p = 0; p < NUM_PC; p++) begin
    wpe0[p]       = stk_wpe(p);
    feed_shape[p] = shape;
    feed_on[p]    = 1;
    stk_rates(p, CMD_RATE, WPE_RATE);
  end
  wait_cycles(15000);
  for (int p = 0; p < NUM_PC; p++) begin
    stk_rates(p, 0.0, 0.0);
    feed_on[p] = 0;
  end
  wait_idle();
  for (int p = 0; p < NUM_PC; p++) read_back(p, shape.hot_base, shape.hot_lines, shape.hot_stride);
  wait_idle();
  for (int p = 0; p < NUM_PC; p++) begin
    int unsigned replays;
    logic [31:0] status;
    collect_latency(p, rec_base[p]);
    log_count(p, LOG_WPE_REPLAY, replays);
    $display("PC%0d: %0d alerts, %0d write-parity errors, CNT_WPE_REPLAY %0d", p, stk_alerts(p) - alert_base[p],
             stk_wpe(p) - wpe0[p], replays);
    require(stk_alerts(p) - alert_base[p] > 0 && stk_wpe(p) - wpe0[p] > 0, "alerts and write-parity errors injected");
    require(replays == stk_wpe(p) - wpe0[p], "CNT_WPE_REPLAY counts every write-parity error");
    apb.read_ok(REG_STATUS, status);
    require(status[9:8] == 2'b00, "no PC fatal");
    cov_random_recovery: cover (stk_alerts(p) - alert_base[p] > 0 && stk_wpe(p) - wpe0[p] > 0 && replays > 0);
  end
  recovery_finish("alert_replay_random");
endtask

// ALERT_LAT above RL: a read dropped by an alert is replayed, a read whose
// data the link loses is retried, and only the second counts as a link retry
task automatic test_alert_lat_long();
  localparam int unsigned ALERT_LAT = 12;
  localparam int unsigned ROUNDS = 3;
  timing_cfg_t timing = test_timing();
  int unsigned executed_all;
  int unsigned dropped_all;
  wait_init();
  timing.alert_lat = ALERT_LAT;
  apb.write_ok(REG_CTRL, ctrl_word(1'b0, 1'b0, 8));
  write_quiesced(REG_LATENCY, {3'd0, 5'(timing.wpe_lat), 3'd0, 5'(timing.alert_lat), 3'd0, 5'(timing.wl), 3'd0,
                               5'(timing.rl)});
  for (int p = 0; p < NUM_PC; p++) stack_setup(p, timing, 8);
  apb.write_ok(REG_CTRL, ctrl_word(1'b1, 1'b0, 8));
  recovery_start();
  for (int p = 0; p < NUM_PC; p++) begin
    longint unsigned base = 64'h0600_0000 + 64'h1000 * rng.range(0, 1023);
    for (int round = 0; round < ROUNDS; round++) begin
      longint unsigned addr[2];
      longint unsigned lines[$];
      int unsigned     retries0;
      int unsigned     retries;
      int unsigned     alerts0;
      int unsigned     alerts;
      int unsigned     start = stk_recoveries(p);
      int unsigned     reads[2];
      int unsigned     drops[2];
      ilo_axi_txn      rd[2];
      addr[0] = base + 64'h40 * (8 * round + 1);
      addr[1] = base + 64'h40 * (8 * round + 2);
      lines   = '{addr[0], addr[1]};
      write_lines(p, lines);
      log_count(p, REG_CNT_LINK_RETRY, retries0);
      log_count(p, LOG_ALERT, alerts0);
      foreach (addr[i]) begin
        reads[i] = stk_line(p, stack_addr(p, addr[i]), CMD_RD);
        drops[i] = stk_line(p, stack_addr(p, addr[i]), CMD_NOP);
      end

      // Round 0 drops a read, round 1 loses one, round 2 does both at once
      if (round != 0) begin
        if (p == 0) u_stack0.read_loss();
        else u_stack1.read_loss();
      end
      if (round != 1) stk_fault(p, SLOT_COL, int'(CMD_RD), round == 2 ? 1 : 0);
      foreach (rd[i]) begin
        rd[i] = line_read(axi_id_t'(i), addr[i]);
        if (round != 2 && i == 1) continue;
        axi[p].push(rd[i]);
      end
      wait_done(rd[0], 3000, "read with a long alert latency");
      if (round == 2) wait_done(rd[1], 3000, "second read with a long alert latency");
      wait_recovered(p, 2000);
      wait_cycles(40);
      log_count(p, REG_CNT_LINK_RETRY, retries);
      log_count(p, LOG_ALERT, alerts);
      $display("PC%0d round %0d: RD %0d/%0d, dropped %0d/%0d, link retries %0d, alerts %0d", p, round,
               stk_line(p, stack_addr(p, addr[0]), CMD_RD) - reads[0], stk_line(p, stack_addr(p, addr[1]), CMD_RD) - reads[1],
               stk_line(p, stack_addr(p, addr[0]), CMD_NOP) - drops[0], stk_line(p, stack_addr(p, addr[1]), CMD_NOP) - drops[1],
               retries - retries0, alerts - alerts0);
      require(retries - retries0 == (round == 0 ? 0 : 1), "only the lost read counts as a link retry");
      require(alerts - alerts0 == (round == 1 ? 0 : 1), "one alert for the dropped read");
      require(stk_recoveries(p) - start == (round == 1 ? 0 : 1), "the stack raised the alert");
      executed_all = 0;
      dropped_all  = 0;
      foreach (rd[i]) begin
        int unsigned executed;
        int unsigned dropped;
        if (round != 2 && i == 1) continue;
        executed = stk_line(p, stack_addr(p, addr[i]), CMD_RD) - reads[i];
        dropped  = stk_line(p, stack_addr(p, addr[i]), CMD_NOP) - drops[i];
        require(rd[i].slverr_beats == 0, "both reads answer OKAY");
        // A dropped read runs once more, a lost read is read again. In round
        // 2 the scheduler may put either read first, so the dropped read can
        // also be the one whose replay is lost, and only the totals are fixed.
        executed_all += executed;
        dropped_all  += dropped;
        if (round != 2)
          require((executed == 1 && dropped == 1) || (executed == 2 && dropped == 0),
                  "each read replayed or retried once");
        else if (i == 1)
          require(executed_all == 3 && dropped_all == 1, "one read replayed and one copy read again");
        if (round == 0) require(dropped == 1, "the dropped read is replayed");
        if (round == 1) require(executed == 2, "the lost read is read again");
        cov_alert_lat_long: cover (round == 2 && i == 1 && rd[i].slverr_beats == 0 && tb_errors == 0);
      end
    end
    collect_latency(p, rec_base[p]);
  end
  recovery_finish("alert_replay_long", 1'b0);
endtask

// A link retry and an alert close together, with the alert swept across the
// link retry's event cycle: both are counted every time, and FIRST_ALERT
// names the failing command
task automatic test_alert_link_same_cycle();
  localparam int unsigned SWEEP = 8;
  recovery_start();
  for (int p = 0; p < NUM_PC; p++) begin
    longint unsigned base = 64'h0700_0000 + 64'h1_0000 * rng.range(0, 255);
    longint unsigned lines[$];
    for (int l = 0; l <= SWEEP; l++) lines.push_back(base + 64'h40 * l);
    write_lines(p, lines);
    for (int offset = 1; offset <= SWEEP; offset++) begin
      int unsigned start = stk_recoveries(p);
      int unsigned retries;
      int unsigned alerts;
      ilo_axi_txn  rd;
      // Each step clears the log, so the end check counts from here
      log_clear(p);
      alert_base[p] = stk_alerts(p);
      inject_link(p, 1);
      stk_fault(p, SLOT_COL, int'(CMD_RD), offset);
      rd = make_burst(1'b0, 5, base, SWEEP, 6, BURST_INCR);
      axi[p].push(rd);
      wait_done(rd, 3000, "burst with a link error and an alert");
      wait_recovered(p, 2000);
      wait_cycles(40);
      log_count(p, REG_CNT_LINK_RETRY, retries);
      log_count(p, LOG_ALERT, alerts);
      $display("PC%0d: alert on the RD %0d after the link error: link retries %0d, alerts %0d", p, offset, retries,
               alerts);
      require(retries == 1, "the link retry is counted");
      require(alerts == 1, "the alert is counted");
      require(rd.slverr_beats == 0, "the burst answers OKAY");
      cov_alert_link_same_cycle: cover (retries == 1 && alerts == 1 && rd.slverr_beats == 0);
      if (stk_recoveries(p) > start) check_first_alert(p, start);
    end
  end
  recovery_finish("");
endtask

// Design review finding 10: an alert while the stack runs a per-bank refresh
// of the bank of the oldest owed read. With REF_POSTPONE 1 a refresh is
// urgent as soon as its rotation tick comes, and the refresh manager does not
// yield to recovery. Bank B's tick is placed between a read to B and the
// recovery's precharge-all, and older reads to other banks are dropped with
// it, so that the retry engine opens B late and B's REFPB can go out before
// the read to B is replayed. The stack hook then fails the next command, and
// the replay after that second alert must wait for the refresh and still come
// within 64 cycles.
//
// With one stack ID every activate waits tRRD and tFAW, so four reads ahead
// keep the read to B off the PHY until after the alert. There we use one read
// ahead in the next bank group and open both rows beforehand, so that the
// read to B is a row hit right behind the failing read.
task automatic test_alert_refresh_owed();
  localparam int unsigned ROUNDS = 16;
  localparam int unsigned AHEAD = (NUM_SID > 1) ? 4 : 1;
  // Lead of the row-opening reads, inside IDLE_CLOSE of the reads that follow
  localparam int unsigned OPEN_LEAD = (NUM_SID > 1) ? 0 : 28;
  timing_cfg_t     timing = test_timing();
  // Each bank is due once per rotation of one tick per bank
  longint unsigned period = longint'(timing.t_refi >> $clog2(NUM_BANKS)) * NUM_BANKS;
  int unsigned     reached[NUM_PC];
  int unsigned     owed_refreshes[NUM_PC];
  int              worst_reached[NUM_PC];
  int              read_delay[NUM_PC];
  recovery_start(1);
  for (int p = 0; p < NUM_PC; p++) begin
    axi[p].set_shape(0, 0);
    reached[p]        = 0;
    owed_refreshes[p] = 0;
    worst_reached[p]  = -1;
    // AR to RD of a read to a closed bank, corrected after every round
    read_delay[p]     = 14;
  end
  // Every bank refreshed once, so the rotation can be read off the PHY
  wait_cycles(int'(timing.t_refi) + 200);
  for (int round = 0; round < ROUNDS; round++) begin
    for (int p = 0; p < NUM_PC; p++) begin
      // Cycles from the failing RD to the refresh of B as it would come
      // without the alert
      int              offset = 2 * round - 2;
      int              bank = -1;
      int              ahead_bank[AHEAD];
      longint unsigned due = 0;
      longint unsigned push_at;
      int unsigned     start = stk_recoveries(p);
      int unsigned     owed0 = stk_owed_refreshes(p);
      int unsigned     drops_y;
      ilo_axi_txn      ahead[AHEAD];
      ilo_axi_txn      opening[$];
      ilo_axi_txn      rd_y;
      dram_addr_t      where_y;

      // The bank due soonest after the setup time
      for (int b = 0; b < NUM_BANKS; b++) begin
        longint unsigned next;
        if (!refpb_seen[p][b]) continue;
        next = refpb_cycle[p][b] + period;
        while (next < cycle + OPEN_LEAD + 8 + longint'(read_delay[p] + offset)) next += period;
        if (bank < 0 || next < due) begin
          bank = b;
          due  = next;
        end
      end
      if (bank < 0) begin
        tb_error($sformatf("PC%0d: no per-bank refresh seen", p));
        continue;
      end

      // The reads ahead go to the other stack IDs where there are some, so
      // their activates do not hold B's refresh back by t_rrefd, and to
      // banks far from B in the rotation. The first of them fails.
      if (NUM_SID > 1) begin
        int spread[4];
        spread = '{bank ^ (1 << (BA_W + BG_W)), bank ^ (2 << (BA_W + BG_W)), bank ^ (3 << (BA_W + BG_W)),
                   bank ^ (1 << (BA_W + BG_W)) ^ (1 << BA_W)};
        foreach (ahead_bank[i]) ahead_bank[i] = spread[i];
      end else begin
        ahead_bank[0] = bank ^ (1 << BA_W);
      end
      foreach (ahead[i])
        ahead[i] = line_read(axi_id_t'(8 * (i + 1) + round % 8),
                             bank_line(ahead_bank[i], rng.range(0, 4095), rng.range(0, 15)));
      rd_y    = line_read(axi_id_t'(round % 8), bank_line(bank, rng.range(0, 4095), rng.range(0, 15)));
      where_y = stack_addr(p, rd_y.ax.addr);
      drops_y = stk_line(p, where_y, CMD_NOP);
      push_at = due - longint'(offset) - longint'(read_delay[p]);

      // Open the rows with reads to a neighbouring column, before the fault is set
      if (OPEN_LEAD > 0) begin
        foreach (ahead[i]) opening.push_back(line_read(ahead[i].ax.id, ahead[i].ax.addr ^ bank_line(0, 0, 1)));
        opening.push_back(line_read(rd_y.ax.id, rd_y.ax.addr ^ bank_line(0, 0, 1)));
        if (push_at > cycle + OPEN_LEAD) wait_cycles(int'(push_at - cycle - OPEN_LEAD));
        foreach (opening[i]) axi[p].push(opening[i]);
        foreach (opening[i]) wait_done(opening[i], 3000, "read that opens a row");
      end
      if (push_at > cycle) wait_cycles(int'(push_at - cycle));
      push_at = cycle;

      stk_fault(p, SLOT_COL, int'(CMD_RD), 0, ahead_bank[0]);
      if (p == 0) u_stack0.owed_refresh_error();
      else u_stack1.owed_refresh_error();
      wpe_replay_log(p, 1'b1, -1, '0);
      foreach (ahead[i]) axi[p].push(ahead[i]);
      axi[p].push(rd_y);
      foreach (ahead[i]) wait_done(ahead[i], 3000, "read ahead of the read to B");
      wait_done(rd_y, 3000, "read to the bank about to refresh");
      wait_recovered(p, 3000);
      wait_cycles(20);
      stk_clear_faults(p);
      foreach (ahead[i]) require(ahead[i].slverr_beats == 0, "the reads ahead answer OKAY");
      require(rd_y.slverr_beats == 0, "the read to B answers OKAY");
      if (stk_recoveries(p) <= start) begin
        tb_error($sformatf("PC%0d round %0d: the fault on the read to bank %0d never hit", p, round, ahead_bank[0]));
        wpe_replay_log(p, 1'b0, -1, '0);
        continue;
      end

      begin
        ilo_stack_pkg::recovery_t first = stk_recovery(p, start);
        int unsigned owed_refresh = stk_owed_refreshes(p) - owed0;
        bit          dropped_y = stk_line(p, where_y, CMD_NOP) > drops_y;
        longint      refresh_at = longint'(refpb_cycle[p][bank]) - first.alert_cycle;
        read_delay[p] = int'(first.fail_cycle - longint'(push_at));
        $display("PC%0d round %0d: bank %0d due %0d cycles after the failing RD, read to it %s, its REFPB %0d cycles after the alert, %0d owed-bank refreshes, %0d alerts",
                 p, round, bank, longint'(due) - first.fail_cycle, dropped_y ? "dropped" : "not dropped",
                 refresh_at, owed_refresh, stk_recoveries(p) - start);
        owed_refreshes[p] += owed_refresh;

        // Print what the stack executed from the alert up to B's refresh
        // when the read to B was dropped and still replayed ahead of it
        if (dropped_y && owed_refresh == 0) begin
          ilo_stack_pkg::cmd_record_t record;
          while (wpe_replay_record(p, record)) begin
            if (record.cycle < first.alert_cycle || record.kind == CMD_NOP) continue;
            $display("PC%0d round %0d:   @%0d (alert +%0d) %s bank %0d row 0x%0h col %0d", p, round, record.cycle,
                     record.cycle - first.alert_cycle, ilo_stack_pkg::cmd_name(record.kind), record.bank,
                     record.row, record.col);
            if (record.kind == CMD_REFPB && record.bank == int'(where_y.bank)) break;
          end
        end
        wpe_replay_log(p, 1'b0, -1, '0);

        // Reached: the stack refreshed the owed read's bank in the recovery,
        // the hook found that bank refreshing under the oldest owed read, and
        // the replay after the second alert was the read to that bank
        if (stk_recoveries(p) >= start + 2 && owed_refresh > 0) begin
          ilo_stack_pkg::recovery_t second = stk_recovery(p, start + 1);
          bit waited;
          int latency = recovery_latency(p, start + 1, waited);
          $display("PC%0d round %0d: second alert on %s @%0d, first replay after %0d cycles on bank %0d%s", p, round,
                   ilo_stack_pkg::cmd_name(second.kind), second.alert_cycle, latency, second.column_bank,
                   waited ? " (its bank was refreshing)" : "");
          require(waited && second.column_bank == int'(where_y.bank),
                  "the first replay after the second alert is the read to the refreshing bank");
          require(latency >= 0, "a replay followed the second alert");
          if (waited && latency >= 0) begin
            reached[p]++;
            if (latency > worst_reached[p]) worst_reached[p] = latency;
          end
        end
      end
    end
  end
  for (int p = 0; p < NUM_PC; p++) begin
    collect_latency(p, rec_base[p]);
    $display("PC%0d: %0d of %0d rounds reached an alert with the owed read's bank refreshing, %0d REFPB on owed banks",
             p, reached[p], ROUNDS, owed_refreshes[p]);
    require(owed_refreshes[p] > 0, "the stack refreshed the bank of an owed read during a recovery");
    require(reached[p] > 0, "an alert came while the stack refreshed the bank of the oldest owed read");
    cov_alert_refresh_owed: cover (reached[p] > 0);
    if (reached[p] > 0)
      perf("alert_replay_owed_refresh", p, real'(worst_reached[p]), "cycles", "<=", real'(ALERT_TARGET));
    require(worst_reached[p] <= int'(ALERT_TARGET), "first replay within 64 cycles with the bank refreshing");
  end
  recovery_finish("alert_replay_refresh_owed");
endtask

// All-bank refresh under alerts, with REF_POSTPONE 1 so that the stack's
// limit leaves no room for a lost refresh. Directed rounds fail a REFAB, a
// RD or a WR, then random command-parity and write-parity faults run for a
// while. Every recovery must replay its first read or write within 64
// cycles of the alert. With the test timing set no command follows a REFAB
// within the alert latency, and a REFAB comes t_rp plus two cycles after
// the last precharge, so only a failing REFAB itself is dropped.
//
// A dropped REFAB is owed again. The channel count is then at least one, so
// the manager blocks activates and sends the REFAB once the recovery's PREA
// has closed every bank. We require it within half an interval of the
// alert, because a forgotten one would only come with the next tick, and
// four forgotten ones would also pass the stack's limit.
task automatic test_alert_refab();
  localparam int unsigned ROUNDS = 4;
  localparam int unsigned POSTPONE = 1;
  localparam real CMD_RATE = 0.0015;
  localparam real WPE_RATE = 0.01;
  cmd_e         kinds[3] = '{CMD_REFAB, CMD_RD, CMD_WR};
  ilo_traffic_t shape = default_shape();
  int unsigned  refab_rounds[NUM_PC];
  int unsigned  refab_drops[NUM_PC];
  recovery_start(POSTPONE, 8);
  apb.write_ok(REG_CTRL, ctrl_word(1'b0, 1'b0, POSTPONE));
  write_quiesced(REG_CTRL, ctrl_word(1'b0, 1'b1, POSTPONE));
  apb.write_ok(REG_CTRL, ctrl_word(1'b1, 1'b1, POSTPONE));
  shape.hot_pct   = 70;
  shape.hot_lines = 64;
  shape.max_len   = 7;
  for (int p = 0; p < NUM_PC; p++) begin
    refab_rounds[p] = 0;
    feed_shape[p]   = shape;
    feed_on[p]      = 1;
  end

  // Directed faults
  for (int round = 0; round < ROUNDS; round++) begin
    foreach (kinds[k]) begin
      for (int p = 0; p < NUM_PC; p++) begin
        int unsigned start = stk_recoveries(p);
        int unsigned refabs;
        int unsigned paid;
        int unsigned drops = stk_dropped(p, CMD_RD) + stk_dropped(p, CMD_WR);
        int          slot = (kinds[k] == CMD_REFAB) ? SLOT_MNT : SLOT_COL;
        wait_cycles(rng.range(100, 400));
        // The fault takes the next REFAB, so none runs between here and the drop
        refabs = stk_dropped(p, CMD_REFAB);
        paid   = stk_executed(p, CMD_REFAB);
        stk_fault(p, slot, int'(kinds[k]));
        wait_alert(p, start, 6000, $sformatf("the fault on a %s", kinds[k].name()));
        wait_recovered(p, 3000);
        if (stk_recoveries(p) > start) begin
          ilo_stack_pkg::recovery_t rec = stk_recovery(p, start);
          require(rec.kind == kinds[k] && rec.slot == slot, "the alert names the faulted command");
        end
        if (kinds[k] == CMD_REFAB && stk_recoveries(p) > start) begin
          longint unsigned alert_at = stk_recovery(p, start).alert_cycle;
          longint unsigned bound = alert_at + test_timing().t_refi / 2;
          require(stk_dropped(p, CMD_REFAB) > refabs, "the failing REFAB is dropped");
          while (stk_executed(p, CMD_REFAB) == paid && cycle < bound) @(posedge clk);
          $display("PC%0d: REFAB dropped, the next one %0d cycles after the alert", p,
                   int'(refab_cycle[p]) - int'(alert_at));
          require(stk_executed(p, CMD_REFAB) > paid && stk_refresh_owed(p, -1) == 0,
                  "a dropped REFAB issues again within half an interval of the alert");
          if (stk_dropped(p, CMD_REFAB) > refabs && stk_executed(p, CMD_REFAB) > paid) refab_rounds[p]++;
        end
        if (stk_dropped(p, CMD_RD) + stk_dropped(p, CMD_WR) > drops) column_drops[p]++;
      end
    end
  end

  // Random faults
  for (int p = 0; p < NUM_PC; p++) stk_rates(p, CMD_RATE, WPE_RATE);
  wait_cycles(8000);
  for (int p = 0; p < NUM_PC; p++) begin
    stk_rates(p, 0.0, 0.0);
    feed_on[p] = 0;
  end
  wait_idle();
  for (int p = 0; p < NUM_PC; p++) begin
    wait_recovered(p, 3000);
    for (int waited = 0; waited < int'(test_timing().t_refi) && stk_refresh_owed(p, -1) != 0; waited++)
      @(posedge clk);
    refab_drops[p] = stk_dropped(p, CMD_REFAB);
    $display("PC%0d: %0d REFAB dropped in all, %0d still owed", p, refab_drops[p], stk_refresh_owed(p, -1));
    require(stk_refresh_owed(p, -1) == 0, "every dropped REFAB issued again");
  end

  for (int p = 0; p < NUM_PC; p++) begin
    read_back(p, shape.hot_base, shape.hot_lines, shape.hot_stride);
    collect_latency(p, rec_base[p]);
    require(refab_rounds[p] == ROUNDS, "each failing REFAB dropped and paid again");
    require(column_drops[p] > 0, "an alert dropped reads or writes in flight");
    if (measured[p] > 0)
      require(worst_latency[p] <= int'(ALERT_TARGET), "first replay within 64 cycles of every alert");
    cov_alert_refab: cover (refab_rounds[p] == ROUNDS && column_drops[p] > 0 && tb_errors == 0);
  end
  wait_idle();
  recovery_finish("alert_replay_refab");
endtask

// Clearing writes and alerts at the PHY, for the chain test
int unsigned     chain_alerts[NUM_PC];
int unsigned     chain_clears[NUM_PC];
longint unsigned chain_alert_at[NUM_PC];
longint unsigned chain_clear_at[NUM_PC];
int unsigned     chain_alert_base[NUM_PC];
int unsigned     chain_clear_base[NUM_PC];

always @(posedge clk) begin : chain_monitor
  for (int p = 0; p < NUM_PC; p++) begin
    phy_cmd_t mnt;
    mnt = phy_cmd[p][SLOT_MNT];
    if (rst_n && mnt.valid && mnt.cmd == CMD_MRW && mnt.mr_addr == MR_CLEAR_ADDR && mnt.mr_data == MR_CLEAR_DATA) begin
      chain_clears[p]++;
      chain_clear_at[p] = cycle;
    end
    if (rst_n && phy_alert[p].valid) begin
      chain_alerts[p]++;
      chain_alert_at[p] = cycle;
    end
  end
end

// State of the PC when the chain stops, then the end of the test
task automatic chain_stop(int unsigned pc, string text);
  logic [31:0] status;
  int unsigned alerts;
  string       state = "out of its error state";
  int unsigned pending;
  tb_error(text);
  apb.read_ok(REG_STATUS, status);
  log_count(pc, LOG_ALERT, alerts);
  if (stk_in_error(pc)) state = "in its error state";
  pending = (pc == 0) ? u_stack0.faults_pending() : u_stack1.faults_pending();
  $display("PC%0d: %0d alerts and %0d clearing writes on the PHY since the fault, CNT_ALERT %0d, STATUS 0x%08h, %0d commands owed, stack %s, %0d faults still armed",
           pc, chain_alerts[pc] - chain_alert_base[pc], chain_clears[pc] - chain_clear_base[pc], alerts, status,
           stk_owed(pc), state, pending);
  report_open();
  test_end(1);
endtask

// CTRL.ALERT_FATAL 0, a RD fails command parity and then the next `fails`
// clearing writes in a row (50 to 64 from the seed, +CHAIN_FAILS=<n> to
// override). With the limit off the PC must not turn fatal and the clearing
// write after the last failure must get the recovery through.
//
// The specification bounds the first replay at 64 cycles after an alert with
// the test timing set, and the clearing write goes ahead of it, so every
// restart owes a clearing write within 64 cycles of its alert. We allow four
// times that before calling the channel hung, which keeps a full chain of 65
// restarts under the stall limit of the watchdog.
task automatic test_alert_clear_chain();
  localparam int unsigned LINES = 16;
  localparam int unsigned RESTART_LIMIT = 4 * ALERT_TARGET;
  timing_cfg_t     timing = test_timing();
  int unsigned     p = rng.range(0, NUM_PC - 1);
  int unsigned     fails = rng.range(50, 64);
  longint unsigned base = 64'h0400_0000 + 64'h1_0000 * rng.range(0, 255);
  longint unsigned lines[$];
  longint unsigned fresh[$];
  ilo_axi_txn      traffic[$];
  logic [31:0]     value;
  int unsigned     count;

  void'($value$plusargs("CHAIN_FAILS=%d", fails));
  $display("PC%0d: a RD fails, then %0d clearing writes in a row", p, fails);
  recovery_start();

  // Limit off, written while quiesced
  apb.write_ok(REG_CTRL, ctrl_fatal(1'b0, 8, 8));
  write_quiesced(REG_CTRL, ctrl_fatal(1'b0, 8, 0));
  apb.write_ok(REG_CTRL, ctrl_fatal(1'b1, 8, 0));
  apb.read_ok(REG_CTRL, value);
  require(value[11:8] == 4'd0, "CTRL.ALERT_FATAL reads 0");

  for (int i = 0; i < LINES; i++) begin
    lines.push_back(base + 64'h40 * (2 * i));
    fresh.push_back(base + 64'h40 * (2 * i + 1));
  end
  write_lines(p, lines);

  // Reads with a few writes among them; one of the first reads fails
  chain_alert_base[p] = chain_alerts[p];
  chain_clear_base[p] = chain_clears[p];
  stk_fault(p, SLOT_COL, int'(CMD_RD), rng.range(0, 3));
  repeat (fails) stk_clear_fault(p);
  foreach (lines[i]) begin
    traffic.push_back(line_read(axi_id_t'(i % 8), lines[i]));
    if (i % 4 == 3) traffic.push_back(line_write(axi_id_t'(9), fresh[i / 4]));
  end
  foreach (traffic[i]) axi[p].push(traffic[i]);

  for (int waited = 0; chain_alerts[p] == chain_alert_base[p] && waited < 4000; waited++) @(posedge clk);
  if (chain_alerts[p] == chain_alert_base[p]) chain_stop(p, $sformatf("PC%0d: the fault on a RD never hit", p));

  // Clearing write k follows alert k. The first `fails` of them fail.
  for (int unsigned k = 1; k <= fails + 1; k++) begin
    longint unsigned alert_at = chain_alert_at[p];
    longint unsigned due = alert_at + RESTART_LIMIT;
    while (chain_clears[p] - chain_clear_base[p] < k && cycle <= due) @(posedge clk);
    if (chain_clears[p] - chain_clear_base[p] < k) begin
      if (k == fails + 1)
        chain_stop(p, $sformatf("PC%0d: clearing write after the link recovered (alert %0d of %0d @%0d): expected by cycle %0d, none seen by cycle %0d",
                                p, k, fails + 1, alert_at, due, cycle));
      else
        chain_stop(p, $sformatf("PC%0d: clearing write %0d after alert %0d @%0d: expected by cycle %0d, none seen by cycle %0d",
                                p, k, k, alert_at, due, cycle));
    end
    if (k > fails) break;
    due = chain_clear_at[p] + longint'(timing.alert_lat) + 8;
    while (chain_alerts[p] - chain_alert_base[p] < k + 1 && cycle <= due) @(posedge clk);
    if (chain_alerts[p] - chain_alert_base[p] < k + 1)
      chain_stop(p, $sformatf("PC%0d: alert on clearing write %0d @%0d: expected by cycle %0d, none seen by cycle %0d",
                              p, k, chain_clear_at[p], due, cycle));
  end
  $display("PC%0d: %0d alerts, clearing write %0d @%0d went through", p, chain_alerts[p] - chain_alert_base[p],
           chain_clears[p] - chain_clear_base[p], chain_clear_at[p]);

  // Every owed command replayed, every transaction answered OKAY
  foreach (traffic[i]) begin
    wait_done(traffic[i], 3000, "transaction owed through the chain");
    if (traffic[i].done && traffic[i].slverr_beats != 0)
      tb_error($sformatf("PC%0d: %s answered SLVERR, expected OKAY", p, traffic[i].describe()));
  end
  read_back(p, base, 2 * LINES, 1);
  wait_idle();

  apb.read_ok(REG_STATUS, value);
  require(!value[STATUS_FATAL+p], "the PC is not fatal with ALERT_FATAL 0");
  log_count(p, LOG_FATAL, count);
  require(count == 0, "CNT_FATAL stays 0");
  log_count(p, LOG_ALERT, count);
  $display("PC%0d: CNT_ALERT %0d, expected %0d", p, count, fails + 1);
  require(count == fails + 1, "CNT_ALERT counts the RD and every failing clearing write");
  recovery_finish("");
endtask

`ILO_TEST("alert_read", test_alert_kind(CMD_RD))
`ILO_TEST("alert_write", test_alert_kind(CMD_WR))
`ILO_TEST("alert_refresh", test_alert_kind(CMD_REFPB))
`ILO_TEST("alert_window", test_alert_window())
`ILO_TEST("alert_clear_parity", test_alert_restart("clear"))
`ILO_TEST("alert_clear_ref", test_alert_restart("clear_ref"))
`ILO_TEST("alert_replayed", test_alert_restart("replay"))
`ILO_TEST("alert_recovery", test_alert_restart("chain"))
`ILO_TEST("alert_edge", test_alert_edge())
`ILO_TEST("alert_reset", test_alert_reset())
`ILO_TEST("fatal", test_fatal())
`ILO_TEST("wpe_resend", test_wpe(1'b0))
`ILO_TEST("wpe_exhaust", test_wpe(1'b1))
`ILO_TEST("alert_ref_writes", test_alert_ref_writes())
`ILO_TEST("alert_ref_before_clear", test_alert_ref_before_clear())
`ILO_TEST("alert_ref_open_bank", test_alert_ref_open_bank())
`ILO_TEST("hazard_retire_same_cycle", test_hazard_retire_same_cycle())
`ILO_TEST("random_recovery", test_random_recovery())
`ILO_TEST("alert_lat_long", test_alert_lat_long())
`ILO_TEST("alert_link_same_cycle", test_alert_link_same_cycle())
`ILO_TEST("alert_refresh_owed", test_alert_refresh_owed())
`ILO_TEST("alert_refab", test_alert_refab())
`ILO_TEST("alert_clear_chain", test_alert_clear_chain())

// Counterexample of the cycle model: write W and read R, in banks of two bank
// groups, are dropped by an alert on W's WR. The recovery replays W, opens R's
// bank while W waits, and W's replay fails write parity. Once that error is
// taken, W is owed again and older than R, so its resend must reach the PHY
// ahead of R's replay. WPE_LAT is swept so that in one round R's RD becomes
// legal in exactly the cycle in which the error is taken.

function automatic void wpe_replay_log(int unsigned pc, bit on, int bank, row_t row);
  if (pc == 0) begin
    u_stack0.set_cmd_log(on);
    u_stack0.probe_read(on ? bank : -1, row);
  end else begin
    u_stack1.set_cmd_log(on);
    u_stack1.probe_read(on ? bank : -1, row);
  end
endfunction

function automatic bit wpe_replay_record(int unsigned pc, output ilo_stack_pkg::cmd_record_t record);
  return pc == 0 ? u_stack0.next_cmd_record(record) : u_stack1.next_cmd_record(record);
endfunction

function automatic bit wpe_replay_legal(int unsigned pc, longint at);
  return pc == 0 ? u_stack0.read_was_legal(at) : u_stack1.read_was_legal(at);
endfunction

task automatic test_alert_wpe_replay();
  localparam int unsigned DELAYS = 16;
  localparam int unsigned ATTEMPTS = 2 * DELAYS;
  // The engine registers phy_wpe_i and marks the write in the next cycle. A
  // command granted in that cycle is on the PHY two cycles after the error.
  localparam int unsigned MARK_TO_PHY = 2;
  timing_cfg_t timing = test_timing();
  int unsigned reached[NUM_PC];
  int unsigned checked[NUM_PC];
  int unsigned rounds[NUM_PC];
  int unsigned delay[NUM_PC];
  recovery_start();
  // WL at its minimum lets WPE_LAT start at 3, because the stack cannot
  // raise a write-parity error before the data has arrived
  timing.wl = 2;
  // No valid gaps, so that one delay of R's AR gives one PHY order
  for (int p = 0; p < NUM_PC; p++) begin
    axi[p].set_shape(0, 0);
    reached[p] = 0;
    checked[p] = 0;
    rounds[p]  = 0;
    delay[p]   = 0;
  end

  for (int unsigned wpe_lat = timing.wl + 1; wpe_lat <= timing.t_rcd + 2; wpe_lat++) begin
    timing.wpe_lat = wpe_lat;
    apb.write_ok(REG_CTRL, ctrl_word(1'b0, 1'b0, 8));
    write_quiesced(REG_LATENCY, {3'd0, 5'(timing.wpe_lat), 3'd0, 5'(timing.alert_lat), 3'd0, 5'(timing.wl), 3'd0,
                                 5'(timing.rl)});
    for (int p = 0; p < NUM_PC; p++) stack_setup(p, timing, 8);
    apb.write_ok(REG_CTRL, ctrl_word(1'b1, 1'b0, 8));

    for (int p = 0; p < NUM_PC; p++) begin
      int unsigned     w_bank = rng.range(0, NUM_BANKS - 1);
      int unsigned     r_bank = w_bank ^ (1 << BA_W);
      longint unsigned w_addr = bank_line(w_bank, rng.range(0, 4095), rng.range(0, 15));
      longint unsigned r_addr = bank_line(r_bank, rng.range(0, 4095), rng.range(0, 15));
      dram_addr_t      w_at = stack_addr(p, w_addr);
      dram_addr_t      r_at = stack_addr(p, r_addr);
      bit              set_up = 0;

      // R's AR is pushed a few cycles after W's AW, so that its RD follows
      // W's WR within the alert latency. The first delay that does is kept.
      for (int attempt = 0; attempt < ATTEMPTS && !set_up; attempt++) begin
        int unsigned start = stk_recoveries(p);
        int unsigned w_drops = stk_line(p, w_at, CMD_NOP);
        int unsigned r_drops = stk_line(p, r_at, CMD_NOP);
        int unsigned w_writes = stk_line(p, w_at, CMD_WR);
        int unsigned wpe0 = stk_wpe(p);
        int unsigned d = (delay[p] + attempt) % DELAYS;
        ilo_axi_txn  wr;
        ilo_axi_txn  rd;
        longint      w_replay = -1;
        longint      w_resend = -1;
        longint      r_replay = -1;
        longint      error_at = -1;
        longint      first_legal = -1;
        longint      w_act = -1;
        longint      r_act = -1;
        bit          legal_then;
        ilo_stack_pkg::cmd_record_t record;

        wpe_replay_log(p, 1'b1, int'(r_at.bank), r_at.row);
        stk_fault(p, SLOT_COL, int'(CMD_WR), 0, int'(w_at.bank));
        stk_wpe_fault(p, rng.range(0, RS_K - 1), rng.range(0, 3));
        wr = line_write(axi_id_t'(1), w_addr);
        rd = line_read(axi_id_t'(2), r_addr);
        axi[p].push(wr);
        wait_cycles(d);
        axi[p].push(rd);
        wait_done(wr, 3000, "write W");
        wait_done(rd, 3000, "read R");
        wait_recovered(p, 3000);
        for (int waited = 0; waited < 500 && stk_line(p, w_at, CMD_WR) - w_writes < 2; waited++) @(posedge clk);
        wait_cycles(60);
        stk_clear_faults(p);
        require(rd.slverr_beats == 0, "R answers OKAY");

        // Both dropped by the one alert on W's WR
        if (stk_recoveries(p) - start != 1 || stk_line(p, w_at, CMD_NOP) - w_drops != 1 ||
            stk_line(p, r_at, CMD_NOP) - r_drops != 1) begin
          $display("PC%0d WPE_LAT %0d delay %0d: %0d alerts, W dropped %0d, R dropped %0d, not the case", p, wpe_lat,
                   d, stk_recoveries(p) - start, stk_line(p, w_at, CMD_NOP) - w_drops,
                   stk_line(p, r_at, CMD_NOP) - r_drops);
          wpe_replay_log(p, 1'b0, -1, '0);
          continue;
        end
        set_up   = 1;
        delay[p] = d;
        rounds[p]++;

        // W's replay, its write-parity error, R's replay and W's resend
        while (wpe_replay_record(p, record)) begin
          bit w_line = record.bank == int'(w_at.bank) && record.row == w_at.row && record.col == w_at.col;
          bit r_line = record.bank == int'(r_at.bank) && record.row == r_at.row && record.col == r_at.col;
          if (record.kind == CMD_ACT && record.bank == int'(w_at.bank) && w_replay < 0) w_act = record.cycle;
          if (record.kind == CMD_ACT && record.bank == int'(r_at.bank) && r_replay < 0) r_act = record.cycle;
          if (record.kind == CMD_WR && w_line) begin
            if (w_replay < 0) w_replay = record.cycle;
            else if (w_resend < 0) w_resend = record.cycle;
          end
          if (record.kind == CMD_RD && r_line && r_replay < 0) r_replay = record.cycle;
          if (record.kind == CMD_NOP && record.cmd_cycle == w_replay && error_at < 0) error_at = record.cycle;
        end
        if (w_replay >= 0) begin
          for (longint c = w_replay + 1; c <= w_replay + 40 && first_legal < 0; c++)
            if (wpe_replay_legal(p, c)) first_legal = c;
        end
        legal_then = error_at >= 0 && wpe_replay_legal(p, error_at + MARK_TO_PHY);
        wpe_replay_log(p, 1'b0, -1, '0);
        $display("PC%0d WPE_LAT %0d delay %0d: W ACT @%0d WR @%0d, error @%0d, R ACT @%0d RD legal from @%0d, R RD @%0d, W resend @%0d",
                 p, wpe_lat, d, w_act, w_replay, error_at, r_act, first_legal, r_replay, w_resend);
        require(stk_wpe(p) - wpe0 == 1, "W's replay failed write parity");
        require(w_replay >= 0 && error_at == w_replay + longint'(wpe_lat) && r_replay >= 0 && w_resend >= 0,
                "W replayed and resent, R replayed");
        if (w_replay < 0 || error_at < 0 || r_replay < 0 || w_resend < 0) continue;

        // A replay on the PHY before the engine could take the error may go first
        if (r_replay >= error_at + MARK_TO_PHY) begin
          checked[p]++;
          if (legal_then) begin
            reached[p]++;
            $display("PC%0d WPE_LAT %0d: R's RD was legal in the cycle in which W's error was taken", p, wpe_lat);
          end
          if (w_resend > r_replay)
            tb_error($sformatf("PC%0d WPE_LAT %0d: R's replay RD @%0d reached the PHY ahead of W's resend WR @%0d (W's write-parity error @%0d)",
                               p, wpe_lat, r_replay, w_resend, error_at));
        end
      end
      require(set_up, "an alert on W's WR dropped R's RD too");
    end
  end

  // Back to the test timing set
  apb.write_ok(REG_CTRL, ctrl_word(1'b0, 1'b0, 8));
  timing = test_timing();
  write_quiesced(REG_LATENCY, {3'd0, 5'(timing.wpe_lat), 3'd0, 5'(timing.alert_lat), 3'd0, 5'(timing.wl), 3'd0,
                               5'(timing.rl)});
  for (int p = 0; p < NUM_PC; p++) stack_setup(p, timing, 8);
  apb.write_ok(REG_CTRL, ctrl_word(1'b1, 1'b0, 8));
  for (int p = 0; p < NUM_PC; p++) begin
    $display("PC%0d: %0d rounds set up, %0d with R's replay after W's error was taken, %0d with R's RD legal then",
             p, rounds[p], checked[p], reached[p]);
    require(reached[p] > 0, "R's replay was legal in the cycle in which W's write-parity error was taken");
    collect_latency(p, rec_base[p]);
  end
  recovery_finish("");
endtask

`ILO_TEST("alert_wpe_replay", test_alert_wpe_replay())

// Counterexample of the replay proof: with tRP or tRCD at one cycle the
// engine lost a cycle after the precharge-all and after each of its own
// precharges and activates. Every spacing is set to one cycle, a batch of
// reads and writes on a few banks and rows is dropped by one alert, and
// every replayed command must be on the PHY in the cycle that the replay
// rule gives. We compute that cycle ourselves, from the stack rules and the
// commands seen on the PHY.

typedef struct {
  longint cycle;
  int     slot;
  cmd_e   cmd;
  int     bank;
  row_t   row;
  col_t   col;
  bit     clear;
} tight_cmd_t;

typedef struct {
  bit     open;
  row_t   row;
  longint closed;
} tight_bank_t;

// A command of the replay: the PREA, or a PRE, ACT or column command of
// owed column command `owed`
typedef struct {
  cmd_e   cmd;
  int     bank;
  row_t   row;
  col_t   col;
  int     owed;
  longint seen;
  longint due;
} tight_item_t;

localparam int unsigned TIGHT_HIT = 0;
localparam int unsigned TIGHT_CLOSED = 1;
localparam int unsigned TIGHT_OTHER_ROW = 2;
localparam int unsigned TIGHT_FAW_ACTS = 4;

bit          tight_log_on[NUM_PC];
tight_cmd_t  tight_log[NUM_PC][$];
row_t        tight_act_row[NUM_PC][NUM_BANKS];
tight_bank_t tight_start[NUM_BANKS];
int unsigned tight_kinds[NUM_PC][3];
int unsigned tight_rounds[NUM_PC];
int unsigned tight_mismatches[NUM_PC];

// Every command on the PHY while logging. A RD or WR carries the row of the
// last ACT sent to its bank, executed or not, which is the row it means.
always @(posedge clk) begin : tight_monitor
  for (int p = 0; p < NUM_PC; p++) begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      phy_cmd_t c;
      int       bank;
      c    = phy_cmd[p][s];
      bank = int'(c.bank) % NUM_BANKS;
      if (!rst_n || !c.valid) continue;
      if (c.cmd == CMD_ACT) tight_act_row[p][bank] = c.row;
      if (tight_log_on[p])
        tight_log[p].push_back('{cycle: longint'(cycle), slot: s, cmd: c.cmd, bank: bank,
                                 row: tight_act_row[p][bank], col: c.col, clear: ilo_stack_pkg::is_clear(c)});
    end
  end
end

function automatic timing_cfg_t tight_timing();
  timing_cfg_t t = test_timing();
  t.t_rcd    = 1;
  t.t_rp     = 1;
  t.t_ras    = 1;
  t.t_rc     = 1;
  t.t_rtp    = 1;
  t.t_wr     = 1;
  t.t_ccd_s  = 1;
  t.t_ccd_l  = 1;
  t.t_rrd_s  = 1;
  t.t_rrd_l  = 1;
  t.t_faw    = 1;
  t.t_wtr_s  = 1;
  t.t_wtr_l  = 1;
  t.t_rtw    = 1;
  t.t_rfc_pb = 1;
  t.t_rfc_ab = 1;
  t.t_rrefd  = 1;
  t.t_mrd    = 1;
  return t;
endfunction

// Bank state in the stack when logging starts, taken between clock edges
function automatic void tight_snapshot(int unsigned pc);
  for (int b = 0; b < NUM_BANKS; b++) begin
    if (pc == 0) tight_start[b] = '{open: u_stack0.stack.bank_open[b], row: u_stack0.stack.bank_row[b],
                                    closed: u_stack0.stack.last_pre[b]};
    else tight_start[b] = '{open: u_stack1.stack.bank_open[b], row: u_stack1.stack.bank_row[b],
                            closed: u_stack1.stack.last_pre[b]};
  end
endfunction

function automatic string tight_text(cmd_e cmd, int bank, row_t row, col_t col);
  case (cmd)
    CMD_PREA:  return "PREA";
    CMD_PRE:   return $sformatf("PRE bank %0d", bank);
    CMD_ACT:   return $sformatf("ACT bank %0d row 0x%0h", bank, row);
    CMD_REFPB: return $sformatf("REFPB bank %0d", bank);
    CMD_REFAB, CMD_MRW: return ilo_stack_pkg::cmd_name(cmd);
    default:   return $sformatf("%s bank %0d row 0x%0h col %0d", ilo_stack_pkg::cmd_name(cmd), bank, row, col);
  endcase
endfunction

function automatic bit tight_before(tight_cmd_t a, tight_cmd_t b);
  return a.cycle < b.cycle || (a.cycle == b.cycle && a.slot < b.slot);
endfunction

function automatic void tight_insert(ref tight_cmd_t list[$], input tight_cmd_t entry);
  int at = list.size();
  foreach (list[i]) begin
    if (tight_before(entry, list[i])) begin
      at = i;
      break;
    end
  end
  list.insert(at, entry);
endfunction

// Whether `cand` meets every stack rule in its cycle and slot after the
// executed commands of `history` (in PHY order), and leaves the commands of
// later slots of its cycle legal. `why` names the first rule that fails.
function automatic bit tight_legal(ref tight_cmd_t history[$], input tight_cmd_t cand, input timing_cfg_t t,
                                   output string why);
  tight_bank_t banks[NUM_BANKS] = tight_start;
  longint      last_act[NUM_BANKS];
  longint      last_rd[NUM_BANKS];
  longint      last_wr[NUM_BANKS];
  longint      last_ref[NUM_BANKS];
  longint      faw[$];
  int          cb = cand.bank;
  int          sid = cb >> (BG_W + BA_W);
  int          group = cb >> BA_W;
  bit          per_bank = ilo_stack_pkg::per_bank(cand.cmd);
  why = "";
  foreach (last_act[b]) begin
    last_act[b] = ilo_stack_pkg::NEVER;
    last_rd[b]  = ilo_stack_pkg::NEVER;
    last_wr[b]  = ilo_stack_pkg::NEVER;
    last_ref[b] = ilo_stack_pkg::NEVER;
  end

  foreach (history[i]) begin
    tight_cmd_t h = history[i];
    longint     gap = cand.cycle - h.cycle;
    int         hb = h.bank;
    bit         same_sid = (hb >> (BG_W + BA_W)) == sid;
    bit         same_group = (hb >> BA_W) == group;
    if (h.cycle > cand.cycle) break;

    // One command per bank per cycle, in any slot
    if (h.cycle == cand.cycle && h.slot != cand.slot && per_bank && ilo_stack_pkg::per_bank(h.cmd) && hb == cb) begin
      why = $sformatf("%s in the same cycle", ilo_stack_pkg::cmd_name(h.cmd));
      return 0;
    end

    // Later slots of the same cycle must stay legal
    if (!tight_before(h, cand)) begin
      if (h.cycle == cand.cycle && h.slot > cand.slot) begin
        if (cand.cmd == CMD_ACT && h.cmd == CMD_REFPB && same_sid) why = "tRREFD to a REFPB in the same cycle";
        if (h.cmd == CMD_REFAB) why = "a REFAB in the same cycle";
        if (cand.cmd == CMD_PREA && h.cmd inside {CMD_ACT, CMD_REFPB}) why = "tRP to a command in the same cycle";
        if (why != "") return 0;
      end
      continue;
    end

    // Spacings from an earlier command
    if (h.cmd == CMD_MRW && gap < longint'(t.t_mrd)) why = "tMRD";
    if (h.cmd == CMD_REFAB && !cand.clear && gap < longint'(t.t_rfc_ab)) why = "tRFCab";
    case (cand.cmd)
      CMD_ACT: begin
        if (h.cmd == CMD_ACT && same_group && gap < longint'(t.t_rrd_l)) why = "tRRD_L";
        if (h.cmd == CMD_ACT && same_sid && !same_group && gap < longint'(t.t_rrd_s)) why = "tRRD_S";
        if (h.cmd == CMD_ACT && same_sid) faw.push_back(h.cycle);
        if (h.cmd == CMD_REFPB && same_sid && hb != cb && gap < longint'(t.t_rrefd)) why = "tRREFD";
      end
      CMD_RD, CMD_WR: begin
        if (h.cmd inside {CMD_RD, CMD_WR}) begin
          if (same_sid && same_group && gap < longint'(t.t_ccd_l)) why = "tCCD_L";
          if (!(same_sid && same_group) && gap < longint'(t.t_ccd_s)) why = "tCCD_S";
        end
        if (cand.cmd == CMD_RD && h.cmd == CMD_WR) begin
          if (same_sid && same_group && gap < longint'(t.t_wtr_l)) why = "tWTR_L";
          if (!(same_sid && same_group) && gap < longint'(t.t_wtr_s)) why = "tWTR_S";
        end
        if (cand.cmd == CMD_WR && h.cmd == CMD_RD && gap < longint'(t.t_rtw)) why = "tRTW";
      end
      default: ;
    endcase
    if (why != "") begin
      why = $sformatf("%s after %s @%0d", why, tight_text(h.cmd, hb, h.row, h.col), h.cycle);
      return 0;
    end

    // Bank state and per-bank history
    case (h.cmd)
      CMD_ACT: begin
        banks[hb].open = 1;
        banks[hb].row  = h.row;
        last_act[hb]   = h.cycle;
      end
      CMD_PRE: begin
        if (banks[hb].open) banks[hb].closed = h.cycle;
        banks[hb].open = 0;
      end
      CMD_PREA: begin
        foreach (banks[b]) begin
          if (banks[b].open) banks[b].closed = h.cycle;
          banks[b].open = 0;
        end
      end
      CMD_RD: last_rd[hb] = h.cycle;
      CMD_WR: last_wr[hb] = h.cycle;
      CMD_REFPB: last_ref[hb] = h.cycle;
      default: ;
    endcase
  end

  // Rules of the bank itself
  case (cand.cmd)
    CMD_ACT: begin
      if (banks[cb].open) why = "bank open";
      else if (cand.cycle - banks[cb].closed < longint'(t.t_rp)) why = "tRP";
      else if (cand.cycle - last_act[cb] < longint'(t.t_rc)) why = "tRC";
      else if (cand.cycle - last_ref[cb] < longint'(t.t_rfc_pb)) why = "tRFCpb";
      else if (faw.size() >= TIGHT_FAW_ACTS && cand.cycle - faw[faw.size() - TIGHT_FAW_ACTS] < longint'(t.t_faw)) why = "tFAW";
    end
    CMD_RD, CMD_WR: begin
      if (!banks[cb].open || banks[cb].row != cand.row) why = "row not open";
      else if (cand.cycle - last_act[cb] < longint'(t.t_rcd)) why = "tRCD";
    end
    CMD_PRE: begin
      if (!banks[cb].open) why = "bank closed";
      else if (cand.cycle - last_act[cb] < longint'(t.t_ras)) why = "tRAS";
      else if (cand.cycle - last_rd[cb] < longint'(t.t_rtp)) why = "tRTP";
      else if (cand.cycle - last_wr[cb] < longint'(t.t_wr)) why = "tWR";
    end
    CMD_PREA: begin
      foreach (banks[b]) begin
        if (!banks[b].open || why != "") continue;
        if (cand.cycle - last_act[b] < longint'(t.t_ras)) why = $sformatf("tRAS of bank %0d", b);
        else if (cand.cycle - last_rd[b] < longint'(t.t_rtp)) why = $sformatf("tRTP of bank %0d", b);
        else if (cand.cycle - last_wr[b] < longint'(t.t_wr)) why = $sformatf("tWR of bank %0d", b);
      end
    end
    default: ;
  endcase
  return why == "";
endfunction

// The first command the replay owes for owed column command `owed`, from the
// bank state that the replay has built so far
function automatic cmd_e tight_needed(tight_cmd_t owed, tight_bank_t banks[NUM_BANKS]);
  if (!banks[owed.bank].open) return CMD_ACT;
  if (banks[owed.bank].row != owed.row) return CMD_PRE;
  return owed.cmd;
endfunction

function automatic void tight_apply(ref tight_bank_t banks[NUM_BANKS], input tight_cmd_t c);
  case (c.cmd)
    CMD_ACT: begin
      banks[c.bank].open = 1;
      banks[c.bank].row  = c.row;
    end
    CMD_PRE: banks[c.bank].open = 0;
    CMD_PREA: foreach (banks[b]) banks[b].open = 0;
    default: ;
  endcase
endfunction

// Check one round's log against the replay rule. Returns the number of
// mismatched commands and counts the kinds of owed commands.
function automatic int unsigned tight_check(int unsigned pc, int unsigned round, ilo_stack_pkg::recovery_t rec,
                                            timing_cfg_t t, int unsigned column_drops);
  tight_cmd_t  log[$] = tight_log[pc];
  tight_cmd_t  owed[$];
  tight_cmd_t  history[$];
  tight_item_t items[$];
  tight_bank_t banks[NUM_BANKS];
  int          fail = -1;
  int          clear = -1;
  int          next = 0;
  bit          prea = 0;
  bit          first_need[$];
  int unsigned errors = 0;
  longint      prev;

  foreach (log[i]) begin
    if (fail < 0 && log[i].cycle == rec.fail_cycle && log[i].slot == rec.slot) fail = i;
    if (fail >= 0 && i > fail && log[i].clear) begin
      clear = i;
      break;
    end
  end
  if (fail < 0 || clear < 0) begin
    tb_error($sformatf("PC%0d round %0d: the failing command @%0d or the clearing write not in the PHY log", pc,
                       round, rec.fail_cycle));
    return 1;
  end

  // Owed: the reads and writes that the stack dropped, in window order
  for (int i = fail; i < clear; i++) if (log[i].cmd inside {CMD_RD, CMD_WR}) owed.push_back(log[i]);
  if (owed.size() != column_drops)
    tb_error($sformatf("PC%0d round %0d: %0d RD and WR dropped at the PHY, the stack counts %0d", pc, round,
                       owed.size(), column_drops));

  // Match the commands after the clearing write to the replay, in order.
  // Refreshes and refresh precharges are the only other commands allowed
  // before the last replayed command.
  foreach (banks[b]) banks[b] = tight_start[b];
  for (int i = clear + 1; i < log.size(); i++) begin
    tight_cmd_t c = log[i];
    bit         matched = 0;
    if (!prea) begin
      if (c.cmd == CMD_PREA) begin
        items.push_back('{cmd: CMD_PREA, bank: 0, row: '0, col: '0, owed: -1, seen: c.cycle, due: -1});
        prea    = 1;
        matched = 1;
      end
    end else if (next < owed.size()) begin
      cmd_e need = tight_needed(owed[next], banks);
      if (c.cmd == need && c.bank == owed[next].bank && (need != CMD_ACT || c.row == owed[next].row) &&
          (!(need inside {CMD_RD, CMD_WR}) || c.col == owed[next].col)) begin
        if (first_need.size() == next) begin
          first_need.push_back(1);
          tight_kinds[pc][need == CMD_PRE ? TIGHT_OTHER_ROW : need == CMD_ACT ? TIGHT_CLOSED : TIGHT_HIT]++;
        end
        items.push_back('{cmd: need, bank: owed[next].bank, row: owed[next].row, col: owed[next].col, owed: next,
                          seen: c.cycle, due: -1});
        matched = 1;
        if (need inside {CMD_RD, CMD_WR}) next++;
      end
    end
    if (!matched && (!prea || next < owed.size())) begin
      bit refresh = c.cmd inside {CMD_REFPB, CMD_REFAB};
      if (c.cmd == CMD_PRE) begin
        for (int k = i + 1; k < log.size(); k++) begin
          if (log[k].bank == c.bank && log[k].cmd == CMD_ACT) break;
          if (log[k].bank == c.bank && log[k].cmd == CMD_REFPB) begin
            refresh = 1;
            break;
          end
        end
      end
      if (refresh && prea) begin
        history.push_back(c);
        $display("NOTE PC%0d round %0d: %s @%0d from the refresh manager during the replay", pc, round,
                 tight_text(c.cmd, c.bank, c.row, c.col), c.cycle);
      end else begin
        errors++;
        tb_error($sformatf("PC%0d round %0d: %s @%0d is no command of the replay (next owed: %s)", pc, round,
                           tight_text(c.cmd, c.bank, c.row, c.col), c.cycle,
                           next < owed.size() ? tight_text(owed[next].cmd, owed[next].bank, owed[next].row,
                                                           owed[next].col) : "none"));
        continue;
      end
    end
    tight_apply(banks, c);
  end
  if (!prea) begin
    errors++;
    tb_error($sformatf("PC%0d round %0d: no PREA after the clearing write @%0d", pc, round, log[clear].cycle));
  end
  for (int k = next; k < owed.size(); k++) begin
    errors++;
    tb_error($sformatf("PC%0d round %0d: owed %s (dropped @%0d) never replayed", pc, round,
                       tight_text(owed[k].cmd, owed[k].bank, owed[k].row, owed[k].col), owed[k].cycle));
  end

  // Expected cycles: the PREA one tMRD after the clearing write at the
  // earliest, then each command in the first legal cycle after the one
  // before it. The history holds what the stack executed before the failing
  // command, the clearing write, the refreshes and the replay so far.
  for (int i = 0; i < fail; i++) tight_insert(history, log[i]);
  tight_insert(history, log[clear]);
  prev = log[clear].cycle;
  foreach (items[i]) begin
    tight_cmd_t cand = '{cycle: prev + 1, slot: ilo_stack_pkg::slot_of(items[i].cmd), cmd: items[i].cmd,
                         bank: items[i].bank, row: items[i].row, col: items[i].col, clear: 0};
    string      why;
    string      first_why = "";
    while (!tight_legal(history, cand, t, why) && cand.cycle < prev + 400) begin
      if (first_why == "") first_why = why;
      cand.cycle++;
    end
    items[i].due = cand.cycle;
    tight_insert(history, cand);
    prev = cand.cycle;
    $display("PC%0d round %0d:   %-40s owed %2d expected @%0d seen @%0d%s", pc, round,
             tight_text(items[i].cmd, items[i].bank, items[i].row, items[i].col), items[i].owed,
             items[i].due, items[i].seen, first_why == "" ? "" : {" (waits for ", first_why, ")"});
    if (items[i].seen != items[i].due) begin
      errors++;
      tb_error($sformatf("PC%0d round %0d: replay %s expected @%0d, seen @%0d (alert @%0d, clearing write @%0d)",
                         pc, round, tight_text(items[i].cmd, items[i].bank, items[i].row, items[i].col),
                         items[i].due, items[i].seen, rec.alert_cycle, log[clear].cycle));
    end
  end
  $display("PC%0d round %0d: %0d owed column commands, fail @%0d, alert @%0d, clearing write @%0d, %0d mismatches",
           pc, round, owed.size(), rec.fail_cycle, rec.alert_cycle, log[clear].cycle, errors);
  return errors;
endfunction

// One round on one PC: two columns of one row and one of another row in
// bank A, one access to bank B and up to three more anywhere, reads and
// writes in an order drawn from the seed. The first column command fails.
task automatic tight_round(int unsigned pc, int unsigned round, timing_cfg_t t);
  int              bank_a = rng.range(0, NUM_BANKS - 1);
  int              bank_b = (bank_a + rng.range(1, NUM_BANKS - 1)) % NUM_BANKS;
  int unsigned     row_a = rng.range(0, 4095);
  int unsigned     row_other = (row_a + rng.range(1, 4095)) % 4096;
  int unsigned     col_a = rng.range(0, 15);
  longint unsigned lines[$];
  ilo_axi_txn      txns[$];
  int unsigned     start;
  int unsigned     drops;

  lines.push_back(bank_line(bank_a, row_a, col_a));
  lines.push_back(bank_line(bank_a, row_a, (col_a + rng.range(1, 15)) % 16));
  lines.push_back(bank_line(bank_a, row_other, rng.range(0, 15)));
  lines.push_back(bank_line(bank_b, rng.range(0, 4095), rng.range(0, 15)));
  for (int extra = rng.range(0, 3); extra > 0; extra--) begin
    int              bank = rng.chance(50) ? bank_a : rng.range(0, NUM_BANKS - 1);
    longint unsigned line = bank_line(bank, bank == bank_a && rng.chance(50) ? row_a : rng.range(0, 4095),
                                      rng.range(0, 15));
    bit              taken = 0;
    foreach (lines[i]) taken |= lines[i] == line;
    if (!taken) lines.push_back(line);
  end
  foreach (lines[i]) begin
    if (rng.chance(50)) txns.push_back(line_write(axi_id_t'(4 + rng.range(0, 3)), lines[i]));
    else txns.push_back(line_read(axi_id_t'(rng.range(0, 3)), lines[i]));
  end
  for (int i = txns.size() - 1; i > 0; i--) begin
    int         j = rng.range(0, i);
    ilo_axi_txn swap = txns[i];
    txns[i] = txns[j];
    txns[j] = swap;
  end

  // Snapshot and log start between clock edges, so that no command falls
  // between the two
  wait_idle();
  wait_cycles(rng.range(40, 120));
  @(negedge clk);
  start = stk_recoveries(pc);
  drops = stk_dropped(pc, CMD_RD) + stk_dropped(pc, CMD_WR);
  tight_snapshot(pc);
  tight_log[pc].delete();
  tight_log_on[pc] = 1;
  stk_fault(pc, SLOT_COL, -1);
  foreach (txns[i]) axi[pc].push(txns[i]);
  wait_alert(pc, start, 3000, "the fault on the first column command of the batch");
  wait_recovered(pc, 3000);
  foreach (txns[i]) wait_done(txns[i], 3000, "access of the batch");
  wait_cycles(40);
  tight_log_on[pc] = 0;
  stk_clear_faults(pc);
  if (stk_recoveries(pc) - start != 1) begin
    tb_error($sformatf("PC%0d round %0d: %0d alerts instead of one", pc, round, stk_recoveries(pc) - start));
    return;
  end
  tight_mismatches[pc] += tight_check(pc, round, stk_recovery(pc, start), t,
                                      stk_dropped(pc, CMD_RD) + stk_dropped(pc, CMD_WR) - drops);
  tight_rounds[pc]++;
endtask

task automatic test_alert_replay_tight();
  localparam int unsigned ROUNDS = 8;
  logic [APB_ADDR_W-1:0] regs[7] = '{REG_TIMING0, REG_TIMING1, REG_TIMING2, REG_TIMING3, REG_TIMING4,
                                     REG_TIMING5, REG_LATENCY};
  timing_cfg_t t = tight_timing();
  recovery_start();

  // A longer alert latency drops more of the batch
  t.alert_lat = lat_t'(rng.range(8, 16));
  $display("timing set: every spacing 1, rl %0d wl %0d alert_lat %0d wpe_lat %0d t_refi %0d", t.rl, t.wl,
           t.alert_lat, t.wpe_lat, t.t_refi);

  // The stacks take the new set first, so they never check a spacing that
  // the controller does not keep yet
  apb.write_ok(REG_CTRL, ctrl_word(1'b0, 1'b0, 8));
  wait_status(STATUS_QUIESCED, 1'b1, 20000);
  for (int p = 0; p < NUM_PC; p++) stack_setup(p, t, 8);
  foreach (regs[i]) write_quiesced(regs[i], timing_word(t, i));
  foreach (regs[i]) begin
    logic [31:0] value;
    apb.read_ok(regs[i], value);
    require(value == timing_word(t, i), $sformatf("timing register 0x%03h reads back", regs[i]));
  end
  apb.write_ok(REG_CTRL, ctrl_word(1'b1, 1'b0, 8));
  t_rp_now = t.t_rp;

  for (int p = 0; p < NUM_PC; p++) begin
    axi[p].set_shape(0, 0);
    tight_rounds[p]     = 0;
    tight_mismatches[p] = 0;
    foreach (tight_kinds[p][k]) tight_kinds[p][k] = 0;
  end
  for (int round = 0; round < ROUNDS; round++)
    for (int p = 0; p < NUM_PC; p++) tight_round(p, round, t);

  wait_idle();
  for (int p = 0; p < NUM_PC; p++) begin
    $display("PC%0d: %0d rounds checked, %0d replay commands off their cycle, owed column commands: %0d row hits, %0d to closed banks, %0d to banks open on another row",
             p, tight_rounds[p], tight_mismatches[p], tight_kinds[p][TIGHT_HIT], tight_kinds[p][TIGHT_CLOSED],
             tight_kinds[p][TIGHT_OTHER_ROW]);
    require(tight_rounds[p] == ROUNDS, "every round dropped its batch with one alert");
    require(tight_kinds[p][TIGHT_HIT] > 0 && tight_kinds[p][TIGHT_CLOSED] > 0 && tight_kinds[p][TIGHT_OTHER_ROW] > 0,
            "owed column commands of all three kinds replayed");
    cov_alert_replay_tight: cover (tight_rounds[p] == ROUNDS && tight_mismatches[p] == 0 &&
                                   tight_kinds[p][TIGHT_HIT] > 0 && tight_kinds[p][TIGHT_CLOSED] > 0 &&
                                   tight_kinds[p][TIGHT_OTHER_ROW] > 0);
    collect_latency(p, rec_base[p]);
  end
  recovery_finish("alert_replay_tight", 1'b0);
endtask

`ILO_TEST("alert_replay_tight", test_alert_replay_tight())
