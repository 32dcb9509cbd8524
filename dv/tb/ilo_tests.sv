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
    cov_bursts_types: cover (sb[p].cov_burst[BURST_WRAP] > 0 && sb[p].cov_burst[BURST_FIXED] > 0 && sb[p].cov_narrow > 0);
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
    cov_narrow_wrap_revisits: cover (sb[p].cov_revisit >= 10);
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
  for (int p = 0; p < NUM_PC; p++) begin
    cov_partial_visits: cover (sb[p].cov_partial >= 100);
  end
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
    cov_hazard_race: cover (sb[p].cov_race > 0);
    cov_hazard_both_ways: cover (sb[p].cov_old_seen > 0 && sb[p].cov_new_seen > 0);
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
      cov_refresh_ab: cover (pb == 0 && ab >= intervals - 2 * POSTPONE - 1);
    end else begin
      require(ab == 0, "no all-bank refresh in per-bank mode");
      require(pb >= NUM_BANKS * (intervals - 2 * POSTPONE - 1), "per-bank refreshes keep up");
      cov_refresh_pb: cover (ab == 0 && pb >= NUM_BANKS * (intervals - 2 * POSTPONE - 1));
    end
    require(sb[p].reads_done > 1000, "traffic during refresh");
  end
endtask

// A second timing set, slower in every spacing and latency and with a
// shorter refresh interval, programmed while quiesced and given to the stack
// models. The stack checks every rule against the new values under 2:1
// traffic in per-bank and then all-bank mode, and idle reads keep to
// 12 + t_rcd + rl of the new set.
localparam logic [APB_ADDR_W-1:0] REG_TIMING1 = 12'h024;
localparam logic [APB_ADDR_W-1:0] REG_TIMING2 = 12'h028;
localparam logic [APB_ADDR_W-1:0] REG_TIMING4 = 12'h030;
localparam logic [APB_ADDR_W-1:0] REG_TIMING5 = 12'h034;

function automatic timing_cfg_t slow_timing();
  timing_cfg_t t = test_timing();
  t.t_rcd     += timer_t'(rng.range(1, 4));
  t.t_rp      += timer_t'(rng.range(1, 4));
  t.t_ras     += timer_t'(rng.range(2, 8));
  t.t_rc       = t.t_ras + t.t_rp + timer_t'(rng.range(0, 3));
  t.t_rtp     += timer_t'(rng.range(1, 3));
  t.t_wr      += timer_t'(rng.range(1, 5));
  t.t_ccd_s   += timer_t'(rng.range(1, 2));
  t.t_ccd_l    = t.t_ccd_s + timer_t'(rng.range(1, 3));
  t.t_rrd_s   += timer_t'(rng.range(1, 2));
  t.t_rrd_l    = t.t_rrd_s + timer_t'(rng.range(1, 3));
  t.t_faw      = 4 * t.t_rrd_s + timer_t'(rng.range(1, 6));
  t.t_wtr_s   += timer_t'(rng.range(1, 3));
  t.t_wtr_l    = t.t_wtr_s + timer_t'(rng.range(1, 4));
  t.t_rtw     += timer_t'(rng.range(1, 4));
  t.t_rfc_pb  += timer_t'(rng.range(4, 32));
  t.t_rfc_ab  += 10'(rng.range(10, 80));
  t.t_rrefd   += timer_t'(rng.range(1, 3));
  t.t_mrd     += timer_t'(rng.range(1, 4));
  t.t_refi    -= 16'(rng.range(300, 500));
  t.rl        += lat_t'(rng.range(1, 6));
  t.wl        += lat_t'(rng.range(1, 4));
  t.alert_lat += lat_t'(rng.range(0, 2));
  t.wpe_lat    = t.wl + lat_t'(rng.range(2, 4));
  return t;
endfunction

function automatic logic [31:0] timing_word(timing_cfg_t t, int unsigned index);
  case (index)
    0: return {t.t_rc, t.t_ras, t.t_rp, t.t_rcd};
    1: return {t.t_ccd_l, t.t_ccd_s, t.t_wr, t.t_rtp};
    2: return {t.t_wtr_s, t.t_faw, t.t_rrd_l, t.t_rrd_s};
    3: return {t.t_rrefd, t.t_rfc_pb, t.t_rtw, t.t_wtr_l};
    4: return {8'd0, t.t_mrd, 6'd0, t.t_rfc_ab};
    5: return {16'd0, t.t_refi};
    default: return {3'd0, t.wpe_lat, 3'd0, t.alert_lat, 3'd0, t.wl, 3'd0, t.rl};
  endcase
endfunction

function automatic int unsigned stack_tight(int unsigned pc, ilo_stack_pkg::timing_rule_e rule);
  return pc == 0 ? u_stack0.tight_count(rule) : u_stack1.tight_count(rule);
endfunction

task automatic test_timing_program();
  localparam int unsigned POSTPONE = 2;
  localparam int unsigned READS = 8;
  logic [APB_ADDR_W-1:0] regs[7] = '{REG_TIMING0, REG_TIMING1, REG_TIMING2, REG_TIMING3, REG_TIMING4,
                                     REG_TIMING5, REG_LATENCY};
  ilo_stack_pkg::timing_rule_e rules[$] = '{ilo_stack_pkg::RULE_TRCD, ilo_stack_pkg::RULE_TRP,
                                            ilo_stack_pkg::RULE_TCCD_S, ilo_stack_pkg::RULE_TCCD_L,
                                            ilo_stack_pkg::RULE_TRRD_S, ilo_stack_pkg::RULE_TFAW,
                                            ilo_stack_pkg::RULE_TRTW, ilo_stack_pkg::RULE_TWTR_S};
  timing_cfg_t  timing = slow_timing();
  ilo_traffic_t shape = default_shape();
  real          target = 12.0 + real'(timing.t_rcd) + real'(timing.rl);
  logic [31:0]  value;

  wait_init();
  $display("timing set: t_rcd %0d t_rp %0d t_ras %0d t_rc %0d t_rtp %0d t_wr %0d t_ccd %0d/%0d t_rrd %0d/%0d t_faw %0d",
           timing.t_rcd, timing.t_rp, timing.t_ras, timing.t_rc, timing.t_rtp, timing.t_wr, timing.t_ccd_s,
           timing.t_ccd_l, timing.t_rrd_s, timing.t_rrd_l, timing.t_faw);
  $display("timing set: t_wtr %0d/%0d t_rtw %0d t_rfc %0d/%0d t_rrefd %0d t_mrd %0d t_refi %0d rl %0d wl %0d alert_lat %0d wpe_lat %0d",
           timing.t_wtr_s, timing.t_wtr_l, timing.t_rtw, timing.t_rfc_pb, timing.t_rfc_ab, timing.t_rrefd,
           timing.t_mrd, timing.t_refi, timing.rl, timing.wl, timing.alert_lat, timing.wpe_lat);

  // Program while quiesced, and the stacks take the same set
  apb.write_ok(REG_CTRL, ctrl_word(1'b0, 1'b0, POSTPONE));
  foreach (regs[i]) write_quiesced(regs[i], timing_word(timing, i));
  for (int p = 0; p < NUM_PC; p++) stack_setup(p, timing, POSTPONE);
  foreach (regs[i]) begin
    apb.read_ok(regs[i], value);
    require(value == timing_word(timing, i), $sformatf("timing register 0x%03h reads back", regs[i]));
  end
  apb.write_ok(REG_CTRL, ctrl_word(1'b1, 1'b0, POSTPONE));

  // 2:1 traffic in per-bank mode, then in all-bank mode
  shape.read_pct = 67;
  shape.hot_pct  = 20;
  for (int mode = 0; mode < 2; mode++) begin
    longint unsigned start = cycle;
    int unsigned     refpb0[NUM_PC];
    int unsigned     refab0[NUM_PC];
    for (int p = 0; p < NUM_PC; p++) begin
      refpb0[p]     = commands(p, CMD_REFPB);
      refab0[p]     = commands(p, CMD_REFAB);
      feed_shape[p] = shape;
      feed_on[p]    = 1;
    end
    wait_cycles(8 * timing.t_refi);
    for (int p = 0; p < NUM_PC; p++) feed_on[p] = 0;
    wait_idle();
    for (int p = 0; p < NUM_PC; p++) begin
      int unsigned intervals = int'((cycle - start) / timing.t_refi);
      int unsigned pb = commands(p, CMD_REFPB) - refpb0[p];
      int unsigned ab = commands(p, CMD_REFAB) - refab0[p];
      $display("PC%0d: %0d per-bank and %0d all-bank refreshes in %0d intervals of %0d cycles", p, pb, ab,
               intervals, timing.t_refi);
      if (mode == 0) require(ab == 0 && pb >= NUM_BANKS * (intervals - 2 * POSTPONE - 1),
                             "per-bank refreshes keep up with the programmed interval");
      else require(pb == 0 && ab >= intervals - 2 * POSTPONE - 1,
                   "all-bank refreshes keep up with the programmed interval");
    end
    if (mode == 0) begin
      apb.write_ok(REG_CTRL, ctrl_word(1'b0, 1'b0, POSTPONE));
      write_quiesced(REG_CTRL, ctrl_word(1'b0, 1'b1, POSTPONE));
      apb.write_ok(REG_CTRL, ctrl_word(1'b1, 1'b1, POSTPONE));
    end
  end

  // Rules met at exactly the programmed spacing, so the new values were used
  for (int p = 0; p < NUM_PC; p++) begin
    string counts = "";
    foreach (rules[i]) begin
      counts = {counts, $sformatf(" %s %0d", ilo_stack_pkg::rule_name(rules[i]), stack_tight(p, rules[i]))};
      require(stack_tight(p, rules[i]) > 0, $sformatf("%s met at exactly its programmed value",
                                                      ilo_stack_pkg::rule_name(rules[i])));
    end
    $display("PC%0d: command pairs at exactly the programmed spacing:%s", p, counts);
    require(sb[p].reads_done > 200 && sb[p].writes_done > 100, "traffic both ways");
  end

  // Idle reads on banks without a refresh under way
  for (int p = 0; p < NUM_PC; p++) begin
    int unsigned worst = 0;
    int unsigned taken = 0;
    axi[p].set_shape(0, 0);
    for (int tries = 0; tries < 3 * READS && taken < READS; tries++) begin
      ilo_axi_txn  rd = line_read(axi_id_t'(tries % 16), 64'h0200_0000 + 64'h40 * rng.range(0, 1 << 20));
      int unsigned latency;
      wait_cycles(200);
      axi[p].push(rd);
      wait_done(rd, 1000, "idle read");
      latency = int'(rd.first_resp_cycle - rd.addr_cycle);
      if (refresh_left(p, rd.ax.addr, rd.addr_cycle, timing) > 0) continue;
      taken++;
      if (latency > worst) worst = latency;
    end
    require(taken == READS, $sformatf("%0d idle reads on banks without a refresh", READS));
    perf("idle read latency, programmed timing (worst of 8)", p, real'(worst), "cycles", "<=", target);
    require(real'(worst) <= target, "idle read latency within 12 + t_rcd + rl of the programmed set");
    cov_timing_program: cover (taken == READS && real'(worst) <= target && tb_errors == 0);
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
    cov_drain_hiwater: cover (backlog_max[p] >= WR_HI_MARK);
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
      cov_drain_wait_read: cover (rd.done && rd.done_cycle - rd.addr_cycle <= 800);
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
      cov_drain_r1wr2: cover (r1.done && wr.done && r2.done);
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
    begin
      int unsigned done = 0;
      foreach (first[i]) done += first[i].done;
      cov_reset_first_access: cover (first.size() > 0 && done == first.size());
    end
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
  cov_first_access: cover (id == 32'h494C_4F48 && open_work() == 0 && init_on_phy);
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
  cov_reg_lock: cover (tb_errors == 0);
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
    cov_poison_ahead: cover (rd.slverr_beats == 1);

    // A partial write keeps the poison until a full-line write
    wr = line_write(5, addr[2]);
    wr.strb[0] = {32'h0, 32'hFFFF_FFFF};
    axi[p].push(wr);
    wait_idle();
    rd = line_read(6, addr[2]);
    axi[p].push(rd);
    wait_idle();
    require(rd.slverr_beats == 1, "partial write leaves the line poisoned");
    cov_poison_partial_keeps: cover (rd.slverr_beats == 1);
    axi[p].push(line_write(7, addr[2]));
    wait_idle();
    rd = line_read(8, addr[2]);
    axi[p].push(rd);
    wait_idle();
    require(rd.slverr_beats == 0, "full-line write clears the poison");
    cov_poison_full_clears: cover (rd.slverr_beats == 0);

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
      cov_poison_log: cover (count >= sb[p].cov_slverr && count <= sb[p].cov_slverr + 1 && merges == 1 &&
                             first[31] && first[24:0] == 25'(line[0]));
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
  cov_disable_traffic: cover (tb_errors == 0);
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
  for (int p = 0; p < NUM_PC; p++) begin
    if (bank_hash) cov_random_hash: cover (sb[p].reads_done > 0 && sb[p].writes_done > 0);
    else cov_random: cover (sb[p].reads_done > 0 && sb[p].writes_done > 0);
  end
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

// Utilization targets hold for the large build. The small build is meant for
// parts that do not need full rate, so with bounded 0 it only reports.
task automatic measure(string name, int unsigned warmup, int unsigned length, real target, bit bounded = 1);
  wait_init();
  wait_cycles(warmup);
  for (int p = 0; p < NUM_PC; p++) col_cycles[p] = 0;
  window_cycles = 0;
  window_on     = 1;
  wait_cycles(length);
  window_on = 0;
  for (int p = 0; p < NUM_PC; p++) begin
    real utilization = 100.0 * real'(col_cycles[p]) / real'(window_cycles);
    $display("PC%0d: %0d column cycles in a window of %0d", p, col_cycles[p], window_cycles);
    if (bounded) begin
      perf({name, " data-bus utilization"}, p, utilization, "%", ">=", target);
      require(utilization >= target, $sformatf("%s data-bus utilization at least %0.1f %%", name, target));
    end else begin
      $display("PERF %s %s data-bus utilization pc%0d %0.1f %% no target on this build", BUILD, name, p,
               utilization);
    end
  end
endtask

// Refreshes on the PHY, for telling apart the idle reads that meet one
longint unsigned refpb_cycle[NUM_PC][NUM_BANKS];
longint unsigned refab_cycle[NUM_PC];
bit              refpb_seen[NUM_PC][NUM_BANKS];
bit              refab_seen[NUM_PC];

always @(posedge clk) begin : refresh_log
  for (int p = 0; p < NUM_PC; p++) begin
    phy_cmd_t mnt;
    mnt = phy_cmd[p][SLOT_MNT];
    if (!rst_n) begin
      refab_seen[p] = 0;
      for (int bank = 0; bank < NUM_BANKS; bank++) refpb_seen[p][bank] = 0;
    end else if (mnt.valid && mnt.cmd == CMD_REFPB) begin
      refpb_cycle[p][int'(mnt.bank) % NUM_BANKS] = cycle;
      refpb_seen[p][int'(mnt.bank) % NUM_BANKS]  = 1;
    end else if (mnt.valid && mnt.cmd == CMD_REFAB) begin
      refab_cycle[p] = cycle;
      refab_seen[p]  = 1;
    end
  end
end

// Cycles of refresh left on the bank of `addr` at cycle `at`, 0 if none is
// under way there
function automatic int unsigned refresh_left(int unsigned pc, longint unsigned addr, longint unsigned at,
                                             timing_cfg_t timing);
  int unsigned     bank = int'(stack_addr(pc, addr).bank) % NUM_BANKS;
  longint unsigned busy_until = 0;
  if (refpb_seen[pc][bank]) busy_until = refpb_cycle[pc][bank] + longint'(timing.t_rfc_pb);
  if (refab_seen[pc] && refab_cycle[pc] + longint'(timing.t_rfc_ab) > busy_until)
    busy_until = refab_cycle[pc] + longint'(timing.t_rfc_ab);
  return busy_until > at ? int'(busy_until - at) : 0;
endfunction

// Performance: idle read latency, AR handshake to first R beat. The figure
// is taken on eight reads whose bank has no refresh under way at the AR
// handshake. Reads that met one are reported on a line of their own.
task automatic test_perf_latency();
  localparam int unsigned READS = 8;
  localparam int unsigned MAX_TRIES = 24;
  timing_cfg_t timing = test_timing();
  real         target = 12.0 + real'(timing.t_rcd) + real'(timing.rl);
  wait_init();
  for (int p = 0; p < NUM_PC; p++) begin
    int unsigned worst = 0;
    int unsigned latencies[$];
    int unsigned met_refresh = 0;
    int unsigned met_worst = 0;
    int unsigned met_beyond = 0;
    int unsigned tries = 0;
    axi[p].set_shape(0, 0);
    while (latencies.size() < READS && tries < MAX_TRIES) begin
      ilo_axi_txn  rd = line_read(axi_id_t'(tries % 16), 64'h0200_0000 + 64'h40 * rng.range(0, 1 << 20));
      int unsigned latency;
      int unsigned left;
      tries++;
      wait_cycles(200);
      axi[p].push(rd);
      wait_done(rd, 1000, "idle read");
      latency = int'(rd.first_resp_cycle - rd.addr_cycle);
      left    = refresh_left(p, rd.ax.addr, rd.addr_cycle, timing);
      if (left > 0) begin
        $display("PC%0d: idle read 0x%08h latency %0d cycles, its bank refreshing for %0d more cycles", p,
                 rd.ax.addr, latency, left);
        met_refresh++;
        if (latency > met_worst) met_worst = latency;
        if (latency > left && latency - left > met_beyond) met_beyond = latency - left;
        continue;
      end
      $display("PC%0d: idle read 0x%08h latency %0d cycles", p, rd.ax.addr, latency);
      latencies.push_back(latency);
      if (latency > worst) worst = latency;
    end
    require(latencies.size() == READS, $sformatf("%0d idle reads on banks without a refresh", READS));
    if (latencies.size() != READS) continue;
    latencies.sort();
    perf("idle read latency (median of 8)", p, real'(latencies[3] + latencies[4]) / 2.0, "cycles", "<=", target);
    perf("idle read latency (worst of 8)", p, real'(worst), "cycles", "<=", target);
    require(real'(worst) <= target, "idle read latency within 12 + t_rcd + rl on banks without a refresh");
    $display("PERF %s idle reads that met a refresh of their bank pc%0d %0d reads, worst %0d cycles, %0d after the refresh ended (reported, no target)",
             BUILD, p, met_refresh, met_worst, met_beyond);
  end
endtask

// Read-link errors

localparam logic [APB_ADDR_W-1:0] REG_CNT_CORRECTED = 12'h000;
localparam logic [APB_ADDR_W-1:0] REG_CNT_LINK_RETRY = 12'h008;
localparam logic [APB_ADDR_W-1:0] REG_CNT_LINK_EXHAUSTED = 12'h014;
localparam logic [APB_ADDR_W-1:0] REG_FIRST_CE_ADDR = 12'h030;
localparam logic [APB_ADDR_W-1:0] REG_FIRST_CE_SYM0 = 12'h034;
localparam logic [APB_ADDR_W-1:0] REG_FIRST_CE_SYM1 = 12'h038;
localparam logic [APB_ADDR_W-1:0] REG_FIRST_CE_SYMC = 12'h03C;

typedef struct {
  int unsigned corrected;
  int unsigned uncorrectable;
  int unsigned link_retry;
  int unsigned link_exhausted;
  int unsigned merge_uncorrectable;
} ilo_errlog_t;

// Column commands on the PHY, kept while col_log_on is set
typedef struct {
  longint unsigned cycle;
  cmd_e            cmd;
  bank_addr_t      bank;
  col_t            col;
} ilo_col_cmd_t;

bit           col_log_on = 0;
ilo_col_cmd_t col_log[NUM_PC][$];

always @(posedge clk) begin : column_log
  if (col_log_on) begin
    for (int p = 0; p < NUM_PC; p++) begin
      phy_cmd_t c;
      c = phy_cmd[p][SLOT_COL];
      if (c.valid && (c.cmd == CMD_RD || c.cmd == CMD_WR))
        col_log[p].push_back('{cycle: cycle, cmd: c.cmd, bank: c.bank, col: c.col});
    end
  end
end

function automatic dram_addr_t stack_addr(int unsigned pc, longint unsigned addr);
  line_addr_t line = line_addr_t'(sb[pc].line_of(addr));
  return pc == 0 ? u_stack0.map_line(line, 1'b0) : u_stack1.map_line(line, 1'b0);
endfunction

// RD and WR carry no row, so the tests keep their lines of one bank on distinct columns
function automatic bit col_hits(int unsigned pc, int unsigned index, longint unsigned addr, cmd_e kind);
  dram_addr_t where = stack_addr(pc, addr);
  return col_log[pc][index].cmd == kind && col_log[pc][index].bank == where.bank &&
         col_log[pc][index].col == where.col;
endfunction

// Column commands of one kind to the line of addr, from log entry `from` on
function automatic int unsigned col_count(int unsigned pc, int unsigned from, longint unsigned addr, cmd_e kind);
  int unsigned count = 0;
  for (int unsigned i = from; i < col_log[pc].size(); i++) if (col_hits(pc, i, addr, kind)) count++;
  return count;
endfunction

function automatic int unsigned link_injected(int unsigned pc);
  return pc == 0 ? u_stack0.injected("link") : u_stack1.injected("link");
endfunction

// A link error that parity catches, on the next read of the PC
function automatic void inject_link(int unsigned pc, int symbols);
  if (pc == 0) u_stack0.link_error(symbols, -1, 1'b1);
  else u_stack1.link_error(symbols, -1, 1'b1);
endfunction

function automatic void inject_link_mask(int unsigned pc, line_data_t data, check_t check);
  if (pc == 0) u_stack0.link_error_mask(data, check, 1'b1);
  else u_stack1.link_error_mask(data, check, 1'b1);
endfunction

// Beat-group parity of a word, from the data layout of the interface
// specification and independent of the stack model
function automatic beat_par_t layout_parity(line_data_t data, check_t check);
  beat_par_t par = '0;
  for (int g = 0; g < BEAT_GROUPS; g++) begin
    int cw = g / 2;
    int low = 4 * (g % 2);
    for (int s = 0; s < RS_K; s++) par[g] ^= ^data[8*(RS_K*cw+s)+low+:4];
    for (int j = 0; j < RS_CHECK; j++) par[g] ^= ^check[8*(RS_CHECK*cw+j)+low+:4];
  end
  return par;
endfunction

// Received words that galois reports uncorrectable (three or four symbol
// errors in a codeword) and whose beat-group parity is not all zero. We XOR
// the whole word onto the read. The decoder sees only the syndrome, which is
// the word's own because the stored line is a codeword, and the parity
// sent with the line no longer matches.
function automatic void load_link_patterns(ref ilo_raw_word_t patterns[$], input int unsigned count);
  string         path;
  int            fd;
  string         text;
  int unsigned   kind0;
  int unsigned   kind1;
  int unsigned   status0;
  int unsigned   status1;
  ilo_raw_word_t pattern;
  if (!$value$plusargs("RS_VECTORS=%s", path)) path = "dv/tests/cases/rs_vectors.txt";
  fd = $fopen(path, "r");
  if (fd == 0) begin
    tb_error($sformatf("cannot open %s", path));
    return;
  end
  while (patterns.size() < count && $fgets(text, fd) != 0) begin
    if (text.len() < 2 || text.substr(0, 1) != "V ") continue;
    if ($sscanf(text, "V %d %d %h %h %d %d", kind0, kind1, pattern.data, pattern.check, status0, status1) != 6)
      continue;
    if (!((status0 == 2 && kind0 inside {3, 4}) || (status1 == 2 && kind1 inside {3, 4}))) continue;
    if (layout_parity(pattern.data, pattern.check) != '0) patterns.push_back(pattern);
  end
  $fclose(fd);
  if (patterns.size() < count)
    tb_error($sformatf("only %0d usable uncorrectable patterns in %s", patterns.size(), path));
endfunction

function automatic logic [APB_ADDR_W-1:0] errlog_reg(int unsigned pc, logic [APB_ADDR_W-1:0] offset);
  return REG_PC_BASE + pc * REG_PC_STRIDE + offset;
endfunction

// Any write clears a counter or a first-error capture
task automatic errlog_clear(int unsigned pc);
  logic [APB_ADDR_W-1:0] offsets[7] = '{REG_CNT_CORRECTED, REG_CNT_UNCORRECTABLE, REG_CNT_LINK_RETRY,
                                         REG_CNT_LINK_EXHAUSTED, REG_CNT_MERGE_UNCORRECTABLE,
                                         REG_FIRST_CE_ADDR, REG_FIRST_UE_ADDR};
  foreach (offsets[i]) apb.write_ok(errlog_reg(pc, offsets[i]), 32'h0);
endtask

task automatic errlog_read(int unsigned pc, output ilo_errlog_t log);
  logic [31:0] value;
  apb.read_ok(errlog_reg(pc, REG_CNT_CORRECTED), value);
  log.corrected = value[15:0];
  apb.read_ok(errlog_reg(pc, REG_CNT_UNCORRECTABLE), value);
  log.uncorrectable = value[15:0];
  apb.read_ok(errlog_reg(pc, REG_CNT_LINK_RETRY), value);
  log.link_retry = value[15:0];
  apb.read_ok(errlog_reg(pc, REG_CNT_LINK_EXHAUSTED), value);
  log.link_exhausted = value[15:0];
  apb.read_ok(errlog_reg(pc, REG_CNT_MERGE_UNCORRECTABLE), value);
  log.merge_uncorrectable = value[15:0];
  $display("PC%0d: error log corrected %0d uncorrectable %0d link_retry %0d link_exhausted %0d merge_uncorrectable %0d",
           pc, log.corrected, log.uncorrectable, log.link_retry, log.link_exhausted, log.merge_uncorrectable);
endtask

// Posted writes are only in the write buffer at B, so tests that count
// column commands wait for the WR commands too
task automatic wait_written(int unsigned pc, int unsigned count, int unsigned limit);
  int unsigned waited = 0;
  while (commands(pc, CMD_WR) < count && waited < limit) begin
    @(posedge clk);
    waited++;
  end
  if (commands(pc, CMD_WR) < count) tb_error($sformatf("PC%0d: writes not on the PHY within %0d cycles", pc, limit));
endtask

task automatic write_lines(int unsigned pc, longint unsigned addr[$]);
  int unsigned target = commands(pc, CMD_WR) + addr.size();
  foreach (addr[i]) axi[pc].push(line_write(1, addr[i]));
  wait_idle();
  wait_written(pc, target, 2000);
  // The data of the last WR reaches the stack WL cycles after the command
  // (WL at most 31), and tests peek at the stack right after this task
  wait_cycles(40);
endtask

function automatic int first_read_after(int unsigned pc, int unsigned from);
  for (int unsigned i = from; i < col_log[pc].size(); i++) if (col_log[pc][i].cmd == CMD_RD) return int'(i);
  return -1;
endfunction

// A symbol error value that changes the parity of a beat group
function automatic symbol_t caught_symbol();
  symbol_t value;
  do value = symbol_t'(rng.range(1, 255)); while (!(^value[3:0]) && !(^value[7:4]));
  return value;
endfunction

// Reads retried on link parity failures: each failure before the fourth copy
// costs exactly one more RD, and the fourth copy goes to ECC
task automatic test_link_retry();
  ilo_raw_word_t uncorrectable[$];
  load_link_patterns(uncorrectable, NUM_PC);
  wait_init();
  col_log_on = 1;
  for (int p = 0; p < NUM_PC; p++) begin
    // Failures per read; 4 ends in ECC, corrected (-4) or uncorrectable (4)
    int              failures[6] = '{1, 2, 3, 1, -4, 4};
    longint unsigned base = 64'h0500_0000 + 64'h1000 * rng.range(0, 1023);
    longint unsigned addr[$];
    longint unsigned burst_lines[$];
    ilo_errlog_t     log;
    ilo_errlog_t     expect_log = '{default: 0};
    int unsigned     ce_symbol[2];
    logic [31:0]     value;

    for (int i = 0; i < 6; i++) addr.push_back(base + 64'h40 * (5 * i + 1));
    write_lines(p, addr);
    errlog_clear(p);

    foreach (failures[i]) begin
      int unsigned fails = failures[i] < 0 ? -failures[i] : failures[i];
      int unsigned reads = fails > 3 ? 4 : fails + 1;
      int unsigned from = col_log[p].size();
      int unsigned rd_before = commands(p, CMD_RD);
      int unsigned injected_before = link_injected(p);
      ilo_axi_txn  rd;

      for (int unsigned f = 0; f < fails; f++) begin
        if (f < 3) begin
          inject_link(p, rng.range(1, 6));
        end else if (failures[i] < 0) begin
          // One symbol per codeword, on known positions, odd in the low nibble
          line_data_t data = '0;
          check_t     check = '0;
          ce_symbol[0] = rng.range(0, RS_K - 1);
          ce_symbol[1] = rng.range(0, RS_K - 1);
          data[8*ce_symbol[0]+:8] = caught_symbol();
          data[8*(RS_K+ce_symbol[1])+:8] = caught_symbol();
          require(layout_parity(data, check) != '0, "correctable link error caught by parity");
          inject_link_mask(p, data, check);
        end else begin
          inject_link_mask(p, uncorrectable[p].data, uncorrectable[p].check);
        end
      end
      // A transient uncorrectable read returns SLVERR, which the model only
      // accepts for a poisoned line; a full-line write restores it below
      if (failures[i] == 4) sb[p].poison_line(sb[p].line_of(addr[i]));

      rd = line_read(axi_id_t'(2 + i), addr[i]);
      axi[p].push(rd);
      wait_done(rd, 3000, "read with link failures");
      wait_cycles(20);
      $display("PC%0d: read 0x%08h with %0d link failures: %0d RD commands, %s", p, addr[i], fails,
               col_count(p, from, addr[i], CMD_RD), rd.slverr_beats != 0 ? "SLVERR" : "OKAY");
      require(link_injected(p) - injected_before == fails, "every injected link error applied");
      require(col_count(p, from, addr[i], CMD_RD) == reads, "one more RD per link failure, four at most");
      require(commands(p, CMD_RD) - rd_before == reads, "no other RD while one read is retried");
      require(rd.slverr_beats == (failures[i] == 4 ? 1 : 0), "RRESP decided by ECC on the fourth copy");

      expect_log.link_retry += reads - 1;
      if (fails > 3) expect_log.link_exhausted++;
      if (failures[i] == -4) expect_log.corrected++;
      if (failures[i] == 4) expect_log.uncorrectable++;

      if (failures[i] == 4) begin
        ilo_axi_txn      again;
        longint unsigned one[$] = '{addr[i]};
        write_lines(p, one);
        again = line_read(axi_id_t'(2 + i), addr[i]);
        axi[p].push(again);
        wait_idle();
        require(again.slverr_beats == 0, "line reads OKAY again after a full-line write");
      end
    end

    // Two failures among the four reads of one burst, whichever reads they hit
    begin
      longint unsigned start = base + 64'h1000;
      int unsigned     rd_before;
      ilo_axi_txn      rd = make_burst(1'b0, 9, start, 3, 6, BURST_INCR);
      for (int unsigned l = 0; l < 4; l++) burst_lines.push_back(start + 64 * l);
      write_lines(p, burst_lines);
      rd_before = commands(p, CMD_RD);
      inject_link(p, 2);
      inject_link(p, 2);
      axi[p].push(rd);
      wait_done(rd, 3000, "burst with two link failures");
      wait_cycles(20);
      require(commands(p, CMD_RD) - rd_before == 6, "two link failures in a burst cost two RD");
      require(rd.slverr_beats == 0, "burst with retried lines answers OKAY");
      expect_log.link_retry += 2;
    end

    errlog_read(p, log);
    require(log.link_retry == expect_log.link_retry, "CNT_LINK_RETRY counts every retry");
    require(log.link_exhausted == expect_log.link_exhausted, "CNT_LINK_EXHAUSTED counts reads sent to ECC");
    require(log.corrected == expect_log.corrected, "CNT_CORRECTED counts the corrected fourth copy");
    require(log.uncorrectable == expect_log.uncorrectable, "CNT_UNCORRECTABLE counts the uncorrectable fourth copy");
    apb.read_ok(errlog_reg(p, REG_FIRST_CE_ADDR), value);
    require(value[31] && value[24:0] == 25'(sb[p].line_of(addr[4])), "FIRST_CE_ADDR holds the corrected line");
    apb.read_ok(errlog_reg(p, REG_FIRST_CE_SYM0), value);
    require(value == 32'(1) << ce_symbol[0], "FIRST_CE_SYM0 names the corrected symbol");
    apb.read_ok(errlog_reg(p, REG_FIRST_CE_SYM1), value);
    require(value == 32'(1) << ce_symbol[1], "FIRST_CE_SYM1 names the corrected symbol");
    apb.read_ok(errlog_reg(p, REG_FIRST_CE_SYMC), value);
    require(value == 32'h0, "FIRST_CE_SYMC empty");
    apb.read_ok(errlog_reg(p, REG_FIRST_UE_ADDR), value);
    require(value[31] && value[24:0] == 25'(sb[p].line_of(addr[5])), "FIRST_UE_ADDR holds the uncorrectable line");
    cov_link_retry: cover (tb_errors == 0);
  end
  col_log_on = 0;
endtask

// An older read of one ID retried on a link failure while younger reads of
// that ID have already been read from the stack: R must stay in AR order
task automatic test_link_retry_order();
  localparam int unsigned YOUNGER = 4;
  wait_init();
  col_log_on = 1;
  for (int p = 0; p < NUM_PC; p++) begin
    axi[p].set_shape(0, 20);
    for (int round = 0; round < 3; round++) begin
      // One row: the older read on column 0, the younger ones on later columns
      longint unsigned base = 64'h0600_0000 + 64'h1_0000 * rng.range(0, 255) + 64'h40 * rng.range(0, 3);
      axi_id_t         id = axi_id_t'(rng.range(0, 63));
      ilo_axi_txn      older;
      ilo_axi_txn      younger[YOUNGER];
      longint unsigned lines[$];
      int unsigned     from;
      int              first;
      int unsigned     first_rd = 0;
      int unsigned     retry_rd = 0;
      int unsigned     before_retry = 0;
      int unsigned     seen = 0;

      for (int i = 0; i <= YOUNGER; i++) lines.push_back(base + 64'h100 * i);
      write_lines(p, lines);

      // The younger reads follow once the older one is on the PHY
      from = col_log[p].size();
      inject_link(p, rng.range(1, 4));
      older = line_read(id, base);
      axi[p].push(older);
      for (int waited = 0; waited < 1000 && first_read_after(p, from) < 0; waited++) @(posedge clk);
      for (int i = 0; i < YOUNGER; i++) begin
        younger[i] = line_read(id, base + 64'h100 * (i + 1));
        axi[p].push(younger[i]);
      end
      wait_idle();

      // Where the older read and its retry sit among the RD commands
      for (int unsigned i = from; i < col_log[p].size(); i++) begin
        if (col_hits(p, i, base, CMD_RD)) begin
          if (seen == 0) first_rd = i;
          else retry_rd = i;
          seen++;
        end
      end
      first = first_read_after(p, from);
      require(first >= 0 && col_hits(p, first, base, CMD_RD), "the link error hit the older read");
      require(seen == 2, "the older read retried once");
      for (int i = 0; i < YOUNGER; i++) begin
        int unsigned reads = 0;
        for (int unsigned k = from; k < col_log[p].size(); k++) begin
          if (col_hits(p, k, base + 64'h100 * (i + 1), CMD_RD)) begin
            reads++;
            if (seen == 2 && k > first_rd && k < retry_rd) before_retry++;
          end
        end
        require(reads == 1, "younger read issued once");
      end
      $display("PC%0d: id %0d, %0d of %0d younger reads left the stack before the retry of the older read", p, id,
               before_retry, YOUNGER);
      require(before_retry > 0, "younger reads read from the stack before the retry");

      require(older.slverr_beats == 0, "retried read answers OKAY");
      require(younger[0].done_cycle > older.done_cycle, "older read answered first");
      for (int i = 1; i < YOUNGER; i++)
        require(younger[i].done_cycle > younger[i-1].done_cycle, "younger reads answered in AR order");
      cov_link_retry_order: cover (before_retry > 0 && older.slverr_beats == 0 && tb_errors == 0);
    end
  end
  col_log_on = 0;
endtask

// A partial write whose merge read fails the link four times and decodes
// uncorrectable is still performed: the line is poisoned until a full write
task automatic test_merge_link_fail();
  ilo_raw_word_t uncorrectable[$];
  load_link_patterns(uncorrectable, NUM_PC);
  wait_init();
  col_log_on = 1;
  for (int p = 0; p < NUM_PC; p++) begin
    longint unsigned addr = 64'h0700_0000 + 64'h40 * rng.range(0, 65535);
    longint unsigned line = sb[p].line_of(addr);
    ilo_axi_txn      wr;
    ilo_axi_txn      rd;
    ilo_errlog_t     log;
    int unsigned     from;
    logic [31:0]     value;

    // Good data in the stack first
    begin
      longint unsigned one[$] = '{addr};
      write_lines(p, one);
    end
    rd = line_read(2, addr);
    axi[p].push(rd);
    wait_idle();
    require(rd.slverr_beats == 0, "line X reads OKAY before the partial write");
    errlog_clear(p);

    // From here the model expects the poison that the merge leaves
    sb[p].poison_line(line);
    from = col_log[p].size();
    for (int f = 0; f < 3; f++) inject_link(p, rng.range(1, 6));
    inject_link_mask(p, uncorrectable[p].data, uncorrectable[p].check);
    wr = make_burst(1'b1, 3, (addr & ~longint'(LINE_BYTES - 1)) + 8 * rng.range(0, 7), 0, 3, BURST_INCR);
    axi[p].push(wr);
    wait_done(wr, 3000, "8-byte write to X");
    wait_idle();

    rd = line_read(4, addr);
    axi[p].push(rd);
    wait_idle();
    wait_cycles(20);
    $display("PC%0d: merge of 0x%08h: %0d RD and %0d WR to the line, later read %s", p, addr,
             col_count(p, from, addr, CMD_RD), col_count(p, from, addr, CMD_WR), rd.slverr_beats ? "SLVERR" : "OKAY");
    require(col_count(p, from, addr, CMD_RD) == 5, "merge read sent four times, then the later read");
    require(col_count(p, from, addr, CMD_WR) == 1, "the partial write is not cancelled");
    require(rd.slverr_beats == 1, "read after the failed merge answers SLVERR");
    rd = make_burst(1'b0, 5, addr & ~longint'(LINE_BYTES - 1), 7, 3, BURST_INCR);
    axi[p].push(rd);
    wait_idle();
    require(rd.slverr_beats == 8, "narrow read of the poisoned line answers SLVERR on every beat");

    errlog_read(p, log);
    require(log.link_retry == 3, "CNT_LINK_RETRY counts the three merge retries");
    require(log.link_exhausted == 1, "CNT_LINK_EXHAUSTED counts the merge read");
    require(log.merge_uncorrectable == 1, "CNT_MERGE_UNCORRECTABLE counts the merge read");
    require(log.uncorrectable >= 2 && log.uncorrectable <= 3, "CNT_UNCORRECTABLE counts the poisoned reads");
    apb.read_ok(errlog_reg(p, REG_FIRST_UE_ADDR), value);
    require(value[31] && value[24:0] == 25'(line), "FIRST_UE_ADDR holds line X");

    // A full-line write clears the poison
    axi[p].push(line_write(6, addr));
    wait_idle();
    rd = line_read(7, addr);
    axi[p].push(rd);
    wait_idle();
    require(rd.slverr_beats == 0, "full-line write clears the poison");
    cov_merge_link_fail: cover (rd.slverr_beats == 0 && tb_errors == 0);
  end
  col_log_on = 0;
endtask

// Test selection
// Every test runs from its own initial block, started by test_go, so the
// simulator compiles each test body into a function of its own. One case
// statement in the main block made a single C++ function of all tests, which
// gcc could only compile without optimization.
bit test_go;
bit test_claimed;
bit test_body_done;

`define ILO_TEST(name, call) \
  initial begin \
    wait (test_go); \
    if (test_name == name) begin \
      test_claimed = 1'b1; \
      call; \
      test_body_done = 1'b1; \
    end \
  end

`ILO_TEST("bursts", test_bursts())
`ILO_TEST("narrow_wrap", test_narrow_wrap())
`ILO_TEST("partial", test_partial())
`ILO_TEST("hazard", test_hazard())
`ILO_TEST("refresh_pb", test_refresh(1'b0))
`ILO_TEST("refresh_ab", test_refresh(1'b1))
`ILO_TEST("timing_program", test_timing_program())
`ILO_TEST("drain_hiwater", test_drain_hiwater())
`ILO_TEST("drain_wait_read", test_drain_wait_read())
`ILO_TEST("drain_r1wr2", test_drain_r1wr2())
`ILO_TEST("reset_traffic", test_reset_traffic())
`ILO_TEST("first_access", test_first_access())
`ILO_TEST("reg_lock", test_reg_lock())
`ILO_TEST("disable_traffic", test_disable_traffic())
`ILO_TEST("random", test_random(1'b0))
`ILO_TEST("random_hash", test_random(1'b1))
`ILO_TEST("poison", test_poison(1'b0))
`ILO_TEST("poison_log", test_poison(1'b1))
`ILO_TEST("link_retry", test_link_retry())
`ILO_TEST("link_retry_order", test_link_retry_order())
`ILO_TEST("merge_link_fail", test_merge_link_fail())
`ILO_TEST("perf_stream", test_perf_stream())
`ILO_TEST("perf_mixed", test_perf_mixed())
`ILO_TEST("perf_latency", test_perf_latency())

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
  // Tests that present work in the first cycle after reset, or set up the
  // stack before it ends, release it themselves
  if (test_name != "first_access" && test_name != "init_align") set_reset(1'b1);

  test_go = 1'b1;
  wait_cycles(1);
  if (!test_claimed) begin
    tb_error($sformatf("unknown test %s", test_name));
    test_end(1);
  end
  wait (test_body_done);

  wait_idle();
  wait_cycles(200);
  test_end(0);
end
