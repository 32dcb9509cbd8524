// Top-level tests: link, stuck-pin and cell errors, dead pins and random error runs

localparam logic [APB_ADDR_W-1:0] REG_FIRST_UE_SYM0 = 12'h044;

// Stored-symbol error patterns decoded by galois (dv/ecc/gen_cell_patterns.py)
typedef struct {
  int unsigned     weight[NUM_CW];
  int unsigned     status[NUM_CW];
  line_data_t      err_data;
  check_t          err_check;
  line_data_t      delta_data;
  check_t          delta_check;
  sym_mask_t       mask;
} ilo_cell_pattern_t;

function automatic void load_cell_patterns(ref ilo_cell_pattern_t list[$]);
  string             path;
  int                fd;
  string             text;
  ilo_cell_pattern_t pattern;
  if (!$value$plusargs("CELL_PATTERNS=%s", path)) path = "dv/tests/cases/cell_patterns.txt";
  fd = $fopen(path, "r");
  if (fd == 0) begin
    tb_error($sformatf("cannot open %s", path));
    return;
  end
  while ($fgets(text, fd) != 0) begin
    if (text.len() < 2 || text.substr(0, 1) != "E ") continue;
    if ($sscanf(text, "E %d %d %h %h %d %d %h %h %h", pattern.weight[0], pattern.weight[1], pattern.err_data,
                pattern.err_check, pattern.status[0], pattern.status[1], pattern.delta_data,
                pattern.delta_check, pattern.mask) != 9)
      continue;
    list.push_back(pattern);
  end
  $fclose(fd);
  if (list.size() < 20) tb_error($sformatf("only %0d cell patterns in %s", list.size(), path));
endfunction

function automatic bit pattern_bad(ilo_cell_pattern_t pattern);
  return pattern.status[0] == 2 || pattern.status[1] == 2;
endfunction

function automatic bit pattern_fixed(ilo_cell_pattern_t pattern);
  return !pattern_bad(pattern) && (pattern.status[0] == 1 || pattern.status[1] == 1);
endfunction

function automatic int unsigned pattern_symbols(ilo_cell_pattern_t pattern);
  return pattern.weight[0] + pattern.weight[1];
endfunction

// The reference decoder against the galois vectors: status, data and check
// symbols of every vector, so that the random runs can lean on it
task automatic rs_ref_selfcheck();
  string       path = "dv/tests/cases/rs_vectors.txt";
  int          fd;
  string       text;
  int unsigned kind[NUM_CW];
  int unsigned status[NUM_CW];
  line_data_t  data;
  check_t      check;
  line_data_t  data_exp;
  check_t      check_exp;
  sym_mask_t   mask_exp;
  int unsigned lines = 0;
  int unsigned wrong = 0;
  fd = $fopen(path, "r");
  if (fd == 0) begin
    tb_error($sformatf("cannot open %s", path));
    return;
  end
  while ($fgets(text, fd) != 0) begin
    sym_mask_t mask;
    if (text.len() < 2 || text.substr(0, 1) != "V ") continue;
    if ($sscanf(text, "V %d %d %h %h %d %d %h %h %h", kind[0], kind[1], data, check, status[0], status[1], data_exp,
                check_exp, mask_exp) != 9)
      continue;
    lines++;
    for (int cw = 0; cw < NUM_CW; cw++) begin
      logic [RS_N-1:0] cw_mask;
      ilo_rs_status_e  got = ilo_rs_ref::decode_cw(data, check, cw, cw_mask);
      if (int'(got) != int'(status[cw]) || (got == RS_CORRECTED && cw_mask != mask_exp[RS_N*cw+:RS_N])) wrong++;
    end
    if (data != data_exp || check != check_exp) wrong++;
    if (lines <= 64) begin
      line_data_t again_data = data_exp;
      check_t     again_check = '0;
      ilo_rs_ref::encode(again_data, again_check);
      if (status[0] != 2 && status[1] != 2 && again_check != check_exp) wrong++;
    end
  end
  $fclose(fd);
  $display("reference decoder: %0d galois vectors, %0d mismatches", lines, wrong);
  require(lines > 9000 && wrong == 0, "reference decoder agrees with galois");
endtask

function automatic void split_words(string text, ref string words[$]);
  int start = 0;
  words.delete();
  for (int k = 0; k <= text.len(); k++) begin
    if (k == text.len() || text.getc(k) == " ") begin
      if (k > start) words.push_back(text.substr(start, k - 1));
      start = k + 1;
    end
  end
endfunction

// Stack backdoor
function automatic void stack_cell(int unsigned pc, longint unsigned addr, line_data_t data, check_t check);
  dram_addr_t where = stack_addr(pc, addr);
  for (int cw = 0; cw < NUM_CW; cw++) begin
    for (int i = 0; i < RS_N; i++) begin
      symbol_t value = ilo_rs_ref::get(data, check, cw, i);
      if (value == 8'h00) continue;
      if (pc == 0) u_stack0.cell_error(where, cw, i, value);
      else u_stack1.cell_error(where, cw, i, value);
    end
  end
endfunction

function automatic int unsigned stack_injected(int unsigned pc, string kind);
  return pc == 0 ? u_stack0.injected(kind) : u_stack1.injected(kind);
endfunction

function automatic void link_uncaught(int unsigned pc, int symbols, int codeword);
  if (pc == 0) u_stack0.link_error(symbols, codeword, 1'b0);
  else u_stack1.link_error(symbols, codeword, 1'b0);
endfunction

function automatic void link_mask(int unsigned pc, line_data_t data, check_t check, bit caught);
  if (pc == 0) u_stack0.link_error_mask(data, check, caught);
  else u_stack1.link_error_mask(data, check, caught);
endfunction

function automatic void lose_read(int unsigned pc);
  if (pc == 0) u_stack0.read_loss();
  else u_stack1.read_loss();
endfunction

// What the model holds for a line once every write to it has settled
function automatic line_data_t model_data(int unsigned pc, longint unsigned addr);
  longint unsigned line = sb[pc].line_of(addr);
  ilo_line_state_t state = sb[pc].model.newest(line, sb[pc].model.rec(line).total());
  return state.data;
endfunction

// The line as the code makes of it, told to the model before it is read
function automatic void expect_pattern(int unsigned pc, longint unsigned addr, ilo_cell_pattern_t pattern);
  longint unsigned line = sb[pc].line_of(addr);
  if (pattern_bad(pattern)) sb[pc].poison_line(line);
  else if (pattern.delta_data != '0) sb[pc].alter_line(line, model_data(pc, addr) ^ pattern.delta_data, 1'b0);
endfunction

// Stack read copies to the scoreboards
bit copy_log_on = 0;

function automatic longint unsigned key_line(int unsigned key);
  dram_addr_t  where = key[$bits(dram_addr_t)-1:0];
  int unsigned sid_w = $clog2(NUM_SID);
  return (longint'(where.row) << (8 + sid_w)) | (longint'(where.bank.sid) << 8) | (longint'(where.bank.ba) << 6) |
         (longint'(where.col) << 2) | longint'(where.bank.bg);
endfunction

function automatic void copy_log(bit on);
  copy_log_on = on;
  u_stack0.set_read_log(on);
  u_stack1.set_read_log(on);
  for (int p = 0; p < NUM_PC; p++) sb[p].check_copies = on;
endfunction

always @(posedge clk) begin : read_copies
  if (copy_log_on) begin
    for (int p = 0; p < NUM_PC; p++) begin
      ilo_stack_pkg::read_copy_t copy;
      bit                        more = 1;
      while (more) begin
        more = (p == 0) ? u_stack0.next_read_copy(copy) : u_stack1.next_read_copy(copy);
        if (more)
          sb[p].add_copy(key_line(copy.key), longint'(copy.cycle), copy.sent.data, copy.sent.check,
                         copy.written.data, copy.written.check,
                         layout_parity(copy.sent.data, copy.sent.check) == copy.par, copy.lost);
      end
    end
  end
end

function automatic sym_mask_t sym_regs_mask(logic [31:0] sym0, logic [31:0] sym1, logic [31:0] symc);
  sym_mask_t mask = '0;
  mask[RS_K-1:0] = sym0;
  mask[RS_N+RS_K-1:RS_N] = sym1;
  mask[RS_N-1:RS_K] = symc[3:0];
  mask[2*RS_N-1:RS_N+RS_K] = symc[11:8];
  return mask;
endfunction

task automatic first_ce(int unsigned pc, output logic [31:0] addr, output sym_mask_t mask);
  logic [31:0] sym0;
  logic [31:0] sym1;
  logic [31:0] symc;
  apb.read_ok(errlog_reg(pc, REG_FIRST_CE_ADDR), addr);
  apb.read_ok(errlog_reg(pc, REG_FIRST_CE_SYM0), sym0);
  apb.read_ok(errlog_reg(pc, REG_FIRST_CE_SYM1), sym1);
  apb.read_ok(errlog_reg(pc, REG_FIRST_CE_SYMC), symc);
  mask = sym_regs_mask(sym0, sym1, symc);
endtask

task automatic read_alone(int unsigned pc, axi_id_t id, longint unsigned addr, output ilo_axi_txn rd);
  rd = line_read(id, addr);
  axi[pc].push(rd);
  wait_done(rd, 4000, "single read");
  wait_cycles(20);
endtask

// Cell errors of one to four symbols in one or both codewords. Every
// pattern's outcome comes from galois: corrected, miscorrected to another
// codeword, or uncorrectable and answered with SLVERR.
task automatic test_cell_errors();
  ilo_cell_pattern_t pats[$];
  load_cell_patterns(pats);
  rs_ref_selfcheck();
  wait_init();
  for (int p = 0; p < NUM_PC; p++) begin
    longint unsigned base = 64'h0900_0000 + 64'h4000 * rng.range(0, 255);
    longint unsigned addr[$];
    int unsigned     symbols = 0;
    int unsigned     cell_before = stack_injected(p, "cell");
    int unsigned     fixed_lines = 0;
    int unsigned     bad_lines = 0;
    int unsigned     mixed_lines = 0;
    int unsigned     capture[$];
    int unsigned     first_bad = 0;
    ilo_errlog_t     log;
    logic [31:0]     value;
    sym_mask_t       mask;
    ilo_axi_txn      rd;

    foreach (pats[i]) addr.push_back(base + 64'h40 * (3 * i + 1));
    write_lines(p, addr);
    errlog_clear(p);
    foreach (pats[i]) begin
      stack_cell(p, addr[i], pats[i].err_data, pats[i].err_check);
      expect_pattern(p, addr[i], pats[i]);
      symbols += pattern_symbols(pats[i]);
      if (pattern_fixed(pats[i])) fixed_lines++;
      if (pattern_bad(pats[i])) begin
        bad_lines++;
        if (pats[i].status[0] == 1 || pats[i].status[1] == 1) mixed_lines++;
        if (first_bad == 0) first_bad = i;
      end
    end
    require(stack_injected(p, "cell") - cell_before == symbols, "every cell error applied");

    // First corrected line and its symbols: check symbols only, two in each
    // codeword, then a miscorrection
    capture = '{pats.size() - 1, 5, 16};
    foreach (capture[k]) begin
      int unsigned i = capture[k];
      require(pattern_fixed(pats[i]), "capture pattern is corrected");
      read_alone(p, axi_id_t'(k), addr[i], rd);
      first_ce(p, value, mask);
      $display("PC%0d: FIRST_CE_ADDR 0x%08h symbols %018h, expected line 0x%0h symbols %018h", p, value, mask,
               sb[p].line_of(addr[i]), pats[i].mask);
      require(value[31] && value[24:0] == 25'(sb[p].line_of(addr[i])), "FIRST_CE_ADDR holds the corrected line");
      require(mask == pats[i].mask, "FIRST_CE_SYM* name the symbols galois corrects");
      apb.write_ok(errlog_reg(p, REG_FIRST_CE_ADDR), 32'h0);
      apb.read_ok(errlog_reg(p, REG_FIRST_CE_ADDR), value);
      require(value == 32'h0, "FIRST_CE_ADDR cleared by a write");
    end
    read_alone(p, 4, addr[first_bad], rd);
    require(rd.slverr_beats == 1, "uncorrectable cell pattern answers SLVERR");
    apb.read_ok(errlog_reg(p, REG_FIRST_UE_ADDR), value);
    require(value[31] && value[24:0] == 25'(sb[p].line_of(addr[first_bad])), "FIRST_UE_ADDR holds the line");
    errlog_read(p, log);
    require(log.corrected == capture.size() && log.uncorrectable == 1, "single reads counted");

    // Every line twice, many at once on random IDs, and narrow reads
    errlog_clear(p);
    axi[p].set_shape(10, 20);
    for (int round = 0; round < 2; round++) begin
      foreach (pats[i]) axi[p].push(line_read(axi_id_t'(rng.range(8, 23)), addr[i]));
      wait_idle();
    end
    axi[p].push(make_burst(1'b0, 30, addr[5], 7, 3, BURST_INCR));
    axi[p].push(make_burst(1'b0, 31, addr[first_bad] + 16, 3, 2, BURST_WRAP));
    wait_idle();
    errlog_read(p, log);
    $display("PC%0d: %0d corrected, %0d uncorrectable (%0d mixed) lines per pass", p, fixed_lines, bad_lines,
             mixed_lines);
    require(log.uncorrectable == 2 * bad_lines + 1, "CNT_UNCORRECTABLE counts every uncorrectable read");
    require(log.corrected >= 2 * fixed_lines + 1 && log.corrected <= 2 * (fixed_lines + mixed_lines) + 1,
            "CNT_CORRECTED counts every corrected read");
    require(log.link_retry == 0 && log.link_exhausted == 0, "cell errors cause no link retry");

    // Partial writes: a corrected line is merged and written whole, an
    // uncorrectable one stays poisoned until a full-line write
    begin
      ilo_axi_txn wr = make_burst(1'b1, 40, addr[5] + 8, 0, 3, BURST_INCR);
      axi[p].push(wr);
      wr = make_burst(1'b1, 41, addr[first_bad] + 8, 0, 3, BURST_INCR);
      axi[p].push(wr);
      wait_idle();
      read_alone(p, 42, addr[5], rd);
      require(rd.slverr_beats == 0, "merged line reads OKAY");
      read_alone(p, 43, addr[first_bad], rd);
      require(rd.slverr_beats == 1, "partial write leaves the uncorrectable line poisoned");
      axi[p].push(line_write(44, addr[first_bad]));
      wait_idle();
      read_alone(p, 45, addr[first_bad], rd);
      require(rd.slverr_beats == 0, "full-line write clears the cell pattern");
    end
    require(sb[p].cov_slverr >= 2 * bad_lines + 2, "SLVERR visits");
  end
endtask

// Corrected read latency against a clean one, both idle, AR to first R beat
task automatic test_ecc_latency();
  wait_init();
  for (int p = 0; p < NUM_PC; p++) begin
    longint unsigned clean[8];
    longint unsigned dirty[8];
    longint unsigned all[$];
    int unsigned     clean_lat[$];
    int unsigned     dirty_lat[$];
    ilo_errlog_t     log;
    real             clean_median;
    real             dirty_median;
    axi[p].set_shape(0, 0);
    for (int i = 0; i < 8; i++) begin
      clean[i] = 64'h0A00_0000 + 64'h10_0000 * i + 64'h40 * rng.range(0, 4095);
      dirty[i] = clean[i] + 64'h8_0000;
      all.push_back(clean[i]);
      all.push_back(dirty[i]);
    end
    write_lines(p, all);
    errlog_clear(p);
    for (int i = 0; i < 8; i++) begin
      line_data_t data = '0;
      check_t     check = '0;
      // Two symbols in each codeword for half of them, one for the rest
      for (int cw = 0; cw < NUM_CW; cw++) begin
        int unsigned first = rng.range(0, RS_N - 1);
        ilo_rs_ref::put(data, check, cw, first, symbol_t'(rng.range(1, 255)));
        if (i % 2 == 0) ilo_rs_ref::put(data, check, cw, (first + 1 + rng.range(0, RS_N - 2)) % RS_N,
                                        symbol_t'(rng.range(1, 255)));
      end
      stack_cell(p, dirty[i], data, check);
    end
    for (int i = 0; i < 8; i++) begin
      ilo_axi_txn rd;
      wait_cycles(200);
      read_alone(p, axi_id_t'(i), clean[i], rd);
      clean_lat.push_back(int'(rd.first_resp_cycle - rd.addr_cycle));
      wait_cycles(200);
      read_alone(p, axi_id_t'(8 + i), dirty[i], rd);
      dirty_lat.push_back(int'(rd.first_resp_cycle - rd.addr_cycle));
      $display("PC%0d: clean read %0d cycles, corrected read %0d cycles", p, clean_lat[$], dirty_lat[$]);
    end
    errlog_read(p, log);
    require(log.corrected == 8, "every corrected read counted");
    clean_lat.sort();
    dirty_lat.sort();
    clean_median = real'(clean_lat[3] + clean_lat[4]) / 2.0;
    dirty_median = real'(dirty_lat[3] + dirty_lat[4]) / 2.0;
    $display("PC%0d: median clean %0.1f, median corrected %0.1f cycles", p, clean_median, dirty_median);
    perf("corrected read extra latency (median of 8)", p, dirty_median - clean_median, "cycles", "<=", 6.0);
  end
endtask

// Link errors: uncaught symbol flips go to ECC at once, lost read data is a
// link failure, and a fourth failing copy goes to ECC
task automatic test_link_errors();
  ilo_cell_pattern_t pats[$];
  int                bad = -1;
  int                mis = -1;
  load_cell_patterns(pats);
  foreach (pats[i]) begin
    if (bad < 0 && pats[i].weight[0] == 3 && pats[i].status[0] == 2) bad = i;
    if (mis < 0 && pats[i].weight[0] >= 3 && pats[i].status[0] == 1) mis = i;
  end
  wait_init();
  col_log_on = 1;
  for (int p = 0; p < NUM_PC; p++) begin
    // Steps per read: u<n> uncaught n symbols per codeword, u1c1 cw 1 only,
    // B and M galois patterns uncaught, L lost, c<n> caught
    string           plans[10] = '{"u1", "u2", "u2c1", "B", "M", "L", "L L L", "c1 c1 c1 c2", "L c1 L c1", "L c1"};
    longint unsigned base = 64'h0B00_0000 + 64'h4000 * rng.range(0, 255);
    longint unsigned addr[$];
    ilo_errlog_t     log;
    ilo_errlog_t     expect_log = '{default: 0};

    foreach (plans[i]) addr.push_back(base + 64'h40 * (5 * i + 2));
    write_lines(p, addr);
    errlog_clear(p);
    foreach (plans[i]) begin
      string       steps[$];
      string       word = "";
      int unsigned failures = 0;
      int unsigned rd_before = commands(p, CMD_RD);
      int unsigned from = col_log[p].size();
      bit          slverr = 0;
      bit          corrected = 0;
      ilo_axi_txn  rd;
      split_words(plans[i], steps);
      foreach (steps[k]) begin
        case (steps[k])
          "u1": begin
            link_uncaught(p, 1, -1);
            corrected = 1;
          end
          "u2": begin
            link_uncaught(p, 2, -1);
            corrected = 1;
          end
          "u2c1": begin
            link_uncaught(p, 2, 1);
            corrected = 1;
          end
          "B": begin
            link_mask(p, pats[bad].err_data, pats[bad].err_check, 1'b0);
            sb[p].poison_line(sb[p].line_of(addr[i]));
            slverr = 1;
          end
          "M": begin
            link_mask(p, pats[mis].err_data, pats[mis].err_check, 1'b0);
            sb[p].alter_line(sb[p].line_of(addr[i]), model_data(p, addr[i]) ^ pats[mis].delta_data, 1'b0);
            corrected = 1;
          end
          "L": begin
            lose_read(p);
            failures++;
          end
          "c1", "c2": begin
            if (failures < 3) begin
              inject_link(p, steps[k] == "c1" ? 1 : 2);
              failures++;
            end else begin
              // The fourth failing copy: caught, and ECC decides
              if (p == 0) u_stack0.link_error(steps[k] == "c1" ? 1 : 2, -1, 1'b1);
              else u_stack1.link_error(steps[k] == "c1" ? 1 : 2, -1, 1'b1);
              failures++;
              corrected = 1;
            end
          end
          default: tb_error($sformatf("bad plan step %s", steps[k]));
        endcase
      end

      read_alone(p, axi_id_t'(2 + i), addr[i], rd);
      $display("PC%0d: read 0x%08h plan \"%s\": %0d RD, %s", p, addr[i], plans[i], col_count(p, from, addr[i], CMD_RD),
               rd.slverr_beats != 0 ? "SLVERR" : "OKAY");
      require(col_count(p, from, addr[i], CMD_RD) == (failures > 3 ? 4 : failures + 1), "one RD per link failure");
      require(commands(p, CMD_RD) - rd_before == (failures > 3 ? 4 : failures + 1), "no other RD");
      require(rd.slverr_beats == (slverr ? 1 : 0), "RRESP as the code decides");
      expect_log.link_retry += failures > 3 ? 3 : failures;
      if (failures > 3) expect_log.link_exhausted++;
      if (corrected) expect_log.corrected++;
      if (slverr) expect_log.uncorrectable++;

      // A transient pattern: the stack still holds the written line
      if (slverr || steps[0] == "M") begin
        longint unsigned one[$] = '{addr[i]};
        write_lines(p, one);
      end
    end
    errlog_read(p, log);
    require(log.link_retry == expect_log.link_retry, "CNT_LINK_RETRY counts lost and caught copies");
    require(log.link_exhausted == expect_log.link_exhausted, "CNT_LINK_EXHAUSTED counts fourth failures");
    require(log.corrected == expect_log.corrected, "CNT_CORRECTED counts the corrected link errors");
    require(log.uncorrectable == expect_log.uncorrectable, "CNT_UNCORRECTABLE counts the uncorrectable one");
  end
  col_log_on = 0;
endtask

// A write to a line whose read is outstanding and will be poisoned: the
// read answers SLVERR, the write is performed after it, later reads see it
task automatic test_poison_write_order();
  ilo_cell_pattern_t pats[$];
  int                bad = -1;
  load_cell_patterns(pats);
  foreach (pats[i]) if (bad < 0 && pattern_bad(pats[i]) && pats[i].weight[0] + pats[i].weight[1] >= 6) bad = i;
  wait_init();
  col_log_on = 1;
  for (int p = 0; p < NUM_PC; p++) begin
    for (int round = 0; round < 3; round++) begin
      longint unsigned addr = 64'h0C00_0000 + 64'h40 * rng.range(0, 65535);
      longint unsigned one[$] = '{addr};
      bit              full = round != 1;
      int unsigned     from;
      int unsigned     rd_at[$];
      int unsigned     wr_at[$];
      ilo_axi_txn      rd1;
      ilo_axi_txn      wr;
      ilo_axi_txn      rd2;
      ilo_axi_txn      rd3;

      write_lines(p, one);
      stack_cell(p, addr, pats[bad].err_data, pats[bad].err_check);
      sb[p].poison_line(sb[p].line_of(addr));

      // The read is retried three times on the link, so that the write
      // arrives while it is still outstanding
      from = col_log[p].size();
      for (int k = 0; k < 3; k++) inject_link(p, rng.range(1, 3));
      rd1 = line_read(axi_id_t'(10 + round), addr);
      axi[p].push(rd1);
      while (col_count(p, from, addr, CMD_RD) == 0) @(posedge clk);
      wr = full ? line_write(axi_id_t'(20 + round), addr)
                : make_burst(1'b1, axi_id_t'(20 + round), addr + 16, 1, 3, BURST_INCR);
      axi[p].push(wr);
      // One read races the write, one comes after its B
      rd3 = line_read(axi_id_t'(40 + round), addr);
      axi[p].push(rd3);
      wait_done(wr, 4000, "write behind a poisoned read");
      rd2 = line_read(axi_id_t'(30 + round), addr);
      axi[p].push(rd2);
      wait_idle();
      wait_cycles(20);

      for (int unsigned k = from; k < col_log[p].size(); k++) begin
        if (col_hits(p, k, addr, CMD_RD)) rd_at.push_back(k);
        if (col_hits(p, k, addr, CMD_WR)) wr_at.push_back(k);
      end
      $display("PC%0d: %s write behind a poisoned read: read %s after %0d RD, write at log %0d, later read %s", p,
               full ? "full" : "partial", rd1.slverr_beats ? "SLVERR" : "OKAY", rd_at.size(),
               wr_at.size() > 0 ? wr_at[0] : -1, rd2.slverr_beats ? "SLVERR" : "OKAY");
      require(rd1.slverr_beats == 1, "the outstanding read answers SLVERR");
      require(wr_at.size() == 1, "the write is performed once");
      require(rd_at.size() >= 4 && wr_at.size() == 1 && wr_at[0] > rd_at[3], "the write after the read's four RD");
      require(rd2.slverr_beats == (full ? 0 : 1), "a later read sees the new data or the kept poison");
      if (!full) begin
        axi[p].push(line_write(50, addr));
        wait_idle();
        rd2 = line_read(51, addr);
        axi[p].push(rd2);
        wait_idle();
        require(rd2.slverr_beats == 0, "a full-line write clears the poison");
      end
    end
  end
  col_log_on = 0;
endtask

// A corrected read of one ID retried on the link while younger reads of the
// same ID have completed: R stays in AR order
task automatic test_cell_retry_order();
  localparam int unsigned YOUNGER = 6;
  wait_init();
  col_log_on = 1;
  for (int p = 0; p < NUM_PC; p++) begin
    axi[p].set_shape(0, 10);
    for (int round = 0; round < 3; round++) begin
      longint unsigned base = 64'h0D00_0000 + 64'h1_0000 * rng.range(0, 255) + 64'h40 * rng.range(0, 3);
      axi_id_t         id = axi_id_t'(rng.range(0, 63));
      longint unsigned lines[$];
      ilo_axi_txn      older;
      ilo_axi_txn      younger[YOUNGER];
      int unsigned     from;
      int unsigned     last_older = 0;
      int unsigned     early = 0;
      line_data_t      data = '0;
      check_t          check = '0;

      for (int i = 0; i <= YOUNGER; i++) lines.push_back(base + 64'h100 * i);
      write_lines(p, lines);
      ilo_rs_ref::put(data, check, 0, rng.range(0, RS_N - 1), symbol_t'(rng.range(1, 255)));
      ilo_rs_ref::put(data, check, 1, rng.range(0, RS_N - 1), symbol_t'(rng.range(1, 255)));
      stack_cell(p, base, data, check);

      from = col_log[p].size();
      inject_link(p, 1);
      inject_link(p, 2);
      older = line_read(id, base);
      axi[p].push(older);
      while (first_read_after(p, from) < 0) @(posedge clk);
      for (int i = 0; i < YOUNGER; i++) begin
        younger[i] = line_read(id, lines[i+1]);
        axi[p].push(younger[i]);
      end
      wait_idle();

      for (int unsigned k = from; k < col_log[p].size(); k++) if (col_hits(p, k, base, CMD_RD)) last_older = k;
      for (int i = 0; i < YOUNGER; i++)
        for (int unsigned k = from; k < last_older; k++) if (col_hits(p, k, lines[i+1], CMD_RD)) early++;
      $display("PC%0d: id %0d, %0d of %0d younger reads read before the last copy of the older one", p, id, early,
               YOUNGER);
      require(col_count(p, from, base, CMD_RD) == 3, "older read retried twice");
      require(early > 0, "younger reads completed at the stack before the older one");
      require(older.slverr_beats == 0 && younger[0].done_cycle > older.done_cycle, "older read answered first");
      for (int i = 1; i < YOUNGER; i++)
        require(younger[i].done_cycle > younger[i-1].done_cycle, "younger reads answered in AR order");
    end
  end
  col_log_on = 0;
endtask

// Random traffic with link errors, lost reads, cell errors and one stuck pin
// at low rates. Outcomes beyond the code are judged from the copies the
// stack sent, with the reference decoder.
task automatic test_random_errors(bit pin_on_link);
  ilo_errlog_t log[NUM_PC];
  rs_ref_selfcheck();
  wait_init();
  copy_log(1'b1);
  for (int p = 0; p < NUM_PC; p++) errlog_clear(p);
  for (int p = 0; p < NUM_PC; p++) begin
    ilo_traffic_t shape = default_shape();
    shape.read_pct    = rng.range(50, 75);
    shape.hot_pct     = rng.range(20, 60);
    shape.hot_lines   = rng.range(8, 64);
    shape.hot_stride  = rng.range(1, 9);
    shape.full_pct    = rng.range(30, 70);
    shape.partial_pct = rng.range(0, 40);
    axi[p].set_shape(rng.range(0, 30), rng.range(0, 40));
    feed_shape[p] = shape;
    feed_on[p]    = 1;
  end
  for (int phase = 0; phase < 8; phase++) begin
    bit  caught = phase % 2 == 0;
    real link_rate = caught ? 0.03 : 0.01;
    for (int p = 0; p < NUM_PC; p++) begin
      if (p == 0) begin
        u_stack0.set_link_error_rate(link_rate, rng.range(1, 2), -1, caught);
        u_stack0.set_read_loss_rate(0.004);
        u_stack0.set_cell_error_rate(0.01, 1, -1);
        if (phase == 2) u_stack0.set_stuck_pin_rate(0.01, pin_on_link);
      end else begin
        u_stack1.set_link_error_rate(link_rate, rng.range(1, 2), -1, caught);
        u_stack1.set_read_loss_rate(0.004);
        u_stack1.set_cell_error_rate(0.01, 1, -1);
        if (phase == 2) u_stack1.set_stuck_pin_rate(0.01, pin_on_link);
      end
    end
    wait_cycles(NUM_PC == 1 ? 2500 : 1500);
  end
  for (int p = 0; p < NUM_PC; p++) feed_on[p] = 0;
  wait_idle();
  wait_cycles(100);
  u_stack0.clear_faults();
  u_stack1.clear_faults();

  for (int p = 0; p < NUM_PC; p++) begin
    errlog_read(p, log[p]);
    $display("PC%0d: stack injected link %0d, lost %0d, cell %0d, stuck pin %0d", p, stack_injected(p, "link"),
             stack_injected(p, "read_loss"), stack_injected(p, "cell"), stack_injected(p, "stuck_pin"));
    $display("PC%0d: copies %0d, retried %0d, to ECC after four failures %0d, corrected %0d, uncorrectable %0d, beyond the code %0d, allowed outcomes %0d",
             p, sb[p].copies_seen, sb[p].copies_retried, sb[p].copies_exhausted, sb[p].copies_corrected,
             sb[p].copies_uncorrectable, sb[p].copies_beyond, sb[p].cov_beyond_code);
    require(sb[p].reads_done > 300 && sb[p].writes_done > 100, "traffic both ways");
    require(stack_injected(p, "link") > 0 && stack_injected(p, "read_loss") > 0 && stack_injected(p, "cell") > 0,
            "link, loss and cell errors injected");
    require(stack_injected(p, "stuck_pin") == 1, "one stuck pin");
    require(log[p].link_retry == sb[p].copies_retried, "CNT_LINK_RETRY matches the copies that failed");
    require(log[p].link_exhausted == sb[p].copies_exhausted, "CNT_LINK_EXHAUSTED matches four failures in a row");
    require(log[p].corrected <= sb[p].copies_corrected && log[p].corrected > 0, "CNT_CORRECTED within the copies");
    require(log[p].uncorrectable <= sb[p].copies_uncorrectable && log[p].uncorrectable >= sb[p].cov_slverr,
            "CNT_UNCORRECTABLE between the SLVERR visits and the uncorrectable copies");
  end
  copy_log(1'b0);
endtask

task automatic run_data_err_test(string name, output bit found);
  found = 1'b1;
  case (name)
    "cell_errors":       test_cell_errors();
    "ecc_latency":       test_ecc_latency();
    "link_errors":       test_link_errors();
    "poison_write_order": test_poison_write_order();
    "cell_retry_order":  test_cell_retry_order();
    "random_errors":     test_random_errors(1'b0);
    "random_errors_link": test_random_errors(1'b1);
    default: found = 1'b0;
  endcase
endtask
