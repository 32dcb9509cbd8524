// Test bodies of the top-level testbench, included into ilo_tb_top

// Register map
localparam logic [APB_ADDR_W-1:0] REG_ID = 12'h000;
localparam logic [APB_ADDR_W-1:0] REG_VERSION = 12'h004;
localparam logic [APB_ADDR_W-1:0] REG_CTRL = 12'h008;
localparam logic [APB_ADDR_W-1:0] REG_STATUS = 12'h00C;
localparam logic [APB_ADDR_W-1:0] REG_CMD = 12'h010;
localparam logic [APB_ADDR_W-1:0] REG_TIMING0 = 12'h020;
localparam logic [APB_ADDR_W-1:0] REG_TIMING3 = 12'h02C;
localparam logic [APB_ADDR_W-1:0] REG_LATENCY = 12'h038;
localparam logic [APB_ADDR_W-1:0] REG_SCHED1 = 12'h044;
localparam logic [APB_ADDR_W-1:0] REG_MR_TABLE0 = 12'h050;
localparam logic [APB_ADDR_W-1:0] REG_PC_BASE = 12'h100;
localparam logic [APB_ADDR_W-1:0] REG_PC_STRIDE = 12'h080;
localparam logic [APB_ADDR_W-1:0] REG_CNT_UNCORRECTABLE = 12'h004;
localparam logic [APB_ADDR_W-1:0] REG_CNT_MERGE_UNCORRECTABLE = 12'h01C;
localparam logic [APB_ADDR_W-1:0] REG_FIRST_UE_ADDR = 12'h040;

localparam int unsigned STATUS_INIT_DONE = 0;
localparam int unsigned STATUS_QUIESCED = 1;

localparam int unsigned NUM_BANKS = NUM_SID * BANKS_PER_SID;
localparam int unsigned WR_HI_MARK = (NUM_PC == 1) ? 12 : 32;
localparam string BUILD = (NUM_PC == 1) ? "small" : "large";

// Traffic shape of a random generator
typedef struct {
  int unsigned     read_pct;
  int unsigned     id_base;
  int unsigned     ids;
  int unsigned     hot_pct;
  int unsigned     hot_lines;
  longint unsigned hot_base;
  int unsigned     hot_stride;
  int unsigned     full_pct;
  int unsigned     narrow_pct;
  int unsigned     max_len;
  int unsigned     partial_pct;
  int unsigned     lock_pct;
} ilo_traffic_t;

// Test state
string           test_name;
int unsigned     seed;
ilo_rand         rng;
ilo_scoreboard   sb           [NUM_PC];
ilo_axi_master   axi          [NUM_PC];
ilo_apb_master   apb;
ilo_traffic_t    feed_shape   [NUM_PC];
bit              feed_on      [NUM_PC];
int unsigned     feed_depth = 8;
int unsigned     requirements = 0;
bit              finished = 0;
bit              stream_on = 0;

// The test timing set, also the reset values of the registers
function automatic timing_cfg_t test_timing();
  timing_cfg_t t;
  t.t_rcd        = 6;
  t.t_rp         = 6;
  t.t_ras        = 14;
  t.t_rc         = 20;
  t.t_rtp        = 2;
  t.t_wr         = 10;
  t.t_ccd_s      = 1;
  t.t_ccd_l      = 2;
  t.t_rrd_s      = 2;
  t.t_rrd_l      = 3;
  t.t_faw        = 8;
  t.t_wtr_s      = 5;
  t.t_wtr_l      = 7;
  t.t_rtw        = 6;
  t.t_rfc_pb     = 64;
  t.t_rfc_ab     = 140;
  t.t_rrefd      = 4;
  t.t_mrd        = 6;
  t.t_refi       = 1560;
  t.rl           = 8;
  t.wl           = 3;
  t.alert_lat    = 6;
  t.wpe_lat      = 6;
  t.phy_rd_delay = 0;
  return t;
endfunction

function automatic logic [31:0] ctrl_word(bit enable, bit ref_mode, int unsigned postpone);
  return {20'd0, 4'd8, 4'(postpone), 1'b0, ref_mode, 1'b1, enable};
endfunction

// Common steps
task automatic wait_cycles(int unsigned count);
  repeat (count) @(posedge clk);
endtask

task automatic set_reset(bit level);
  @(posedge clk);
  #0.2 rst_n = level;
endtask

task automatic wait_status(int unsigned bit_index, bit value, int unsigned limit);
  logic [31:0] status;
  int unsigned waited = 0;
  forever begin
    apb.read_ok(REG_STATUS, status);
    if (status[bit_index] == value) break;
    if (waited > limit) begin
      tb_error($sformatf("STATUS bit %0d did not become %0d within %0d cycles", bit_index, value, limit));
      break;
    end
    wait_cycles(16);
    waited += 20;
  end
endtask

// Write a locked register once STATUS.QUIESCED is seen. QUIESCED drops for a
// few cycles after every refresh (the refresh sits in the command window), so
// a refused write is retried after a random pause, and every retry is reported.
task automatic write_quiesced(logic [APB_ADDR_W-1:0] addr, logic [31:0] data);
  bit slverr = 1;
  for (int attempt = 0; attempt < 20 && slverr; attempt++) begin
    if (attempt > 0) wait_cycles(rng.range(1, 23));
    wait_status(STATUS_QUIESCED, 1'b1, 20000);
    apb.write(addr, data, slverr);
    if (slverr) $display("NOTE @%0d: write of 0x%08h to 0x%03h refused after STATUS.QUIESCED was seen", cycle,
                         data, addr);
  end
  if (slverr) tb_error($sformatf("write of 0x%08h to 0x%03h refused 20 times while quiesced", data, addr));
endtask

// Fraction of STATUS reads with QUIESCED set
task automatic sample_quiesced(int unsigned reads, output int unsigned set);
  logic [31:0] status;
  set = 0;
  for (int unsigned i = 0; i < reads; i++) begin
    apb.read_ok(REG_STATUS, status);
    set += status[STATUS_QUIESCED];
  end
endtask

task automatic wait_init();
  wait_status(STATUS_INIT_DONE, 1'b1, 20000);
endtask

function automatic int unsigned open_work();
  int unsigned count = 0;
  for (int p = 0; p < NUM_PC; p++) if (axi[p] != null) count += axi[p].pending();
  return count;
endfunction

task automatic wait_idle();
  while (open_work() != 0) @(posedge clk);
endtask

function automatic void report_open();
  for (int p = 0; p < NUM_PC; p++) begin
    if (axi[p] == null) continue;
    $display("  PC%0d: %0d queued AW, %0d queued W, %0d queued AR, %0d writes and %0d reads open", p,
             axi[p].aw_queue.size(), axi[p].w_queue.size(), axi[p].ar_queue.size(), axi[p].writes_open,
             axi[p].reads_open);
    sb[p].report_outstanding();
  end
endfunction

// A failed requirement of the test itself (a cover point it must reach)
function automatic void require(bit condition, string text);
  requirements++;
  if (!condition) tb_error($sformatf("requirement not met: %s", text));
endfunction

function automatic void perf(string name, int unsigned pc, real value, string unit, string relation,
                             real target);
  bit met = (relation == ">=") ? (value >= target) : (value <= target);
  $display("PERF %s %s pc%0d %0.1f %s target %s %0.1f %s", BUILD, name, pc, value, unit, relation, target,
           met ? "OK" : "MISS");
endfunction

function automatic void test_end(bit failed);
  int unsigned total = tb_errors;
  if (finished) return;
  finished = 1;
  if (apb != null) total += apb.errors;
  for (int p = 0; p < NUM_PC; p++) begin
    int unsigned violations = stack_violations(p);
    if (sb[p] != null) begin
      sb[p].summary();
      total += sb[p].errors;
      if (!failed && sb[p].outstanding() != 0) begin
        $display("ERROR PC%0d: %0d bursts still open at the end", p, sb[p].outstanding());
        total++;
      end
    end
    $display("PC%0d: stack violations %0d, worst refresh lag %0d, commands ACT %0d RD %0d WR %0d PRE %0d PREA %0d REFPB %0d REFAB %0d MRW %0d",
             p, violations, stack_worst_lag(p), commands(p, CMD_ACT), commands(p, CMD_RD), commands(p, CMD_WR),
             commands(p, CMD_PRE), commands(p, CMD_PREA), commands(p, CMD_REFPB), commands(p, CMD_REFAB),
             commands(p, CMD_MRW));
    total += violations;
    if (violations != 0) stack_report(p);
  end
  if (failed || total != 0) begin
    $display("FAIL %s build=%s seed=%0d errors=%0d cycle=%0d", test_name, BUILD, seed, total, cycle);
    $fatal(1, "test failed");
  end else begin
    $display("PASS %s build=%s seed=%0d cycles=%0d checks=%0d", test_name, BUILD, seed, cycle, requirements);
    $finish;
  end
endfunction

// Traffic generation
function automatic ilo_traffic_t default_shape();
  ilo_traffic_t shape;
  shape.read_pct    = 50;
  shape.id_base     = 0;
  shape.ids         = 64;
  shape.hot_pct     = 30;
  shape.hot_lines   = 32;
  shape.hot_base    = 64'h0010_0000;
  shape.hot_stride  = 1;
  shape.full_pct    = 40;
  shape.narrow_pct  = 50;
  shape.max_len     = 15;
  shape.partial_pct = 30;
  shape.lock_pct    = 2;
  return shape;
endfunction

function automatic longint unsigned alias_bits();
  if (ADDR_W >= AXI_ADDR_W) return 0;
  return longint'(rng.range(0, (1 << (AXI_ADDR_W - ADDR_W)) - 1)) << ADDR_W;
endfunction

function automatic ilo_axi_txn make_txn(bit write, ilo_traffic_t shape);
  ilo_axi_txn      txn = new();
  longint unsigned addr;
  int unsigned     size;
  int unsigned     size_bytes;
  bit              hot = rng.chance(shape.hot_pct);

  txn.write     = write;
  txn.ax        = '0;
  txn.ax.id     = axi_id_t'(shape.id_base + rng.range(0, shape.ids - 1));
  txn.ax.lock   = rng.chance(shape.lock_pct);
  txn.ax.cache  = 4'(rng.next32());
  txn.ax.prot   = 3'(rng.next32());
  txn.ax.qos    = 4'(rng.next32());

  if (hot) begin
    addr = shape.hot_base + longint'(rng.range(0, shape.hot_lines - 1)) * shape.hot_stride * LINE_BYTES;
    addr |= alias_bits();
  end else begin
    addr = longint'(rng.next32()) & ((64'd1 << AXI_ADDR_W) - 1);
  end

  if (rng.chance(shape.full_pct)) begin
    txn.ax.burst = BURST_INCR;
    txn.ax.size  = 3'd6;
    txn.ax.len   = 0;
    txn.ax.addr  = axi_addr_t'(addr & ~longint'(LINE_BYTES - 1));
  end else begin
    int unsigned kind = rng.range(0, 99);
    size       = rng.chance(shape.narrow_pct) ? rng.range(0, 5) : 6;
    size_bytes = 1 << size;
    txn.ax.size = 3'(size);
    if (kind < 50) begin
      int unsigned room;
      txn.ax.burst = BURST_INCR;
      if (rng.chance(70)) addr &= ~longint'(size_bytes - 1);
      room = (4096 - ((addr & ~longint'(size_bytes - 1)) % 4096)) / size_bytes;
      txn.ax.len = 8'(rng.range(0, (shape.max_len < room - 1) ? shape.max_len : room - 1));
    end else if (kind < 75) begin
      int unsigned lens[4] = '{1, 3, 7, 15};
      txn.ax.burst = BURST_WRAP;
      addr &= ~longint'(size_bytes - 1);
      txn.ax.len = 8'(lens[rng.range(0, 3)]);
    end else begin
      txn.ax.burst = BURST_FIXED;
      if (rng.chance(70)) addr &= ~longint'(size_bytes - 1);
      txn.ax.len = 8'(rng.range(0, shape.max_len < 15 ? shape.max_len : 15));
    end
    txn.ax.addr = axi_addr_t'(addr);
  end

  if (write) fill_write(txn, shape.partial_pct);
  return txn;
endfunction

// Write data and strobes within each beat's lanes
function automatic void fill_write(ilo_axi_txn txn, int unsigned partial_pct);
  txn.data.delete();
  txn.strb.delete();
  for (int unsigned beat = 0; beat < txn.beats(); beat++) begin
    line_strb_t lanes = ilo_scoreboard::beat_lanes(txn.ax, beat);
    line_strb_t strb = lanes;
    if (rng.chance(partial_pct)) begin
      strb = lanes & line_strb_t'(rng.next64());
      if (rng.chance(3)) strb = '0;
    end
    txn.data.push_back(rng.line());
    txn.strb.push_back(strb);
  end
endfunction

function automatic ilo_axi_txn make_burst(bit write, axi_id_t id, longint unsigned addr, int unsigned len,
                                          int unsigned size, axi_burst_e burst);
  ilo_axi_txn txn = new();
  txn.write    = write;
  txn.ax       = '0;
  txn.ax.id    = id;
  txn.ax.addr  = axi_addr_t'(addr);
  txn.ax.len   = 8'(len);
  txn.ax.size  = 3'(size);
  txn.ax.burst = burst;
  if (write) fill_write(txn, 0);
  return txn;
endfunction

function automatic ilo_axi_txn line_write(axi_id_t id, longint unsigned addr);
  return make_burst(1'b1, id, addr & ~longint'(LINE_BYTES - 1), 0, 6, BURST_INCR);
endfunction

function automatic ilo_axi_txn line_read(axi_id_t id, longint unsigned addr);
  return make_burst(1'b0, id, addr & ~longint'(LINE_BYTES - 1), 0, 6, BURST_INCR);
endfunction

task automatic push_random(int unsigned pc, int unsigned count, ilo_traffic_t shape);
  for (int unsigned i = 0; i < count; i++) axi[pc].push(make_txn(!rng.chance(shape.read_pct), shape));
endtask

// Keep the master of each fed PC supplied with bursts
task automatic feeder(int unsigned pc);
  forever begin
    @(posedge clk);
    if (feed_on[pc] && rst_n) begin
      while (axi[pc].ar_queue.size() + axi[pc].aw_queue.size() < feed_depth) begin
        axi[pc].push(make_txn(!rng.chance(feed_shape[pc].read_pct), feed_shape[pc]));
      end
    end
  end
endtask

task automatic wait_done(ilo_axi_txn txn, int unsigned limit, string what);
  int unsigned waited = 0;
  while (!txn.done && waited < limit) begin
    @(posedge clk);
    waited++;
  end
  if (!txn.done) tb_error($sformatf("%s not done within %0d cycles: %s", what, limit, txn.describe()));
endtask

// Tests

// Every burst type, size and a few lengths, written and read back
task automatic test_bursts();
  axi_burst_e  bursts[3] = '{BURST_INCR, BURST_WRAP, BURST_FIXED};
  int unsigned lens[4] = '{0, 1, 3, 15};
  int unsigned wrap_lens[4] = '{1, 3, 7, 15};
  for (int p = 0; p < NUM_PC; p++) begin
    longint unsigned base = 64'h0020_0000 + 64'h1_0000 * rng.range(0, 255);
    ilo_axi_txn      list[$];
    int unsigned     slot = 0;
    foreach (bursts[k]) begin
      for (int unsigned size = 0; size <= 6; size++) begin
        foreach (lens[l]) begin
          longint unsigned addr = base + slot * 4096 + ((rng.range(0, 63) << size) % 1024);
          if (bursts[k] != BURST_INCR) addr &= ~longint'((1 << size) - 1);
          list.push_back(make_burst(1'b1, axi_id_t'(rng.range(0, 7)), addr,
                                    bursts[k] == BURST_WRAP ? wrap_lens[l] : lens[l], size, bursts[k]));
          slot++;
        end
      end
    end
    // Writes, then reads of the same bursts, then both at once
    foreach (list[i]) axi[p].push(list[i]);
    wait_idle();
    foreach (list[i]) axi[p].push(make_burst(1'b0, axi_id_t'(8 + rng.range(0, 7)), list[i].ax.addr, list[i].ax.len,
                                             list[i].ax.size, list[i].ax.burst));
    wait_idle();
    foreach (list[i]) begin
      ilo_axi_txn again = make_burst(1'b1, axi_id_t'(16 + rng.range(0, 7)), list[i].ax.addr, list[i].ax.len,
                                     list[i].ax.size, list[i].ax.burst);
      fill_write(again, 50);
      axi[p].push(again);
      axi[p].push(make_burst(1'b0, axi_id_t'(24 + rng.range(0, 7)), list[i].ax.addr, list[i].ax.len,
                             list[i].ax.size, list[i].ax.burst));
    end
    wait_idle();
    require(sb[p].cov_burst[BURST_WRAP] > 0 && sb[p].cov_burst[BURST_FIXED] > 0 && sb[p].cov_narrow > 0,
            "every burst type and narrow sizes");
  end
endtask

// 64-bit master, 16 beats WRAP from address 72: visits line 1, line 0, line 1
task automatic test_narrow_wrap();
  for (int p = 0; p < NUM_PC; p++) begin
    longint unsigned bases[2] = '{0, 64'h0040_0000 + 64'h80 * rng.range(0, 4095)};
    foreach (bases[i]) begin
      ilo_axi_txn wr;
      axi[p].push(line_write(1, bases[i]));
      axi[p].push(line_write(1, bases[i] + 64));
      wait_idle();
      axi[p].push(make_burst(1'b0, 2, bases[i] + 72, 15, 3, BURST_WRAP));
      wait_idle();
      wr = make_burst(1'b1, 3, bases[i] + 72, 15, 3, BURST_WRAP);
      axi[p].push(wr);
      wait_idle();
      axi[p].push(make_burst(1'b0, 4, bases[i] + 72, 15, 3, BURST_WRAP));
      axi[p].push(line_read(5, bases[i]));
      axi[p].push(line_read(5, bases[i] + 64));
      wait_idle();
      // Write and read of the same window in flight together, partial strobes
      wr = make_burst(1'b1, 6, bases[i] + 72, 15, 3, BURST_WRAP);
      fill_write(wr, 60);
      axi[p].push(wr);
      axi[p].push(make_burst(1'b0, 7, bases[i] + 72, 15, 3, BURST_WRAP));
      wait_idle();
      axi[p].push(make_burst(1'b0, 8, bases[i] + 72, 15, 3, BURST_WRAP));
      wait_idle();
    end
    require(sb[p].cov_revisit >= 10, "narrow WRAP bursts that revisit their first line");
  end
endtask

// Partial writes (random strobes) over a few lines, with reads between
task automatic test_partial();
  ilo_traffic_t shape = default_shape();
  shape.hot_pct     = 100;
  shape.hot_lines   = 16;
  shape.hot_stride  = 5;
  shape.partial_pct = 80;
  shape.read_pct    = 30;
  shape.ids         = 8;
  for (int p = 0; p < NUM_PC; p++) push_random(p, 400, shape);
  wait_idle();
  for (int p = 0; p < NUM_PC; p++)
    for (int l = 0; l < 16; l++) axi[p].push(line_read(9, shape.hot_base + l * 5 * LINE_BYTES));
  wait_idle();
  for (int p = 0; p < NUM_PC; p++) require(sb[p].cov_partial >= 100, "partial line writes");
endtask

// Reads and writes of many IDs meeting on a few lines
task automatic test_hazard();
  ilo_traffic_t shape = default_shape();
  shape.hot_pct    = 90;
  shape.hot_lines  = 8;
  shape.hot_stride = 17;
  shape.ids        = 16;
  for (int p = 0; p < NUM_PC; p++) push_random(p, 1500, shape);
  wait_idle();
  for (int p = 0; p < NUM_PC; p++) begin
    require(sb[p].cov_race > 0, "reads in flight with a write to their line");
    require(sb[p].cov_old_seen > 0 && sb[p].cov_new_seen > 0, "races resolved both ways");
  end
endtask

// Refresh under 2:1 traffic with a short postponement limit
task automatic test_refresh(bit all_bank);
  localparam int unsigned POSTPONE = 2;
  longint unsigned start;
  int unsigned     refpb0[NUM_PC];
  int unsigned     refab0[NUM_PC];
  ilo_traffic_t    shape = default_shape();
  timing_cfg_t     timing = test_timing();

  // The catch-up count is taken from CTRL when the settle wait ends
  apb.write_ok(REG_CTRL, ctrl_word(1'b1, 1'b0, POSTPONE));
  for (int p = 0; p < NUM_PC; p++) stack_setup(p, timing, POSTPONE);
  wait_init();
  if (all_bank) begin
    apb.write_ok(REG_CTRL, ctrl_word(1'b0, 1'b0, POSTPONE));
    write_quiesced(REG_CTRL, ctrl_word(1'b0, 1'b1, POSTPONE));
    apb.write_ok(REG_CTRL, ctrl_word(1'b1, 1'b1, POSTPONE));
  end

  shape.read_pct = 67;
  shape.full_pct = 80;
  shape.hot_pct  = 10;
  for (int p = 0; p < NUM_PC; p++) begin
    refpb0[p]     = commands(p, CMD_REFPB);
    refab0[p]     = commands(p, CMD_REFAB);
    feed_shape[p] = shape;
    feed_on[p]    = 1;
  end
  start = cycle;
  wait_cycles(8 * timing.t_refi);
  for (int p = 0; p < NUM_PC; p++) feed_on[p] = 0;
  wait_idle();

  for (int p = 0; p < NUM_PC; p++) begin
    int unsigned intervals = int'((cycle - start) / timing.t_refi);
    int unsigned pb = commands(p, CMD_REFPB) - refpb0[p];
    int unsigned ab = commands(p, CMD_REFAB) - refab0[p];
    $display("PC%0d: %0d per-bank and %0d all-bank refreshes in %0d intervals", p, pb, ab, intervals);
    if (all_bank) begin
      require(pb == 0, "no per-bank refresh in all-bank mode");
      require(ab >= intervals - 2 * POSTPONE - 1, "all-bank refreshes keep up");
    end else begin
      require(ab == 0, "no all-bank refresh in per-bank mode");
      require(pb >= NUM_BANKS * (intervals - 2 * POSTPONE - 1), "per-bank refreshes keep up");
    end
    require(sb[p].reads_done > 1000, "traffic during refresh");
  end
endtask

// Narrow partial writes flood the write queue past the high watermark
task automatic test_drain_hiwater();
  ilo_traffic_t    shape = default_shape();
  int unsigned     backlog_max[NUM_PC];
  shape.read_pct    = 15;
  shape.hot_pct     = 50;
  shape.hot_lines   = 256;
  shape.hot_stride  = 3;
  shape.full_pct    = 0;
  shape.narrow_pct  = 100;
  shape.max_len     = 3;
  shape.partial_pct = 100;
  shape.ids         = 4;
  for (int p = 0; p < NUM_PC; p++) begin
    axi[p].set_shape(0, 0);
    axi[p].max_writes = 256;
    push_random(p, 600, shape);
  end
  while (open_work() != 0) begin
    @(posedge clk);
    for (int p = 0; p < NUM_PC; p++) begin
      int backlog = int'(sb[p].b_visits) - int'(commands(p, CMD_WR));
      if (backlog > int'(backlog_max[p])) backlog_max[p] = backlog;
    end
  end
  for (int p = 0; p < NUM_PC; p++) begin
    $display("PC%0d: at least %0d writes queued at once", p, backlog_max[p]);
    require(backlog_max[p] >= WR_HI_MARK, "write queue at the high watermark");
  end
endtask

// One queued write, a read waiting on it, and reads streaming on other IDs.
// The write age limit is set past the bound so only the drain rule can help.
task automatic test_drain_wait_read();
  ilo_traffic_t shape = default_shape();
  apb.write_ok(REG_SCHED1, {6'd0, 10'd1023, 6'd0, 10'd256});
  shape.read_pct  = 100;
  shape.full_pct  = 100;
  shape.hot_pct   = 0;
  shape.id_base   = 0;
  shape.ids       = 16;
  feed_depth      = 32;
  for (int p = 0; p < NUM_PC; p++) begin
    axi[p].set_shape(0, 0);
    feed_shape[p] = shape;
    feed_on[p]    = 1;
  end
  wait_cycles(500);
  for (int round = 0; round < 3; round++) begin
    for (int p = 0; p < NUM_PC; p++) begin
      longint unsigned line = 64'h0080_0000 + 64'h40 * rng.range(0, 65535);
      ilo_axi_txn      wr = line_write(40, line);
      ilo_axi_txn      rd = line_read(41, line);
      axi[p].push(wr);
      wait_done(wr, 2000, "write");
      axi[p].push(rd);
      while (!rd.accepted) @(posedge clk);
      wait_done(rd, 800, "read waiting on a queued write");
      $display("PC%0d: waiting read took %0d cycles", p, rd.done_cycle - rd.addr_cycle);
    end
  end
  for (int p = 0; p < NUM_PC; p++) feed_on[p] = 0;
  wait_idle();
endtask

// R1, W, R2 to one line while full-line writes stream on other IDs
task automatic test_drain_r1wr2();
  ilo_traffic_t shape = default_shape();
  shape.read_pct = 0;
  shape.full_pct = 100;
  shape.hot_pct  = 0;
  shape.ids      = 8;
  feed_depth     = 32;
  for (int p = 0; p < NUM_PC; p++) begin
    axi[p].set_shape(0, 0);
    feed_shape[p] = shape;
    feed_on[p]    = 1;
  end
  wait_cycles(500);
  for (int round = 0; round < 3; round++) begin
    for (int p = 0; p < NUM_PC; p++) begin
      longint unsigned line = 64'h00C0_0000 + 64'h40 * rng.range(0, 65535);
      ilo_axi_txn      r1 = line_read(50, line);
      ilo_axi_txn      wr = line_write(51, line);
      ilo_axi_txn      r2 = line_read(52, line);
      axi[p].push(r1);
      while (!r1.accepted) @(posedge clk);
      axi[p].push(wr);
      wait_done(wr, 3000, "write between two reads");
      axi[p].push(r2);
      wait_done(r1, 3000, "first read");
      wait_done(r2, 3000, "second read");
    end
  end
  for (int p = 0; p < NUM_PC; p++) feed_on[p] = 0;
  wait_idle();
endtask

// Reset of the controller alone in mid-traffic, then an access in the first
// cycle after it
task automatic test_reset_traffic();
  ilo_traffic_t    shape = default_shape();
  ilo_axi_txn      first[$];
  shape.hot_pct   = 60;
  shape.hot_lines = 64;
  for (int p = 0; p < NUM_PC; p++) begin
    sb[p].model.track_reset = 1;
    feed_shape[p]           = shape;
    feed_on[p]              = 1;
  end
  for (int round = 0; round < 2; round++) begin
    wait_cycles(rng.range(300, 2500));
    for (int p = 0; p < NUM_PC; p++) feed_on[p] = 0;
    set_reset(1'b0);
    stack_listen(1'b0);
    for (int p = 0; p < NUM_PC; p++) sb[p].controller_reset();
    wait_cycles(8);
    first.delete();
    for (int p = 0; p < NUM_PC; p++) begin
      longint unsigned hot = shape.hot_base + 64'h40 * rng.range(0, shape.hot_lines - 1);
      ilo_axi_txn      burst[3];
      burst[0] = line_read(60, hot);
      burst[1] = line_write(61, hot + 64'h40);
      burst[2] = line_read(62, hot + 64'h40);
      foreach (burst[i]) begin
        axi[p].push(burst[i]);
        first.push_back(burst[i]);
      end
    end
    wait_cycles(rng.range(1, 12));
    stack_listen(1'b1);
    set_reset(1'b1);
    wait_idle();
    foreach (first[i]) require(first[i].done, "access from the first cycle after reset performed");
    require(init_on_phy, "initialization after the reset");
    for (int p = 0; p < NUM_PC; p++) feed_on[p] = 1;
  end
  wait_cycles(2000);
  for (int p = 0; p < NUM_PC; p++) feed_on[p] = 0;
  wait_idle();
  // Read back the whole hot region
  for (int p = 0; p < NUM_PC; p++)
    for (int l = 0; l < shape.hot_lines; l++) axi[p].push(line_read(63, shape.hot_base + l * LINE_BYTES));
  wait_idle();
endtask

// Accesses presented from the first cycle after the power-on reset, and APB
// answering from that cycle
task automatic test_first_access();
  logic [31:0] id;
  for (int p = 0; p < NUM_PC; p++) begin
    axi[p].push(line_write(1, 64'h1000));
    axi[p].push(line_read(2, 64'h1000));
    axi[p].push(make_burst(1'b0, 3, 64'h2000, 3, 6, BURST_INCR));
  end
  set_reset(1'b1);
  apb.read_ok(REG_ID, id);
  require(id == 32'h494C_4F48, "ID register readable right after reset");
  wait_idle();
  require(init_on_phy, "initialization sequence on the PHY");
endtask

// Locked registers refuse writes unless quiesced
task automatic test_reg_lock();
  logic [31:0]  value;
  bit           slverr;
  int unsigned  quiet;
  ilo_traffic_t shape = default_shape();

  apb.read_ok(REG_ID, value);
  require(value == 32'h494C_4F48, "ID");
  apb.read_ok(REG_VERSION, value);
  require(value[19:16] == NUM_PC && value[23:20] == NUM_SID, "VERSION build fields");
  apb.read_ok(REG_TIMING0, value);
  require(value == 32'h140E_0606, "TIMING0 reset value");
  apb.read_ok(REG_TIMING3, value);
  require(value == 32'h0440_0607, "TIMING3 reset value");
  apb.read_ok(REG_LATENCY, value);
  require(value == 32'h0606_0308, "LATENCY reset value");
  apb.read(12'h01C, value, slverr);
  require(slverr, "unmapped address answers PSLVERR");
  apb.read(REG_PC_BASE + NUM_PC * REG_PC_STRIDE, value, slverr);
  require(slverr, "error-log block of a PC the build lacks answers PSLVERR");

  wait_init();
  for (int p = 0; p < NUM_PC; p++) begin
    feed_shape[p] = shape;
    feed_on[p]    = 1;
  end
  wait_cycles(300);

  // Not quiesced: refused and unchanged
  apb.write(REG_TIMING0, 32'h140E_0607, slverr);
  require(slverr, "TIMING0 write under traffic answers PSLVERR");
  apb.read_ok(REG_TIMING0, value);
  require(value == 32'h140E_0606, "TIMING0 unchanged after refused write");
  apb.write(REG_LATENCY, 32'h0606_030A, slverr);
  require(slverr, "LATENCY write under traffic answers PSLVERR");
  apb.read_ok(REG_LATENCY, value);
  require(value == 32'h0606_0308, "LATENCY unchanged");
  apb.write(REG_MR_TABLE0, 32'h1234_5678, slverr);
  require(slverr, "MR_TABLE write under traffic answers PSLVERR");
  apb.read_ok(REG_MR_TABLE0, value);
  require(value == 32'h0, "MR_TABLE0 unchanged");
  apb.write(REG_CTRL, ctrl_word(1'b0, 1'b1, 8), slverr);
  require(slverr, "CTRL.REF_MODE change under traffic answers PSLVERR");
  apb.read_ok(REG_CTRL, value);
  require(value == 32'h0000_0883, "CTRL unchanged, ENABLE still set");
  apb.write(REG_CMD, 32'h1, slverr);
  require(slverr, "CMD request under traffic answers PSLVERR");

  // Drain, quiesce, write, resume
  for (int p = 0; p < NUM_PC; p++) feed_on[p] = 0;
  wait_idle();
  apb.write_ok(REG_CTRL, ctrl_word(1'b0, 1'b0, 8));
  wait_status(STATUS_QUIESCED, 1'b1, 20000);
  sample_quiesced(50, quiet);
  $display("STATUS.QUIESCED set in %0d of 50 reads while disabled and idle", quiet);
  write_quiesced(REG_TIMING0, 32'h140E_0607);
  apb.read_ok(REG_TIMING0, value);
  require(value == 32'h140E_0607, "TIMING0 takes the new value");

  // REF_MODE may change while quiesced, alone or together with ENABLE
  write_quiesced(REG_CTRL, ctrl_word(1'b0, 1'b1, 8));
  write_quiesced(REG_CTRL, ctrl_word(1'b0, 1'b0, 8));
  write_quiesced(REG_CTRL, ctrl_word(1'b1, 1'b1, 8));
  apb.read_ok(REG_CTRL, value);
  require(value == ctrl_word(1'b1, 1'b1, 8), "CTRL takes REF_MODE and ENABLE from one write");
  apb.write_ok(REG_CTRL, ctrl_word(1'b0, 1'b1, 8));
  write_quiesced(REG_CTRL, ctrl_word(1'b0, 1'b0, 8));
  apb.write_ok(REG_CTRL, ctrl_word(1'b1, 1'b0, 8));
  for (int p = 0; p < NUM_PC; p++) feed_on[p] = 1;
  wait_cycles(1500);
  for (int p = 0; p < NUM_PC; p++) feed_on[p] = 0;
  wait_idle();
  apb.read(REG_STATUS, value, slverr);
  require(!slverr && value[STATUS_INIT_DONE], "STATUS readable");
endtask

// Uncorrectable words from the galois vector file (both codewords' status
// given; a word with either codeword uncorrectable reads back poisoned)
typedef struct {
  line_data_t data;
  check_t     check;
} ilo_raw_word_t;

function automatic void load_uncorrectable(ref ilo_raw_word_t words[$], input int unsigned count);
  string         path;
  int            fd;
  string         text;
  int unsigned   kind0;
  int unsigned   kind1;
  int unsigned   status0;
  int unsigned   status1;
  ilo_raw_word_t word;
  if (!$value$plusargs("RS_VECTORS=%s", path)) path = "dv/tests/cases/rs_vectors.txt";
  fd = $fopen(path, "r");
  if (fd == 0) begin
    tb_error($sformatf("cannot open %s", path));
    return;
  end
  while (words.size() < count && $fgets(text, fd) != 0) begin
    if (text.len() < 2 || text.substr(0, 1) != "V ") continue;
    if ($sscanf(text, "V %d %d %h %h %d %d", kind0, kind1, word.data, word.check, status0, status1) != 6) continue;
    if ((status0 == 2 && kind0 inside {3, 4}) || (status1 == 2 && kind1 inside {3, 4})) words.push_back(word);
  end
  $fclose(fd);
  if (words.size() < count) tb_error($sformatf("only %0d uncorrectable words in %s", words.size(), path));
endfunction

// Poisoned lines: SLVERR on every beat, a write meeting a poisoned read, a
// partial write that keeps the poison, and the error log when asked
task automatic test_poison(bit check_log);
  ilo_raw_word_t words[$];
  load_uncorrectable(words, 4 * NUM_PC);
  wait_init();
  for (int p = 0; p < NUM_PC; p++) begin
    longint unsigned addr[4];
    line_addr_t      line[4];
    ilo_axi_txn      rd;
    ilo_axi_txn      wr;
    logic [31:0]     count;
    logic [31:0]     merges;
    logic [31:0]     first;
    foreach (addr[i]) begin
      addr[i] = 64'h0300_0000 + 64'h10_0000 * i + 64'h40 * rng.range(0, 4095);
      line[i] = line_addr_t'(sb[p].line_of(addr[i]));
      stack_poke(p, line[i], words[4*p+i].data, words[4*p+i].check);
      sb[p].poison_line(longint'(line[i]));
    end

    // Full and narrow reads of a poisoned line
    axi[p].push(line_read(1, addr[0]));
    axi[p].push(make_burst(1'b0, 1, addr[0] + 8, 3, 3, BURST_INCR));
    wait_idle();

    // A full write after a poisoned read that is already enqueued
    rd = line_read(2, addr[1]);
    axi[p].push(rd);
    while (!rd.accepted) @(posedge clk);
    wait_cycles(20);
    wr = line_write(3, addr[1]);
    axi[p].push(wr);
    wait_done(wr, 3000, "write behind a poisoned read");
    axi[p].push(line_read(4, addr[1]));
    wait_idle();
    require(rd.slverr_beats == 1, "poisoned read ahead of the write answers SLVERR");

    // A partial write keeps the poison until a full-line write
    wr = line_write(5, addr[2]);
    wr.strb[0] = {32'h0, 32'hFFFF_FFFF};
    axi[p].push(wr);
    wait_idle();
    rd = line_read(6, addr[2]);
    axi[p].push(rd);
    wait_idle();
    require(rd.slverr_beats == 1, "partial write leaves the line poisoned");
    axi[p].push(line_write(7, addr[2]));
    wait_idle();
    rd = line_read(8, addr[2]);
    axi[p].push(rd);
    wait_idle();
    require(rd.slverr_beats == 0, "full-line write clears the poison");

    // Read and write of a poisoned line on two IDs at once
    axi[p].push(line_write(9, addr[3]));
    axi[p].push(line_read(10, addr[3]));
    wait_idle();

    if (check_log) begin
      apb.read_ok(REG_PC_BASE + p * REG_PC_STRIDE + REG_CNT_UNCORRECTABLE, count);
      apb.read_ok(REG_PC_BASE + p * REG_PC_STRIDE + REG_CNT_MERGE_UNCORRECTABLE, merges);
      apb.read_ok(REG_PC_BASE + p * REG_PC_STRIDE + REG_FIRST_UE_ADDR, first);
      $display("PC%0d: %0d SLVERR visits, CNT_UNCORRECTABLE %0d, CNT_MERGE_UNCORRECTABLE %0d, FIRST_UE_ADDR 0x%08h",
               p, sb[p].cov_slverr, count, merges, first);
      require(count >= sb[p].cov_slverr && count <= sb[p].cov_slverr + 1, "uncorrectable reads counted");
      require(merges == 1, "uncorrectable merge read counted");
      require(first[31] && first[24:0] == 25'(line[0]), "first uncorrectable line captured");
    end
    require(sb[p].cov_slverr >= 4, "SLVERR visits");
  end
endtask

// CTRL.ENABLE cleared with bursts in flight: accepted bursts (including W
// beats still to come) complete, nothing new is accepted, and the PCs quiesce
task automatic test_disable_traffic();
  ilo_traffic_t shape = default_shape();
  int unsigned  accepted[NUM_PC];
  shape.full_pct = 10;
  shape.max_len  = 31;
  wait_init();
  for (int p = 0; p < NUM_PC; p++) begin
    axi[p].set_shape(40, 20);
    feed_shape[p] = shape;
    feed_on[p]    = 1;
  end
  wait_cycles(600);
  apb.write_ok(REG_CTRL, ctrl_word(1'b0, 1'b0, 8));
  wait_cycles(4);
  for (int p = 0; p < NUM_PC; p++) accepted[p] = sb[p].aw_count + sb[p].ar_count;
  wait_cycles(3000);
  for (int p = 0; p < NUM_PC; p++) begin
    feed_on[p] = 0;
    $display("PC%0d: %0d bursts open 3000 cycles after ENABLE was cleared", p, sb[p].outstanding());
    require(sb[p].outstanding() == 0, "accepted bursts complete after ENABLE is cleared");
    if (sb[p].outstanding() != 0) sb[p].report_outstanding();
    require(sb[p].aw_count + sb[p].ar_count == accepted[p], "nothing accepted while disabled");
  end
  wait_status(STATUS_QUIESCED, 1'b1, 2000);
  apb.write_ok(REG_CTRL, ctrl_word(1'b1, 1'b0, 8));
  wait_idle();
endtask

// Everything at once
task automatic test_random(bit bank_hash);
  if (bank_hash) begin
    wait_init();
    apb.write_ok(REG_CTRL, ctrl_word(1'b0, 1'b0, 8));
    write_quiesced(REG_CTRL, ctrl_word(1'b0, 1'b0, 8) | 32'h8);
    apb.write_ok(REG_CTRL, ctrl_word(1'b1, 1'b0, 8) | 32'h8);
  end
  for (int p = 0; p < NUM_PC; p++) begin
    ilo_traffic_t shape = default_shape();
    shape.read_pct    = rng.range(30, 70);
    shape.hot_pct     = rng.range(10, 60);
    shape.hot_lines   = rng.range(4, 128);
    shape.hot_stride  = rng.range(1, 9);
    shape.full_pct    = rng.range(10, 70);
    shape.max_len     = rng.chance(20) ? 255 : 15;
    shape.partial_pct = rng.range(0, 60);
    axi[p].set_shape(rng.range(0, 50), rng.range(0, 60));
    push_random(p, NUM_PC == 1 ? 1500 : 1000, shape);
  end
  wait_idle();
  for (int p = 0; p < NUM_PC; p++) require(sb[p].reads_done > 0 && sb[p].writes_done > 0, "traffic both ways");
endtask

// Performance: streaming reads across bank groups
task automatic test_perf_stream();
  longint unsigned next_addr[NUM_PC];
  for (int p = 0; p < NUM_PC; p++) begin
    axi[p].set_shape(0, 0);
    axi[p].max_reads = 128;
    next_addr[p] = 64'h0100_0000;
  end
  stream_on = 1;
  fork
    while (stream_on) begin
      @(posedge clk);
      for (int p = 0; p < NUM_PC; p++) begin
        while (axi[p].ar_queue.size() < 4) begin
          axi[p].push(make_burst(1'b0, axi_id_t'(rng.range(0, 15)), next_addr[p], 63, 6, BURST_INCR));
          next_addr[p] += 64 * 64;
        end
      end
    end
  join_none
  measure("stream reads", 1000, 4000, 90.0);
  stream_on = 0;
  wait_idle();
endtask

// Performance: 2:1 random 64-byte reads and writes
task automatic test_perf_mixed();
  ilo_traffic_t shape = default_shape();
  shape.read_pct    = 67;
  shape.full_pct    = 100;
  shape.partial_pct = 0;
  shape.hot_pct     = 0;
  feed_depth        = 64;
  for (int p = 0; p < NUM_PC; p++) begin
    axi[p].set_shape(0, 0);
    axi[p].max_reads  = 128;
    axi[p].max_writes = 128;
    feed_shape[p]     = shape;
    feed_on[p]        = 1;
  end
  measure("2:1 random reads and writes", 1000, 6000, 70.0);
  for (int p = 0; p < NUM_PC; p++) feed_on[p] = 0;
  wait_idle();
endtask

task automatic measure(string name, int unsigned warmup, int unsigned length, real target);
  wait_init();
  wait_cycles(warmup);
  for (int p = 0; p < NUM_PC; p++) col_cycles[p] = 0;
  window_cycles = 0;
  window_on     = 1;
  wait_cycles(length);
  window_on = 0;
  for (int p = 0; p < NUM_PC; p++) begin
    $display("PC%0d: %0d column cycles in a window of %0d", p, col_cycles[p], window_cycles);
    perf({name, " data-bus utilization"}, p, 100.0 * real'(col_cycles[p]) / real'(window_cycles), "%", ">=", target);
  end
endtask

// Performance: idle read latency, AR handshake to first R beat
task automatic test_perf_latency();
  timing_cfg_t timing = test_timing();
  real         target = 12.0 + real'(timing.t_rcd) + real'(timing.rl);
  wait_init();
  for (int p = 0; p < NUM_PC; p++) begin
    int unsigned worst = 0;
    int unsigned sum = 0;
    int unsigned latencies[$];
    axi[p].set_shape(0, 0);
    for (int i = 0; i < 8; i++) begin
      ilo_axi_txn rd = line_read(axi_id_t'(i), 64'h0200_0000 + 64'h40 * rng.range(0, 1 << 20));
      wait_cycles(200);
      axi[p].push(rd);
      wait_done(rd, 1000, "idle read");
      begin
        int unsigned latency = int'(rd.first_resp_cycle - rd.addr_cycle);
        $display("PC%0d: idle read 0x%08h latency %0d cycles", p, rd.ax.addr, latency);
        latencies.push_back(latency);
        sum += latency;
        if (latency > worst) worst = latency;
      end
    end
    latencies.sort();
    perf("idle read latency (median of 8)", p, real'(latencies[3] + latencies[4]) / 2.0, "cycles", "<=", target);
    perf("idle read latency (worst of 8)", p, real'(worst), "cycles", "<=", target);
  end
endtask

// Test selection and the common start
initial begin : main
  timing_cfg_t timing;
  timing = test_timing();
  if (!$value$plusargs("TEST=%s", test_name)) test_name = "random";
  if (!$value$plusargs("SEED=%d", seed)) seed = 1;
  void'($value$plusargs("TIMEOUT=%d", cycle_limit));
  rng = new(seed);
  $display("TEST %s build=%s seed=%0d", test_name, BUILD, seed);

  for (int p = 0; p < MAX_PC; p++) stack_setup(p, timing, 8);
  stack_listen(1'b0);
  #1;
  apb = new(u_apb_if);
  apb.idle();
  for (int p = 0; p < NUM_PC; p++) begin
    sb[p]  = new($sformatf("PC%0d", p), ADDR_W);
    axi[p] = new(axi_vif[p], sb[p], p, longint'(seed) * 1000 + p);
    feed_on[p] = 0;
    feed_shape[p] = default_shape();
  end
  for (int p = 0; p < NUM_PC; p++) begin
    automatic int unsigned pc = p;
    fork
      axi[pc].run();
      feeder(pc);
    join_none
  end

  // The stack listens once the reset has reached every flop (see reset_checks)
  wait_cycles(2);
  stack_listen(1'b1);
  wait_cycles(6);
  watchdog_armed = 1;
  // Tests that present work in the first cycle after reset release it themselves
  if (test_name != "first_access") set_reset(1'b1);

  case (test_name)
    "bursts":          test_bursts();
    "narrow_wrap":     test_narrow_wrap();
    "partial":         test_partial();
    "hazard":          test_hazard();
    "refresh_pb":      test_refresh(1'b0);
    "refresh_ab":      test_refresh(1'b1);
    "drain_hiwater":   test_drain_hiwater();
    "drain_wait_read": test_drain_wait_read();
    "drain_r1wr2":     test_drain_r1wr2();
    "reset_traffic":   test_reset_traffic();
    "first_access":    test_first_access();
    "reg_lock":        test_reg_lock();
    "disable_traffic": test_disable_traffic();
    "random":          test_random(1'b0);
    "random_hash":     test_random(1'b1);
    "poison":          test_poison(1'b0);
    "poison_log":      test_poison(1'b1);
    "perf_stream":     test_perf_stream();
    "perf_mixed":      test_perf_mixed();
    "perf_latency":    test_perf_latency();
    default: tb_error($sformatf("unknown test %s", test_name));
  endcase

  wait_idle();
  wait_cycles(200);
  test_end(0);
end
