// Top-level tests: flow control from the AXI ports through the enqueue port to the scheduler

// Port and column-command counts per PC
bit              flow_busy     [NUM_PC];
int              flow_bank     [NUM_PC] = '{default: -1};
longint unsigned flow_ar_taken [NUM_PC];
longint unsigned flow_w_taken  [NUM_PC];
longint unsigned flow_ar_last  [NUM_PC];
longint unsigned flow_rd_cmds  [NUM_PC];
longint unsigned flow_wr_cmds  [NUM_PC];
int unsigned     flow_ar_wait  [NUM_PC];
int unsigned     flow_w_wait   [NUM_PC];
int unsigned     flow_hand_run [NUM_PC];

always @(posedge clk) begin : flow_monitor
  for (int p = 0; p < NUM_PC; p++) begin
    phy_cmd_t col;
    col = phy_cmd[p][SLOT_COL];
    if (!rst_n) begin
      flow_ar_wait[p]  = 0;
      flow_w_wait[p]   = 0;
      flow_hand_run[p] = 0;
      flow_busy[p]     = 0;
    end else begin
      if (ar_valid[p] && ar_ready[p]) begin
        flow_ar_taken[p]++;
        flow_ar_last[p] = cycle;
        flow_ar_wait[p] = 0;
      end else if (ar_valid[p]) begin
        flow_ar_wait[p]++;
      end else begin
        flow_ar_wait[p] = 0;
      end

      if (w_valid[p] && w_ready[p]) begin
        flow_w_taken[p]++;
        flow_w_wait[p] = 0;
      end else if (w_valid[p]) begin
        flow_w_wait[p]++;
      end else begin
        flow_w_wait[p] = 0;
      end

      // Requests entering the PC in each of the last four cycles
      if ((ar_valid[p] && ar_ready[p]) || (w_valid[p] && w_ready[p])) flow_hand_run[p]++;
      else flow_hand_run[p] = 0;
      flow_busy[p] = flow_hand_run[p] >= 4;

      if (col.valid && int'(col.bank) == flow_bank[p]) begin
        if (col.cmd == CMD_RD) flow_rd_cmds[p]++;
        if (col.cmd == CMD_WR) flow_wr_cmds[p]++;
      end
    end
  end
end

// Lines of one bank on distinct rows, with rows from 256 up so that the
// scrubber, which walks from line 0, does not reach them during a test
function automatic void flow_bank_lines(int unsigned bank, int unsigned count, ref longint unsigned lines[$]);
  int unsigned first = 256 + rng.range(0, 1023);
  lines.delete();
  for (int unsigned i = 0; i < count; i++) lines.push_back(bank_line(bank, first + 3 * i, rng.range(0, 15)));
endfunction

// Bank with bank address 3 on stack ID 0, in a random bank group
function automatic int unsigned flow_pick_bank();
  bank_addr_t b = '0;
  b.bg = bg_t'(rng.range(0, 3));
  b.ba = ba_t'(3);
  return int'(b);
endfunction

// PCs running their own part of a test
int unsigned flow_running = 0;

function automatic void flow_open_port(int unsigned pc);
  axi[pc].set_shape(0, 0);
  axi[pc].max_reads  = 4096;
  axi[pc].max_writes = 4096;
endfunction

// N single-line reads offered back to back to an empty queue: the AR port
// takes one in every cycle from the first handshake to the last
task automatic flow_ar_throughput(int unsigned pc, longint unsigned lines[$], int unsigned count);
  longint unsigned taken0 = flow_ar_taken[pc];
  longint unsigned first;
  longint unsigned last;
  ilo_axi_txn      reads[$];
  for (int unsigned i = 0; i < count; i++) begin
    ilo_axi_txn rd = line_read(axi_id_t'(rng.range(0, 63)), lines[rng.range(0, lines.size() - 1)]);
    reads.push_back(rd);
    axi[pc].push(rd);
  end
  while (flow_ar_taken[pc] < taken0 + 1) @(posedge clk);
  first = flow_ar_last[pc];
  while (flow_ar_taken[pc] < taken0 + count) @(posedge clk);
  last = flow_ar_last[pc];
  wait_idle();
  $display("PC%0d: %0d back-to-back ARs accepted in %0d cycles", pc, count, last - first + 1);
  require(last - first + 1 == count, "one AR accepted per cycle while the read queue has room");
  foreach (reads[i]) require(reads[i].done, "every read of the stream answered");
endtask

// Case 1: single-line ARs of all 64 IDs every cycle, into an empty read queue
// and then against a full one whose bank is kept busy by row misses and a
// write drain to the same bank
localparam int unsigned FLOW_LINES = 24;

task automatic flow_ar_stream_pc(int unsigned p);
  begin
    int unsigned     bank = flow_pick_bank();
    int unsigned     stream = RD_ENTRIES / 2;
    int unsigned     reads = 2 * RD_ENTRIES;
    int unsigned     writes = 2 * WR_ENTRIES;
    int unsigned     done0;
    int unsigned     stall_max = 0;
    int              held_at_stall = -1;
    longint unsigned spread[$];
    longint unsigned lines[$];
    longint unsigned others[$];

    flow_open_port(p);
    for (int i = 0; i < 64; i++) spread.push_back(64'h0100_0000 + 64'h40 * rng.range(0, 1 << 16));
    flow_bank_lines(bank, FLOW_LINES + writes, lines);
    for (int i = 0; i < writes; i++) others.push_back(lines.pop_back());
    write_lines(p, spread);
    write_lines(p, lines);

    // Throughput into an empty queue
    flow_ar_throughput(p, spread, stream);

    // Back-pressure at the queue boundary
    done0 = sb[p].reads_done;
    for (int i = 0; i < writes; i++) begin
      ilo_axi_txn wr = line_write(axi_id_t'(rng.range(0, 63)),
                                  rng.chance(25) ? lines[rng.range(0, FLOW_LINES - 1)] : others[i]);
      axi[p].push(wr);
    end
    for (int unsigned i = 0; i < reads; i++)
      axi[p].push(line_read(axi_id_t'(rng.range(0, 63)), lines[rng.range(0, FLOW_LINES - 1)]));
    while (axi[p].ar_queue.size() > 0 || axi[p].ar_drive) begin
      @(posedge clk);
      if (flow_ar_wait[p] > stall_max) stall_max = flow_ar_wait[p];
      if (held_at_stall < 0 && flow_ar_wait[p] >= 8) held_at_stall = int'(sb[p].ar_count) - int'(sb[p].reads_done);
    end
    wait_idle();
    $display("PC%0d: %0d ARs against a full queue, longest AR wait %0d cycles, %0d reads open at the first wait of 8",
             p, reads, stall_max, held_at_stall);
    require(stall_max >= 8, "AR held back at the queue boundary");
    require(held_at_stall >= int'(RD_ENTRIES) - 2, "the AR port holds back only once the read queue is full");
    require(sb[p].reads_done - done0 == reads, "one answer per AR");

    // Throughput again after the queue was full
    flow_ar_throughput(p, spread, stream);
    cov_flow_ar_stream: cover (stall_max >= 8 && tb_errors == 0);
  end
  flow_running--;
endtask

task automatic test_flow_ar_stream();
  wait_init();
  for (int p = 0; p < NUM_PC; p++) begin
    automatic int unsigned pc = p;
    flow_running++;
    fork
      flow_ar_stream_pc(pc);
    join_none
  end
  wait (flow_running == 0);
endtask

// Case 2: the PC turns fatal while a multi-line read is being split, another
// AR waits at the port, W beats of a multi-line write stream in and the
// scheduler holds reads and writes
bit              flow_fatal_on;
ilo_axi_txn      flow_fatal_list[$];
longint unsigned flow_rd_base;
longint unsigned flow_wr_base;
longint unsigned flow_w_base;

task automatic flow_fatal_feed(int unsigned pc);
  longint unsigned base = 64'h0400_0000 + 64'h10_0000 * rng.range(0, 15);
  while (flow_fatal_on) begin
    if (axi[pc].ar_queue.size() < 2) begin
      ilo_axi_txn rd = make_burst(1'b0, axi_id_t'(rng.range(0, 15)), base + 64'h400 * rng.range(0, 1023), 15, 6,
                                  BURST_INCR);
      flow_fatal_list.push_back(rd);
      axi[pc].push(rd);
    end
    if (axi[pc].aw_queue.size() < 2) begin
      ilo_axi_txn wr = make_burst(1'b1, axi_id_t'(16 + rng.range(0, 15)), base + 64'h400 * rng.range(0, 1023), 15,
                                  6, BURST_INCR);
      flow_fatal_list.push_back(wr);
      axi[pc].push(wr);
    end
    @(posedge clk);
  end
endtask

// The stimulus of case 2 as seen from outside: an AR waiting behind a burst
// of several lines that is not answered yet, a write burst part way through
// W, and read and write lines enqueued but not yet on the PHY. With `margin`
// the youngest burst must also be too young to have left the splitter in
// `margin` more cycles at one line per cycle. Every W beat is a full line and
// every RD a read visit, and at most two lines sit in the write path ahead
// of the scheduler, so the held counts are lower bounds.
function automatic bit flow_fatal_ready(int unsigned pc, int unsigned margin, output string text);
  ilo_axi_txn last_ar = null;
  bit         w_mid;
  int         rd_held = 0;
  int         wr_held;
  foreach (flow_fatal_list[i]) begin
    ilo_axi_txn t = flow_fatal_list[i];
    if (!t.write && t.accepted) begin
      last_ar = t;
      rd_held += t.beats();
    end
  end
  if (last_ar != null) rd_held -= last_ar.beats();
  rd_held -= int'(commands(pc, CMD_RD) - flow_rd_base);
  w_mid   = axi[pc].w_queue.size() > 0 && axi[pc].w_queue[0].accepted && axi[pc].w_beat > 0 &&
            axi[pc].w_beat <= (margin > 0 ? 4 : 15);
  wr_held = int'(flow_w_taken[pc] - flow_w_base) - 2 - int'(commands(pc, CMD_WR) - flow_wr_base);
  text = $sformatf("AR waiting %0d, youngest AR of %0d lines accepted %0d cycles ago, W beat %0d, reads held >= %0d, writes held >= %0d",
                   axi[pc].ar_drive, last_ar == null ? 0 : last_ar.beats(),
                   last_ar == null ? -1 : longint'(cycle) - longint'(last_ar.addr_cycle), axi[pc].w_beat, rd_held,
                   wr_held);
  return axi[pc].ar_drive && last_ar != null && last_ar.beats() > 1 && !last_ar.done &&
         (margin == 0 || cycle + margin < last_ar.addr_cycle + last_ar.beats()) && w_mid && rd_held > 0 &&
         wr_held > 0;
endfunction

task automatic test_flow_fatal_split();
  int unsigned     p = rng.range(0, NUM_PC - 1);
  int unsigned     from;
  longint unsigned alert_at;
  string           text;
  bit              ready = 0;
  logic [31:0]     status;

  recovery_start(8, 1);
  hold_check = 0;
  flow_open_port(p);
  axi[p].w_gap   = 40;
  axi[p].b_stall = 20;
  axi[p].r_stall = 20;
  sb[p].fatal_slverr = 1;
  sb[p].fatal_bresp  = 1;
  flow_rd_base = commands(p, CMD_RD);
  flow_wr_base = commands(p, CMD_WR);
  flow_w_base  = flow_w_taken[p];
  flow_fatal_list.delete();
  flow_fatal_on = 1;
  fork
    flow_fatal_feed(p);
  join_none

  // The fault hits the next command once the stimulus is in place, and the
  // stimulus is checked again at the alert, ALERT_LAT cycles later
  wait_cycles(rng.range(200, 600));
  from = alert_seen[p].size();
  for (int tries = 0; tries < 4000 && !ready; tries++) begin
    @(posedge clk);
    if (flow_fatal_ready(p, 10, text)) begin
      stk_fault(p, -1, -1, 0, -1, stk_now(p));
      ready = 1;
    end
  end
  if (!ready) $display("PC%0d @%0d: %s", p, cycle, text);
  require(ready, "stimulus of the fatal case reached");
  wait_alert_seen(p, from, 200, "the fatal alert");
  alert_at = alert_after(p, from);
  ready = flow_fatal_ready(p, 0, text);
  flow_fatal_on = 0;
  $display("PC%0d: fatal alert @%0d: %s", p, alert_at, text);
  require(ready, "split read, waiting AR, W mid-burst and held lines at the fatal alert");

  fatal_answers(p, alert_at, flow_fatal_list);
  wait_status(STATUS_FATAL + p, 1'b1, 2000);
  apb.read_ok(REG_STATUS, status);
  require(status[STATUS_FATAL+p], "STATUS.FATAL of the PC");
  $display("PC%0d: %0d read visits answered SLVERR, %0d write bursts SLVERR", p, sb[p].cov_fatal_slverr,
           sb[p].cov_fatal_bresp);
  require(sb[p].cov_fatal_slverr > 0, "reads answered SLVERR after the fatal error");
  require(sb[p].cov_fatal_bresp > 0, "a write burst answered SLVERR after the fatal error");
  cov_flow_fatal_split: cover (ready && tb_errors == 0);
endtask

// Case 3: a write and a read of one line offered in the same cycle or up to
// two cycles apart, full and partial writes, with and without the write queue
// full of slow writes to another bank
task automatic flow_pair(int unsigned pc, longint unsigned addr, int offset, bit partial, int unsigned round);
  ilo_axi_txn wr;
  ilo_axi_txn rd;
  while (axi[pc].aw_drive || axi[pc].ar_drive || axi[pc].aw_queue.size() > 0 || axi[pc].ar_queue.size() > 0)
    @(posedge clk);
  if (partial && rng.chance(50)) begin
    wr = make_burst(1'b1, axi_id_t'(32 + round % 8), addr + 8 * rng.range(0, 3), 3, 3, BURST_INCR);
    fill_write(wr, 50);
  end else begin
    wr = line_write(axi_id_t'(32 + round % 8), addr);
    if (partial) fill_write(wr, 100);
  end
  rd = line_read(axi_id_t'(48 + round % 8), addr);
  if (offset < 0) begin
    axi[pc].push(wr);
    wait_cycles(-offset);
    axi[pc].push(rd);
  end else begin
    axi[pc].push(rd);
    wait_cycles(offset);
    axi[pc].push(wr);
  end
endtask

localparam int unsigned FLOW_ROUNDS = 64;
localparam int unsigned FLOW_HOT = 6;

task automatic flow_same_line_pc(int unsigned p);
  begin
    int unsigned     bank = flow_pick_bank();
    longint unsigned hot[$];
    longint unsigned slow[$];
    int unsigned     pressed = 0;

    flow_open_port(p);
    for (int i = 0; i < FLOW_HOT; i++) hot.push_back(64'h0500_0000 + 64'h40 * rng.range(0, 1 << 16));
    write_lines(p, hot);
    for (int unsigned round = 0; round < FLOW_ROUNDS; round++) begin
      int offset = int'(rng.range(0, 4)) - 2;
      bit press = round % 2 == 1;
      axi[p].b_stall = rng.chance(50) ? 30 : 0;
      axi[p].r_stall = rng.chance(50) ? 30 : 0;
      if (press) begin
        // Enough slow writes to fill the write queue, then the pair
        flow_bank_lines(bank, WR_ENTRIES + 8, slow);
        foreach (slow[i]) axi[p].push(line_write(axi_id_t'(rng.range(0, 15)), slow[i]));
        while (axi[p].aw_queue.size() > 0) @(posedge clk);
        if (flow_w_wait[p] > 0 || axi[p].writes_open > 8) pressed++;
      end else begin
        // Slow writes of earlier rounds are on the PHY first
        for (int waited = 0; waited < 5000 && commands(p, CMD_WR) < sb[p].b_visits; waited++) @(posedge clk);
      end
      flow_pair(p, hot[rng.range(0, FLOW_HOT - 1)], offset, round % 4 >= 2, round);
      if (!press || rng.chance(50)) wait_idle();
    end
    wait_idle();
    foreach (hot[i]) axi[p].push(line_read(63, hot[i]));
    wait_idle();
    $display("PC%0d: %0d pairs, %0d behind a full write queue, race %0d, old seen %0d, new seen %0d", p, FLOW_ROUNDS,
             pressed, sb[p].cov_race, sb[p].cov_old_seen, sb[p].cov_new_seen);
    require(pressed >= FLOW_ROUNDS / 4, "pairs offered while the write queue held the W port");
    require(sb[p].cov_race > 0, "reads with a write of their line in flight");
    require(sb[p].cov_old_seen > 0, "a read ahead of a write of its line");
    require(sb[p].cov_new_seen > 0, "a read behind a write of its line that had no B at the AR");
    require(sb[p].cov_partial >= FLOW_ROUNDS / 4, "partial writes in the pairs");
    cov_flow_same_line: cover (sb[p].cov_race > 0 && sb[p].cov_old_seen > 0 && tb_errors == 0);
  end
  flow_running--;
endtask

task automatic test_flow_same_line();
  wait_init();
  for (int p = 0; p < NUM_PC; p++) begin
    automatic int unsigned pc = p;
    flow_running++;
    fork
      flow_same_line_pc(pc);
    join_none
  end
  wait (flow_running == 0);
endtask

// Case 4: reads and writes to rows of one bank, twice the queue depth and one
// more, with the scrubber running. Row misses keep the bank slow, so the
// queue fills and the rest wait at the port. When the port first holds back,
// the requests taken by the port less the column commands issued must be the
// queue depth, give or take the line that issued but has not freed its
// entry and the two that may sit in registers ahead of the queue. Every
// request is answered within the bound below.
localparam int unsigned FLOW_SCRUB = 64;

// Cycles to serve `count` row misses of one bank with the test timing set.
// A write takes t_rcd + t_wr + t_rp (22) before the next ACT, a read
// max(t_rc, t_rcd + t_rtp + t_rp) (20). Every scrub is charged one such
// slot, and every refresh interval t_rfc_pb + t_rp for the bank and t_rrefd
// for each other bank of its stack ID, with REF_POSTPONE + 1 refreshes of
// every bank owed at the start. 200 cycles cover the front end, RL, the
// decoder and the R channel.
function automatic int unsigned flow_bound(int unsigned count);
  timing_cfg_t t = test_timing();
  real         slot = real'(t.t_rcd + t.t_wr + t.t_rp);
  real         refresh = real'(t.t_rfc_pb + t.t_rp) + real'(BANKS_PER_SID - 1) * real'(t.t_rrefd);
  real         fixed = real'(count) * slot + 9.0 * refresh + 200.0;
  real         share = 1.0 - slot / real'(FLOW_SCRUB) - refresh / real'(t.t_refi);
  return int'(fixed / share);
endfunction

task automatic flow_queue_bound_pc(int unsigned p);
  begin
    int unsigned     bank = flow_pick_bank();
    longint unsigned lines[$];
    longint unsigned start;
    int              held;
    int              most;
    int unsigned     taken;
    longint unsigned port0;
    longint unsigned cmd0;
    int              inside_pc;
    int unsigned     bound;
    ilo_axi_txn      list[$];

    flow_open_port(p);
    flow_bank[p] = int'(bank);
    flow_bank_lines(bank, 2 * RD_ENTRIES + 1, lines);

    // Writes: W held back with the write queue full
    held  = -1;
    most  = 0;
    start = cycle;
    port0 = flow_w_taken[p];
    cmd0  = flow_wr_cmds[p];
    list.delete();
    for (int unsigned i = 0; i < 2 * WR_ENTRIES + 1; i++) begin
      ilo_axi_txn wr = line_write(axi_id_t'(rng.range(0, 63)), lines[i]);
      list.push_back(wr);
      axi[p].push(wr);
    end
    while (axi[p].pending() != 0) begin
      @(posedge clk);
      inside_pc = int'(flow_w_taken[p] - port0) - int'(flow_wr_cmds[p] - cmd0);
      if (held < 0 && flow_w_wait[p] >= 4) held = inside_pc;
      if (inside_pc > most) most = inside_pc;
    end
    taken = int'(cycle - start);
    while (flow_wr_cmds[p] - cmd0 < longint'(list.size()) && cycle - start < 20000) @(posedge clk);
    bound = flow_bound(list.size());
    $display("PC%0d: %0d writes, W first held with %0d writes in the PC (at most %0d), last B after %0d and last WR after %0d cycles (bound %0d)",
             p, list.size(), held, most, taken, cycle - start, bound);
    require(held >= int'(WR_ENTRIES) - 1 && held <= int'(WR_ENTRIES) + 3,
            "W held back exactly when the write queue is full");
    require(most <= int'(WR_ENTRIES) + 3, "no more writes taken than the write queue holds");
    require(cycle - start <= bound, "every write on the PHY within the bound");
    foreach (list[i]) require(list[i].done, "every write answered");

    // Reads, each of its own row, so that they leave the bank in order and
    // the reorder buffer holds no line for an older read of its ID. The read
    // queue is then the limit on both builds.
    held  = -1;
    most  = 0;
    start = cycle;
    port0 = flow_ar_taken[p];
    cmd0  = flow_rd_cmds[p];
    list.delete();
    for (int unsigned i = 0; i < 2 * RD_ENTRIES + 1; i++) begin
      ilo_axi_txn rd = line_read(axi_id_t'(i % 64), lines[i]);
      list.push_back(rd);
      axi[p].push(rd);
    end
    while (axi[p].pending() != 0) begin
      @(posedge clk);
      inside_pc = int'(flow_ar_taken[p] - port0) - int'(flow_rd_cmds[p] - cmd0);
      if (held < 0 && flow_ar_wait[p] >= 4) begin
        held = inside_pc;
        $display("PC%0d: AR first held @%0d with %0d reads open", p, cycle, sb[p].ar_count - sb[p].reads_done);
      end
      if (inside_pc > most) most = inside_pc;
    end
    bound = flow_bound(list.size());
    $display("PC%0d: %0d reads, AR first held with %0d reads in the PC (at most %0d), last R after %0d cycles (bound %0d)",
             p, list.size(), held, most, cycle - start, bound);
    require(held >= int'(RD_ENTRIES) - 1 && held <= int'(RD_ENTRIES) + 3,
            "AR held back exactly when the read queue is full");
    require(most <= int'(RD_ENTRIES) + 3, "no more reads taken than the read queue holds");
    require(cycle - start <= bound, "every read answered within the bound");
    foreach (list[i]) require(list[i].done, "every read answered");

    // Both queues at their limit at once
    start = cycle;
    list.delete();
    for (int unsigned i = 0; i < RD_ENTRIES + 1; i++) begin
      ilo_axi_txn rd = line_read(axi_id_t'(rng.range(0, 63)), lines[rng.range(0, lines.size() - 1)]);
      list.push_back(rd);
      axi[p].push(rd);
      if (i <= WR_ENTRIES) begin
        ilo_axi_txn wr = line_write(axi_id_t'(rng.range(0, 63)), lines[i]);
        list.push_back(wr);
        axi[p].push(wr);
      end
    end
    while (axi[p].pending() != 0) @(posedge clk);
    bound = flow_bound(list.size());
    $display("PC%0d: %0d reads and writes together answered after %0d cycles (bound %0d)", p, list.size(),
             cycle - start, bound);
    require(cycle - start <= bound, "reads and writes at both limits answered within the bound");
    foreach (list[i]) require(list[i].done, "every request answered");
    for (int unsigned i = 0; i < 2 * WR_ENTRIES + 1; i++) axi[p].push(line_read(63, lines[i]));
    while (axi[p].pending() != 0) @(posedge clk);
    flow_bank[p] = -1;
  end
  flow_running--;
endtask

task automatic test_flow_queue_bound();
  wait_init();
  scrub_setup(1'b1, FLOW_SCRUB);
  for (int p = 0; p < NUM_PC; p++) begin
    automatic int unsigned pc = p;
    flow_running++;
    fork
      flow_queue_bound_pc(pc);
    join_none
  end
  wait (flow_running == 0);
  scrub_setup(1'b0, FLOW_SCRUB);
  cov_flow_queue_bound: cover (tb_errors == 0);
endtask

// Case 5: reset while full-line requests enter both ports in every cycle,
// then a write and a read of one line and a read of a hot line from the
// first cycle after the reset
task automatic test_flow_reset_enq();
  localparam int unsigned ROUNDS = 3;
  ilo_traffic_t shape = default_shape();
  ilo_axi_txn   first[$];
  shape.full_pct  = 100;
  shape.hot_pct   = 60;
  shape.hot_lines = 64;
  wait_init();
  for (int p = 0; p < NUM_PC; p++) begin
    flow_open_port(p);
    sb[p].model.track_reset = 1;
    feed_shape[p]           = shape;
    feed_on[p]              = 1;
  end
  feed_depth = 16;
  for (int round = 0; round < ROUNDS; round++) begin
    int unsigned busy_wait = 0;
    bit          all_busy = 0;
    wait_cycles(rng.range(200, 1200));
    while (!all_busy && busy_wait < 2000) begin
      @(posedge clk);
      busy_wait++;
      all_busy = 1;
      for (int p = 0; p < NUM_PC; p++) if (!flow_busy[p]) all_busy = 0;
    end
    require(all_busy, "requests entering every port in each of the last four cycles at the reset");
    $display("round %0d: reset @%0d with requests entering every port in every cycle", round, cycle);
    #0.2 rst_n = 1'b0;
    stack_listen(1'b0);
    for (int p = 0; p < NUM_PC; p++) begin
      feed_on[p] = 0;
      sb[p].controller_reset();
    end
    // The master drops its bursts at the first edge of a reset, so the next
    // ones are queued from the second edge and held until reset ends
    wait_cycles(2);
    first.delete();
    for (int p = 0; p < NUM_PC; p++) begin
      longint unsigned hot = shape.hot_base + 64'h40 * rng.range(0, shape.hot_lines - 1);
      longint unsigned line = 64'h0600_0000 + 64'h40 * rng.range(0, 1 << 16);
      ilo_axi_txn      burst[3];
      burst[0] = line_write(1, line);
      burst[1] = line_read(2, line);
      burst[2] = line_read(3, hot);
      foreach (burst[i]) begin
        axi[p].push(burst[i]);
        first.push_back(burst[i]);
      end
    end
    wait_cycles(rng.range(0, 8));
    stack_listen(1'b1);
    set_reset(1'b1);
    foreach (first[i]) wait_done(first[i], 20000, "access from the first cycle after reset");
    require(init_on_phy, "initialization after the reset");
    for (int p = 0; p < NUM_PC; p++) feed_on[p] = 1;
  end
  wait_cycles(1000);
  for (int p = 0; p < NUM_PC; p++) feed_on[p] = 0;
  wait_idle();
  for (int p = 0; p < NUM_PC; p++) read_back(p, shape.hot_base, shape.hot_lines, 1);
  wait_idle();
  cov_flow_reset_enq: cover (tb_errors == 0);
endtask

`ILO_TEST("flow_ar_stream", test_flow_ar_stream())
`ILO_TEST("flow_fatal_split", test_flow_fatal_split())
`ILO_TEST("flow_same_line", test_flow_same_line())
`ILO_TEST("flow_queue_bound", test_flow_queue_bound())
`ILO_TEST("flow_reset_enq", test_flow_reset_enq())
