// Top-level tests: link, stuck-pin and cell errors, dead pins and random error runs

localparam logic [APB_ADDR_W-1:0] DERR_FIRST_UE_SYM0 = 12'h044;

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
      bit                        more;
      // Variables of an always block are static, so set it every time
      more = 1;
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
    wait_cycles(20);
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

// Maintenance commands on the PHY, kept while maintenance_log_on is set
typedef struct {
  longint unsigned cycle;
  cmd_e            cmd;
  bank_addr_t      bank;
} ilo_maintenance_t;

bit               maintenance_log_on = 0;
ilo_maintenance_t maintenance_log[NUM_PC][$];

always @(posedge clk) begin : maintenance_monitor
  if (maintenance_log_on) begin
    for (int p = 0; p < NUM_PC; p++) begin
      phy_cmd_t c;
      c = phy_cmd[p][SLOT_MNT];
      if (c.valid) maintenance_log[p].push_back('{cycle: cycle, cmd: c.cmd, bank: c.bank});
    end
  end
end

// The maintenance command that could have held a read of `addr` while it was
// outstanding, or -1. REFPB of its own bank and REFAB hold it for their
// t_rfc, REFPB of another bank of its stack ID for t_rrefd, and MRW for t_mrd.
function automatic int maintenance_hold(int unsigned pc, longint unsigned addr, ilo_axi_txn rd,
                                        timing_cfg_t timing);
  dram_addr_t where = stack_addr(pc, addr);
  foreach (maintenance_log[pc][i]) begin
    ilo_maintenance_t m = maintenance_log[pc][i];
    int unsigned      hold = 0;
    case (m.cmd)
      CMD_REFPB: begin
        if (m.bank == where.bank) hold = timing.t_rfc_pb;
        else if (m.bank.sid == where.bank.sid) hold = timing.t_rrefd;
      end
      CMD_REFAB: hold = timing.t_rfc_ab;
      default:   hold = timing.t_mrd;
    endcase
    if (hold > 0 && m.cycle < rd.first_resp_cycle && m.cycle + longint'(hold) > rd.addr_cycle) return int'(i);
  end
  return -1;
endfunction

// Corrected read latency, AR handshake to first R beat, against a clean read
// of another column in the same bank and row. Each read of a pair comes after
// at least 200 idle cycles, by when IDLE_CLOSE (32) has closed the bank, so
// both open the row. A pair counts only when neither read could have been
// held by maintenance (maintenance_hold), and every pair that counts must
// stay within the bound of the requirements.
task automatic test_ecc_latency();
  localparam int unsigned PAIRS = 8;
  localparam int unsigned MAX_PAIRS = 40;
  localparam int BOUND = 6;
  timing_cfg_t timing = test_timing();
  wait_init();
  maintenance_log_on = 1;
  for (int p = 0; p < NUM_PC; p++) begin
    int unsigned counted = 0;
    int unsigned left_out = 0;
    int unsigned tries = 0;
    int          worst = 0;
    ilo_errlog_t log;
    axi[p].set_shape(0, 0);
    maintenance_log[p].delete();
    errlog_clear(p);

    while (counted < PAIRS && tries < MAX_PAIRS) begin
      int unsigned     bank = rng.range(0, NUM_BANKS - 1);
      int unsigned     row = rng.range(0, 4095);
      int unsigned     col = rng.range(0, 15);
      longint unsigned clean = bank_line(bank, row, col);
      longint unsigned dirty = bank_line(bank, row, (col + rng.range(1, 15)) % 16);
      longint unsigned lines[$] = '{clean, dirty};
      line_data_t      data = '0;
      check_t          check = '0;
      ilo_axi_txn      clean_rd;
      ilo_axi_txn      dirty_rd;
      int              clean_hold;
      int              dirty_hold;
      int              extra;

      // Two symbols in each codeword in every other pair, one in the rest
      write_lines(p, lines);
      for (int cw = 0; cw < NUM_CW; cw++) begin
        int unsigned first = rng.range(0, RS_N - 1);
        ilo_rs_ref::put(data, check, cw, first, symbol_t'(rng.range(1, 255)));
        if (tries % 2 == 0)
          ilo_rs_ref::put(data, check, cw, (first + 1 + rng.range(0, RS_N - 2)) % RS_N,
                          symbol_t'(rng.range(1, 255)));
      end
      stack_cell(p, dirty, data, check);
      tries++;

      // Random pauses, so the reads do not keep one phase of the refresh rotation
      wait_cycles(200 + rng.range(0, 99));
      clean_rd = line_read(axi_id_t'(tries % 16), clean);
      axi[p].push(clean_rd);
      wait_done(clean_rd, 1000, "clean read");
      wait_cycles(200 + rng.range(0, 99));
      dirty_rd = line_read(axi_id_t'(16 + tries % 16), dirty);
      axi[p].push(dirty_rd);
      wait_done(dirty_rd, 1000, "corrected read");

      clean_hold = maintenance_hold(p, clean, clean_rd, timing);
      dirty_hold = maintenance_hold(p, dirty, dirty_rd, timing);
      extra = int'(dirty_rd.first_resp_cycle - dirty_rd.addr_cycle) -
              int'(clean_rd.first_resp_cycle - clean_rd.addr_cycle);
      if (clean_hold >= 0 || dirty_hold >= 0) begin
        ilo_maintenance_t m = maintenance_log[p][clean_hold >= 0 ? clean_hold : dirty_hold];
        string            which = clean_hold >= 0 ? "clean" : "corrected";
        $display("PC%0d: pair on bank %0d left out (%0d more), the %s read met %s @%0d", p, bank, extra, which,
                 ilo_stack_pkg::cmd_text(m.cmd, int'(m.bank)), m.cycle);
        left_out++;
        continue;
      end
      $display("PC%0d: bank %0d clean read %0d cycles, corrected read %0d cycles, %0d more", p, bank,
               clean_rd.first_resp_cycle - clean_rd.addr_cycle, dirty_rd.first_resp_cycle - dirty_rd.addr_cycle,
               extra);
      require(extra <= BOUND,
              $sformatf("corrected read at most %0d cycles slower than a clean read of its bank and row", BOUND));
      if (counted == 0 || extra > worst) worst = extra;
      counted++;
    end

    errlog_read(p, log);
    require(log.corrected == tries, "every corrected read counted");
    $display("PC%0d: %0d pairs measured, %0d left out because a read met a maintenance command", p, counted,
             left_out);
    require(counted == PAIRS, $sformatf("%0d pairs without maintenance", PAIRS));
    if (counted == PAIRS)
      perf("corrected read extra latency (worst of 8 pairs)", p, real'(worst), "cycles", "<=", real'(BOUND));
  end
  maintenance_log_on = 0;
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
    string           plans[11] = '{"u1", "u2", "u2c1", "B", "M", "L", "L L L", "c1 c1 c1 c2", "L c1 L c1", "L c1",
                                   "L L L L"};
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
            // Missing data on the fourth try answers SLVERR
            lose_read(p);
            failures++;
            if (failures == 4) begin
              sb[p].poison_line(sb[p].line_of(addr[i]));
              slverr = 1;
            end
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
      if (slverr || steps[0] == "M" || failures > 3) begin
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
      // Write data reaches the stack wl cycles after the WR
      wait_cycles(20);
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
      wait_cycles(20);
      ilo_rs_ref::put(data, check, 0, rng.range(0, RS_N - 1), symbol_t'(rng.range(1, 255)));
      ilo_rs_ref::put(data, check, 1, rng.range(0, RS_N - 1), symbol_t'(rng.range(1, 255)));
      stack_cell(p, base, data, check);

      // One failure only: a second one would hit a younger read
      from = col_log[p].size();
      inject_link(p, rng.range(1, 2));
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
      $display("PC%0d: id %0d, older read %0d RD, %0d of %0d younger reads read before its last copy", p, id,
               col_count(p, from, base, CMD_RD), early, YOUNGER);
      require(col_count(p, from, base, CMD_RD) == 2, "older read retried once");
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
    // A read in flight across the hardware mark may take one link retry
    // more than the model gave it, and its copy then counts as retried
    // instead of corrected (interface specification, Data layout, dead pin)
    begin
      int unsigned across = log[p].link_retry - sb[p].copies_retried;
      $display("PC%0d: %0d copies accepted under the mark within %0d cycles of it, %0d of them retried by the controller",
               p, sb[p].copies_across_mark, sb[p].MARK_FLIGHT, log[p].link_retry - sb[p].copies_retried);
      require(log[p].link_retry >= sb[p].copies_retried &&
              log[p].link_retry <= sb[p].copies_retried + sb[p].copies_across_mark,
              "CNT_LINK_RETRY matches the copies that failed, give or take reads across the mark");
      require(log[p].link_exhausted == sb[p].copies_exhausted, "CNT_LINK_EXHAUSTED matches four failures in a row");
      require(log[p].link_retry >= sb[p].copies_retried && log[p].corrected + across == sb[p].copies_corrected &&
              log[p].corrected > 0, "CNT_CORRECTED matches the corrected copies");
    end
    require(log[p].uncorrectable + log[p].merge_uncorrectable == sb[p].copies_uncorrectable &&
            log[p].uncorrectable >= sb[p].cov_slverr, "CNT_UNCORRECTABLE matches the uncorrectable copies");
  end
  copy_log(1'b0);
endtask

// Dead pins

localparam logic [APB_ADDR_W-1:0] DERR_CNT_WPE_REPLAY = 12'h00C;
localparam logic [APB_ADDR_W-1:0] REG_CNT_WPE_EXHAUSTED = 12'h028;
localparam logic [APB_ADDR_W-1:0] DERR_PC_INT_STATUS = 12'h050;
localparam logic [APB_ADDR_W-1:0] DERR_DEAD_PIN = 12'h058;
localparam int unsigned PC_INT_DEAD_PIN = 11;

typedef struct {
  bit          valid;
  int unsigned pin;
  bit          level;
  int unsigned threshold;
} ilo_dead_pin_reg_t;

function automatic logic [31:0] dead_pin_word(bit valid, int unsigned pin, bit level, int unsigned threshold);
  return {8'(threshold), 7'd0, valid, 7'd0, level, 2'd0, 6'(pin)};
endfunction

task automatic dead_pin_read(int unsigned pc, output ilo_dead_pin_reg_t mark);
  logic [31:0] value;
  apb.read_ok(errlog_reg(pc, DERR_DEAD_PIN), value);
  mark.valid     = value[16];
  mark.pin       = value[5:0];
  mark.level     = value[8];
  mark.threshold = value[31:24];
endtask

task automatic dead_pin_write(int unsigned pc, bit valid, int unsigned pin, bit level, int unsigned threshold);
  apb.write_ok(errlog_reg(pc, DERR_DEAD_PIN), dead_pin_word(valid, pin, level, threshold));
  sb[pc].dead_write(valid, pin, level, threshold);
endtask

function automatic void stick_pin(int unsigned pc, int unsigned pin, bit level);
  if (pc == 0) u_stack0.stuck_pin(int'(pin), level, -1, 1'b1);
  else u_stack1.stuck_pin(int'(pin), level, -1, 1'b1);
endfunction

function automatic void unstick_pin(int unsigned pc, int unsigned pin);
  if (pc == 0) u_stack0.release_pin(int'(pin));
  else u_stack1.release_pin(int'(pin));
endfunction

task automatic wpe_counts(int unsigned pc, output int unsigned replay, output int unsigned exhausted);
  logic [31:0] value;
  apb.read_ok(errlog_reg(pc, DERR_CNT_WPE_REPLAY), value);
  replay = value[15:0];
  apb.read_ok(errlog_reg(pc, REG_CNT_WPE_EXHAUSTED), value);
  exhausted = value[15:0];
endtask

task automatic wait_dead_mark(int unsigned pc, int unsigned limit, output ilo_dead_pin_reg_t mark);
  int unsigned waited = 0;
  forever begin
    dead_pin_read(pc, mark);
    if (mark.valid || waited >= limit) break;
    wait_cycles(50);
    waited += 54;
  end
endtask

// A line whose data puts `error` on symbol `pin` of codeword 0 when the pin
// is stuck at `level`, and no error on codeword 1
function automatic ilo_axi_txn pin_line_write(axi_id_t id, longint unsigned addr, int unsigned pin, bit level,
                                              symbol_t error);
  ilo_axi_txn txn = line_write(id, addr);
  txn.data[0][8*pin+:8]          = {8{level}} ^ error;
  txn.data[0][8*(RS_K+pin)+:8] = {8{level}};
  return txn;
endfunction

// Full-line writes of random data over a region, so that a stuck pin meets
// both levels
task automatic fill_region(int unsigned pc, longint unsigned base, int unsigned lines);
  for (int unsigned l = 0; l < lines; l++) axi[pc].push(line_write(axi_id_t'(l % 16), base + 64 * l));
  wait_idle();
endtask

// Streaming reads of 64-line INCR bursts over a region, 16 IDs
longint unsigned stream_next[NUM_PC];

task automatic stream_start(longint unsigned base, int unsigned lines);
  for (int p = 0; p < NUM_PC; p++) begin
    axi[p].set_shape(0, 0);
    axi[p].max_reads = 128;
    stream_next[p] = 0;
  end
  stream_on = 1;
  fork
    while (stream_on) begin
      @(posedge clk);
      for (int p = 0; p < NUM_PC; p++) begin
        while (axi[p].ar_queue.size() < 4) begin
          axi[p].push(make_burst(1'b0, axi_id_t'(rng.range(0, 15)), base + stream_next[p], 63, 6, BURST_INCR));
          stream_next[p] = (stream_next[p] + 64 * 64) % (64 * lines);
        end
      end
    end
  join_none
endtask

task automatic stream_stop();
  stream_on = 0;
  wait_idle();
endtask

// A pin stuck on the link under streaming reads: the hardware marks it, and
// afterwards it costs no link retry and streaming keeps its utilization
task automatic test_dead_pin_stream();
  localparam int unsigned DERR_LINES = 2048;
  longint unsigned   base = 64'h0E00_0000;
  int unsigned       pin[NUM_PC];
  bit                level[NUM_PC];
  ilo_errlog_t       log;
  ilo_dead_pin_reg_t mark;
  logic [31:0]       status;
  wait_init();
  for (int p = 0; p < NUM_PC; p++) fill_region(p, base, DERR_LINES);
  copy_log(1'b1);
  for (int p = 0; p < NUM_PC; p++) begin
    pin[p]   = rng.range(0, NUM_PINS - 1);
    level[p] = rng.chance(50);
    errlog_clear(p);
    stick_pin(p, pin[p], level[p]);
    $display("PC%0d: pin %0d stuck at %0d on the link", p, pin[p], level[p]);
  end
  stream_start(base, DERR_LINES);
  for (int p = 0; p < NUM_PC; p++) begin
    wait_dead_mark(p, 5000, mark);
    $display("PC%0d: DEAD_PIN valid %0d pin %0d level %0d threshold %0d", p, mark.valid, mark.pin, mark.level,
             mark.threshold);
    require(mark.valid && mark.pin == pin[p] && mark.level == level[p], "the hardware marks the stuck pin");
    require(sb[p].dead_mark && sb[p].dead_pin == pin[p], "the model marks the same pin");
    apb.read_ok(errlog_reg(p, DERR_PC_INT_STATUS), status);
    require(status[PC_INT_DEAD_PIN], "PC_INT_STATUS.DEAD_PIN set by the hardware mark");
    errlog_read(p, log);
    require(log.link_retry > 0, "link retries before the mark");
  end
  // Reads in flight across the mark may take one more retry, so the counters
  // start once those have left
  wait_cycles(300);
  for (int p = 0; p < NUM_PC; p++) errlog_clear(p);
  measure("stream reads with a marked dead pin", 200, 4000, 90.0, BUILD == "large");
  for (int p = 0; p < NUM_PC; p++) begin
    errlog_read(p, log);
    require(log.link_retry == 0 && log.link_exhausted == 0, "no link retry caused by the marked pin");
    require(log.corrected > 1000, "reads corrected on the marked pin");
    require(log.uncorrectable == 0, "nothing uncorrectable");
  end
  stream_stop();
  copy_log(1'b0);
endtask

// 2:1 full-line reads and writes on a hot set, and a random pin and level
// per PC for the test to stick
task automatic start_pin_traffic(output int unsigned pin[NUM_PC], output bit level[NUM_PC]);
  ilo_traffic_t shape = default_shape();
  shape.read_pct    = 67;
  shape.full_pct    = 100;
  shape.partial_pct = 0;
  shape.hot_pct     = 30;
  shape.hot_lines   = 256;
  feed_depth        = 32;
  wait_init();
  copy_log(1'b1);
  for (int p = 0; p < NUM_PC; p++) begin
    axi[p].set_shape(0, 0);
    pin[p]   = rng.range(0, NUM_PINS - 1);
    level[p] = rng.chance(50);
    feed_shape[p] = shape;
    feed_on[p] = 1;
  end
  wait_cycles(1500);
endtask

// The same pin stuck on the link under 2:1 random reads and writes: after
// the mark no link retry and no write-parity resend
task automatic test_dead_pin_mixed();
  int unsigned       pin[NUM_PC];
  bit                level[NUM_PC];
  ilo_errlog_t       log;
  ilo_dead_pin_reg_t mark;
  int unsigned       replay;
  int unsigned       exhausted;
  start_pin_traffic(pin, level);
  for (int p = 0; p < NUM_PC; p++) begin
    errlog_clear(p);
    apb.write_ok(errlog_reg(p, DERR_CNT_WPE_REPLAY), 32'h0);
    stick_pin(p, pin[p], level[p]);
  end
  for (int p = 0; p < NUM_PC; p++) begin
    wait_dead_mark(p, 8000, mark);
    $display("PC%0d: pin %0d stuck at %0d, DEAD_PIN valid %0d pin %0d level %0d", p, pin[p], level[p], mark.valid,
             mark.pin, mark.level);
    require(mark.valid && mark.pin == pin[p] && mark.level == level[p], "the hardware marks the stuck pin");
    wpe_counts(p, replay, exhausted);
    errlog_read(p, log);
    $display("PC%0d: before the mark %0d write-parity resends, %0d link retries", p, replay, log.link_retry);
  end
  wait_cycles(300);
  for (int p = 0; p < NUM_PC; p++) begin
    errlog_clear(p);
    apb.write_ok(errlog_reg(p, DERR_CNT_WPE_REPLAY), 32'h0);
    apb.write_ok(errlog_reg(p, REG_CNT_WPE_EXHAUSTED), 32'h0);
  end
  wait_cycles(3000);
  for (int p = 0; p < NUM_PC; p++) begin
    errlog_read(p, log);
    wpe_counts(p, replay, exhausted);
    $display("PC%0d: after the mark %0d write-parity resends, %0d exhausted", p, replay, exhausted);
    require(log.link_retry == 0 && log.link_exhausted == 0, "no link retry caused by the marked pin");
    require(replay == 0 && exhausted == 0, "no write-parity resend caused by the marked pin");
    require(log.corrected > 100, "reads corrected on the marked pin");
    feed_on[p] = 0;
  end
  wait_idle();
  copy_log(1'b0);
endtask

// A marked dead pin plus new cell errors in the same codeword: one more is
// corrected, two more (a pattern galois finds uncorrectable) answer SLVERR.
// Every line is written before the mark is set, because with a mark the
// controller sends parity for the stuck pin and the pin is only stuck on reads.
task automatic test_dead_pin_cells();
  ilo_cell_pattern_t pats[$];
  int                bad = -1;
  int unsigned       pin = 0;
  bit                level;
  int unsigned       choice_pattern[$];
  int unsigned       choice_pin[$];
  load_cell_patterns(pats);
  // An uncorrectable weight-3 pattern of codeword 0 and one of its data
  // symbols for the pin, drawn from every such pair
  foreach (pats[i]) begin
    if (pats[i].weight[0] != 3 || pats[i].weight[1] != 0 || pats[i].status[0] != 2) continue;
    for (int k = 0; k < RS_K; k++) begin
      if (pats[i].err_data[8*k+:8] != 8'h00) begin
        choice_pattern.push_back(i);
        choice_pin.push_back(k);
      end
    end
  end
  require(choice_pattern.size() > 0, "a weight-3 pattern with a data symbol");
  if (choice_pattern.size() > 0) begin
    int unsigned pick = rng.range(0, choice_pattern.size() - 1);
    bad = choice_pattern[pick];
    pin = choice_pin[pick];
  end
  level = rng.chance(50);
  $display("pin %0d stuck at %0d, pattern %0d of %0d choices", pin, level, bad, choice_pattern.size());
  wait_init();
  col_log_on = 1;
  for (int p = 0; p < NUM_PC; p++) begin
    // Error on the pin, extra cell errors in codeword 0. The pin errors are
    // drawn by nibble parity: odd low nibble, both even, odd in either, odd
    // high nibble only.
    symbol_t         pin_error[5];
    int unsigned     extra[5] = '{0, 1, 1, 0, 2};
    longint unsigned base = 64'h0F00_0000 + 64'h4000 * rng.range(0, 255);
    longint unsigned addr[5];
    int unsigned     written = commands(p, CMD_WR) + 5;
    ilo_errlog_t     log;

    do pin_error[0] = symbol_t'(rng.range(1, 255)); while (!(^pin_error[0][3:0]));
    do pin_error[1] = symbol_t'(rng.range(1, 255)); while ((^pin_error[1][3:0]) || (^pin_error[1][7:4]));
    do pin_error[2] = symbol_t'(rng.range(1, 255)); while (!((^pin_error[2][3:0]) || (^pin_error[2][7:4])));
    do pin_error[3] = symbol_t'(rng.range(1, 255)); while ((^pin_error[3][3:0]) || !(^pin_error[3][7:4]));
    pin_error[4] = pats[bad].err_data[8*pin+:8];
    dead_pin_write(p, 1'b0, 0, 1'b0, 0);
    for (int i = 0; i < 5; i++) begin
      addr[i] = base + 64'h40 * (5 * i + 3);
      axi[p].push(pin_line_write(1, addr[i], pin, level, pin_error[i]));
    end
    wait_idle();
    wait_written(p, written, 2000);
    wait_cycles(20);
    dead_pin_write(p, 1'b1, pin, level, 0);

    for (int i = 0; i < 5; i++) begin
      bit          link_fail = (^pin_error[i][3:0]) || (^pin_error[i][7:4]);
      bit          bad_line = extra[i] == 2;
      int unsigned from;
      ilo_axi_txn  rd;
      line_data_t  data = '0;
      check_t      check = '0;
      if (extra[i] == 1) begin
        int unsigned other = (pin + 1 + rng.range(0, RS_N - 2)) % RS_N;
        ilo_rs_ref::put(data, check, 0, other, symbol_t'(rng.range(1, 255)));
      end else if (bad_line) begin
        data  = pats[bad].err_data;
        check = pats[bad].err_check;
        data[8*pin+:8] = 8'h00;
        sb[p].poison_line(sb[p].line_of(addr[i]));
      end
      stack_cell(p, addr[i], data, check);
      stick_pin(p, pin, level);
      from = col_log[p].size();
      errlog_clear(p);
      read_alone(p, axi_id_t'(2 + i), addr[i], rd);
      unstick_pin(p, pin);
      errlog_read(p, log);
      $display("PC%0d: pin %0d error %02h plus %0d cell errors: %0d RD, %s", p, pin, pin_error[i], extra[i],
               col_count(p, from, addr[i], CMD_RD), rd.slverr_beats ? "SLVERR" : "OKAY");
      // A parity failure is accepted only when the pin alone was corrected
      if (link_fail && extra[i] != 0) begin
        require(col_count(p, from, addr[i], CMD_RD) == 4, "parity failure with other corrections retried");
        require(log.link_retry == 3 && log.link_exhausted == 1, "three retries, then ECC");
      end else begin
        require(col_count(p, from, addr[i], CMD_RD) == 1, "no retry");
        require(log.link_retry == 0 && log.link_exhausted == 0, "no retry counted");
      end
      require(rd.slverr_beats == (bad_line ? 1 : 0), "RRESP as galois decides");
      require(log.corrected == (bad_line ? 0 : 1) && log.uncorrectable == (bad_line ? 1 : 0), "counted");
    end
    dead_pin_write(p, 1'b0, 0, 1'b0, 8);
  end
  col_log_on = 0;
endtask

// Software sets and clears the mark through DEAD_PIN
task automatic test_dead_pin_sw();
  wait_init();
  col_log_on = 1;
  for (int p = 0; p < NUM_PC; p++) begin
    int unsigned       pin = rng.range(0, RS_K - 1);
    bit                level = rng.chance(50);
    longint unsigned   addr = 64'h1000_0000 + 64'h40 * 4 * rng.range(0, 4095);
    int unsigned       written = commands(p, CMD_WR) + 3;
    ilo_dead_pin_reg_t mark;
    ilo_errlog_t       log;
    int unsigned       replay;
    int unsigned       exhausted;
    logic [31:0]       value;
    bit                slverr;

    dead_pin_read(p, mark);
    require(!mark.valid && mark.pin == 0 && mark.level == 0 && mark.threshold == 8, "DEAD_PIN reset value");
    // No hardware mark in this test
    dead_pin_write(p, 1'b0, 0, 1'b0, 0);

    // Lines for the read checks, written clean before any mark
    for (int phase = 0; phase < 3; phase++) axi[p].push(pin_line_write(1, addr + 64'h40 * (phase + 1), pin, level, 8'h01));
    wait_idle();
    wait_written(p, written, 2000);
    wait_cycles(20);

    for (int phase = 0; phase < 3; phase++) begin
      bit              marked = phase == 1;
      longint unsigned line = addr + 64'h40 * (phase + 1);
      int unsigned     from;
      ilo_axi_txn      rd;
      if (phase == 1) begin
        dead_pin_write(p, 1'b1, pin, level, 0);
        dead_pin_read(p, mark);
        require(mark.valid && mark.pin == pin && mark.level == level && mark.threshold == 0, "mark set by software");
        // Lane 2 low: the threshold changes, the mark stays
        apb.transfer(1'b1, errlog_reg(p, DERR_DEAD_PIN), dead_pin_word(1'b0, 0, 1'b0, 5), 4'b1000, value, slverr);
        require(!slverr, "threshold-only write accepted");
        dead_pin_read(p, mark);
        require(mark.valid && mark.pin == pin && mark.level == level && mark.threshold == 5,
                "a write with lane 2 low keeps the mark");
        dead_pin_write(p, 1'b1, pin, level, 0);
      end
      if (phase == 2) begin
        dead_pin_write(p, 1'b0, pin, level, 0);
        dead_pin_read(p, mark);
        require(!mark.valid && mark.pin == 0 && mark.level == 0, "mark cleared by software");
      end

      // A write whose pin nibble parity breaks on the link
      errlog_clear(p);
      apb.write_ok(errlog_reg(p, DERR_CNT_WPE_REPLAY), 32'h0);
      apb.write_ok(errlog_reg(p, REG_CNT_WPE_EXHAUSTED), 32'h0);
      stick_pin(p, pin, level);
      from = col_log[p].size();
      axi[p].push(pin_line_write(1, addr, pin, level, 8'h01));
      wait_idle();
      wait_cycles(400);

      // A line written clean, read with the pin stuck
      read_alone(p, 3, line, rd);
      unstick_pin(p, pin);
      wpe_counts(p, replay, exhausted);
      errlog_read(p, log);
      $display("PC%0d phase %0d (%s): %0d WR, %0d write-parity resends, %0d exhausted, %0d RD", p, phase,
               marked ? "marked" : "not marked", col_count(p, from, addr, CMD_WR), replay, exhausted,
               col_count(p, from, line, CMD_RD));
      if (marked) begin
        require(col_count(p, from, addr, CMD_WR) == 1 && replay == 0 && exhausted == 0, "no resend with the mark");
        require(col_count(p, from, line, CMD_RD) == 1 && log.link_retry == 0, "no retry with the mark");
      end else begin
        require(col_count(p, from, addr, CMD_WR) == 4 && replay == 3 && exhausted == 1,
                "three resends without the mark");
        require(col_count(p, from, line, CMD_RD) == 4 && log.link_retry == 3 && log.link_exhausted == 1,
                "three retries without the mark");
      end
      require(rd.slverr_beats == 0 && log.corrected == 1, "read corrected");
    end
    apb.read_ok(errlog_reg(p, DERR_PC_INT_STATUS), value);
    require(!value[PC_INT_DEAD_PIN], "software marks raise no DEAD_PIN interrupt");
    dead_pin_write(p, 1'b0, 0, 1'b0, 8);
  end
  col_log_on = 0;
endtask

// A pin stuck on the link under streaming reads with hardware marking off:
// every read still completes, after three retries
task automatic test_dead_pin_nomark();
  localparam int unsigned DERR_LINES = 1024;
  longint unsigned base = 64'h1100_0000;
  ilo_errlog_t     log;
  int unsigned     reads_before[NUM_PC];
  wait_init();
  for (int p = 0; p < NUM_PC; p++) fill_region(p, base, DERR_LINES);
  copy_log(1'b1);
  for (int p = 0; p < NUM_PC; p++) begin
    dead_pin_write(p, 1'b0, 0, 1'b0, 0);
    errlog_clear(p);
    stick_pin(p, rng.range(0, NUM_PINS - 1), rng.chance(50));
  end
  stream_start(base, DERR_LINES);
  wait_cycles(200);
  for (int p = 0; p < NUM_PC; p++) begin
    col_cycles[p]   = 0;
    reads_before[p] = sb[p].r_beats;
  end
  window_cycles = 0;
  window_on     = 1;
  wait_cycles(3000);
  window_on = 0;
  // Retries fill the bus, so the lines delivered on R tell the real rate
  for (int p = 0; p < NUM_PC; p++)
    $display("PC%0d: unmarked dead pin, %0.1f %% of cycles with a column command, %0.1f %% with a line delivered", p,
             100.0 * real'(col_cycles[p]) / real'(window_cycles),
             100.0 * real'(sb[p].r_beats - reads_before[p]) / real'(window_cycles));
  for (int p = 0; p < NUM_PC; p++) require(sb[p].r_beats - reads_before[p] > 300, "streaming reads keep completing");
  stream_stop();
  for (int p = 0; p < NUM_PC; p++) begin
    errlog_read(p, log);
    require(log.link_exhausted > 100 && log.link_retry >= 3 * log.link_exhausted, "reads go to ECC after three retries");
    require(log.uncorrectable == 0, "nothing uncorrectable");
    require(log.link_retry == sb[p].copies_retried && log.link_exhausted == sb[p].copies_exhausted,
            "retries match the copies that failed parity");
    dead_pin_write(p, 1'b0, 0, 1'b0, 8);
  end
  copy_log(1'b0);
endtask

// Every one-symbol error and every pair of symbols of each codeword, stored
// in the stack under written lines, with a clean line after every two bad
// ones. Each line is read alone, then in 4-line bursts without gaps, then on
// random IDs with gaps and stalls. Every read must return the written line
// with OKAY and count as corrected, with no link retry.
task automatic test_ecc_sweep();
  localparam int unsigned PAIRS = RS_N * (RS_N - 1) / 2;
  localparam int unsigned ALONE = 4;
  wait_init();
  for (int p = 0; p < NUM_PC; p++) begin
    longint unsigned base = 64'h0B00_0000 + 64'h10_0000 * rng.range(0, 15);
    longint unsigned addr[$];
    line_data_t      err_data[$];
    check_t          err_check[$];
    sym_mask_t       err_mask[$];
    int unsigned     pair_first[PAIRS];
    int unsigned     pair_second[PAIRS];
    int unsigned     order[PAIRS];
    int unsigned     dirty = 0;
    int unsigned     dirty_reads = 0;
    int unsigned     slverr0 = sb[p].cov_slverr;
    int unsigned     not_corrected = 0;
    ilo_errlog_t     log;
    logic [31:0]     value;
    sym_mask_t       mask;
    ilo_axi_txn      rd;

    // Error patterns: singles of both codewords, then every pair of
    // codeword 0 beside a shuffled pair of codeword 1
    begin
      int unsigned n = 0;
      for (int i = 0; i < RS_N; i++)
        for (int k = i + 1; k < RS_N; k++) begin
          pair_first[n]  = i;
          pair_second[n] = k;
          order[n]       = n;
          n++;
        end
      for (int i = PAIRS - 1; i > 0; i--) begin
        int unsigned j = rng.range(0, i);
        int unsigned t = order[i];
        order[i] = order[j];
        order[j] = t;
      end
    end
    for (int line = 0; line < 2 * RS_N + PAIRS; line++) begin
      line_data_t data = '0;
      check_t     check = '0;
      sym_mask_t  positions = '0;
      if (line < 2 * RS_N) begin
        int cw = line / RS_N;
        int i = line % RS_N;
        ilo_rs_ref::put(data, check, cw, i, symbol_t'(rng.range(1, 255)));
        positions[RS_N*cw+i] = 1'b1;
      end else begin
        int unsigned j = line - 2 * RS_N;
        int unsigned pick[NUM_CW] = '{j, order[j]};
        for (int cw = 0; cw < NUM_CW; cw++) begin
          ilo_rs_ref::put(data, check, cw, pair_first[pick[cw]], symbol_t'(rng.range(1, 255)));
          ilo_rs_ref::put(data, check, cw, pair_second[pick[cw]], symbol_t'(rng.range(1, 255)));
          positions[RS_N*cw+pair_first[pick[cw]]]  = 1'b1;
          positions[RS_N*cw+pair_second[pick[cw]]] = 1'b1;
        end
      end
      err_data.push_back(data);
      err_check.push_back(check);
      err_mask.push_back(positions);
    end

    // Lines: two with an error, then a clean one
    for (int slot = 0; dirty < err_data.size(); slot++) begin
      addr.push_back(base + 64'h40 * slot);
      if (slot % 3 != 2) dirty++;
    end
    write_lines(p, addr);

    // The reference decoder must correct each pattern on the stored line
    dirty = 0;
    foreach (addr[slot]) begin
      line_data_t      data;
      check_t          check = '0;
      line_data_t      seen;
      check_t          seen_check;
      sym_mask_t       fixed;
      if (slot % 3 == 2) continue;
      data = model_data(p, addr[slot]);
      ilo_rs_ref::encode(data, check);
      seen       = data ^ err_data[dirty];
      seen_check = check ^ err_check[dirty];
      if (ilo_rs_ref::decode(seen, seen_check, fixed) != RS_CORRECTED || seen != data || fixed != err_mask[dirty])
        not_corrected++;
      stack_cell(p, addr[slot], err_data[dirty], err_check[dirty]);
      dirty++;
    end
    require(not_corrected == 0, "the reference decoder corrects every one- and two-symbol pattern");
    errlog_clear(p);

    // Alone: the first capture names exactly the injected symbols
    for (int k = 0; k < ALONE; k++) begin
      int unsigned slot = 3 * rng.range(RS_N, dirty / 2 - 1) + rng.range(0, 1);
      int unsigned index = 2 * (slot / 3) + slot % 3;
      read_alone(p, axi_id_t'(k), addr[slot], rd);
      first_ce(p, value, mask);
      require(rd.slverr_beats == 0, "a line with two symbol errors per codeword answers OKAY");
      require(value[31] && value[24:0] == 25'(sb[p].line_of(addr[slot])), "FIRST_CE_ADDR holds the line read");
      require(mask == err_mask[index], "FIRST_CE_SYM* name the injected symbols");
      apb.write_ok(errlog_reg(p, REG_FIRST_CE_ADDR), 32'h0);
      dirty_reads++;
    end

    // Back to back in 4-line bursts, then single lines on random IDs
    axi[p].set_shape(0, 0);
    for (int slot = 0; slot < addr.size(); slot += 4) begin
      int unsigned len = (addr.size() - slot >= 4) ? 3 : addr.size() - slot - 1;
      axi[p].push(make_burst(1'b0, axi_id_t'(rng.range(0, 15)), addr[slot], len, 6, BURST_INCR));
    end
    wait_idle();
    axi[p].set_shape(20, 30);
    foreach (addr[slot]) axi[p].push(line_read(axi_id_t'(rng.range(16, 47)), addr[slot]));
    wait_idle();
    dirty_reads += 2 * dirty;

    errlog_read(p, log);
    $display("PC%0d: %0d lines with one or two symbol errors per codeword, %0d clean, %0d corrected reads expected",
             p, dirty, addr.size() - dirty, dirty_reads);
    require(sb[p].cov_slverr == slverr0, "no SLVERR");
    require(log.corrected == dirty_reads, "CNT_CORRECTED counts every read of a line with errors");
    require(log.uncorrectable == 0 && log.merge_uncorrectable == 0, "nothing uncorrectable");
    require(log.link_retry == 0 && log.link_exhausted == 0, "stored errors cause no link retry");
    cov_ecc_sweep: cover (log.corrected == dirty_reads && log.uncorrectable == 0 && sb[p].cov_slverr == slverr0);
  end
endtask

`ILO_TEST("cell_errors", test_cell_errors())
`ILO_TEST("ecc_latency", test_ecc_latency())
`ILO_TEST("ecc_sweep", test_ecc_sweep())
`ILO_TEST("link_errors", test_link_errors())
`ILO_TEST("poison_write_order", test_poison_write_order())
`ILO_TEST("cell_retry_order", test_cell_retry_order())
`ILO_TEST("random_errors", test_random_errors(1'b0))
`ILO_TEST("random_errors_link", test_random_errors(1'b1))
`ILO_TEST("dead_pin_stream", test_dead_pin_stream())
`ILO_TEST("dead_pin_mixed", test_dead_pin_mixed())
`ILO_TEST("dead_pin_cells", test_dead_pin_cells())
`ILO_TEST("dead_pin_sw", test_dead_pin_sw())
`ILO_TEST("dead_pin_nomark", test_dead_pin_nomark())

function automatic int unsigned stack_wpe_errors(int unsigned pc);
  return pc == 0 ? u_stack0.wpe_raised() : u_stack1.wpe_raised();
endfunction

// Cycles of phy_wpe_i, kept while wpe_log_on is set
bit              wpe_log_on = 0;
longint unsigned wpe_log[NUM_PC][$];

always @(posedge clk) begin : write_parity_log
  if (wpe_log_on) for (int p = 0; p < NUM_PC; p++) if (phy_wpe[p]) wpe_log[p].push_back(cycle);
end

// A pin stuck inside the stack under 2:1 random reads and writes. Its reads
// carry good parity, so the mark costs no link retry. After the mark the
// first odd write fails and switches the PC to keeping the pin in write
// parity; only the words already on the PHY under the old choice can fail
// with it, and nothing fails afterwards.
task automatic test_dead_pin_inside();
  timing_cfg_t       timing = test_timing();
  int unsigned       window = timing.wpe_lat - timing.wl + 2;
  int unsigned       pin[NUM_PC];
  bit                level[NUM_PC];
  int unsigned       stack_errors[NUM_PC];
  ilo_errlog_t       log;
  ilo_dead_pin_reg_t mark;
  int unsigned       replay;
  int unsigned       exhausted;
  start_pin_traffic(pin, level);
  wpe_log_on = 1;
  for (int p = 0; p < NUM_PC; p++) begin
    errlog_clear(p);
    apb.write_ok(errlog_reg(p, DERR_CNT_WPE_REPLAY), 32'h0);
    apb.write_ok(errlog_reg(p, REG_CNT_WPE_EXHAUSTED), 32'h0);
    stack_errors[p] = stack_wpe_errors(p);
    wpe_log[p].delete();
    if (p == 0) u_stack0.stuck_pin(int'(pin[p]), level[p], -1, 1'b0);
    else u_stack1.stuck_pin(int'(pin[p]), level[p], -1, 1'b0);
  end

  // Mark and switch
  for (int p = 0; p < NUM_PC; p++) begin
    wait_dead_mark(p, 8000, mark);
    $display("PC%0d: pin %0d stuck at %0d inside the stack, DEAD_PIN valid %0d pin %0d level %0d", p, pin[p],
             level[p], mark.valid, mark.pin, mark.level);
    require(mark.valid && mark.pin == pin[p] && mark.level == level[p], "the hardware marks the stuck pin");
    require(sb[p].dead_mark && sb[p].dead_pin == pin[p], "the model marks the same pin");
  end
  wait_cycles(300);
  for (int p = 0; p < NUM_PC; p++) begin
    int unsigned errors = stack_wpe_errors(p) - stack_errors[p];
    errlog_read(p, log);
    wpe_counts(p, replay, exhausted);
    $display("PC%0d: up to the switch %0d write-parity errors, %0d resends, %0d exhausted, %0d link retries", p,
             errors, replay, exhausted, log.link_retry);
    require(errors >= 1, "the first odd write after the mark fails write parity");
    require(errors <= window, $sformatf("at most %0d writes fail, those on the PHY before the switch", window));
    require(replay + exhausted == errors && exhausted == 0, "every failed write resent once");
    // A word sent from the second cycle after the first phy_wpe_i carries the
    // new choice, so every error comes within the window of the first one
    require(wpe_log[p].size() == errors, $sformatf("one phy_wpe_i per error, %0d seen", wpe_log[p].size()));
    if (wpe_log[p].size() > 0)
      require(wpe_log[p][$] - wpe_log[p][0] < longint'(window),
              $sformatf("phy_wpe_i within %0d cycles of the first, at %0d and %0d", window, wpe_log[p][0],
                        wpe_log[p][$]));
    require(log.link_retry == 0 && log.link_exhausted == 0, "no link retry for a pin stuck inside");
  end

  // After the switch
  for (int p = 0; p < NUM_PC; p++) begin
    errlog_clear(p);
    apb.write_ok(errlog_reg(p, DERR_CNT_WPE_REPLAY), 32'h0);
    apb.write_ok(errlog_reg(p, REG_CNT_WPE_EXHAUSTED), 32'h0);
    stack_errors[p] = stack_wpe_errors(p);
  end
  wait_cycles(3000);
  for (int p = 0; p < NUM_PC; p++) begin
    errlog_read(p, log);
    wpe_counts(p, replay, exhausted);
    $display("PC%0d: after the switch %0d write-parity errors, %0d resends, %0d corrected reads", p,
             stack_wpe_errors(p) - stack_errors[p], replay, log.corrected);
    require(stack_wpe_errors(p) == stack_errors[p], "every write carries the parity of the pin as driven");
    require(replay == 0 && exhausted == 0, "no write-parity resend after the switch");
    require(log.link_retry == 0 && log.link_exhausted == 0, "no link retry for a pin stuck inside");
    require(log.corrected > 100, "reads corrected on the marked pin");
    require(log.uncorrectable == 0, "nothing uncorrectable");
    feed_on[p] = 0;
  end
  wpe_log_on = 0;
  wait_idle();
  copy_log(1'b0);
endtask

`ILO_TEST("dead_pin_inside", test_dead_pin_inside())

// Parity choice of a marked pin stuck inside the stack, followed on the PHY
// data of each PC while choice_watch_on is set. The rules are those of the
// interface specification (Data layout, Dead pin). For every odd word the
// choice the controller used is read from its parity and checked against our
// own copy of the choice, which a phy_wpe_i switches when the word
// WPE_LAT - WL cycles earlier was odd and sent under it. In the cycle right
// after a phy_wpe_i either choice is accepted.
typedef struct {
  bit odd;
  bit kept;
  bit stack_fails;
} ilo_wdata_seen_t;

bit              choice_watch_on = 0;
longint unsigned choice_lag = 3;
int unsigned     choice_pin[NUM_PC];
bit              choice_kept[NUM_PC];
bit              choice_before[NUM_PC];
longint unsigned choice_wpe[NUM_PC];
ilo_wdata_seen_t wdata_seen[NUM_PC][longint unsigned];
int unsigned     choice_odd_words[NUM_PC];
int unsigned     choice_wpe_seen[NUM_PC];
int unsigned     choice_fails[NUM_PC];
int unsigned     choice_fault_odd[NUM_PC];
int unsigned     choice_fault_even[NUM_PC];
int unsigned     choice_extra[NUM_PC][$];

function automatic beat_par_t parity_without_pin(line_data_t data, check_t check, int unsigned pin);
  line_data_t masked_data = data;
  check_t     masked_check = check;
  for (int cw = 0; cw < NUM_CW; cw++) ilo_rs_ref::put(masked_data, masked_check, cw, int'(pin), 8'h00);
  return layout_parity(masked_data, masked_check);
endfunction

function automatic void choice_watch_start(int unsigned pc, int unsigned pin);
  choice_pin[pc]        = pin;
  choice_kept[pc]       = 1'b1;
  choice_before[pc]     = 1'b1;
  choice_wpe[pc]        = 0;
  choice_odd_words[pc]  = 0;
  choice_wpe_seen[pc]   = 0;
  choice_fails[pc]      = 0;
  choice_fault_odd[pc]  = 0;
  choice_fault_even[pc] = 0;
  choice_extra[pc].delete();
  wdata_seen[pc].delete();
endfunction

always @(posedge clk) begin : parity_choice_watch
  if (choice_watch_on) begin
    for (int p = 0; p < NUM_PC; p++) begin
      ilo_wdata_seen_t seen;
      beat_par_t       kept_par;
      beat_par_t       left_par;
      bit              expected;

      // The word on the PHY in this cycle
      if (phy_wdata[p].valid) begin
        kept_par         = layout_parity(phy_wdata[p].data, phy_wdata[p].check);
        left_par         = parity_without_pin(phy_wdata[p].data, phy_wdata[p].check, choice_pin[p]);
        seen.odd         = kept_par != left_par;
        seen.kept        = phy_wdata[p].par == kept_par;
        seen.stack_fails = phy_wdata[p].par != kept_par;
        expected         = (cycle >= choice_wpe[p] + 2) ? choice_kept[p] : choice_before[p];
        if (phy_wdata[p].par != kept_par && phy_wdata[p].par != left_par)
          tb_error($sformatf("PC%0d: write data parity %b is neither choice for pin %0d (%b kept in, %b left out)", p,
                             phy_wdata[p].par, choice_pin[p], kept_par, left_par));
        else if (seen.odd) begin
          choice_odd_words[p]++;
          if (cycle != choice_wpe[p] + 1 && seen.kept != expected)
            tb_error($sformatf("PC%0d: odd word with pin %0d %s, the choice is %s since phy_wpe_i @%0d", p,
                               choice_pin[p], seen.kept ? "kept in" : "left out",
                               expected ? "kept in" : "left out", choice_wpe[p]));
        end
        if (seen.stack_fails) begin
          choice_fails[p]++;
          if (choice_extra[p].size() > 0) choice_extra[p][$]++;
        end
        wdata_seen[p][cycle] = seen;
      end

      // A write-parity error blames the word WPE_LAT - WL cycles earlier
      if (phy_wpe[p]) begin
        choice_wpe_seen[p]++;
        if (!wdata_seen[p].exists(cycle - choice_lag)) begin
          tb_error($sformatf("PC%0d: phy_wpe_i with no write data %0d cycles earlier", p, choice_lag));
        end else begin
          seen = wdata_seen[p][cycle-choice_lag];
          if (!seen.stack_fails) begin
            if (seen.odd) choice_fault_odd[p]++;
            else choice_fault_even[p]++;
          end
          if (seen.odd && seen.kept == choice_kept[p]) begin
            // A fault on a word with the right choice switches it the wrong way
            if (!seen.stack_fails) choice_extra[p].push_back(0);
            choice_before[p] = choice_kept[p];
            choice_kept[p]   = !choice_kept[p];
            choice_wpe[p]    = cycle;
          end
        end
      end
      if (wdata_seen[p].exists(cycle - 64)) wdata_seen[p].delete(cycle - 64);
    end
  end
end

// A full-line write whose word is odd (want 1) or even (want 2) for the
// watched pin of the PC, or random (want 0)
function automatic ilo_axi_txn pin_choice_write(int unsigned pc, axi_id_t id, longint unsigned addr, int want);
  ilo_axi_txn txn = line_write(id, addr);
  for (int tries = 0; want != 0 && tries < 1000; tries++) begin
    line_data_t data = txn.data[0];
    check_t     check = '0;
    ilo_rs_ref::encode(data, check);
    if ((layout_parity(data, check) != parity_without_pin(data, check, choice_pin[pc])) == (want == 1)) break;
    txn.data[0] = rng.line();
  end
  return txn;
endfunction

// 1:1 full-line reads and writes over the lines of each PC's set, the
// write words chosen by pin_choice_want
bit              pin_choice_on = 0;
int              pin_choice_want = 0;
longint unsigned pin_choice_base[NUM_PC];

task automatic pin_choice_traffic(int unsigned lines);
  for (int p = 0; p < NUM_PC; p++) axi[p].set_shape(0, 0);
  pin_choice_on = 1;
  fork
    while (pin_choice_on) begin
      @(posedge clk);
      for (int p = 0; p < NUM_PC; p++) begin
        while (axi[p].ar_queue.size() + axi[p].aw_queue.size() < 16) begin
          longint unsigned addr = pin_choice_base[p] + 64 * rng.range(0, lines - 1);
          if (rng.chance(50)) axi[p].push(pin_choice_write(p, axi_id_t'(rng.range(0, 31)), addr, pin_choice_want));
          else axi[p].push(line_read(axi_id_t'(rng.range(32, 63)), addr));
        end
      end
    end
  join_none
endtask

function automatic void other_pin_parity_error(int unsigned pc, int unsigned pin);
  int symbol = int'((pin + rng.range(1, RS_N - 1)) % RS_N);
  if (pc == 0) u_stack0.write_parity_error(-1, symbol, -1);
  else u_stack1.write_parity_error(-1, symbol, -1);
endfunction

// One write-parity error on another pin per PC, under the traffic that runs,
// each once the one before has been taken and resolved
task automatic pin_choice_faults(int unsigned count);
  for (int f = 0; f < count; f++) begin
    for (int p = 0; p < NUM_PC; p++) begin
      int unsigned taken = stack_injected(p, "write_parity");
      int unsigned waited = 0;
      other_pin_parity_error(p, choice_pin[p]);
      while (stack_injected(p, "write_parity") == taken && waited < 4000) begin
        @(posedge clk);
        waited++;
      end
      require(stack_injected(p, "write_parity") > taken, "the write-parity fault met a write");
    end
    wait_cycles(rng.range(150, 400));
  end
endtask

// A pin stuck inside the stack is marked and its parity choice settles.
// Then write-parity errors on other pins come on single writes and under
// traffic, on odd words (where they switch the choice the wrong way) and on
// even ones (where they do not).
task automatic test_dead_pin_inside_wpe();
  localparam int unsigned LINES = 192;
  timing_cfg_t       timing = test_timing();
  int unsigned       window = timing.wpe_lat - timing.wl + 2;
  int unsigned       pin[NUM_PC];
  bit                level[NUM_PC];
  int unsigned       stack_errors[NUM_PC];
  int unsigned       faults_before[NUM_PC];
  int unsigned       single_switches[NUM_PC];
  int                single_kind[4] = '{1, 2, 1, 2};
  ilo_errlog_t       log;
  ilo_dead_pin_reg_t mark;
  int unsigned       replay;
  int unsigned       exhausted;

  // Mark and settle as in dead_pin_inside
  start_pin_traffic(pin, level);
  for (int p = 0; p < NUM_PC; p++) begin
    if (p == 0) u_stack0.stuck_pin(int'(pin[p]), level[p], -1, 1'b0);
    else u_stack1.stuck_pin(int'(pin[p]), level[p], -1, 1'b0);
  end
  for (int p = 0; p < NUM_PC; p++) begin
    wait_dead_mark(p, 8000, mark);
    $display("PC%0d: pin %0d stuck at %0d inside the stack, DEAD_PIN valid %0d pin %0d level %0d", p, pin[p],
             level[p], mark.valid, mark.pin, mark.level);
    require(mark.valid && mark.pin == pin[p] && mark.level == level[p], "the hardware marks the stuck pin");
  end
  wait_cycles(300);
  for (int p = 0; p < NUM_PC; p++) feed_on[p] = 0;
  wait_idle();
  wait_cycles(50);

  // Watch the choice from here, with the counters cleared
  choice_lag = timing.wpe_lat - timing.wl;
  for (int p = 0; p < NUM_PC; p++) begin
    errlog_clear(p);
    apb.write_ok(errlog_reg(p, DERR_CNT_WPE_REPLAY), 32'h0);
    apb.write_ok(errlog_reg(p, REG_CNT_WPE_EXHAUSTED), 32'h0);
    stack_errors[p]    = stack_wpe_errors(p);
    faults_before[p]   = stack_injected(p, "write_parity");
    pin_choice_base[p] = 64'h1200_0000 + 64'h10_0000 * rng.range(0, 15);
    choice_watch_start(p, pin[p]);
  end
  choice_watch_on = 1;

  // Every line of the set once, with the choice settled
  for (int p = 0; p < NUM_PC; p++)
    for (int l = 0; l < LINES; l++) axi[p].push(pin_choice_write(p, axi_id_t'(l % 16), pin_choice_base[p] + 64 * l, 0));
  wait_idle();
  wait_cycles(50);
  for (int p = 0; p < NUM_PC; p++) begin
    $display("PC%0d: %0d lines written, %0d odd words, %0d write-parity errors", p, LINES, choice_odd_words[p],
             choice_wpe_seen[p]);
    require(choice_wpe_seen[p] == 0, "no write-parity error once the choice has settled");
  end

  // Single writes on a quiet channel, two odd words and two even ones in an
  // order from the seed
  for (int k = 0; k < 4; k++) begin
    int i = rng.range(k, 3);
    int t = single_kind[k];
    single_kind[k] = single_kind[i];
    single_kind[i] = t;
  end
  foreach (single_kind[k]) begin
    for (int p = 0; p < NUM_PC; p++) begin
      other_pin_parity_error(p, pin[p]);
      axi[p].push(pin_choice_write(p, axi_id_t'(k), pin_choice_base[p] + 64 * rng.range(0, LINES - 1),
                                   single_kind[k]));
    end
    // B may come before the write is on the PHY, so the resends get time of their own
    wait_idle();
    wait_cycles(200);
  end
  for (int p = 0; p < NUM_PC; p++) begin
    int unsigned worst = 0;
    $display("PC%0d: single writes, faults on %0d odd and %0d even words, %0d wrong switches, %0d more errors", p,
             choice_fault_odd[p], choice_fault_even[p], choice_extra[p].size(), choice_fails[p]);
    require(choice_fault_odd[p] == 2 && choice_fault_even[p] == 2, "faults on two odd and two even single writes");
    require(choice_extra[p].size() == 2, "each fault on an odd word switches the choice, one on an even word not");
    foreach (choice_extra[p][k]) begin
      require(choice_extra[p][k] == 1, $sformatf("a wrong switch costs one more resend, %0d seen", choice_extra[p][k]));
      if (choice_extra[p][k] > worst) worst = choice_extra[p][k];
    end
    require(choice_fails[p] == choice_extra[p].size(), "no other write fails");
    single_switches[p] = choice_extra[p].size();
    perf("extra resends per wrong parity-choice switch, single writes (worst)", p, real'(worst), "resends", "<=",
         1.0);
  end

  // Under traffic: even words only, then random ones (odd in 15 of 16)
  pin_choice_want = 2;
  pin_choice_traffic(LINES);
  wait_cycles(300);
  pin_choice_faults(3);
  for (int p = 0; p < NUM_PC; p++)
    require(choice_extra[p].size() == single_switches[p], "faults on even words under traffic switch nothing");
  pin_choice_want = 0;
  wait_cycles(300);
  pin_choice_faults(4);
  pin_choice_on = 0;
  wait_idle();
  wait_cycles(100);
  choice_watch_on = 0;

  for (int p = 0; p < NUM_PC; p++) begin
    int unsigned faults = stack_injected(p, "write_parity") - faults_before[p];
    int unsigned worst = 0;
    int unsigned traffic_fails = 0;
    for (int k = single_switches[p]; k < choice_extra[p].size(); k++) begin
      traffic_fails += choice_extra[p][k];
      if (choice_extra[p][k] > worst) worst = choice_extra[p][k];
      require(choice_extra[p][k] >= 1 && choice_extra[p][k] <= window,
              $sformatf("a wrong switch under traffic costs 1 to %0d more resends, %0d seen", window,
                        choice_extra[p][k]));
    end
    errlog_read(p, log);
    wpe_counts(p, replay, exhausted);
    $display("PC%0d: %0d faults injected (%0d on odd words, %0d on even), %0d wrong switches, %0d write-parity errors, %0d for the choice, %0d odd words",
             p, faults, choice_fault_odd[p], choice_fault_even[p], choice_extra[p].size(), choice_wpe_seen[p],
             choice_fails[p], choice_odd_words[p]);
    $display("PC%0d: CNT_WPE_REPLAY %0d, CNT_WPE_EXHAUSTED %0d, stack errors %0d", p, replay, exhausted,
             stack_wpe_errors(p) - stack_errors[p]);
    require(faults == 11, "eleven write-parity faults injected");
    require(choice_fault_odd[p] + choice_fault_even[p] == faults, "every injected fault blamed on its word");
    require(choice_fault_odd[p] >= 3, "faults on odd words under traffic");
    require(choice_wpe_seen[p] == faults + choice_fails[p], "the stack flags the faults and the wrong choices only");
    require(stack_wpe_errors(p) - stack_errors[p] == choice_wpe_seen[p], "phy_wpe_i as the stack raised it");
    require(replay == choice_wpe_seen[p] && exhausted == 0, "CNT_WPE_REPLAY counts every error, none exhausted");
    require(log.link_retry == 0 && log.link_exhausted == 0, "no link retry for a pin stuck inside");
    require(log.uncorrectable == 0 && log.merge_uncorrectable == 0, "nothing uncorrectable");
    cov_dead_pin_inside_wpe: cover (choice_extra[p].size() > single_switches[p] && worst <= window);
    perf("extra resends per wrong parity-choice switch under traffic (worst)", p, real'(worst), "resends", "<=",
         real'(window));
  end

  // Every line reads back, and the stack holds it with the pin at its level
  for (int p = 0; p < NUM_PC; p++) begin
    int unsigned wrong = 0;
    for (int l = 0; l < LINES; l++) begin
      longint unsigned addr = pin_choice_base[p] + 64 * l;
      line_data_t      data;
      check_t          check;
      line_data_t      expect_data = model_data(p, addr);
      check_t          expect_check = '0;
      bit              found;
      ilo_rs_ref::encode(expect_data, expect_check);
      for (int cw = 0; cw < NUM_CW; cw++) ilo_rs_ref::put(expect_data, expect_check, cw, int'(pin[p]), {8{level[p]}});
      found = p == 0 ? u_stack0.peek(stack_addr(p, addr), data, check) : u_stack1.peek(stack_addr(p, addr), data, check);
      if (!found || data != expect_data || check != expect_check) wrong++;
      axi[p].push(line_read(axi_id_t'(l % 16), addr));
    end
    require(wrong == 0, $sformatf("every line stored as last written, %0d differ", wrong));
  end
  wait_idle();
  copy_log(1'b0);
endtask

`ILO_TEST("dead_pin_inside_wpe", test_dead_pin_inside_wpe())
