// Top-level tests: data-bus gaps and answer times under the scheduler's limits

// Requests of one phase on PC0, with their line and the cycles of their
// column commands (RD of a read, merge RD and WR of a write)
typedef struct {
  int     bank;
  row_t   row;
  col_t   col;
  bit     partial;
  longint col_cycle;
  longint merge_cycle;
  longint bound;
} bus_req_t;

typedef struct {
  longint unsigned cycle;
  cmd_e            cmd;
  int              bank;
  row_t            row;
  col_t            col;
} bus_cmd_t;

ilo_axi_txn      bus_txns[$];
bus_req_t        bus_reqs[$];
int unsigned     bus_open[$];
bus_cmd_t        bus_cmds[$];
row_t            bus_row[NUM_BANKS];
bit              bus_on = 0;
bit              bus_scrub_on = 0;
bus_cmd_t        bus_scrubs[$];
longint unsigned bus_last_col = 0;
longint unsigned bus_gap = 0;
longint unsigned bus_gap_at = 0;
int unsigned     bus_stray = 0;

// Traffic: two banks (equal for one bank), the read row and the write row
int unsigned bus_banks[2];
int unsigned bus_rows[2];
bit          bus_feed_on = 0;
bit          bus_feed_writes = 1;
bit          bus_count_b = 1;
int unsigned bus_read_out = 6;
int unsigned bus_write_out = 24;
int unsigned bus_partial_pct = 0;
bit          bus_read_one = 0;
longint      bus_read_bound = 0;
longint      bus_write_bound = 0;

// Bounds

// Longest run without a column command that the stack rules force while a
// request waits. The row of the last column command closes (t_wr after a
// write) and another row opens. A refresh that falls due just then has to
// wait t_ras to close that row again, and the refresh, an activate and
// t_rcd follow. A bus turnaround is added in full although it overlaps.
function automatic longint bus_gap_bound(timing_cfg_t t, bit all_bank);
  longint turn = longint'(t.t_rtw) > longint'(t.t_wtr_l) ? longint'(t.t_rtw) : longint'(t.t_wtr_l);
  longint close = longint'(t.t_wr) > longint'(t.t_rtp) ? longint'(t.t_wr) : longint'(t.t_rtp);
  longint cycle_time = longint'(t.t_ras) + longint'(t.t_rp);
  if (longint'(t.t_rc) > cycle_time) cycle_time = longint'(t.t_rc);
  return turn + close + longint'(t.t_rp) + cycle_time + longint'(t.t_rcd) +
         (all_bank ? longint'(t.t_rfc_ab) : longint'(t.t_rfc_pb));
endfunction

// A round is a drain and a read turn, each at most one gap to its first
// column command and DRAIN_LIMIT after it. A read waits out the round under
// way and one more for a turn cut short by a refresh of its bank, and the
// reads ahead of it take t_ccd_l each. The rest is the idle-read figure.
function automatic longint bus_read_limit(timing_cfg_t t, int unsigned drain, int unsigned ahead, longint gap);
  longint length = longint'(drain);
  longint work = longint'(ahead) * longint'(t.t_ccd_l);
  longint rounds = 2 + (work + length - 1) / length;
  return 12 + longint'(t.t_rcd) + longint'(t.rl) + rounds * 2 * (gap + length);
endfunction

// A write may sit below the high mark until it ages, then waits rounds as a
// read does. A partial write needs two column commands and the merged line
// back in between, which costs one more round. Without a drain limit a drain
// runs until the writes ahead have issued.
function automatic longint bus_write_limit(timing_cfg_t t, int unsigned drain, int unsigned ahead,
                                           int unsigned columns, int unsigned wr_age, longint gap);
  longint work = longint'(ahead) * longint'(columns) * longint'(t.t_ccd_l);
  longint length = drain != 0 ? longint'(drain) : work;
  longint rounds = 1 + longint'(columns) + (work + length - 1) / length;
  return 12 + longint'(wr_age) + rounds * 2 * (gap + length);
endfunction

// PHY monitor

function automatic void bus_match(cmd_e kind, int bank, col_t col);
  foreach (bus_open[i]) begin
    int unsigned k = bus_open[i];
    bus_req_t    req = bus_reqs[k];
    ilo_axi_txn  txn = bus_txns[k];
    if (!txn.accepted || req.bank != bank || req.row != bus_row[bank] || req.col != col) continue;
    if (kind == CMD_RD && !txn.write && req.col_cycle < 0) req.col_cycle = longint'(cycle);
    else if (kind == CMD_RD && txn.write && req.partial && req.merge_cycle < 0) req.merge_cycle = longint'(cycle);
    else if (kind == CMD_WR && txn.write && req.col_cycle < 0 && (!req.partial || req.merge_cycle >= 0))
      req.col_cycle = longint'(cycle);
    else continue;
    bus_reqs[k] = req;
    return;
  end

  // AXI traffic never uses row 0, where the patrol scrubber starts its walk
  if (kind == CMD_RD && bus_scrub_on && bus_row[bank] == '0) begin
    bus_scrubs.push_back('{cycle: cycle, cmd: kind, bank: bank, row: '0, col: col});
    return;
  end
  bus_stray++;
  tb_error($sformatf("PC0 %s bank %0d row 0x%04h col %0d matches no waiting request", kind.name(), bank,
                     bus_row[bank], col));
endfunction

// Longest run of cycles without a RD or WR in the column slot while a
// request waits: a read from its AR handshake to its last R beat, a write
// from its AW handshake to its WR
always @(posedge clk) begin : bus_watch
  phy_cmd_t activate;
  activate = phy_cmd[0][SLOT_ACT];
  if (activate.valid && activate.cmd == CMD_ACT) bus_row[int'(activate.bank) % NUM_BANKS] = activate.row;
  if (bus_on) begin
    bit column;
    bit waiting;
    column  = 0;
    waiting = 0;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      phy_cmd_t c;
      int       bank;
      c = phy_cmd[0][s];
      if (c.valid) begin
        bank = int'(c.bank) % NUM_BANKS;
        bus_cmds.push_back('{cycle: cycle, cmd: c.cmd, bank: bank, row: bus_row[bank], col: c.col});
        if (c.cmd == CMD_RD || c.cmd == CMD_WR) begin
          column = 1;
          bus_match(c.cmd, bank, c.col);
        end
      end
    end
    for (int i = bus_open.size() - 1; i >= 0; i--) begin
      int unsigned k;
      ilo_axi_txn  txn;
      k   = bus_open[i];
      txn = bus_txns[k];
      if (txn.write ? bus_reqs[k].col_cycle < 0 : !txn.done) begin
        if (txn.accepted) waiting = 1;
      end else if (txn.done) begin
        bus_open.delete(i);
      end
    end
    if (column || !waiting) begin
      bus_last_col = cycle;
    end else if (cycle - bus_last_col > bus_gap) begin
      bus_gap    = cycle - bus_last_col;
      bus_gap_at = bus_last_col;
    end
  end
end

// Traffic

// Some strobes low and at least one high, so that every partial write needs
// its merge read
function automatic void bus_partial_strobe(ilo_axi_txn txn);
  line_strb_t  strb = line_strb_t'(rng.next64());
  int unsigned high = rng.range(0, LINE_BYTES - 1);
  int unsigned low = (high + 1 + rng.range(0, LINE_BYTES - 2)) % LINE_BYTES;
  strb[high] = 1'b1;
  strb[low]  = 1'b0;
  txn.strb[0] = strb;
endfunction

function automatic void bus_push(bit write, bit partial);
  int unsigned     bank = bus_banks[rng.range(0, 1)];
  longint unsigned addr = sched_bank_line(bank, bus_rows[write], rng.range(0, 15)) * LINE_BYTES;
  dram_addr_t      where = stack_addr(0, addr);
  ilo_axi_txn      txn;
  bus_req_t        req;

  if (!write && bus_read_one) begin
    bank  = bus_banks[0];
    addr  = sched_bank_line(bank, bus_rows[0], int'(where.col)) * LINE_BYTES;
    where = stack_addr(0, addr);
  end
  if (write) begin
    txn = line_write(axi_id_t'(rng.range(0, 15)), addr);
    if (partial) bus_partial_strobe(txn);
  end else begin
    txn = line_read(axi_id_t'(16 + rng.range(0, 15)), addr);
  end
  req.bank        = int'(where.bank) % NUM_BANKS;
  req.row         = where.row;
  req.col         = where.col;
  req.partial     = partial;
  req.col_cycle   = -1;
  req.merge_cycle = -1;
  req.bound       = write ? bus_write_bound : bus_read_bound;
  axi[0].push(txn);
  bus_open.push_back(bus_reqs.size());
  bus_txns.push_back(txn);
  bus_reqs.push_back(req);
endfunction

// Keeps bus_read_out reads and bus_write_out writes open, one new request of
// each kind a cycle. A write counts until its B, or with bus_count_b clear
// until its WR.
task automatic bus_feeder();
  forever begin
    @(posedge clk);
    if (bus_feed_on) begin
      int unsigned reads = 0;
      int unsigned writes = 0;
      foreach (bus_open[i]) begin
        ilo_axi_txn txn = bus_txns[bus_open[i]];
        if (!txn.write && !txn.done) reads++;
        if (txn.write && (bus_count_b ? !txn.done : bus_reqs[bus_open[i]].col_cycle < 0)) writes++;
      end
      if (reads < bus_read_out) bus_push(1'b0, 1'b0);
      if (bus_feed_writes && writes < bus_write_out) bus_push(1'b1, rng.chance(bus_partial_pct));
    end
  end
endtask

task automatic bus_setup(int unsigned hi_mark, int unsigned lo_mark, int unsigned rd_age, int unsigned wr_age,
                         int unsigned drain);
  apb.write_ok(REG_SCHED0, {8'd0, 8'd32, 1'b0, 7'(lo_mark), 1'b0, 7'(hi_mark)});
  apb.write_ok(REG_SCHED1, {6'd0, 10'(wr_age), 6'd0, 10'(rd_age)});
  apb.write_ok(SCH_REG_SCHED2, 32'(drain));
  $display("WR_HI_MARK %0d WR_LO_MARK %0d RD_AGE_LIMIT %0d WR_AGE_LIMIT %0d DRAIN_LIMIT %0d", hi_mark, lo_mark,
           rd_age, wr_age, drain);
endtask

function automatic void bus_pick_banks(bit one_bank);
  if (seed == 1) begin
    bus_banks = '{17 % NUM_BANKS, 29 % NUM_BANKS};
  end else begin
    bus_banks[0] = rng.range(0, NUM_BANKS - 1);
    bus_banks[1] = (bus_banks[0] + 1 + rng.range(0, NUM_BANKS - 2)) % NUM_BANKS;
  end
  if (one_bank) bus_banks[1] = bus_banks[0];
  bus_rows[0] = rng.range(1, 16000);
  bus_rows[1] = rng.range(1, 16000);
  if (bus_rows[1] == bus_rows[0]) bus_rows[1] = bus_rows[0] + 1;
  $display("banks %0d %0d, read row %0d, write row %0d", bus_banks[0], bus_banks[1], bus_rows[0], bus_rows[1]);
endfunction

// Phases

task automatic bus_phase_start();
  bus_txns.delete();
  bus_reqs.delete();
  bus_open.delete();
  bus_cmds.delete();
  bus_scrubs.delete();
  bus_stray    = 0;
  bus_gap      = 0;
  bus_gap_at   = 0;
  bus_last_col = cycle;
  bus_on       = 1;
  axi[0].set_shape(0, 0);
  axi[0].max_reads  = 64;
  axi[0].max_writes = 64;
endtask

// Stop the traffic and let every request finish
task automatic bus_phase_finish();
  int unsigned waited = 0;
  bus_feed_on = 0;
  while (bus_open.size() != 0 && waited < 20000) begin
    @(posedge clk);
    waited++;
  end
  wait_cycles(2);
  bus_on = 0;
  if (bus_open.size() != 0) begin
    tb_error($sformatf("PC0: %0d requests not finished 20000 cycles after the traffic stopped", bus_open.size()));
    report_open();
  end
endtask

function automatic int unsigned bus_commands(cmd_e kind);
  int unsigned count = 0;
  foreach (bus_cmds[i]) if (bus_cmds[i].cmd == kind) count++;
  return count;
endfunction

function automatic void bus_dump(longint unsigned from, longint unsigned to);
  foreach (bus_cmds[i]) begin
    if (bus_cmds[i].cycle >= from && bus_cmds[i].cycle <= to)
      $display("  @%0d %-5s bank %0d row 0x%04h col %0d", bus_cmds[i].cycle, bus_cmds[i].cmd.name(), bus_cmds[i].bank,
               bus_cmds[i].row, bus_cmds[i].col);
  end
endfunction

// Reads whose RD came more than RD_AGE_LIMIT after their AR (with the 12
// cycles of the idle-read figure to reach the queue), so aged in the queue
int unsigned bus_aged = 0;

task automatic bus_phase_check(string name, longint gap_bound, int unsigned rd_age, int unsigned min_writes = 20);
  longint      read_worst = 0;
  longint      read_worst_bound = 0;
  longint      write_worst = 0;
  longint      write_worst_bound = 0;
  longint      b_worst = 0;
  int unsigned reads = 0;
  int unsigned writes = 0;
  int unsigned partials = 0;
  int unsigned late = 0;
  int unsigned missing = 0;
  int unsigned rd_cmds = bus_commands(CMD_RD);
  int unsigned wr_cmds = bus_commands(CMD_WR);

  bus_aged = 0;
  foreach (bus_reqs[k]) begin
    ilo_axi_txn txn = bus_txns[k];
    bus_req_t   req = bus_reqs[k];
    longint     answer;
    if (!txn.done || req.col_cycle < 0 || (req.partial && req.merge_cycle < 0)) begin
      missing++;
      continue;
    end
    if (txn.write) begin
      answer = req.col_cycle - longint'(txn.addr_cycle);
      writes++;
      partials += req.partial;
      if (longint'(txn.done_cycle - txn.addr_cycle) > b_worst) b_worst = longint'(txn.done_cycle - txn.addr_cycle);
      if (answer > write_worst) begin
        write_worst       = answer;
        write_worst_bound = req.bound;
      end
    end else begin
      answer = longint'(txn.done_cycle - txn.addr_cycle);
      reads++;
      if (req.col_cycle - longint'(txn.addr_cycle) > longint'(rd_age) + 12) bus_aged++;
      if (answer > read_worst) begin
        read_worst       = answer;
        read_worst_bound = req.bound;
      end
    end
    if (answer > req.bound) begin
      late++;
      if (late <= 5)
        tb_error($sformatf("PC0 %s: %s accepted at %0d answered after %0d cycles (%s at %0d), bound %0d", name,
                           txn.describe(), txn.addr_cycle, answer, txn.write ? "WR" : "RD", req.col_cycle,
                           req.bound));
    end
  end

  $display("BUS %s %s seed %0d %s: longest gap %0d cycles from %0d (bound %0d), longest read %0d (bound %0d), longest write AW to WR %0d (bound %0d), longest AW to B %0d",
           test_name, BUILD, seed, name, bus_gap, bus_gap_at, gap_bound, read_worst, read_worst_bound, write_worst,
           write_worst_bound, b_worst);
  $display("BUS %s %s seed %0d %s: %0d reads (%0d aged), %0d writes (%0d partial), RD %0d WR %0d ACT %0d PRE %0d REFPB %0d REFAB %0d",
           test_name, BUILD, seed, name, reads, bus_aged, writes, partials, rd_cmds, wr_cmds, bus_commands(CMD_ACT),
           bus_commands(CMD_PRE), bus_commands(CMD_REFPB), bus_commands(CMD_REFAB));
  $display("PC0 commands from the last column command before the longest gap:");
  bus_dump(bus_gap_at, bus_gap_at + bus_gap + 1);
  if (bus_gap > gap_bound) begin
    int unsigned shown = 0;
    $display("PC0 requests waiting through the longest gap:");
    foreach (bus_reqs[k]) begin
      ilo_axi_txn txn = bus_txns[k];
      bus_req_t   req = bus_reqs[k];
      if (!txn.accepted || txn.addr_cycle > bus_gap_at || shown >= 24) continue;
      if (txn.write ? (req.col_cycle >= 0 && req.col_cycle <= longint'(bus_gap_at)) :
                      (txn.done && txn.done_cycle <= bus_gap_at)) continue;
      shown++;
      $display("  %s bank %0d row 0x%04h col %0d%s accepted at %0d, merge RD at %0d, %s at %0d, B at %0d",
               txn.write ? "write" : "read", req.bank, req.row, req.col, req.partial ? " (partial)" : "",
               txn.addr_cycle, req.merge_cycle, txn.write ? "WR" : "RD", req.col_cycle,
               txn.write ? longint'(txn.done_cycle) : -1);
    end
  end

  require(missing == 0, $sformatf("%s: every request answered with its column commands", name));
  require(bus_stray == 0 && rd_cmds == reads + partials + bus_scrubs.size() && wr_cmds == writes,
          $sformatf("%s: one RD per read, partial write and scrub, one WR per write", name));
  require(reads >= 100 && writes >= min_writes, $sformatf("%s: reads and writes both flow", name));
  require(bus_gap <= gap_bound,
          $sformatf("%s: no run of more than %0d cycles without a column command while a request waits", name,
                    gap_bound));
  require(late == 0, $sformatf("%s: every request answered within its bound", name));
endtask

task automatic bus_run(string name, int unsigned cycles, longint gap_bound, int unsigned rd_age);
  bus_phase_start();
  bus_feed_on = 1;
  wait_cycles(cycles);
  bus_phase_finish();
  bus_phase_check(name, gap_bound, rd_age);
endtask

// Phase length from +BUS_CYCLES, for longer runs by hand
function automatic int unsigned bus_cycles(int unsigned cycles);
  int unsigned value;
  if ($value$plusargs("BUS_CYCLES=%d", value)) return value;
  return cycles;
endfunction

// Reads of one row of two banks against writes of another row of the same
// banks, a drain from four queued writes to none, and a drain limit of 47.
// Seed 1 takes banks 17 and 29 (1 and 13 on the small build) and the reset
// age limits, other seeds draw banks, age limits and partial writes.
task automatic test_bus_read_write();
  timing_cfg_t timing = test_timing();
  longint      gap = bus_gap_bound(timing, 1'b0);
  int unsigned drain = 47;
  int unsigned rd_age = 256;
  int unsigned wr_age = 512;

  bus_pick_banks(1'b0);
  bus_partial_pct = 0;
  if (seed > 1) begin
    rd_age = rng.range(16, 300);
    wr_age = rng.range(16, 600);
    bus_partial_pct = rng.chance(50) ? 20 : 0;
  end
  wait_init();
  bus_setup(4, 0, rd_age, wr_age, drain);
  bus_read_out    = 6;
  bus_write_out   = 24;
  bus_count_b     = 1;
  bus_feed_writes = 1;
  bus_read_bound  = bus_read_limit(timing, drain, bus_read_out, gap);
  bus_write_bound = bus_write_limit(timing, drain, WR_ENTRIES + bus_write_out, bus_partial_pct != 0 ? 2 : 1, wr_age,
                                    gap);
  bus_run("reads against writes", bus_cycles(20000), gap, rd_age);
  cov_bus_read_write: cover (tb_errors == 0);
endtask

// A long drain from a high mark while reads of another row of the same banks
// age. First with a drain limit, then with the limit off, where a read may
// wait for the low mark and must be answered once the drain has reached it:
// the drain overshoots by the writes picked in four cycles, the turn's first
// read follows within one gap, the reads ahead take t_ccd_l each, and one
// more gap covers a refresh of the other bank.
longint unsigned bus_push_cycle[$];
longint unsigned bus_low_cycle[$];

task automatic test_bus_aged_reads();
  timing_cfg_t timing = test_timing();
  longint      gap = bus_gap_bound(timing, 1'b0);
  int unsigned hi_mark = NUM_PC == 1 ? 14 : 40;
  int unsigned lo_mark = NUM_PC == 1 ? 4 : 8;
  int unsigned rd_age = seed == 1 ? 8 : rng.range(1, 32);
  int unsigned drain = seed == 1 ? 47 : rng.range(16, 96);
  longint      after;
  int unsigned batch_most = 0;

  bus_pick_banks(1'b0);
  wait_init();

  // Drain limit on, writes kept coming
  bus_setup(hi_mark, lo_mark, rd_age, 1023, drain);
  bus_partial_pct = 0;
  bus_read_out    = 4;
  bus_write_out   = 24;
  bus_count_b     = 1;
  bus_feed_writes = 1;
  bus_read_bound  = bus_read_limit(timing, drain, bus_read_out, gap);
  bus_write_bound = bus_write_limit(timing, drain, WR_ENTRIES + bus_write_out, 1, 1023, gap);
  bus_run("aged reads, drain limit", bus_cycles(15000), gap, rd_age);
  require(bus_aged >= 10, "reads aged while drains ran");

  // Drain limit off, batches of writes past the high mark
  bus_setup(hi_mark, lo_mark, rd_age, 1023, 0);
  after = 12 + longint'(timing.t_rcd) + longint'(timing.rl) + 2 * gap +
          longint'(bus_read_out + 4) * longint'(timing.t_ccd_l);
  bus_read_bound  = 0;
  bus_write_bound = bus_write_limit(timing, 0, WR_ENTRIES + hi_mark + 12, 1, 1023, gap);
  bus_feed_writes = 0;
  bus_push_cycle.delete();
  bus_low_cycle.delete();
  bus_phase_start();
  bus_feed_on = 1;
  wait_cycles(200);
  for (int round = 0; round < 8; round++) begin
    int unsigned batch = hi_mark + rng.range(4, 12);
    int unsigned waited = 0;
    bit          low = 0;
    if (batch > batch_most) batch_most = batch;
    bus_push_cycle.push_back(cycle);
    for (int i = 0; i < batch; i++) bus_push(1'b1, 1'b0);
    while (!low && waited < 20000) begin
      int unsigned left = 0;
      bit          all_b = 1;
      @(posedge clk);
      waited++;
      foreach (bus_reqs[k]) begin
        if (!bus_txns[k].write) continue;
        if (!bus_txns[k].done) all_b = 0;
        if (bus_reqs[k].col_cycle < 0) left++;
      end
      low = all_b && left <= lo_mark;
    end
    bus_low_cycle.push_back(cycle);
    $display("round %0d: %0d writes at %0d, count at the low mark by %0d", round, batch, bus_push_cycle[round], cycle);
    require(low, "the drain reaches the low mark");
    wait_cycles(int'(after) + 100);
  end
  bus_phase_finish();

  // Deadline of each read: its own bound, moved to the low mark of any drain
  // that may have started before it was answered
  begin
    int unsigned waited_reads = 0;
    foreach (bus_reqs[k]) begin
      bus_req_t req;
      longint   start;
      longint   deadline;
      if (bus_txns[k].write) continue;
      start    = longint'(bus_txns[k].addr_cycle);
      deadline = start + after;
      foreach (bus_push_cycle[r]) begin
        if (longint'(bus_push_cycle[r]) <= deadline && longint'(bus_low_cycle[r]) >= start) begin
          if (longint'(bus_low_cycle[r]) + after > deadline) deadline = longint'(bus_low_cycle[r]) + after;
          waited_reads++;
        end
      end
      req       = bus_reqs[k];
      req.bound = deadline - start;
      bus_reqs[k] = req;
    end
    $display("reads that met a drain without a limit: %0d, bound %0d cycles after the low mark", waited_reads, after);
    require(waited_reads >= 4, "reads waited for drains without a limit");
  end
  bus_phase_check("drain limit off", gap, rd_age);
  cov_bus_aged_reads: cover (tb_errors == 0);
endtask

// Drain limits of 1 and 2 against t_rtw 6: every drain still issues its
// first write, so writes keep flowing. Odd seeds start drains at four queued
// writes, even seeds leave the reset marks, let the writes age after 64
// cycles and make half of them partial.
task automatic test_bus_drain_tiny();
  timing_cfg_t timing = test_timing();
  longint      gap = bus_gap_bound(timing, 1'b0);
  int unsigned limits[2] = '{1, 2};
  int unsigned wr_age = seed % 2 == 1 ? 512 : 64;

  if (seed % 2 == 0) limits = '{2, 1};
  bus_pick_banks(1'b0);
  wait_init();
  foreach (limits[i]) begin
    if (seed % 2 == 1) bus_setup(4, 0, 256, wr_age, limits[i]);
    else bus_setup(WR_HI_MARK, NUM_PC == 1 ? 6 : 16, 256, wr_age, limits[i]);
    bus_partial_pct = seed % 2 == 1 ? 0 : 50;
    bus_read_out    = 6;
    bus_write_out   = 6;
    bus_count_b     = 0;
    bus_feed_writes = 1;
    bus_read_bound  = bus_read_limit(timing, limits[i], bus_read_out, gap);
    bus_write_bound = bus_write_limit(timing, limits[i], bus_write_out, bus_partial_pct != 0 ? 2 : 1, wr_age, gap);
    bus_run($sformatf("DRAIN_LIMIT %0d", limits[i]), bus_cycles(10000), gap, 256);
  end
  cov_bus_drain_tiny: cover (tb_errors == 0);
endtask

// All-bank refresh with reads and writes (some partial) on two banks. A
// REFAB holds every bank for t_rfc_ab, so that takes the place of the
// per-bank refresh in the gap bound. A short postponement limit makes the
// refreshes come during the traffic. Even seeds keep the reads on the first
// bank, so that a read turn often has to open a row while the writes hold
// the other bank open.
task automatic test_bus_refab();
  timing_cfg_t timing = test_timing();
  longint      gap = bus_gap_bound(timing, 1'b1);
  int unsigned postpone = seed == 1 ? 1 : seed == 2 ? 3 : rng.range(1, 3);
  int unsigned drain = seed == 1 ? 47 : rng.range(16, 96);
  int unsigned refab_before;
  int unsigned refpb_before;

  bus_pick_banks(1'b0);
  apb.write_ok(REG_CTRL, ctrl_word(1'b1, 1'b0, postpone));
  for (int p = 0; p < NUM_PC; p++) stack_setup(p, timing, postpone);
  wait_init();
  apb.write_ok(REG_CTRL, ctrl_word(1'b0, 1'b0, postpone));
  write_quiesced(REG_CTRL, ctrl_word(1'b0, 1'b1, postpone));
  apb.write_ok(REG_CTRL, ctrl_word(1'b1, 1'b1, postpone));
  $display("REF_MODE all-bank, REF_POSTPONE %0d", postpone);

  if (seed % 2 == 1) bus_setup(4, 0, 256, 512, drain);
  else bus_setup(WR_HI_MARK, NUM_PC == 1 ? 6 : 16, 256, 512, drain);
  bus_partial_pct = 20;
  bus_read_one    = seed % 2 == 0;
  bus_read_out    = 6;
  bus_write_out   = 16;
  bus_count_b     = 1;
  bus_feed_writes = 1;
  bus_read_bound  = bus_read_limit(timing, drain, bus_read_out, gap);
  bus_write_bound = bus_write_limit(timing, drain, WR_ENTRIES + bus_write_out, 2, 512, gap);
  refab_before    = commands(0, CMD_REFAB);
  refpb_before    = commands(0, CMD_REFPB);
  bus_run("all-bank refresh", bus_cycles(8 * int'(timing.t_refi) + 400), gap, 256);
  require(commands(0, CMD_REFAB) - refab_before >= 2, "all-bank refreshes during the traffic");
  require(commands(0, CMD_REFPB) == refpb_before, "no per-bank refresh in all-bank mode");
  cov_bus_refab: cover (tb_errors == 0);
endtask

// Partial writes of one row and reads of another row of one bank. Merge
// reads belong to the drains, so every drain and turn changes the row.
task automatic test_bus_merge();
  timing_cfg_t timing = test_timing();
  longint      gap = bus_gap_bound(timing, 1'b0);
  int unsigned drain = seed == 1 ? 47 : rng.range(16, 96);
  int unsigned rd_age = seed == 1 ? 256 : rng.range(8, 300);
  int unsigned wr_age = seed == 1 ? 512 : rng.range(16, 600);

  bus_pick_banks(1'b1);
  wait_init();
  if (seed % 2 == 1) bus_setup(4, 0, rd_age, wr_age, drain);
  else bus_setup(WR_HI_MARK, NUM_PC == 1 ? 6 : 16, rd_age, wr_age, drain);
  bus_partial_pct = 100;
  bus_read_out    = 6;
  bus_write_out   = 16;
  bus_count_b     = 1;
  bus_feed_writes = 1;
  bus_read_bound  = bus_read_limit(timing, drain, bus_read_out, gap);
  bus_write_bound = bus_write_limit(timing, drain, WR_ENTRIES + bus_write_out, 2, wr_age, gap);
  bus_run("partial writes against reads", bus_cycles(30000), gap, rd_age);
  cov_bus_merge: cover (tb_errors == 0);
endtask

// One write at a time, half of them partial, against a read stream that
// keeps reads ready in the queue, so that only the write age limit can
// start a drain. Then the patrol scrubber against the same stream: a scrub
// takes a write entry and a merge read, so it waits like a partial write.
longint unsigned bus_scrub_seen[longint unsigned];
bit              bus_poll_on = 0;
bit              bus_poll_done = 0;

task automatic bus_scrub_poll();
  longint unsigned last = 0;
  bit              any = 0;
  bus_poll_done = 0;
  while (bus_poll_on) begin
    longint unsigned pos;
    bit              valid;
    scrub_position(0, pos, valid);
    if (valid && (!any || pos != last)) begin
      for (longint unsigned line = any ? last + 1 : 0; line <= pos; line++)
        if (!bus_scrub_seen.exists(line)) bus_scrub_seen[line] = cycle;
      last = pos;
      any  = 1;
    end
  end
  bus_poll_done = 1;
endtask

task automatic test_bus_lone_write();
  timing_cfg_t timing = test_timing();
  longint      gap = bus_gap_bound(timing, 1'b0);
  int unsigned wr_age = seed == 1 ? 64 : rng.range(16, 200);
  int unsigned drain = seed == 1 ? 32 : rng.range(16, 64);
  int unsigned interval = seed == 1 ? 128 : rng.range(64, 256);
  longint      scrub_bound;
  longint      scrub_worst = 0;
  int unsigned scrub_late = 0;
  int unsigned scrub_reads;

  bus_pick_banks(1'b1);
  wait_init();
  bus_setup(WR_HI_MARK, NUM_PC == 1 ? 6 : 16, 256, wr_age, drain);
  bus_partial_pct = 50;
  bus_read_out    = NUM_PC == 1 ? 24 : 48;
  bus_write_out   = 1;
  bus_count_b     = 0;
  bus_feed_writes = 1;
  bus_read_bound  = bus_read_limit(timing, drain, bus_read_out, gap);
  bus_write_bound = bus_write_limit(timing, drain, 1, 2, wr_age, gap);
  bus_run("lone writes against a read stream", bus_cycles(12000), gap, 256);

  // Scrubs against the read stream
  scrub_bound = bus_write_limit(timing, drain, 1, 2, wr_age, gap);
  bus_feed_writes = 0;
  bus_scrub_seen.delete();
  bus_phase_start();
  bus_scrub_on = 1;
  bus_feed_on  = 1;
  wait_cycles(200);
  scrub_setup(1'b1, interval);
  bus_poll_on = 1;
  fork
    bus_scrub_poll();
  join_none
  wait_cycles(bus_cycles(12000));

  // The poller owns the APB master until it stops
  bus_poll_on = 0;
  wait (bus_poll_done);
  scrub_setup(1'b0, interval);
  begin
    longint unsigned pos;
    bit              valid;
    scrub_position(0, pos, valid);
    if (valid) for (longint unsigned line = 0; line <= pos; line++)
      if (!bus_scrub_seen.exists(line)) bus_scrub_seen[line] = cycle;
  end
  bus_feed_on = 0;
  for (int waited = 0; waited < 4 * scrub_bound && bus_scrubs.size() < bus_scrub_seen.size(); waited++)
    @(posedge clk);
  bus_phase_finish();
  bus_scrub_on = 0;
  scrub_reads = bus_scrubs.size();
  foreach (bus_scrubs[i]) begin
    longint unsigned line = sched_bank_line(bus_scrubs[i].bank, 0, int'(bus_scrubs[i].col));
    longint          wait_time;
    if (!bus_scrub_seen.exists(line)) continue;
    wait_time = longint'(bus_scrubs[i].cycle) - longint'(bus_scrub_seen[line]);
    if (wait_time > scrub_worst) scrub_worst = wait_time;
    if (wait_time > scrub_bound) begin
      scrub_late++;
      if (scrub_late <= 5)
        tb_error($sformatf("PC0: scrub read of line %0d on the PHY %0d cycles after SCRUB_POS showed it, bound %0d",
                           line, wait_time, scrub_bound));
    end
  end
  bus_phase_check($sformatf("scrubs every %0d cycles against a read stream", interval), gap, 256, 0);
  $display("BUS %s %s seed %0d scrubs: %0d taken, %0d reads, longest SCRUB_POS to RD %0d (bound %0d)", test_name,
           BUILD, seed, bus_scrub_seen.size(), scrub_reads, scrub_worst, scrub_bound);
  require(bus_scrub_seen.size() >= bus_cycles(12000) / interval / 2, "the scrubber takes requests under the read stream");
  require(scrub_reads == bus_scrub_seen.size(), "one scrub read per request taken");
  require(scrub_late == 0, "every scrub read within its bound");
endtask

// Reads of one row of one bank and nothing else, so the bank stays open on
// row hits while its refreshes fall due. Once the bank must close for an
// urgent refresh, the reads wait for that refresh and may then open the row
// again: refreshes the bank may still postpone give no reason to keep them
// waiting. The run lasts REF_POSTPONE + 2 refresh intervals, so the limit is
// reached. Seed 1 keeps the reset REF_POSTPONE of 8.
task automatic test_bus_hit_stream();
  timing_cfg_t timing = test_timing();
  longint      gap = bus_gap_bound(timing, 1'b0);
  int unsigned postpone = seed == 1 ? 8 : seed == 2 ? rng.range(2, 4) : rng.range(1, 8);
  int unsigned cycles = (postpone + 2) * int'(timing.t_refi) + 400;
  int unsigned refreshes = 0;

  bus_pick_banks(1'b1);
  apb.write_ok(REG_CTRL, ctrl_word(1'b1, 1'b0, postpone));
  for (int p = 0; p < NUM_PC; p++) stack_setup(p, timing, postpone);
  wait_init();
  $display("REF_POSTPONE %0d, %0d cycles", postpone, cycles);
  bus_setup(WR_HI_MARK, NUM_PC == 1 ? 6 : 16, 256, 512, 256);
  bus_partial_pct = 0;
  bus_read_out    = NUM_PC == 1 ? 24 : 48;
  bus_write_out   = 0;
  bus_feed_writes = 0;
  bus_read_bound  = bus_read_limit(timing, 256, bus_read_out, gap);
  bus_write_bound = 0;
  bus_phase_start();
  bus_feed_on = 1;
  wait_cycles(bus_cycles(cycles));
  bus_phase_finish();
  foreach (bus_cmds[i]) if (bus_cmds[i].cmd == CMD_REFPB && bus_cmds[i].bank == int'(bus_banks[0])) refreshes++;
  bus_phase_check("row hits of one bank", gap, 256, 0);
  $display("BUS %s %s seed %0d: %0d REFPB to bank %0d in %0d cycles", test_name, BUILD, seed, refreshes,
           bus_banks[0], bus_cycles(cycles));
  require(refreshes + postpone + 1 >= bus_cycles(cycles) / int'(timing.t_refi), "the bank of the reads is refreshed");
endtask

initial begin : bus_traffic
  wait (test_go);
  if (test_name.substr(0, 3) == "bus_") bus_feeder();
end

`ILO_TEST("bus_read_write", test_bus_read_write())
`ILO_TEST("bus_aged_reads", test_bus_aged_reads())
`ILO_TEST("bus_drain_tiny", test_bus_drain_tiny())
`ILO_TEST("bus_refab", test_bus_refab())
`ILO_TEST("bus_merge", test_bus_merge())
`ILO_TEST("bus_lone_write", test_bus_lone_write())
`ILO_TEST("bus_hit_stream", test_bus_hit_stream())
