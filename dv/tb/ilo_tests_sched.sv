// Top-level tests: scheduler limits, long write latency and the dead-pin register

localparam logic [APB_ADDR_W-1:0] SCH_REG_SCHED2 = 12'h048;
localparam int unsigned SCH_ROW_LSB = 8 + $clog2(NUM_SID);

// Line address of a bank, row and column on stack ID 0 with the hash off
function automatic longint unsigned sched_line(int unsigned bank_group, int unsigned bank, int unsigned row,
                                               int unsigned column);
  return (longint'(row) << SCH_ROW_LSB) | (longint'(bank) << 6) | (longint'(column) << 2) | longint'(bank_group);
endfunction

// Program a timing set while quiesced and give it to both stacks. The stack
// model refuses a WPE_LAT at or below WL, although the controller allows it.
// No write fails parity in these tests, so the stack never raises phy_wpe_i
// and we give it WL + 1 instead.
task automatic sched_program(timing_cfg_t timing);
  timing_cfg_t stack_timing = timing;
  logic [APB_ADDR_W-1:0] regs[7] = '{REG_TIMING0, REG_TIMING1, REG_TIMING2, REG_TIMING3, REG_TIMING4,
                                     REG_TIMING5, REG_LATENCY};
  logic [31:0] value;
  apb.write_ok(REG_CTRL, ctrl_word(1'b0, 1'b0, 8));
  wait_idle();
  foreach (regs[i]) write_quiesced(regs[i], timing_word(timing, i));
  if (stack_timing.wpe_lat <= stack_timing.wl) stack_timing.wpe_lat = stack_timing.wl + 1;
  for (int p = 0; p < NUM_PC; p++) stack_setup(p, stack_timing, 8);
  foreach (regs[i]) begin
    apb.read_ok(regs[i], value);
    require(value == timing_word(timing, i), $sformatf("timing register 0x%03h reads back", regs[i]));
  end
  apb.write_ok(REG_CTRL, ctrl_word(1'b1, 1'b0, 8));
endtask

// Open bursts answered within a bound, checked every cycle. A burst past
// the bound ends the test at once, so that a starved request shows as a
// FAIL line long before the watchdog.
ilo_axi_txn  sched_watch_list[NUM_PC][$];
int unsigned sched_watch_bound = 0;

always @(posedge clk) begin : sched_watch
  if (sched_watch_bound != 0 && !finished) begin
    for (int p = 0; p < NUM_PC; p++) begin
      for (int i = sched_watch_list[p].size() - 1; i >= 0; i--) begin
        ilo_axi_txn txn;
        txn = sched_watch_list[p][i];
        if (txn.done) sched_watch_list[p].delete(i);
        else if (txn.accepted && cycle - txn.addr_cycle > sched_watch_bound) begin
          tb_error($sformatf("PC%0d: %s accepted at %0d not answered within %0d cycles", p, txn.describe(),
                             txn.addr_cycle, sched_watch_bound));
          report_open();
          test_end(1);
        end
      end
    end
  end
end

// Long write latency

// A write's data leaves the buffer WL cycles after its WR, long after the
// entry could be confirmed when ALERT_LAT and WPE_LAT are short. 400
// requests on 8 lines keep the buffer entries turning over, and the stack
// must end with the last write of every line, encoded as written.
line_data_t  sched_last[NUM_PC][8];
int unsigned sched_running = 0;

task automatic long_wl_traffic(int unsigned pc, longint unsigned base);
  ilo_axi_txn  open[$];
  bit          written[8];
  int unsigned writes = 0;

  foreach (written[i]) written[i] = 0;
  for (int unsigned n = 0; n < 400; n++) begin
    int unsigned     slot = rng.range(0, 7);
    longint unsigned addr = (base + slot) * LINE_BYTES;
    ilo_axi_txn      txn;

    while (open.size() >= 24) begin
      @(posedge clk);
      for (int i = open.size() - 1; i >= 0; i--) if (open[i].done) open.delete(i);
    end
    if (rng.chance(80)) begin
      txn = line_write(axi_id_t'(rng.range(0, 15)), addr);
      sched_last[pc][slot] = txn.data[0];
      written[slot] = 1;
      writes++;
    end else begin
      txn = line_read(axi_id_t'(16 + rng.range(0, 15)), addr);
    end
    axi[pc].push(txn);
    open.push_back(txn);
    if (rng.chance(30)) wait_cycles(rng.range(1, 3));
  end
  while (open.size() != 0) begin
    @(posedge clk);
    for (int i = open.size() - 1; i >= 0; i--) if (open[i].done) open.delete(i);
  end

  // Lines never written keep what the stack held before
  foreach (written[i]) begin
    check_t check;
    if (!written[i]) void'(stack_peek(pc, base + i, sched_last[pc][i], check));
  end
  require(writes > 250, "most of the 400 requests are writes");
  sched_running--;
endtask

// Wait until the PC reports idle (STATUS.IDLE), then for the last write data
task automatic sched_wait_pc_idle(int unsigned pc);
  logic [31:0] status;
  for (int tries = 0; tries < 500; tries++) begin
    apb.read_ok(REG_STATUS, status);
    if (status[16+pc]) break;
    wait_cycles(8);
  end
  require(status[16+pc], "STATUS.IDLE of the PC sets");
  wait_cycles(40);
endtask

task automatic long_wl_check(int unsigned pc, longint unsigned base);
  sched_wait_pc_idle(pc);
  for (int unsigned i = 0; i < 8; i++) begin
    line_data_t data;
    check_t     check;
    line_data_t expect_data = sched_last[pc][i];
    check_t     expect_check = '0;
    ilo_axi_txn rd;
    ilo_rs_ref::encode(expect_data, expect_check);
    void'(stack_peek(pc, base + i, data, check));
    if (data != sched_last[pc][i] || check != expect_check)
      tb_error($sformatf("PC%0d: line 0x%0h in the stack is not its last write (data %s, check bits %s)", pc,
                         base + i, data == sched_last[pc][i] ? "match" : "differ", check == expect_check ? "match" : "differ"));
    rd = line_read(axi_id_t'(40 + i), (base + i) * LINE_BYTES);
    axi[pc].push(rd);
  end
  wait_idle();
endtask

task automatic test_long_wl();
  timing_cfg_t timing = test_timing();
  int unsigned wl[2];
  int unsigned alert_lat[2];
  int unsigned wpe_lat[2];

  // One set from the seed, then the set of the reported failure
  wl[0]        = rng.range(20, 31);
  alert_lat[0] = rng.range(1, 6);
  wpe_lat[0]   = rng.range(1, 6);
  wl[1]        = 21;
  alert_lat[1] = 4;
  wpe_lat[1]   = 3;

  wait_init();
  for (int round = 0; round < 2; round++) begin
    longint unsigned base[NUM_PC];

    timing.wl        = lat_t'(wl[round]);
    timing.alert_lat = lat_t'(alert_lat[round]);
    timing.wpe_lat   = lat_t'(wpe_lat[round]);
    $display("round %0d: WL %0d ALERT_LAT %0d WPE_LAT %0d", round, wl[round], alert_lat[round], wpe_lat[round]);
    sched_program(timing);

    for (int p = 0; p < NUM_PC; p++) begin
      base[p] = sched_line(0, rng.range(0, 3), rng.range(256, 4095), rng.range(0, 7) * 2) & ~longint'(7);
      axi[p].set_shape(rng.range(0, 10), rng.range(0, 10));
    end
    sched_running = NUM_PC;
    for (int p = 0; p < NUM_PC; p++) begin
      automatic int unsigned   pc = p;
      automatic longint unsigned start = base[p];
      fork
        long_wl_traffic(pc, start);
      join_none
    end
    wait (sched_running == 0);
    for (int p = 0; p < NUM_PC; p++) long_wl_check(p, base[p]);
  end
  cov_long_wl: cover (tb_errors == 0);
endtask

// Short t_ras

// t_ras below t_rcd is legal. Reads and writes meet on a few rows of a few
// banks with low age limits, so aged entries to different rows of one bank
// compete for it. Every burst must be answered within the bound.
localparam int unsigned SCH_TRAS_REQUESTS = 1500;
int unsigned sched_banks[3];
int unsigned sched_rows[4];

task automatic tras_short_traffic(int unsigned pc);
  ilo_axi_txn open[$];
  for (int unsigned n = 0; n < SCH_TRAS_REQUESTS; n++) begin
    int unsigned     bank = sched_banks[rng.range(0, 2)];
    longint unsigned line = sched_line(bank % 4, bank / 4, sched_rows[rng.range(0, 3)], rng.range(0, 15));
    ilo_axi_txn      txn;
    while (open.size() >= 32) begin
      @(posedge clk);
      for (int i = open.size() - 1; i >= 0; i--) if (open[i].done) open.delete(i);
    end
    if (rng.chance(50)) txn = line_write(axi_id_t'(rng.range(0, 31)), line * LINE_BYTES);
    else txn = line_read(axi_id_t'(32 + rng.range(0, 31)), line * LINE_BYTES);
    axi[pc].push(txn);
    open.push_back(txn);
    sched_watch_list[pc].push_back(txn);
    if (rng.chance(20)) wait_cycles(rng.range(1, 8));
  end
  sched_running--;
endtask

task automatic test_tras_short();
  localparam int unsigned BOUND = 3000;
  timing_cfg_t timing = test_timing();
  int unsigned rd_age = seed == 1 ? 32 : rng.range(8, 64);
  int unsigned wr_age = seed == 1 ? 32 : rng.range(8, 64);

  timing.t_rcd = timer_t'(seed == 1 ? 9 : rng.range(8, 16));
  timing.t_ras = timer_t'(seed == 1 ? 2 : rng.range(1, 3));
  foreach (sched_banks[i]) sched_banks[i] = rng.range(0, 15);
  foreach (sched_rows[i]) sched_rows[i] = rng.range(1, 4095);
  $display("t_rcd %0d t_ras %0d RD_AGE_LIMIT %0d WR_AGE_LIMIT %0d banks %0d %0d %0d", timing.t_rcd, timing.t_ras,
           rd_age, wr_age, sched_banks[0], sched_banks[1], sched_banks[2]);

  wait_init();
  sched_program(timing);
  apb.write_ok(REG_SCHED1, {6'd0, 10'(wr_age), 6'd0, 10'(rd_age)});
  sched_watch_bound = BOUND;

  sched_running = NUM_PC;
  for (int p = 0; p < NUM_PC; p++) begin
    automatic int unsigned pc = p;
    axi[pc].set_shape(rng.range(0, 10), rng.range(0, 10));
    fork
      tras_short_traffic(pc);
    join_none
  end
  wait (sched_running == 0);
  wait_idle();
  for (int p = 0; p < NUM_PC; p++) begin
    $display("PC%0d: %0d reads and %0d writes done, ACT %0d PRE %0d", p, sb[p].reads_done, sb[p].writes_done,
             commands(p, CMD_ACT), commands(p, CMD_PRE));
    require(sb[p].reads_done + sb[p].writes_done == SCH_TRAS_REQUESTS, "every request answered");
  end
  sched_watch_bound = 0;
  cov_tras_short: cover (tb_errors == 0);
endtask

// Dead-pin register

// A line that reads with an error on pin `pin` of codeword 0 while the pin
// sits at `level`, so every try of its read is a pin read of that level
task automatic sched_pin_lines(int unsigned pc, longint unsigned addr[$], int unsigned pin, bit level);
  int unsigned target = commands(pc, CMD_WR) + addr.size();
  foreach (addr[i]) axi[pc].push(pin_line_write(1, addr[i], pin, level, 8'h01));
  wait_idle();
  wait_written(pc, target, 2000);
  wait_cycles(40);
endtask

// A write of THRESHOLD alone (pstrb 0x8) rewrites the mark unchanged, which
// neither sets nor clears it, so the run of 8 survives and the next pin read
// marks the pin under the lowered threshold
task automatic test_dead_pin_threshold();
  wait_init();
  for (int p = 0; p < NUM_PC; p++) begin
    int unsigned       pin = rng.range(0, RS_K - 1);
    bit                level = rng.chance(50);
    int unsigned       threshold = rng.range(5, 8);
    longint unsigned   base = 64'h0A00_0000 + 64'h1000 * rng.range(0, 1023);
    longint unsigned   addr[$];
    ilo_dead_pin_reg_t mark;
    ilo_axi_txn        rd;
    logic [31:0]       value;
    bit                slverr;

    for (int i = 0; i < 3; i++) addr.push_back(base + 64'h40 * (4 * i + 1));
    dead_pin_write(p, 1'b0, 0, 1'b0, 20);
    sched_pin_lines(p, addr, pin, level);
    apb.write_ok(errlog_reg(p, DERR_PC_INT_STATUS), 32'hFFFF_FFFF);
    errlog_clear(p);
    stick_pin(p, pin, level);
    $display("PC%0d: pin %0d stuck at %0d on the link, THRESHOLD 20 then %0d", p, pin, level, threshold);

    // Two reads of four tries each: a run of 8
    for (int i = 0; i < 2; i++) read_alone(p, axi_id_t'(2 + i), addr[i], rd);
    begin
      ilo_errlog_t log;
      errlog_read(p, log);
      require(log.link_retry == 6 && log.link_exhausted == 2, "two reads of four tries each");
    end
    dead_pin_read(p, mark);
    require(!mark.valid && mark.threshold == 20, "no mark after a run of 8 under THRESHOLD 20");

    apb.write_strb(errlog_reg(p, DERR_DEAD_PIN), dead_pin_word(1'b0, 0, 1'b0, threshold), 4'b1000, slverr);
    require(!slverr, "THRESHOLD-only write accepted");
    sb[p].dead_threshold = threshold;
    dead_pin_read(p, mark);
    require(!mark.valid && mark.threshold == threshold, "THRESHOLD written, mark unchanged");

    read_alone(p, 4, addr[2], rd);
    dead_pin_read(p, mark);
    apb.read_ok(errlog_reg(p, DERR_PC_INT_STATUS), value);
    $display("PC%0d: after the third read DEAD_PIN valid %0d pin %0d level %0d threshold %0d, PC_INT_STATUS 0x%03h",
             p, mark.valid, mark.pin, mark.level, mark.threshold, value);
    require(mark.valid && mark.pin == pin && mark.level == level && mark.threshold == threshold,
            "the run of 8 marks the pin on its next pin read under the lowered THRESHOLD");
    require(value[PC_INT_DEAD_PIN], "PC_INT_STATUS.DEAD_PIN set by the hardware mark");
    cov_dead_pin_threshold: cover (mark.valid && value[PC_INT_DEAD_PIN]);

    unstick_pin(p, pin);
    dead_pin_write(p, 1'b0, 0, 1'b0, 8);
  end
endtask

// Read data and APB access phases of DEAD_PIN, by cycle
longint unsigned sched_rdata_cycle[NUM_PC];
longint unsigned sched_dp_write_cycle = 0;
longint unsigned sched_dp_read_setup = 0;
bit              sched_rdata_seen[NUM_PC];

always @(posedge clk) begin : sched_dead_pin_watch
  apb_req_t req;
  req = u_apb_if.req;
  for (int p = 0; p < NUM_PC; p++) begin
    if (phy_rdata[p].valid) begin
      sched_rdata_cycle[p] = cycle;
      sched_rdata_seen[p]  = 1;
    end
  end
  if (req.psel && req.penable && req.pwrite && req.paddr[6:0] == DERR_DEAD_PIN[6:0] && req.paddr >= REG_PC_BASE)
    sched_dp_write_cycle = cycle;
  if (req.psel && !req.penable && !req.pwrite && req.paddr[6:0] == DERR_DEAD_PIN[6:0] && req.paddr >= REG_PC_BASE)
    sched_dp_read_setup = cycle;
end

// One read corrected on `pin` alone with good parity, a pin read that
// completes a run of one. An APB access of DEAD_PIN (a write of `word`, or
// a read when `write` is clear) starts `offset` cycles after the read data
// is on the PHY. Returns the cycle of the access phase (write) or of the
// setup phase (read), relative to the read data.
task automatic sched_pin_race(int unsigned pc, longint unsigned addr, int unsigned pin, bit write,
                              logic [31:0] word, int unsigned offset, output int relative,
                              output logic [31:0] read_value);
  line_data_t flip = '0;
  ilo_axi_txn rd;
  bit         slverr;
  logic [31:0] unused;

  // Clear the mark (which restarts the run) and the interrupt
  apb.write_ok(errlog_reg(pc, DERR_DEAD_PIN), dead_pin_word(1'b0, 0, 1'b0, 1));
  apb.write_ok(errlog_reg(pc, DERR_PC_INT_STATUS), 32'(1) << PC_INT_DEAD_PIN);
  wait_cycles(4);

  // The stored symbol is level ^ 0x01, so the flip brings it to the level
  flip[8*pin+:8] = 8'h01;
  if (pc == 0) u_stack0.link_error_mask(flip, '0, 1'b0);
  else u_stack1.link_error_mask(flip, '0, 1'b0);
  sched_rdata_seen[pc] = 0;
  rd = line_read(7, addr);
  axi[pc].push(rd);
  wait (sched_rdata_seen[pc]);
  repeat (offset) @(posedge clk);
  if (write) apb.transfer(1'b1, errlog_reg(pc, DERR_DEAD_PIN), word, 4'hF, unused, slverr);
  else apb.transfer(1'b0, errlog_reg(pc, DERR_DEAD_PIN), '0, 4'h0, read_value, slverr);
  if (slverr) tb_error("DEAD_PIN access answered PSLVERR");
  relative = write ? int'(sched_dp_write_cycle - sched_rdata_cycle[pc]) :
                     int'(sched_dp_read_setup - sched_rdata_cycle[pc]);
  wait_done(rd, 2000, "pin read");
  wait_cycles(30);
endtask

// A software mark written around the cycle in which a run of one completes.
// A read shows the state the register held in its setup cycle, so a run that
// completes in cycle X shows from reads set up in X + 1 on, and a write whose
// access phase is in X meets the run in its cycle: the write decides and no
// interrupt is raised. An earlier write keeps the run from counting, a later
// one replaces the hardware mark after its interrupt.
task automatic test_dead_pin_write_race();
  wait_init();
  for (int p = 0; p < NUM_PC; p++) begin
    int unsigned       pin = rng.range(0, RS_K - 1);
    bit                level = rng.chance(50);
    int unsigned       other = (pin + 1 + rng.range(0, NUM_PINS - 2)) % NUM_PINS;
    bit                other_level = rng.chance(50);
    longint unsigned   addr = 64'h0B00_0000 + 64'h40 * rng.range(0, 65535);
    longint unsigned   one[$] = '{addr};
    logic [31:0]       word = dead_pin_word(1'b1, other, other_level, 1);
    int                first_shown = -1;
    int                earliest = -1;
    int                relative;
    logic [31:0]       value;
    int unsigned       early = 0;
    int unsigned       boundary = 0;
    int unsigned       late = 0;

    sched_pin_lines(p, one, pin, level);
    $display("PC%0d: run on pin %0d level %0d, software mark of pin %0d level %0d", p, pin, level, other,
             other_level);

    // First read setup cycle, after the read data, that shows the hardware mark
    for (int unsigned offset = 0; offset < 24 && first_shown < 0; offset++) begin
      sched_pin_race(p, addr, pin, 1'b0, '0, offset, relative, value);
      if (offset == 0) earliest = relative;
      if (value[16]) begin
        first_shown = relative;
        require(value[5:0] == pin && value[8] == level, "hardware mark of the corrected pin");
      end
    end
    $display("PC%0d: the hardware mark shows in reads set up %0d cycles after the read data", p, first_shown);
    require(first_shown > earliest, "the run of one marks the pin, later than the earliest read");
    if (first_shown <= earliest) continue;

    // Writes with their access phase from 4 cycles before the boundary to 3 after it
    for (int unsigned offset = 0; offset < 24; offset++) begin
      ilo_dead_pin_reg_t mark;
      int                from_run;
      sched_pin_race(p, addr, pin, 1'b1, word, offset, relative, value);
      from_run = relative - (first_shown - 1);
      if (from_run < -4) continue;
      if (from_run > 3) break;
      dead_pin_read(p, mark);
      apb.read_ok(errlog_reg(p, DERR_PC_INT_STATUS), value);
      $display("PC%0d: write access %0d cycles after the read data (%0d from the run): mark pin %0d level %0d valid %0d, DEAD_PIN interrupt %0d",
               p, relative, from_run, mark.pin, mark.level, mark.valid, value[PC_INT_DEAD_PIN]);
      require(mark.valid && mark.pin == other && mark.level == other_level && mark.threshold == 1,
              $sformatf("the written mark stays (write %0d cycles from the run)", from_run));
      require(value[PC_INT_DEAD_PIN] == (from_run > 0),
              $sformatf("DEAD_PIN interrupt only when the run completed before the write (write %0d cycles from the run)",
                        from_run));
      if (from_run < 0) early++;
      else if (from_run == 0) boundary++;
      else late++;
    end
    require(early > 0 && boundary == 1 && late > 0, "writes before, in and after the cycle of the run");
    cov_dead_pin_write_race: cover (boundary == 1 && tb_errors == 0);
    dead_pin_write(p, 1'b0, 0, 1'b0, 8);
  end
endtask

// Short drain limit

// Four-line reads kept outstanding on one page, and one write with a read of
// its line behind it. The write turns urgent after WR_AGE_LIMIT (32); the
// read turn under way then ends within DRAIN_LIMIT, and the drain needs the
// read-to-write turnaround, a row switch and at most one per-bank refresh
// of the bank (t_rfc_pb 64). 400 cycles cover that with room to spare,
// whatever the DRAIN_LIMIT, and the read of the line gets 100 more.
bit              sched_stream_on = 0;
longint unsigned sched_stream_page[NUM_PC];

task automatic drain_read_stream(int unsigned pc);
  while (sched_stream_on) begin
    @(posedge clk);
    while (axi[pc].ar_queue.size() < 4)
      axi[pc].push(make_burst(1'b0, axi_id_t'(rng.range(0, 31)),
                              (sched_stream_page[pc] + 4 * rng.range(0, 15)) * LINE_BYTES, 3, 6, BURST_INCR));
  end
endtask

task automatic test_drain_limit_short();
  localparam int unsigned BOUND = 400;
  int unsigned limits[4] = '{0, 6, 0, 0};

  limits[2] = seed % 2 == 1 ? 1 : 2;
  limits[3] = seed % 2 == 1 ? 2 : 1;
  wait_init();
  apb.write_ok(REG_SCHED1, {6'd0, 10'd32, 6'd0, 10'd256});
  col_log_on = 1;
  foreach (limits[k]) begin
    for (int p = 0; p < NUM_PC; p++) begin
      int unsigned     page_row = rng.range(1, 4095);
      longint unsigned page = sched_line(0, 0, page_row, 0);
      longint unsigned line = sched_line(rng.range(0, 3), 1, rng.range(1, 4095), rng.range(0, 15));
      ilo_axi_txn      wr = line_write(60, line * LINE_BYTES);
      ilo_axi_txn      rd = line_read(61, line * LINE_BYTES);
      int unsigned     from;
      longint          wr_cycle = -1;

      apb.write_ok(SCH_REG_SCHED2, 32'(limits[k]));
      axi[p].set_shape(0, 0);
      axi[p].max_reads = 24;
      sched_stream_page[p] = page;
      sched_stream_on      = 1;
      begin
        automatic int unsigned pc = p;
        fork
          drain_read_stream(pc);
        join_none
      end
      wait_cycles(300);

      from = col_log[p].size();
      axi[p].push(wr);
      while (!wr.accepted) @(posedge clk);
      wait_cycles(10);
      axi[p].push(rd);
      while (!rd.accepted) @(posedge clk);
      for (int waited = 0; waited < BOUND + 100 && !(rd.done && wr_cycle >= 0); waited++) begin
        @(posedge clk);
        if (wr_cycle < 0) begin
          for (int unsigned i = from; i < col_log[p].size(); i++)
            if (col_hits(p, i, line * LINE_BYTES, CMD_WR)) wr_cycle = longint'(col_log[p][i].cycle);
        end
      end
      $display("PC%0d DRAIN_LIMIT %0d: AW at %0d, WR %s, AR at %0d, read %s", p, limits[k], wr.addr_cycle,
               wr_cycle >= 0 ? $sformatf("at %0d", wr_cycle) : "not issued", rd.addr_cycle,
               rd.done ? $sformatf("done at %0d", rd.done_cycle) : "not answered");
      require(wr_cycle >= 0 && wr_cycle - longint'(wr.addr_cycle) <= BOUND,
              $sformatf("write on the PHY within %0d cycles of its AW (DRAIN_LIMIT %0d)", BOUND, limits[k]));
      require(rd.done && rd.done_cycle - rd.addr_cycle <= BOUND + 100,
              $sformatf("read of the written line within %0d cycles (DRAIN_LIMIT %0d)", BOUND + 100, limits[k]));
      sched_stream_on = 0;
      if (!rd.done) begin
        report_open();
        test_end(1);
      end
      wait_idle();
      axi[p].max_reads = 64;
    end
  end
  col_log_on = 0;
  apb.write_ok(SCH_REG_SCHED2, 32'd256);
  cov_drain_limit_short: cover (tb_errors == 0);
endtask

// A read turn or drain whose first command waits

// Single-line reads of one row and single-line writes (some partial) of
// another row of the same two banks, with a short drain limit and a write
// age limit the writes reach while the reads hold the bus. Once a write has
// aged, the read turn under way must still issue its reads, and the drain
// after it its writes, so the bus never idles for long while reads wait:
// each column command follows the one before within a bus turnaround, a row
// change (t_rc from the row's activate, then t_rcd) and one per-bank refresh
// of a bank in the way (interface specification, Stack rules). Seed 1 has
// the watermarks, limits, banks and rows of the case that showed the fault,
// seed 2 the longer age and drain limits of its second case, other seeds
// draw them.
localparam int unsigned SCH_TURN_CYCLES = 3000;
int unsigned     sched_turn_banks[2];
int unsigned     sched_turn_rows[2];
longint unsigned sched_turn_gap;
longint unsigned sched_turn_gap_at;
longint unsigned sched_turn_last = 0;
bit              sched_turn_on = 0;
ilo_axi_txn      sched_turn_reads[$];

// Line of a flat bank index {sid, bg, ba}, row and column
function automatic longint unsigned sched_bank_line(int unsigned bank, int unsigned row, int unsigned column);
  int unsigned sid = bank / BANKS_PER_SID;
  int unsigned bg = (bank / 4) % 4;
  int unsigned ba = bank % 4;
  return (longint'(row) << SCH_ROW_LSB) | (longint'(sid) << 8) | (longint'(ba) << 6) | (longint'(column) << 2) |
         longint'(bg);
endfunction

// Longest run of cycles without a column command on PC0 while a read waits
always @(posedge clk) begin : sched_turn_watch
  phy_cmd_t c;
  bit waiting;
  if (sched_turn_on) begin
    c = phy_cmd[0][SLOT_COL];
    waiting = 0;
    foreach (sched_turn_reads[i]) if (sched_turn_reads[i].accepted && !sched_turn_reads[i].done) waiting = 1;
    if ((c.valid && (c.cmd == CMD_RD || c.cmd == CMD_WR)) || !waiting) begin
      sched_turn_last = cycle;
    end else if (sched_turn_last != 0 && cycle - sched_turn_last > sched_turn_gap) begin
      sched_turn_gap    = cycle - sched_turn_last;
      sched_turn_gap_at = sched_turn_last;
    end
  end
end

task automatic test_turn_first_cmd();
  timing_cfg_t     timing = test_timing();
  int unsigned     bound;
  int unsigned     rd_age = 256;
  int unsigned     wr_age = 512;
  int unsigned     drain = 31;
  ilo_axi_txn      writes[$];
  int unsigned     rd_count = 0;
  int unsigned     wr_count = 0;
  longint unsigned start;

  bound = (timing.t_rtw > timing.t_wtr_l ? timing.t_rtw : timing.t_wtr_l) + timing.t_rc + timing.t_rcd +
          timing.t_rfc_pb;
  sched_turn_banks = '{0, 33};
  sched_turn_rows  = '{15875, 15975};
  if (seed == 2) begin
    rd_age = 1023;
    drain = 63;
    sched_turn_banks = '{36, 5};
  end else if (seed > 2) begin
    rd_age = rng.range(200, 1023);
    wr_age = rng.range(100, rd_age);
    drain = rng.range(16, 80);
    sched_turn_banks[0] = rng.range(0, NUM_BANKS - 1);
    sched_turn_rows = '{rng.range(1, 16000), rng.range(1, 16000)};
  end
  foreach (sched_turn_banks[i]) sched_turn_banks[i] %= NUM_BANKS;
  if (sched_turn_banks[1] == sched_turn_banks[0]) sched_turn_banks[1] = (sched_turn_banks[0] + 1) % NUM_BANKS;
  if (sched_turn_rows[1] == sched_turn_rows[0]) sched_turn_rows[1] = sched_turn_rows[0] + 1;
  $display("banks %0d %0d, write row %0d, read row %0d, RD_AGE_LIMIT %0d WR_AGE_LIMIT %0d DRAIN_LIMIT %0d, bound %0d",
           sched_turn_banks[0], sched_turn_banks[1], sched_turn_rows[0], sched_turn_rows[1], rd_age, wr_age, drain,
           bound);

  wait_init();
  apb.write_ok(REG_SCHED0, {8'd0, 8'd32, 1'b0, 7'd0, 1'b0, 7'd4});
  apb.write_ok(REG_SCHED1, {6'd0, 10'(wr_age), 6'd0, 10'(rd_age)});
  apb.write_ok(SCH_REG_SCHED2, 32'(drain));
  axi[0].set_shape(0, 0);
  sched_turn_gap = 0;
  sched_turn_on  = 1;
  start = cycle;
  while (cycle - start < SCH_TURN_CYCLES) begin
    int unsigned waiting_b = 0;
    int unsigned reads_out = 0;
    foreach (writes[i]) if (!writes[i].done) waiting_b++;
    foreach (sched_turn_reads[i]) if (!sched_turn_reads[i].done) reads_out++;
    if (waiting_b < 12) begin
      ilo_axi_txn wr = line_write(axi_id_t'(rng.range(0, 15)),
                                  sched_bank_line(sched_turn_banks[rng.range(0, 1)], sched_turn_rows[0],
                                                  rng.range(0, 15)) * LINE_BYTES);
      fill_write(wr, 50);
      axi[0].push(wr);
      writes.push_back(wr);
      wr_count++;
    end
    if (reads_out < 6) begin
      ilo_axi_txn rd = line_read(axi_id_t'(16 + rng.range(0, 15)),
                                 sched_bank_line(sched_turn_banks[rng.range(0, 1)], sched_turn_rows[1],
                                                 rng.range(0, 15)) * LINE_BYTES);
      axi[0].push(rd);
      sched_turn_reads.push_back(rd);
      rd_count++;
    end
    @(posedge clk);
    for (int i = writes.size() - 1; i >= 0; i--) if (writes[i].done) writes.delete(i);
  end
  sched_turn_on = 0;
  wait_idle();
  $display("PC0: %0d reads and %0d writes, longest run without a column command while a read waited %0d cycles (from %0d)",
           rd_count, wr_count, sched_turn_gap, sched_turn_gap_at);
  require(rd_count > 100 && wr_count > 100, "reads and writes both flow");
  require(sched_turn_gap <= bound,
          $sformatf("no run of more than %0d cycles without a column command while a read waits", bound));
  sched_turn_reads.delete();
  apb.write_ok(SCH_REG_SCHED2, 32'd256);
  cov_turn_first_cmd: cover (tb_errors == 0);
endtask

// A drain or read turn whose first command waits on a per-bank refresh

// One request meets the postponed refresh of its bank. A stream of the other
// class hits one row of the request's bank and of the same bank in the other
// three bank groups, so the bank stays open and its refresh is postponed when
// the rotation reaches it. The request goes to another row of that bank just
// after the REFPB of the next bank in the rotation. Once the request may
// claim its bank, the bank is precharged and the refresh goes out, and the
// request must be served as soon as the refresh and a row change allow: the
// first ACT of the bank after the refresh ends opens the request's row, and
// its column command follows within t_rcd and a pipeline slack of
// max(t_rtw, t_wtr_l) + WL + 8 (Registers, Scheduler).
typedef struct {
  longint unsigned cycle;
  cmd_e            cmd;
  row_t            row;
} sched_bank_cmd_t;

int unsigned     sched_wait_pc = 0;
int              sched_wait_bank = -1;
cmd_e            sched_wait_kind;
col_t            sched_wait_col;
longint          sched_wait_at = -1;
longint unsigned sched_wait_from = 0;
sched_bank_cmd_t sched_wait_log[$];
longint unsigned sched_refpb_at[NUM_BANKS];
longint unsigned sched_act_at[NUM_BANKS];
int unsigned     sched_rd_count = 0;
int unsigned     sched_wr_count = 0;
int unsigned     sched_stream_banks[4];
int unsigned     sched_stream_row;
bit              sched_stream_write = 0;
bit              sched_refresh_on = 0;

// Watch for the column command of one request from now on
function automatic void sched_wait_arm(int bank, cmd_e kind, col_t col);
  sched_wait_bank = bank;
  sched_wait_kind = kind;
  sched_wait_col  = col;
  sched_wait_at   = -1;
  sched_wait_from = cycle;
  sched_wait_log.delete();
endfunction

// Commands of the watched bank, REFPB of every bank and column commands of the PC
always @(posedge clk) begin : sched_refresh_watch
  if (sched_refresh_on) begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      phy_cmd_t c;
      int       bank;
      c = phy_cmd[sched_wait_pc][s];
      bank = int'(c.bank) % NUM_BANKS;
      if (c.valid) begin
        if (c.cmd == CMD_REFPB) sched_refpb_at[bank] = cycle;
        if (c.cmd == CMD_ACT) sched_act_at[bank] = cycle;
        if (c.cmd == CMD_RD) sched_rd_count++;
        if (c.cmd == CMD_WR) sched_wr_count++;
        if (bank == sched_wait_bank || c.cmd == CMD_PREA || c.cmd == CMD_REFAB)
          sched_wait_log.push_back('{cycle: cycle, cmd: c.cmd, row: c.row});
        if (bank == sched_wait_bank && c.cmd == sched_wait_kind && c.col == sched_wait_col &&
            sched_wait_at < 0 && cycle > sched_wait_from)
          sched_wait_at = longint'(cycle);
      end
    end
  end
end

// Flat index of `bank` moved to bank group `bank_group`
function automatic int unsigned sched_group_bank(int unsigned bank, int unsigned bank_group);
  return (bank / BANKS_PER_SID) * BANKS_PER_SID + bank_group * 4 + bank % 4;
endfunction

// A bank drawn for the next round, outside the four banks of the round
// before. Those stay open to the end of that round and may owe more than
// one refresh.
function automatic int unsigned sched_next_bank(int unsigned last);
  int unsigned bank = rng.range(0, NUM_BANKS - 1);
  if (sched_group_bank(bank, 0) == sched_group_bank(last, 0)) bank = bank - bank % 4 + (bank + 1) % 4;
  return bank;
endfunction

// Single-line reads or full-line writes of random columns of the stream row,
// kept queued at the master so that it holds as many open as it may. Half
// of them go to the request's bank and the rest to any of the four. That is
// more than t_ccd_l lets one bank serve, so the bank never runs out of hits
// and stays open until the request claims it.
int unsigned sched_stream_focus;

task automatic sched_refresh_stream(int unsigned pc);
  while (sched_stream_on) begin
    @(posedge clk);
    while ((sched_stream_write ? axi[pc].aw_queue.size() : axi[pc].ar_queue.size()) < 4) begin
      int unsigned     bank = rng.chance(50) ? sched_stream_focus : sched_stream_banks[rng.range(0, 3)];
      longint unsigned addr = sched_bank_line(bank, sched_stream_row, rng.range(0, 15)) * LINE_BYTES;
      axi_id_t         id = axi_id_t'(rng.range(0, 47));
      axi[pc].push(sched_stream_write ? line_write(id, addr) : line_read(id, addr));
    end
  end
endtask

// Start the stream on the four banks of `bank`, wait until the stream has
// opened `bank` and then for the REFPB of the next bank in the rotation. If
// `bank` itself was refreshed in that time, its refresh was not postponed,
// so we wait for the next rotation.
task automatic sched_refresh_start(int unsigned pc, int unsigned bank, int unsigned row, bit write);
  int unsigned     next = (bank + 1) % NUM_BANKS;
  longint unsigned from = cycle;
  longint unsigned limit = cycle + 4 * longint'(test_timing().t_refi);

  foreach (sched_stream_banks[i]) sched_stream_banks[i] = sched_group_bank(bank, i);
  sched_stream_focus = bank;
  sched_stream_row   = row;
  sched_stream_write = write;
  if (!sched_stream_on) begin
    sched_stream_on = 1;
    fork
      sched_refresh_stream(pc);
    join_none
  end
  while (sched_act_at[bank] <= from && cycle <= limit) @(posedge clk);
  from = sched_act_at[bank];
  forever begin
    @(posedge clk);
    if (sched_refpb_at[next] > from) begin
      if (sched_refpb_at[bank] <= from) break;
      from = cycle;
    end
    if (cycle > limit) begin
      tb_error($sformatf("PC%0d: no REFPB of bank %0d after bank %0d was postponed", pc, next, bank));
      break;
    end
  end
endtask

// Check one request against its bank's log: the last REFPB of the bank after
// `from` and before the column command, the first ACT once that refresh has
// ended, and the column command after it. Returns 1 when a refresh was met.
function automatic bit sched_refresh_check(string what, timing_cfg_t t, longint unsigned from, int unsigned row);
  longint refresh = -1;
  longint activate = -1;
  row_t   opened = '0;
  longint turn = longint'(t.t_rtw) > longint'(t.t_wtr_l) ? longint'(t.t_rtw) : longint'(t.t_wtr_l);
  longint slack = turn + longint'(t.wl) + 8;

  foreach (sched_wait_log[i])
    if (sched_wait_log[i].cmd == CMD_REFPB && sched_wait_log[i].cycle >= from &&
        longint'(sched_wait_log[i].cycle) < sched_wait_at)
      refresh = longint'(sched_wait_log[i].cycle);
  if (refresh < 0) return 0;
  foreach (sched_wait_log[i]) begin
    if (sched_wait_log[i].cmd == CMD_ACT && longint'(sched_wait_log[i].cycle) >= refresh + longint'(t.t_rfc_pb)) begin
      activate = longint'(sched_wait_log[i].cycle);
      opened   = sched_wait_log[i].row;
      break;
    end
  end
  $display("  REFPB at %0d, first ACT after it at %0d (row %0d), %s at %0d", refresh, activate, opened,
           what, sched_wait_at);
  require(activate >= 0 && opened == row_t'(row),
          $sformatf("the first ACT after the REFPB at %0d (ends at %0d) opens the row of the %s", refresh,
                    refresh + longint'(t.t_rfc_pb), what));
  require(activate >= 0 && sched_wait_at - activate <= longint'(t.t_rcd) + slack,
          $sformatf("the %s within t_rcd + %0d cycles of that ACT", what, slack));
  return 1;
endfunction

// Reads are kept 64 open from cycle 1990. We take the write as aged
// WR_AGE_LIMIT cycles after its B, because B comes once the line is in the
// write buffer, so the entry's age count has started by then. Seed 1 writes
// to bank 14 (reads on banks 2, 6, 10 and 14) with WR_AGE_LIMIT 65 and
// DRAIN_LIMIT 256, seed 2 to bank 44 with 182 and 1023, and other seeds
// draw the bank and WR_AGE_LIMIT for four rounds. The write must be on the
// PHY within t_rc + t_rp + t_rfc_pb + t_rcd + max(t_rtw, t_wtr_l) + WL + 16
// of aging: the row may have to wait out t_ras, then a precharge, one
// refresh and an activate.
localparam int unsigned SCH_READ_ROW = 27566;
localparam int unsigned SCH_WRITE_ROW = 27620;

task automatic test_drain_refresh_wait();
  timing_cfg_t t = test_timing();
  int unsigned pc = NUM_PC - 1;
  int unsigned rounds = seed > 2 ? 4 : 1;
  int unsigned drain = seed == 2 ? 1023 : 256;
  int unsigned bank = (seed == 2 ? 44 : 14) % NUM_BANKS;
  int unsigned met = 0;
  longint      turn = longint'(t.t_rtw) > longint'(t.t_wtr_l) ? longint'(t.t_rtw) : longint'(t.t_wtr_l);
  longint      bound = longint'(t.t_rc) + longint'(t.t_rp) + longint'(t.t_rfc_pb) + longint'(t.t_rcd) + turn +
                       longint'(t.wl) + 16;

  if (seed > 2) drain = rng.chance(50) ? 256 : 1023;
  wait_init();
  apb.write_ok(SCH_REG_SCHED2, 32'(drain));
  axi[pc].set_shape(0, 0);
  sched_wait_pc    = pc;
  sched_refresh_on = 1;

  for (int round = 0; round < rounds; round++) begin
    int unsigned     wr_age = seed == 2 ? 182 : 65;
    longint unsigned line;
    longint unsigned aged;
    int unsigned     reads_from;
    ilo_axi_txn      wr;

    if (seed > 2) begin
      bank   = sched_next_bank(bank);
      wr_age = rng.range(20, 200);
    end
    apb.write_ok(REG_SCHED1, {6'd0, 10'(wr_age), 6'd0, 10'd256});
    if (round == 0) while (cycle < 1990) @(posedge clk);
    sched_refresh_start(pc, bank, SCH_READ_ROW, 1'b0);

    line = sched_bank_line(bank, SCH_WRITE_ROW, 8);
    wr = line_write(60, line * LINE_BYTES);
    sched_wait_arm(int'(bank), CMD_WR, stack_addr(pc, line * LINE_BYTES).col);
    reads_from = sched_rd_count;
    axi[pc].push(wr);
    while (!wr.done) @(posedge clk);
    aged = wr.done_cycle + wr_age;
    while (sched_wait_at < 0 && cycle < aged + 4 * drain + 1000) @(posedge clk);

    $display("round %0d: bank %0d WR_AGE_LIMIT %0d DRAIN_LIMIT %0d: AW at %0d, B at %0d, aged at %0d, WR %s, %0d RD on PC%0d",
             round, bank, wr_age, drain, wr.addr_cycle, wr.done_cycle, aged,
             sched_wait_at >= 0 ? $sformatf("at %0d, %0d after aging (bound %0d)", sched_wait_at,
                                            sched_wait_at - longint'(aged), bound) : "not issued",
             sched_rd_count - reads_from, pc);
    require(sched_wait_at >= 0 && sched_wait_at - longint'(aged) <= bound,
            $sformatf("the aged write on the PHY within %0d cycles of aging", bound));
    if (sched_wait_at >= 0) met += sched_refresh_check("WR", t, aged, SCH_WRITE_ROW);
    require(sched_rd_count - reads_from > wr_age / 2, "reads flow until the write has aged");
    sched_wait_bank = -1;
  end

  sched_stream_on = 0;
  wait_idle();
  sched_refresh_on = 0;
  $display("PC%0d: %0d of %0d rounds met a refresh of the write's bank after it aged, %0d reads done", pc, met,
           rounds, sb[pc].reads_done);
  if (seed <= 2) require(met == rounds, "the aged write meets the postponed refresh of its bank");
  else require(met > 0, "some aged write meets the postponed refresh of its bank");
  apb.write_ok(SCH_REG_SCHED2, 32'd256);
  cov_drain_refresh_wait: cover (met > 0 && tb_errors == 0);
endtask

// The mirror case: full-line writes on the four banks and one read of bank
// 14 (seed 1, DRAIN_LIMIT 256) or 44 (seed 2, DRAIN_LIMIT 1023), other seeds
// draw three rounds. WR_LO_MARK is 0, so the drain cannot end at the low
// mark and the read gets a turn once the drain reaches DRAIN_LIMIT. With the
// reset marks the small build falls to the low mark instead, and plain read
// mode may end at the high mark while the read waits. The read has aged and
// has its turn at most max(DRAIN_LIMIT, RD_AGE_LIMIT) cycles after its AR.
// Then the bank closes (bus turnaround, WL + t_wr after the last WR, t_rc
// from its ACT at worst, t_rp), its refresh runs and the read's row opens.
task automatic test_turn_refresh_wait();
  timing_cfg_t t = test_timing();
  int unsigned pc = NUM_PC - 1;
  int unsigned rounds = seed > 2 ? 3 : 1;
  int unsigned bank = (seed == 2 ? 44 : 14) % NUM_BANKS;
  int unsigned met = 0;
  longint      turn = longint'(t.t_rtw) > longint'(t.t_wtr_l) ? longint'(t.t_rtw) : longint'(t.t_wtr_l);
  longint      close = turn + longint'(t.wl) + longint'(t.t_wr) + longint'(t.t_rc) + longint'(t.t_rp) +
                       longint'(t.t_rfc_pb) + longint'(t.t_rcd) + 16;

  wait_init();
  apb.write_ok(REG_SCHED0, {8'd0, 8'd32, 1'b0, 7'd0, 1'b0, 7'(WR_HI_MARK)});
  axi[pc].set_shape(0, 0);
  sched_wait_pc    = pc;
  sched_refresh_on = 1;

  for (int round = 0; round < rounds; round++) begin
    int unsigned     drain = seed == 2 ? 1023 : 256;
    int unsigned     rd_age = seed == 2 ? 64 : 16;
    int unsigned     wait_limit;
    longint          bound;
    longint unsigned line;
    int unsigned     writes_from;
    ilo_axi_txn      rd;

    if (seed > 2) begin
      bank   = sched_next_bank(bank);
      drain  = rng.range(128, 1023);
      rd_age = rng.range(8, 100);
    end
    wait_limit = drain > rd_age ? drain : rd_age;
    bound = longint'(wait_limit) + close;
    apb.write_ok(REG_SCHED1, {6'd0, 10'd1023, 6'd0, 10'(rd_age)});
    apb.write_ok(SCH_REG_SCHED2, 32'(drain));
    sched_refresh_start(pc, bank, SCH_READ_ROW, 1'b1);

    line = sched_bank_line(bank, SCH_WRITE_ROW, 8);
    rd = line_read(61, line * LINE_BYTES);
    sched_wait_arm(int'(bank), CMD_RD, stack_addr(pc, line * LINE_BYTES).col);
    writes_from = sched_wr_count;
    axi[pc].push(rd);
    while (!rd.accepted) @(posedge clk);
    while (sched_wait_at < 0 && cycle < rd.addr_cycle + 6 * drain + 2000) @(posedge clk);

    $display("round %0d: bank %0d RD_AGE_LIMIT %0d DRAIN_LIMIT %0d: AR at %0d, RD %s, %0d WR on PC%0d", round,
             bank, rd_age, drain, rd.addr_cycle,
             sched_wait_at >= 0 ? $sformatf("at %0d, %0d after the AR (bound %0d)", sched_wait_at,
                                            sched_wait_at - longint'(rd.addr_cycle), bound) : "not issued",
             sched_wr_count - writes_from, pc);
    require(sched_wait_at >= 0 && sched_wait_at - longint'(rd.addr_cycle) <= bound,
            $sformatf("the read on the PHY within %0d cycles of its AR", bound));
    if (sched_wait_at >= 0) met += sched_refresh_check("RD", t, rd.addr_cycle, SCH_WRITE_ROW);
    require(sched_wait_at >= 0 && sched_wr_count - writes_from > (sched_wait_at - longint'(rd.addr_cycle)) / 8,
            "writes flow while the read waits");
    sched_wait_bank = -1;
    wait_done(rd, 2000, "read of the refreshed bank");
  end

  sched_stream_on = 0;
  wait_idle();
  sched_refresh_on = 0;
  $display("PC%0d: %0d of %0d rounds met a refresh of the read's bank, %0d writes done", pc, met, rounds,
           sb[pc].writes_done);
  if (seed <= 2) require(met == rounds, "the read meets the postponed refresh of its bank");
  else require(met > 0, "some read meets the postponed refresh of its bank");
  apb.write_ok(SCH_REG_SCHED2, 32'd256);
  cov_turn_refresh_wait: cover (met > 0 && tb_errors == 0);
endtask

// A drain whose first write waits behind a pending all-bank refresh

// In all-bank mode an owed REFAB stops every activate until every bank has
// closed. Reads with row hits keep three banks open, and writes to another
// row of a closed bank become urgent (WR_AGE_LIMIT) or reach WR_HI_MARK
// while the REFAB is owed. Their drain cannot issue its first write, so the
// start limit, max(t_rtw, t_wtr_l) + WL + t_wr + t_rc + t_rcd + 8 (Registers,
// Scheduler), must hand the bus back to the reads. A tick adds one owed
// refresh every t_refi and only a REFAB pays one, so a REFAB is owed
// whenever none has been on the PHY for t_refi cycles. We add a margin for
// the tick to reach the activate picks.
localparam int unsigned SCH_REFAB_MARGIN = 8;
localparam int unsigned SCH_REFAB_READS = 45;

typedef struct {
  longint          owed_from;
  longint          window_from;
  longint          owed_to;
  longint          first_wr;
  int unsigned     writes_seen;
  int unsigned     reads;
  int unsigned     activates;
  int unsigned     aged;
  int unsigned     marks;
  int unsigned     stalls;
  longint unsigned gap;
  longint unsigned gap_at;
} sched_refab_round_t;

bit                 sched_refab_on = 0;
bit                 sched_refab_stream_on = 0;
bit                 sched_refab_owed = 0;
bit                 sched_refab_window = 0;
bit                 sched_refab_above = 0;
timing_cfg_t        sched_refab_timing;
longint unsigned    sched_refab_last = 0;
longint unsigned    sched_refab_busy_to = 0;
longint unsigned    sched_refab_col_last = 0;
longint unsigned    sched_refab_stall_min = 0;
int unsigned        sched_refab_banks[3];
int unsigned        sched_refab_read_row;
int unsigned        sched_refab_write_bank;
int unsigned        sched_refab_wr_age;
int unsigned        sched_refab_hi_mark;
ilo_axi_txn         sched_refab_reads[$];
ilo_axi_txn         sched_refab_writes[$];
bit                 sched_refab_aged[$];
sched_refab_round_t sched_refab_fig;

// REFABs, column commands and activates of PC0, the write-mode requests
// made while the REFAB is owed, and the longest run without a RD or WR
// while a read waits. The cycles of an all-bank refresh end a run, because
// the start limit does not count them either.
always @(posedge clk) begin : sched_refab_watch
  if (sched_refab_on) begin
    bit          column;
    bit          waiting;
    int unsigned queued;

    sched_refab_owed = sched_refab_last != 0 &&
                       cycle >= sched_refab_last + longint'(sched_refab_timing.t_refi) + SCH_REFAB_MARGIN;

    // Writes aged or at the high mark with none issued
    if (sched_refab_window && sched_refab_fig.writes_seen == 0) begin
      queued = 0;
      foreach (sched_refab_writes[i]) begin
        ilo_axi_txn txn;
        txn = sched_refab_writes[i];
        if (!txn.done) continue;
        queued++;
        if (!sched_refab_aged[i] && cycle >= txn.done_cycle + sched_refab_wr_age) begin
          sched_refab_aged[i] = 1;
          sched_refab_fig.aged++;
        end
      end
      if (queued >= sched_refab_hi_mark && !sched_refab_above) sched_refab_fig.marks++;
      sched_refab_above = queued >= sched_refab_hi_mark;
    end

    column = 0;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      phy_cmd_t c;
      c = phy_cmd[0][s];
      if (c.valid) begin
        if (c.cmd == CMD_RD || c.cmd == CMD_WR) column = 1;
        if (c.cmd == CMD_WR && int'(c.bank) % NUM_BANKS == int'(sched_refab_write_bank)) begin
          sched_refab_fig.writes_seen++;
          if (sched_refab_fig.first_wr < 0) sched_refab_fig.first_wr = longint'(cycle);
        end
        if (sched_refab_window && c.cmd == CMD_RD) sched_refab_fig.reads++;
        if (sched_refab_window && c.cmd == CMD_ACT) sched_refab_fig.activates++;
        if (c.cmd == CMD_REFAB) begin
          if (sched_refab_window) sched_refab_fig.owed_to = longint'(cycle);
          sched_refab_window  = 0;
          sched_refab_last    = cycle;
          sched_refab_busy_to = cycle + longint'(sched_refab_timing.t_rfc_ab);
        end
      end
    end

    waiting = 0;
    foreach (sched_refab_reads[i]) if (sched_refab_reads[i].accepted && !sched_refab_reads[i].done) waiting = 1;
    if (column || !waiting || cycle < sched_refab_busy_to) begin
      if (column && waiting && sched_refab_window && cycle - sched_refab_col_last >= sched_refab_stall_min)
        sched_refab_fig.stalls++;
      sched_refab_col_last = cycle;
    end else if (cycle - sched_refab_col_last > sched_refab_fig.gap) begin
      sched_refab_fig.gap    = cycle - sched_refab_col_last;
      sched_refab_fig.gap_at = sched_refab_col_last;
    end
  end
end

// A read of the line is open
function automatic bit sched_refab_open(longint unsigned line);
  foreach (sched_refab_reads[i]) if (!sched_refab_reads[i].done && longint'(sched_refab_reads[i].ax.addr) == line * LINE_BYTES) return 1;
  return 0;
endfunction

// Single-line reads of the read row, the banks in turn, with
// SCH_REFAB_READS of the 48 lines kept open at the master. Each goes to a
// line with no read open, because a read that waits for another of its line
// is not ready and would lengthen a run by its predecessor's latency.
task automatic sched_refab_stream();
  int unsigned next = 0;
  while (sched_refab_stream_on) begin
    @(posedge clk);
    for (int i = sched_refab_reads.size() - 1; i >= 0; i--) if (sched_refab_reads[i].done) sched_refab_reads.delete(i);
    for (int tries = 0; tries < 6 && sched_refab_reads.size() < SCH_REFAB_READS; tries++) begin
      int unsigned     column = rng.range(0, 15);
      longint unsigned line = sched_bank_line(sched_refab_banks[next], sched_refab_read_row, column);
      for (int k = 0; k < 15 && sched_refab_open(line); k++) begin
        column = (column + 1) % 16;
        line   = sched_bank_line(sched_refab_banks[next], sched_refab_read_row, column);
      end
      if (!sched_refab_open(line)) begin
        ilo_axi_txn rd = line_read(axi_id_t'(16 + rng.range(0, 31)), line * LINE_BYTES);
        axi[0].push(rd);
        sched_refab_reads.push_back(rd);
      end
      next = (next + 1) % 3;
    end
  end
endtask

function automatic void sched_refab_clear();
  sched_refab_fig             = '{default: 0};
  sched_refab_fig.owed_from   = -1;
  sched_refab_fig.window_from = -1;
  sched_refab_fig.owed_to     = -1;
  sched_refab_fig.first_wr    = -1;
  sched_refab_writes.delete();
  sched_refab_aged.delete();
  sched_refab_above = 0;
endfunction

// Seed 1 reads banks 1, 6 and 11 and writes six lines to bank 12 that age
// after 32 cycles (DRAIN_LIMIT 256). Seed 2 reads banks 36, 5 and 22 and
// writes ten lines to bank 47 against WR_HI_MARK 8 with WR_AGE_LIMIT 1023
// (DRAIN_LIMIT 96). Bank numbers are taken modulo the build's bank count.
// Other seeds draw the banks, rows, limits and the cause of the drain for
// every round. The reads run until the round has lasted its length past the
// start of the owed REFAB, then drain, so that the REFAB and the writes
// follow.
task automatic test_drain_start_refab();
  timing_cfg_t     t = test_timing();
  longint          turn = longint'(t.t_rtw) > longint'(t.t_wtr_l) ? longint'(t.t_rtw) : longint'(t.t_wtr_l);
  longint          start_limit = turn + longint'(t.wl) + longint'(t.t_wr) + longint'(t.t_rc) + longint'(t.t_rcd) + 8;
  longint          bound = start_limit + turn + longint'(t.wl) + 16;
  int unsigned     rounds = seed > 2 ? 3 : 2;
  longint unsigned worst = 0;
  int unsigned     wanted = 0;
  int unsigned     met = 0;
  longint unsigned limit;

  wait_init();
  apb.write_ok(REG_CTRL, ctrl_word(1'b0, 1'b0, 8));
  write_quiesced(REG_CTRL, ctrl_word(1'b0, 1'b1, 8));
  apb.write_ok(REG_CTRL, ctrl_word(1'b1, 1'b1, 8));
  axi[0].set_shape(0, 0);
  axi[0].max_reads      = 64;
  sched_refab_timing    = t;
  sched_refab_stall_min = longint'(start_limit / 2);
  sched_refab_col_last  = cycle;
  sched_refab_clear();
  sched_refab_on = 1;
  $display("REF_MODE all-bank, REF_POSTPONE 8, start limit %0d, bound %0d cycles", start_limit, bound);

  // First REFAB in all-bank mode
  limit = cycle + 3 * longint'(t.t_refi);
  while (sched_refab_last == 0 && cycle < limit) @(posedge clk);
  require(sched_refab_last != 0, "a REFAB on the PHY after the change to all-bank mode");

  for (int round = 0; round < rounds; round++) begin
    int unsigned        drain = seed == 2 ? 96 : 256;
    int unsigned        wr_age = seed == 2 ? 1023 : 32;
    int unsigned        hi_mark = seed == 2 ? 8 : WR_HI_MARK;
    int unsigned        lo_mark = seed == 2 ? 0 : (NUM_PC == 1 ? 6 : 16);
    int unsigned        count = seed == 2 ? 10 : 6;
    int unsigned        delay = seed == 2 ? 40 : 20;
    int unsigned        length = 2000;
    int unsigned        write_row = seed == 2 ? 700 : 9000;
    int unsigned        first_column = 0;
    longint unsigned    from = 0;
    longint unsigned    lines[$];
    sched_refab_round_t fig;

    if (seed == 2) sched_refab_banks = '{36, 5, 22};
    else sched_refab_banks = '{1, 6, 11};
    sched_refab_read_row   = seed == 2 ? 12000 : 5000;
    sched_refab_write_bank = (seed == 2 ? 47 : 12) % NUM_BANKS;
    foreach (sched_refab_banks[i]) sched_refab_banks[i] %= NUM_BANKS;
    if (seed > 2) begin
      int unsigned picked[$];
      while (picked.size() < 4) begin
        int unsigned bank = rng.range(0, NUM_BANKS - 1);
        bit          fresh = 1;
        foreach (picked[i]) if (picked[i] == bank) fresh = 0;
        if (fresh) picked.push_back(bank);
      end
      foreach (sched_refab_banks[i]) sched_refab_banks[i] = picked[i];
      sched_refab_write_bank = picked[3];
      sched_refab_read_row   = rng.range(1, 16000);
      write_row              = rng.range(1, 16000);
      if (write_row == sched_refab_read_row) write_row++;
      first_column = rng.range(0, 15);
      drain        = rng.range(32, 512);
      length       = rng.range(1200, 3000);
      delay        = rng.range(8, 200);
      if (rng.chance(50)) begin
        wr_age  = rng.range(8, 400);
        hi_mark = WR_HI_MARK;
        count   = rng.range(1, 8);
      end else begin
        wr_age  = 1023;
        hi_mark = rng.range(4, 12);
        lo_mark = rng.range(0, hi_mark / 2);
        count   = hi_mark + rng.range(0, 3);
      end
    end
    $display("round %0d: reads of row %0d on banks %0d %0d %0d, %0d writes to row %0d of bank %0d, WR_HI_MARK %0d WR_LO_MARK %0d WR_AGE_LIMIT %0d DRAIN_LIMIT %0d, %0d cycles",
             round, sched_refab_read_row, sched_refab_banks[0], sched_refab_banks[1], sched_refab_banks[2], count,
             write_row, sched_refab_write_bank, hi_mark, lo_mark, wr_age, drain, length);
    apb.write_ok(REG_SCHED0, {8'd0, 8'd32, 1'b0, 7'(lo_mark), 1'b0, 7'(hi_mark)});
    apb.write_ok(REG_SCHED1, {6'd0, 10'(wr_age), 6'd0, 10'd256});
    apb.write_ok(SCH_REG_SCHED2, 32'(drain));
    sched_refab_wr_age  = wr_age;
    sched_refab_hi_mark = hi_mark;
    sched_refab_clear();

    sched_refab_stream_on = 1;
    fork
      sched_refab_stream();
    join_none

    // An owed REFAB that lasts `delay` cycles. One that goes out at once
    // came while the reads had not opened their rows yet, so we wait for
    // the next.
    for (int tries = 0; tries < 4 && from == 0; tries++) begin
      limit = cycle + 2 * longint'(t.t_refi) + 1000;
      while (!sched_refab_owed && cycle < limit) @(posedge clk);
      if (!sched_refab_owed) break;
      from = sched_refab_last + longint'(t.t_refi) + SCH_REFAB_MARGIN;
      wait_cycles(delay);
      if (!sched_refab_owed) from = 0;
    end
    require(from != 0, "a REFAB owed while the reads hold their rows open");
    if (from == 0) begin
      sched_refab_stream_on = 0;
      report_open();
      test_end(1);
    end

    // Writes while the REFAB is owed
    sched_refab_fig.owed_from   = longint'(from);
    sched_refab_fig.window_from = longint'(cycle);
    sched_refab_window          = 1;
    for (int i = 0; i < count; i++) begin
      longint unsigned line = sched_bank_line(sched_refab_write_bank, write_row, (first_column + i) % 16);
      ilo_axi_txn      wr = line_write(axi_id_t'(i % 16), line * LINE_BYTES);
      sched_refab_aged.push_back(0);
      sched_refab_writes.push_back(wr);
      axi[0].push(wr);
      lines.push_back(line);
    end

    // Reads stop, every write issues after the REFAB, and the lines read back
    while (cycle < from + length) @(posedge clk);
    sched_refab_stream_on = 0;
    limit = cycle + 4 * longint'(t.t_refi);
    while (sched_refab_fig.writes_seen < count && cycle < limit) @(posedge clk);
    wait_idle();
    foreach (lines[i]) begin
      ilo_axi_txn rd = line_read(axi_id_t'(48 + i), lines[i] * LINE_BYTES);
      sched_refab_reads.push_back(rd);
      axi[0].push(rd);
    end
    wait_idle();
    sched_refab_window = 0;
    sched_refab_reads.delete();

    fig = sched_refab_fig;
    $display("round %0d: REFAB owed from %0d, writes at %0d, REFAB at %0d, first WR at %0d, %0d WR to the bank",
             round, fig.owed_from, fig.window_from, fig.owed_to, fig.first_wr, fig.writes_seen);
    $display("round %0d: while owed %0d writes aged, %0d reached WR_HI_MARK, %0d runs of %0d or more cycles, %0d RD, %0d ACT; longest run %0d cycles from %0d (bound %0d)",
             round, fig.aged, fig.marks, fig.stalls, sched_refab_stall_min, fig.reads, fig.activates, fig.gap,
             fig.gap_at, bound);
    require(fig.writes_seen == count, "every write of the round on the PHY");
    require(fig.owed_to >= 0 && fig.first_wr > fig.owed_to, "the writes follow the owed REFAB");
    require(fig.activates == 0, "no ACT while the REFAB is owed");
    require(fig.owed_to >= 0 && longint'(fig.reads) * 16 >= fig.owed_to - fig.window_from,
            "reads flow while the REFAB is owed");
    require(fig.gap <= bound,
            $sformatf("no run of more than %0d cycles without a column command while a read waits", bound));
    if (fig.gap > worst) worst = fig.gap;
    wanted += fig.aged + fig.marks;
    if (fig.aged + fig.marks > 0 && fig.stalls > 0 && fig.owed_to >= 0 && fig.first_wr > fig.owed_to) met++;
  end

  sched_refab_on = 0;
  $display("PC0: longest run without a column command while a read waited %0d cycles (bound %0d), %0d reads and %0d writes done, %0d of %0d rounds met an owed REFAB",
           worst, bound, sb[0].reads_done, sb[0].writes_done, met, rounds);
  require(wanted > 0, "write mode wanted while a REFAB was owed");
  require(met > 0, "a drain stopped at the start limit behind an owed REFAB");
  cov_drain_start_refab: cover (met > 0 && tb_errors == 0);
endtask

`ILO_TEST("long_wl", test_long_wl())
`ILO_TEST("tras_short", test_tras_short())
`ILO_TEST("dead_pin_threshold", test_dead_pin_threshold())
`ILO_TEST("dead_pin_write_race", test_dead_pin_write_race())
`ILO_TEST("drain_limit_short", test_drain_limit_short())
`ILO_TEST("turn_first_cmd", test_turn_first_cmd())
`ILO_TEST("drain_refresh_wait", test_drain_refresh_wait())
`ILO_TEST("turn_refresh_wait", test_turn_refresh_wait())
`ILO_TEST("drain_start_refab", test_drain_start_refab())
