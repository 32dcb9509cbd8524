// Top-level tests: address map, 256-beat bursts, scheduler order, link errors beside alerts

// Stack command log and backdoor by PC
function automatic void feature_log(int unsigned pc, bit on);
  if (pc == 0) u_stack0.set_cmd_log(on);
  else u_stack1.set_cmd_log(on);
endfunction

function automatic bit feature_record(int unsigned pc, output ilo_stack_pkg::cmd_record_t record);
  return pc == 0 ? u_stack0.next_cmd_record(record) : u_stack1.next_cmd_record(record);
endfunction

function automatic line_data_t feature_peek(int unsigned pc, dram_addr_t where);
  line_data_t data;
  check_t     check;
  if (pc == 0) void'(u_stack0.peek(where, data, check));
  else void'(u_stack1.peek(where, data, check));
  return data;
endfunction

// Address map of the interface specification, from its field table
localparam int unsigned MAP_SID_W = (NUM_SID > 1) ? $clog2(NUM_SID) : 0;
localparam int unsigned MAP_LINE_W = ADDR_W - LINE_OFFSET_W;

function automatic dram_addr_t spec_map(longint unsigned addr, bit hash);
  longint unsigned line = (addr & ((64'd1 << ADDR_W) - 1)) >> LINE_OFFSET_W;
  dram_addr_t      where = '0;
  where.bank.bg  = bg_t'(line);
  where.col      = col_t'(line >> 2);
  where.bank.ba  = ba_t'(line >> 6);
  where.bank.sid = sid_t'((line >> 8) & ((64'd1 << MAP_SID_W) - 1));
  where.row      = row_t'(line >> (8 + MAP_SID_W));
  if (hash) begin
    where.bank.ba ^= where.row[1:0];
    where.bank.bg ^= where.row[3:2];
  end
  return where;
endfunction

// AXI address of a bank, row and column with the hash off
function automatic longint unsigned spec_addr(bank_addr_t bank, row_t row, col_t col);
  longint unsigned line = longint'(bank.bg) | (longint'(col) << 2) | (longint'(bank.ba) << 6) |
                          (longint'(bank.sid) << 8) | (longint'(row) << (8 + MAP_SID_W));
  return line << LINE_OFFSET_W;
endfunction

function automatic string where_text(dram_addr_t where);
  return $sformatf("sid %0d bg %0d ba %0d row 0x%04h col %0d", where.bank.sid, where.bank.bg, where.bank.ba,
                   where.row, where.col);
endfunction

function automatic dram_addr_t record_where(ilo_stack_pkg::cmd_record_t record);
  dram_addr_t where;
  where.bank = bank_addr_t'(record.bank);
  where.row  = record.row;
  where.col  = record.col;
  return where;
endfunction

// Address map

// One line written and read back alone. The stack must execute exactly one
// WR and one RD for it, both at the bank, row and column of the map, and
// hold the written data there.
task automatic map_line_check(int unsigned pc, longint unsigned addr, bit hash, ref int unsigned matched);
  ilo_axi_txn                 wr = line_write(axi_id_t'(rng.range(0, 63)), addr);
  ilo_axi_txn                 rd = line_read(axi_id_t'(rng.range(0, 63)), addr);
  dram_addr_t                 expect_where = spec_map(addr, hash);
  ilo_stack_pkg::cmd_record_t record;
  int unsigned                writes = 0;
  int unsigned                reads = 0;
  int unsigned                wrong = 0;
  line_data_t                 stored;

  feature_log(pc, 1'b1);
  axi[pc].push(wr);
  wait_done(wr, 2000, "map write");
  axi[pc].push(rd);
  wait_done(rd, 2000, "map read");
  wait_cycles(4);

  while (feature_record(pc, record)) begin
    if (record.kind != CMD_RD && record.kind != CMD_WR) continue;
    if (record.kind == CMD_RD) reads++;
    else writes++;
    if (record_where(record) != expect_where) begin
      wrong++;
      tb_error($sformatf("PC%0d address 0x%08h (hash %0d): %s at %s, the map gives %s", pc, addr, hash,
                         record.kind.name(), where_text(record_where(record)), where_text(expect_where)));
    end
  end
  stored = feature_peek(pc, expect_where);
  if (writes != 1 || reads != 1)
    tb_error($sformatf("PC%0d address 0x%08h: %0d WR and %0d RD in the stack, expected one each", pc, addr, writes,
                       reads));
  if (stored != wr.data[0])
    tb_error($sformatf("PC%0d address 0x%08h (hash %0d): the stack does not hold the written line at %s", pc, addr,
                       hash, where_text(expect_where)));
  if (writes == 1 && reads == 1 && wrong == 0 && stored == wr.data[0]) matched++;
endtask

// Walking ones over every mapped line bit with the hash off and walking zeros
// with it on, so that each bit is seen alone in both settings. Random lines
// carry random bits above ADDR_W, which the small build must ignore.
task automatic map_phase(int unsigned pc, bit hash, output int unsigned total, output int unsigned matched);
  longint unsigned mask = (64'd1 << MAP_LINE_W) - 1;
  longint unsigned base = longint'(rng.next32()) & mask;
  longint unsigned lines[$];
  matched = 0;
  lines.push_back(64'h48D);
  for (int bit_index = 0; bit_index < MAP_LINE_W; bit_index++)
    lines.push_back(hash ? (mask ^ (64'd1 << bit_index)) : (64'd1 << bit_index));
  for (int i = 0; i < 8; i++) lines.push_back((base + longint'(i)) & mask);
  for (int i = 0; i < 16; i++) lines.push_back(longint'(rng.next32()) & mask);
  total = lines.size();
  foreach (lines[i]) begin
    longint unsigned addr = (lines[i] << LINE_OFFSET_W) | alias_bits();
    map_line_check(pc, addr, hash, matched);
  end
  $display("PC%0d: %0d of %0d lines at the mapped bank, row and column with BANK_HASH %0d", pc, matched, total, hash);
endtask

task automatic test_addr_map();
  logic [31:0] ctrl;
  int unsigned total;
  int unsigned matched;
  dram_addr_t  example = spec_map(64'h0001_2345, 1'b0);
  dram_addr_t  example_hash = spec_map(64'h0001_2345, 1'b1);

  // The worked example of the front-end document, on the large build
  if (NUM_SID == 4)
    require(example.bank.bg == 1 && example.col == 3 && example.bank.ba == 2 && example.bank.sid == 0 &&
            example.row == 1 && example_hash.bank.ba == 3 && example_hash.bank.bg == 1,
            "the testbench map gives the documented example");
  wait_init();
  for (int p = 0; p < NUM_PC; p++) axi[p].set_shape(rng.range(0, 30), rng.range(0, 30));

  for (int p = 0; p < NUM_PC; p++) begin
    map_phase(p, 1'b0, total, matched);
    require(matched == total, "every line at its mapped place, hash off");
    cov_addr_map: cover (matched == total && total > 0);
  end

  apb.write_ok(REG_CTRL, ctrl_word(1'b0, 1'b0, 8));
  write_quiesced(REG_CTRL, ctrl_word(1'b0, 1'b0, 8) | 32'h8);
  apb.write_ok(REG_CTRL, ctrl_word(1'b1, 1'b0, 8) | 32'h8);
  apb.read_ok(REG_CTRL, ctrl);
  require(ctrl[3], "CTRL.BANK_HASH set");

  for (int p = 0; p < NUM_PC; p++) begin
    map_phase(p, 1'b1, total, matched);
    require(matched == total, "every line at its mapped place, hash on");
    cov_addr_map_hash: cover (matched == total && total > 0);
  end
  for (int p = 0; p < NUM_PC; p++) feature_log(p, 1'b0);
endtask

// 256-beat bursts

// A 256-beat INCR burst of 2^size bytes per beat inside one 4 KB page. A
// first beat off the size alignment is allowed for INCR, and the span from
// the aligned start must stay in the page.
function automatic ilo_axi_txn long_burst(bit write, axi_id_t id, longint unsigned page, int unsigned size,
                                          bit unaligned, int unsigned partial_pct);
  int unsigned     size_bytes = 1 << size;
  int unsigned     room = (4096 - 256 * size_bytes) / size_bytes;
  longint unsigned addr = page + longint'(rng.range(0, room)) * size_bytes;
  ilo_axi_txn      txn;
  if (unaligned && size > 0) addr += rng.range(1, size_bytes - 1);
  txn = make_burst(write, id, addr, 255, size, BURST_INCR);
  if (write) fill_write(txn, partial_pct);
  return txn;
endfunction

task automatic test_burst256();
  localparam int unsigned PAGES = 6;
  axi_id_t ids[6] = '{0, 63, 1, 33, 62, 31};

  wait_init();
  for (int p = 0; p < NUM_PC; p++) begin
    longint unsigned base = (64'h0300_0000 + 64'h1_0000 * rng.range(0, 255)) & ((64'd1 << ADDR_W) - 1);
    ilo_axi_txn      long_list[$];
    int unsigned     long_reads = 0;
    int unsigned     long_writes = 0;
    int unsigned     short_done = 0;
    ilo_axi_txn      short_list[$];

    axi[p].set_shape(rng.range(0, 30), rng.range(0, 30));

    // Writes of every size that allows 256 beats, full and partial strobes,
    // with short bursts on the same IDs and lines between them
    for (int unsigned size = 0; size <= 4; size++) begin
      for (int variant = 0; variant < 2; variant++) begin
        longint unsigned page = base + 4096 * ((2 * size + variant) % PAGES);
        axi_id_t         id = ids[rng.range(0, 5)];
        ilo_axi_txn      txn = long_burst(1'b1, id, page, size, variant == 1, variant == 1 ? 40 : 0);
        ilo_axi_txn      other;
        long_list.push_back(txn);
        axi[p].push(txn);
        other = line_write(id, page + 64 * rng.range(0, 63));
        short_list.push_back(other);
        axi[p].push(other);
        other = make_burst(1'b0, ids[rng.range(0, 5)], page + 64 * rng.range(0, 60), rng.range(0, 3), 6, BURST_INCR);
        short_list.push_back(other);
        axi[p].push(other);
      end
    end
    wait_idle();

    // Each page read whole in 16-byte beats, then reads of the write shapes
    for (int page = 0; page < PAGES; page++) begin
      ilo_axi_txn txn = make_burst(1'b0, ids[page], base + 4096 * page, 255, 4, BURST_INCR);
      long_list.push_back(txn);
      axi[p].push(txn);
    end
    for (int unsigned size = 0; size <= 4; size++) begin
      ilo_axi_txn txn = long_burst(1'b0, ids[rng.range(0, 5)], base + 4096 * rng.range(0, PAGES - 1), size,
                                   rng.chance(50), 0);
      long_list.push_back(txn);
      axi[p].push(txn);
      txn = line_read(ids[rng.range(0, 5)], txn.ax.addr);
      short_list.push_back(txn);
      axi[p].push(txn);
    end
    wait_idle();

    // Long reads and writes of the same pages at once, on mixed IDs
    for (int i = 0; i < 12; i++) begin
      bit         write = rng.chance(50);
      ilo_axi_txn txn = long_burst(write, ids[rng.range(0, 5)], base + 4096 * rng.range(0, PAGES - 1),
                                   rng.range(0, 4), rng.chance(50), 30);
      long_list.push_back(txn);
      axi[p].push(txn);
      if (rng.chance(50)) begin
        txn = make_burst(1'b0, ids[rng.range(0, 5)], base + 4096 * rng.range(0, PAGES - 1) + 64 * rng.range(0, 63),
                         0, rng.range(0, 6), BURST_INCR);
        short_list.push_back(txn);
        axi[p].push(txn);
      end
    end
    wait_idle();

    foreach (long_list[i]) begin
      ilo_axi_txn txn = long_list[i];
      if (!txn.done) continue;
      if (txn.write && txn.w_beats == 256) long_writes++;
      if (!txn.write && txn.beats_seen == 256 && txn.slverr_beats == 0) long_reads++;
    end
    foreach (short_list[i]) short_done += short_list[i].done;
    $display("PC%0d: %0d of %0d 256-beat bursts complete (%0d writes, %0d reads), %0d of %0d short bursts", p,
             long_writes + long_reads, long_list.size(), long_writes, long_reads, short_done, short_list.size());
    require(long_writes + long_reads == long_list.size(), "every 256-beat burst complete with 256 beats and OKAY");
    require(short_done == short_list.size(), "every short burst beside them complete");
    require(long_writes >= 10 && long_reads >= 11, "256-beat reads and writes");
    cov_burst256: cover (long_writes >= 10 && long_reads >= 11 && long_writes + long_reads == long_list.size());
  end
endtask

// Scheduler order

localparam logic [APB_ADDR_W-1:0] REG_SCHED0 = 12'h040;

// Row hits before an older miss. A read X opens bank B on one row, an older
// miss M to another row of B follows it, and HITS younger reads hit X's row.
// The hits must all be served on the open row, oldest first, before M's
// precharge, so the stack sees X, the hits in order, then M, and only two
// ACTs to B. tRAS alone would allow M's precharge from the fourth hit on.
task automatic hit_first_round(int unsigned pc, int unsigned bank, output bit clean, output bit ordered);
  localparam int unsigned HITS = 8;
  bank_addr_t                 b = bank_addr_t'(bank);
  row_t                       open_row = row_t'(rng.range(0, (1 << ROW_W) - 1));
  row_t                       miss_row = open_row ^ row_t'(rng.range(1, (1 << ROW_W) - 1));
  col_t                       cols[16];
  col_t                       expect_cols[$];
  col_t                       seen_cols[$];
  row_t                       act_rows[$];
  ilo_stack_pkg::cmd_record_t record;
  bit                         disturbed = 0;

  foreach (cols[i]) cols[i] = col_t'(i);
  for (int i = 15; i > 0; i--) begin
    int unsigned j = rng.range(0, i);
    col_t        keep = cols[i];
    cols[i] = cols[j];
    cols[j] = keep;
  end
  expect_cols.push_back(cols[0]);
  for (int h = 0; h < HITS; h++) expect_cols.push_back(cols[2+h]);
  expect_cols.push_back(cols[1]);

  wait_cycles(100);
  feature_log(pc, 1'b1);
  axi[pc].push(line_read(1, spec_addr(b, open_row, cols[0])));
  axi[pc].push(line_read(2, spec_addr(b, miss_row, cols[1])));
  for (int h = 0; h < HITS; h++) axi[pc].push(line_read(axi_id_t'(3 + h), spec_addr(b, open_row, cols[2+h])));
  wait_idle();
  wait_cycles(4);

  while (feature_record(pc, record)) begin
    bit mine = record.bank == int'(bank);
    if (record.kind == CMD_REFAB || record.kind == CMD_PREA || (mine && record.kind == CMD_REFPB)) disturbed = 1;
    if (!mine) continue;
    if (record.kind == CMD_ACT) act_rows.push_back(record.row);
    if (record.kind == CMD_RD) seen_cols.push_back(record.col);
  end
  feature_log(pc, 1'b0);

  clean   = !disturbed;
  ordered = seen_cols.size() == expect_cols.size() && act_rows.size() == 2 && act_rows[0] == open_row &&
            act_rows[1] == miss_row;
  foreach (seen_cols[i]) if (ordered && seen_cols[i] != expect_cols[i]) ordered = 0;
  if (disturbed) begin
    $display("NOTE PC%0d: bank %0d refreshed or precharged from outside during the round, not counted", pc, bank);
  end else if (!ordered) begin
    string text = "";
    foreach (seen_cols[i]) text = {text, $sformatf(" %0d", seen_cols[i])};
    text = {text, " expected"};
    foreach (expect_cols[i]) text = {text, $sformatf(" %0d", expect_cols[i])};
    tb_error($sformatf("PC%0d bank %0d: RD columns%s, %0d ACT (rows 0x%04h then 0x%04h expected)", pc, bank, text,
                       act_rows.size(), open_row, miss_row));
  end
endtask

// Write drains between the watermarks, with reads always waiting
int unsigned     drain_wlast     [NUM_PC];
int unsigned     drain_wr        [NUM_PC];
int unsigned     drain_rd        [NUM_PC];
longint unsigned drain_last_wr   [NUM_PC];
bit              drain_armed     [NUM_PC];
int              drain_first_pend[NUM_PC];
int unsigned     drain_min_reads [NUM_PC];
bit              drain_sample = 0;

always @(posedge clk) begin : drain_watch
  for (int p = 0; p < NUM_PC; p++) begin
    phy_cmd_t column;
    column = phy_cmd[p][SLOT_COL];
    if (column.valid && column.cmd == CMD_WR) begin
      if (drain_armed[p]) begin
        drain_first_pend[p] = int'(drain_wlast[p]) - int'(drain_wr[p]);
        drain_armed[p]      = 0;
      end
      drain_wr[p]++;
      drain_last_wr[p] = cycle;
    end
    if (column.valid && column.cmd == CMD_RD) drain_rd[p]++;
    if (w_valid[p] && w_ready[p] && w[p].last) drain_wlast[p]++;
    if (drain_sample && axi[p] != null && axi[p].reads_open < drain_min_reads[p])
      drain_min_reads[p] = axi[p].reads_open;
  end
end

// Reads feed the lower half of the port, in one stack ID, so that they issue
// at about half the column rate and the read queue stays full
bit read_stream_on = 0;

task automatic drain_read_feed(int unsigned pc);
  longint unsigned half = (64'd1 << (MAP_LINE_W - 1)) - 1;
  while (read_stream_on) begin
    @(posedge clk);
    while (axi[pc].ar_queue.size() < 8) begin
      longint unsigned line = longint'(rng.next32()) & half & ~(longint'((1 << MAP_SID_W) - 1) << 8);
      axi[pc].push(line_read(axi_id_t'(rng.range(0, 31)), line << LINE_OFFSET_W));
    end
  end
endtask

function automatic longint unsigned drain_write_addr();
  longint unsigned line = (64'd1 << (MAP_LINE_W - 1)) | (longint'(rng.next32()) & ((64'd1 << (MAP_LINE_W - 1)) - 1));
  return line << LINE_OFFSET_W;
endfunction

task automatic test_sched_order();
  localparam int unsigned HIT_ROUNDS = 8;
  localparam int unsigned DRAIN_ROUNDS = 3;
  localparam int unsigned HOLD = 300;
  localparam int unsigned OVERSHOOT = 4;
  localparam int unsigned PACE = 12;
  int unsigned lo_mark = NUM_PC == 1 ? rng.range(5, 7) : rng.range(8, 14);
  int unsigned hi_mark = lo_mark + (NUM_PC == 1 ? rng.range(4, 6) : rng.range(8, 16));

  wait_init();
  for (int p = 0; p < NUM_PC; p++) axi[p].set_shape(0, 0);

  // Row hits first
  for (int p = 0; p < NUM_PC; p++) begin
    int unsigned clean_rounds = 0;
    int unsigned ordered_rounds = 0;
    int unsigned last_bank = NUM_BANKS;
    for (int round = 0; round < HIT_ROUNDS; round++) begin
      int unsigned bank;
      bit          clean;
      bit          ordered;
      do bank = rng.range(0, NUM_BANKS - 1); while (bank == last_bank);
      last_bank = bank;
      hit_first_round(p, bank, clean, ordered);
      clean_rounds += clean;
      ordered_rounds += clean && ordered;
    end
    $display("PC%0d: row hits ahead of the older miss in %0d of %0d undisturbed rounds", p, ordered_rounds,
             clean_rounds);
    require(clean_rounds >= HIT_ROUNDS - 2, "most rounds free of refreshes");
    require(ordered_rounds == clean_rounds, "row hits before the older miss, oldest first, on the open row");
    cov_row_hit_first: cover (clean_rounds >= HIT_ROUNDS - 2 && ordered_rounds == clean_rounds);
  end

  // Watermarks, programmed from the seed. The write age limit is at its
  // largest so that only the watermarks decide. Every round starts with the
  // read queue full and the write queue empty, and stops the reads at its
  // end so that the writes below the low mark drain.
  $display("WR_HI_MARK %0d, WR_LO_MARK %0d", hi_mark, lo_mark);
  apb.write_ok(REG_SCHED0, {8'd0, 8'd32, 1'b0, 7'(lo_mark), 1'b0, 7'(hi_mark)});
  apb.write_ok(REG_SCHED1, {6'd0, 10'd1023, 6'd0, 10'd256});
  for (int p = 0; p < NUM_PC; p++) begin
    longint unsigned written[$];
    int unsigned     good_rounds = 0;
    axi[p].max_reads = 128;

    for (int round = 0; round < DRAIN_ROUNDS; round++) begin
      int unsigned start = drain_wr[p];
      int unsigned reads_before;
      int unsigned drained;
      int unsigned waited = 0;
      bit          round_ok;

      read_stream_on = 1;
      fork
        drain_read_feed(p);
      join_none
      wait_cycles(400);

      // Exactly enough writes to reach the high mark, one at a time, so that
      // a drain one write early would start before the last one is sent
      drain_min_reads[p]  = 1000;
      drain_sample        = 1;
      drain_first_pend[p] = -1;
      drain_armed[p]      = 1;
      for (int unsigned i = 0; i < hi_mark; i++) begin
        longint unsigned addr = drain_write_addr();
        int unsigned     sent = drain_wlast[p];
        written.push_back(addr);
        axi[p].push(line_write(axi_id_t'(40 + i % 8), addr));
        while (drain_wlast[p] == sent) @(posedge clk);
        wait_cycles(PACE);
      end
      while (drain_wr[p] - start < hi_mark - lo_mark && waited < 3000) begin
        @(posedge clk);
        waited++;
      end
      while (cycle - drain_last_wr[p] < 60) @(posedge clk);
      drained      = drain_wr[p] - start;
      reads_before = drain_rd[p];
      wait_cycles(HOLD);
      drain_sample = 0;

      $display("PC%0d round %0d: %0d writes queued, first WR with %0d written, %0d drained, %0d left; %0d more WR and %0d RD in the next %0d cycles; at least %0d reads open",
               p, round, hi_mark, drain_first_pend[p], drained, hi_mark - drained, drain_wr[p] - start - drained,
               drain_rd[p] - reads_before, HOLD, drain_min_reads[p]);
      require(drain_min_reads[p] >= RD_ENTRIES / 2, "reads waiting throughout the round");
      require(drain_first_pend[p] >= int'(hi_mark), "no write drain before the high mark");
      require(drained >= hi_mark - lo_mark && drained <= hi_mark - lo_mark + OVERSHOOT,
              "the drain ends at the low mark");
      require(drain_wr[p] - start == drained, "no write while reads wait below the high mark");
      require(drain_rd[p] - reads_before >= HOLD / 8, "reads served after the drain");
      round_ok = drain_first_pend[p] >= int'(hi_mark) && drained >= hi_mark - lo_mark &&
                 drained <= hi_mark - lo_mark + OVERSHOOT && drain_wr[p] - start == drained;

      // With no read left the writes below the low mark drain too
      read_stream_on = 0;
      wait_idle();
      waited = 0;
      while (drain_wr[p] < drain_wlast[p] && waited < 1000) begin
        @(posedge clk);
        waited++;
      end
      require(drain_wr[p] == drain_wlast[p], "the writes left drain once no read waits");
      good_rounds += round_ok && drain_wr[p] == drain_wlast[p];
    end

    foreach (written[i]) axi[p].push(line_read(axi_id_t'(48 + i % 8), written[i]));
    wait_idle();
    axi[p].max_reads = 64;
    cov_drain_low_mark: cover (good_rounds == DRAIN_ROUNDS);
  end
endtask

// Link errors beside alerts

// Caught link errors as the stack injects them, by stack cycle
bit              link_watch = 0;
int unsigned     link_seen  [NUM_PC];
longint          link_cycles[NUM_PC][$];

always @(posedge clk) begin : link_error_watch
  if (link_watch) begin
    for (int p = 0; p < NUM_PC; p++) begin
      int unsigned count;
      count = link_injected(p);
      if (count != link_seen[p]) begin
        link_cycles[p].push_back(p == 0 ? u_stack0.now() : u_stack1.now());
        link_seen[p] = count;
      end
    end
  end
end

function automatic void feature_link_rate(int unsigned pc, real rate, int symbols);
  if (pc == 0) u_stack0.set_link_error_rate(rate, symbols, -1, 1'b1);
  else u_stack1.set_link_error_rate(rate, symbols, -1, 1'b1);
endfunction

// Recoveries whose failing command came within `span` cycles of a link error
function automatic int unsigned alerts_near_link(int unsigned pc, int unsigned from, longint span);
  int unsigned count = 0;
  for (int unsigned i = from; i < stk_recoveries(pc); i++) begin
    ilo_stack_pkg::recovery_t rec = stk_recovery(pc, i);
    foreach (link_cycles[pc][j]) begin
      longint gap = link_cycles[pc][j] - rec.fail_cycle;
      if (gap >= -span && gap <= span) begin
        count++;
        break;
      end
    end
  end
  return count;
endfunction

// Directed pairs on top of the random faults: a caught link error on the next
// RD, then a command-parity fault on one of the next three column commands,
// so that the alert comes while the failed read waits for its retry
bit          pair_on = 0;
int unsigned pair_count[NUM_PC];

task automatic link_alert_pairs(int unsigned pc);
  while (pair_on) begin
    int unsigned count;
    int unsigned waited = 0;
    wait_cycles(rng.range(300, 700));
    if (!pair_on) break;
    count = link_injected(pc);
    inject_link(pc, 1);
    while (link_injected(pc) == count && waited < 2000) begin
      @(posedge clk);
      waited++;
    end
    stk_fault(pc, SLOT_COL, -1, rng.range(0, 2));
    pair_count[pc]++;
  end
endtask

// Command-parity and write-parity faults and caught link errors together
// under random traffic. Every caught link error is one link failure: a retry,
// or on the fourth failure in a row of a read the decoder's turn. The copies
// the stack sent tell which.
task automatic test_random_link();
  localparam real CMD_RATE = 0.0015;
  localparam real WPE_RATE = 0.01;
  localparam real LINK_RATE = 0.03;
  localparam int unsigned CYCLES = 10000;
  ilo_traffic_t shape = default_shape();
  ilo_errlog_t  log[NUM_PC];
  int unsigned  wpe0[NUM_PC];
  int unsigned  link0[NUM_PC];

  recovery_start();
  copy_log(1'b1);
  shape.hot_lines = 128;
  for (int p = 0; p < NUM_PC; p++) begin
    wpe0[p]      = stk_wpe(p);
    link0[p]     = link_injected(p);
    link_seen[p] = link0[p];
    link_cycles[p].delete();
    shape.read_pct = rng.range(50, 70);
    feed_shape[p]  = shape;
    feed_on[p]     = 1;
    stk_rates(p, CMD_RATE, WPE_RATE);
    feature_link_rate(p, LINK_RATE, rng.range(1, 2));
  end
  link_watch = 1;
  pair_on    = 1;
  for (int p = 0; p < NUM_PC; p++) begin
    automatic int unsigned pc = p;
    pair_count[pc] = 0;
    fork
      link_alert_pairs(pc);
    join_none
  end
  wait_cycles(CYCLES);
  pair_on = 0;
  wait_cycles(2100);
  for (int p = 0; p < NUM_PC; p++) begin
    stk_rates(p, 0.0, 0.0);
    feature_link_rate(p, 0.0, 1);
    feed_on[p] = 0;
  end
  wait_idle();
  for (int p = 0; p < NUM_PC; p++) read_back(p, shape.hot_base, shape.hot_lines, shape.hot_stride);
  wait_idle();
  wait_cycles(100);
  link_watch = 0;

  for (int p = 0; p < NUM_PC; p++) begin
    int unsigned links = link_injected(p) - link0[p];
    int unsigned alerts = stk_alerts(p) - alert_base[p];
    int unsigned wpe = stk_wpe(p) - wpe0[p];
    int unsigned near = alerts_near_link(p, rec_base[p], 32);
    int unsigned replays;
    int unsigned wpe_exhausted;
    logic [31:0] status;
    collect_latency(p, rec_base[p]);
    errlog_read(p, log[p]);
    log_count(p, LOG_WPE_REPLAY, replays);
    log_count(p, LOG_WPE_EXHAUSTED, wpe_exhausted);
    $display("PC%0d: stack injected %0d link errors, %0d alerts (%0d within 32 cycles of a link error, %0d directed pairs), %0d write-parity errors",
             p, links, alerts, near, pair_count[p], wpe);
    $display("PC%0d: copies retried %0d, exhausted %0d, corrected %0d; CNT_WPE_REPLAY %0d, CNT_WPE_EXHAUSTED %0d", p,
             sb[p].copies_retried, sb[p].copies_exhausted, sb[p].copies_corrected, replays, wpe_exhausted);
    require(links > 0 && alerts > 0 && wpe > 0, "link errors, alerts and write-parity errors injected");
    require(pair_count[p] > 0 && near > 0, "an alert within 32 cycles of a link error");
    require(sb[p].reads_done > 200 && sb[p].writes_done > 100, "traffic both ways");
    require(sb[p].copies_retried + sb[p].copies_exhausted == links, "every caught link error failed parity");
    require(log[p].link_retry == sb[p].copies_retried, "CNT_LINK_RETRY counts every retried link error");
    require(log[p].link_exhausted == sb[p].copies_exhausted, "CNT_LINK_EXHAUSTED counts four failures in a row");
    require(log[p].link_retry + log[p].link_exhausted == links, "every injected link error counted once");
    require(log[p].corrected == sb[p].copies_corrected, "CNT_CORRECTED matches the corrected copies");
    require(log[p].uncorrectable == 0 && log[p].merge_uncorrectable == 0, "nothing uncorrectable");
    require(replays + wpe_exhausted == wpe, "CNT_WPE_REPLAY and CNT_WPE_EXHAUSTED count every write-parity error");
    apb.read_ok(REG_STATUS, status);
    require(status[9:8] == 2'b00, "no PC fatal");
    cov_random_link: cover (near > 0 && log[p].link_retry + log[p].link_exhausted == links && links > 0);
  end
  recovery_finish("alert_replay_link");
  copy_log(1'b0);
endtask

`ILO_TEST("addr_map", test_addr_map())
`ILO_TEST("burst256", test_burst256())
`ILO_TEST("sched_order", test_sched_order())
`ILO_TEST("random_link", test_random_link())
