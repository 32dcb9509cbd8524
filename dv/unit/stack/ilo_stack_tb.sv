// Self-test of the stack model
module ilo_stack_tb;
  import ilo_pkg::*;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  phy_cmd_slots_t cmd_large = '0;
  phy_cmd_slots_t cmd_small = '0;
  phy_data_t wdata_large = '0;
  phy_data_t wdata_small = '0;
  phy_data_t rdata_large;
  phy_data_t rdata_small;
  phy_alert_t alert_large;
  phy_alert_t alert_small;
  logic wpe_large;
  logic wpe_small;

  ilo_stack_model #(
      .NUM_SID(4),
      .PC(0)
  ) u_large (
      .clk_i  (clk),
      .cmd_i  (cmd_large),
      .wdata_i(wdata_large),
      .rdata_o(rdata_large),
      .alert_o(alert_large),
      .wpe_o  (wpe_large)
  );

  ilo_stack_model #(
      .NUM_SID(1),
      .PC(1)
  ) u_small (
      .clk_i  (clk),
      .cmd_i  (cmd_small),
      .wdata_i(wdata_small),
      .rdata_o(rdata_small),
      .alert_o(alert_small),
      .wpe_o  (wpe_small)
  );

  // Results

  int passed = 0;
  int failed = 0;

  function automatic void check(bit ok, string what);
    if (ok) passed++;
    else begin
      failed++;
      $display("FAIL: %s", what);
    end
  endfunction

  // Independent view of the data word: pin p carries bit b of its symbol on beat 8c+b

  function automatic logic pin_bit(line_data_t data, check_t check_bits, int pin, int beat);
    /* verilator no_inline_task */
    int codeword = beat / 8;
    int position = beat % 8;
    if (pin < 32) return data[8*(32*codeword+pin)+position];
    return check_bits[8*(4*codeword+pin-32)+position];
  endfunction

  function automatic beat_par_t pin_parity(line_data_t data, check_t check_bits);
    /* verilator no_inline_task */
    beat_par_t par = '0;
    for (int beat = 0; beat < 16; beat++) begin
      for (int pin = 0; pin < 36; pin++) par[beat/4] ^= pin_bit(data, check_bits, pin, beat);
    end
    return par;
  endfunction

  function automatic int symbols_differ(line_data_t data_a, check_t check_a, line_data_t data_b,
                                        check_t check_b, int codeword);
    /* verilator no_inline_task */
    int count = 0;
    for (int pin = 0; pin < 36; pin++) begin
      bit differ = 1'b0;
      for (int beat = 8 * codeword; beat < 8 * codeword + 8; beat++) begin
        differ |= pin_bit(data_a, check_a, pin, beat) != pin_bit(data_b, check_b, pin, beat);
      end
      count += int'(differ);
    end
    return count;
  endfunction

  function automatic line_data_t random_data();
    /* verilator no_inline_task */
    line_data_t data;
    for (int word = 0; word < 16; word++) data[32*word+:32] = $urandom;
    return data;
  endfunction

  function automatic check_t random_check();
    /* verilator no_inline_task */
    return {$urandom, $urandom};
  endfunction

  // Driving. Commands are put for the next tick and presented from a negedge for one cycle.

  bit use_small = 1'b0;
  phy_cmd_slots_t pending = '0;
  phy_data_t pending_wdata = '0;
  bit pending_has_wdata = 1'b0;
  phy_data_t plan[longint];
  longint cur = 0;

  phy_data_t seen_large[longint];
  int alert_seen[longint];
  bit wpe_seen[longint];

  function automatic longint model_now();
    return use_small ? u_small.now() : u_large.now();
  endfunction

  function automatic int model_wl();
    timing_cfg_t timing = use_small ? u_small.get_timing() : u_large.get_timing();
    return int'(timing.wl);
  endfunction

  always @(negedge clk) begin
    if (rdata_large.valid) seen_large[u_large.now()] = rdata_large;
    if (alert_large.valid) alert_seen[u_large.now()] = int'(alert_large.slot);
    if (wpe_large) wpe_seen[u_large.now()] = 1'b1;
  end

  // The model takes what is driven here at the next posedge
  always @(negedge clk) begin
    phy_data_t wdata;
    cur   = model_now();
    wdata = plan.exists(cur) ? plan[cur] : '0;
    if (plan.exists(cur)) plan.delete(cur);
    cmd_large   = use_small ? '0 : pending;
    cmd_small   = use_small ? pending : '0;
    wdata_large = use_small ? '0 : wdata;
    wdata_small = use_small ? wdata : '0;
    if (pending_has_wdata) plan[cur+longint'(model_wl())] = pending_wdata;
    pending = '0;
    pending_has_wdata = 1'b0;
  end

  // Presents the pending commands for one cycle
  task automatic tick();
    @(negedge clk);
    #1;
  endtask

  task automatic idle(int cycles);
    repeat (cycles) tick();
  endtask

  // Second command lands `gap` cycles after the last tick
  task automatic wait_gap(int gap);
    if (gap > 1) idle(gap - 1);
  endtask

  function automatic phy_cmd_t make(cmd_e kind, int bank = 0, int row = 0, int col = 0,
                                    int mr_addr = 0, int mr_data = 0);
    /* verilator no_inline_task */
    phy_cmd_t c = '0;
    c.valid = 1'b1;
    c.cmd = kind;
    c.bank = bank_addr_t'(bank);
    c.row = row_t'(row);
    c.col = col_t'(col);
    c.mr_addr = mr_addr_t'(mr_addr);
    c.mr_data = mr_data_t'(mr_data);
    c.par = cmd_parity(c);
    return c;
  endfunction

  function automatic phy_cmd_t clear_write();
    /* verilator no_inline_task */
    return make(CMD_MRW, 0, 0, 0, int'(MR_CLEAR_ADDR), int'(MR_CLEAR_DATA));
  endfunction

  function automatic int class_slot(cmd_e kind);
    /* verilator no_inline_task */
    case (kind)
      CMD_PRE, CMD_PREA: return 0;
      CMD_ACT: return 1;
      CMD_RD, CMD_WR: return 2;
      default: return 3;
    endcase
  endfunction

  function automatic void put(phy_cmd_t c);
    pending[class_slot(c.cmd)] = c;
  endfunction

  function automatic phy_data_t word(line_data_t data, check_t check_bits, bit good_parity = 1'b1);
    /* verilator no_inline_task */
    phy_data_t w;
    w.valid = 1'b1;
    w.data  = data;
    w.check = check_bits;
    w.par   = pin_parity(data, check_bits) ^ {3'b000, !good_parity};
    return w;
  endfunction

  function automatic void put_write(int bank, int col, line_data_t data, check_t check_bits,
                                    bit good_parity = 1'b1);
    put(make(CMD_WR, bank, 0, col));
    pending_wdata = word(data, check_bits, good_parity);
    pending_has_wdata = 1'b1;
  endfunction

  function automatic int bk(int sid, int bg, int ba);
    return sid * 16 + bg * 4 + ba;
  endfunction

  function automatic dram_addr_t addr_of(int bank, int row, int col);
    /* verilator no_inline_task */
    dram_addr_t addr = '0;
    addr.bank = bank_addr_t'(bank);
    addr.row  = row_t'(row);
    addr.col  = col_t'(col);
    return addr;
  endfunction

  task automatic settle();
    idle(150);
    put(make(CMD_PREA));
    tick();
    idle(150);
  endtask

  // One rule broken once

  localparam int BANK_A = 0;  // sid 0 bg 0 ba 0
  localparam int BANK_B = 1;  // same bank group as bank A
  localparam int BANK_C = 4;  // other bank group
  localparam int BANK_D = 16;  // other stack ID

  timing_cfg_t base_timing;

  // Runs the sequence of `rule` with its critical spacing `gap`
  task automatic run_rule(string rule, int gap);
    timing_cfg_t timing = base_timing;
    case (rule)
      "tRC": timing.t_ras = 10;
      "tCCD_S": timing.t_ccd_s = 2;
      "tFAW": timing.t_faw = 10;
      default: ;
    endcase
    u_large.set_timing(timing);
    case (rule)
      "tRCD_RD", "tRCD_WR": begin
        put(make(CMD_ACT, BANK_A, 5));
        tick();
        wait_gap(gap);
        if (rule == "tRCD_RD") put(make(CMD_RD, BANK_A, 0, 1));
        else put_write(BANK_A, 1, '0, '0);
        tick();
      end
      "tRP", "tRP_REFPB": begin
        put(make(CMD_ACT, BANK_A, 5));
        tick();
        wait_gap(20);
        put(make(CMD_PRE, BANK_A));
        tick();
        wait_gap(gap);
        put(rule == "tRP" ? make(CMD_ACT, BANK_A, 6) : make(CMD_REFPB, BANK_A));
        tick();
      end
      "tRAS": begin
        put(make(CMD_ACT, BANK_A, 5));
        tick();
        wait_gap(gap);
        put(make(CMD_PRE, BANK_A));
        tick();
      end
      "tRC": begin
        put(make(CMD_ACT, BANK_A, 5));
        tick();
        wait_gap(10);
        put(make(CMD_PRE, BANK_A));
        tick();
        wait_gap(gap - 10);
        put(make(CMD_ACT, BANK_A, 6));
        tick();
      end
      "tRTP", "tWR": begin
        put(make(CMD_ACT, BANK_A, 5));
        tick();
        wait_gap(13);
        if (rule == "tRTP") put(make(CMD_RD, BANK_A, 0, 1));
        else put_write(BANK_A, 1, '0, '0);
        tick();
        wait_gap(gap);
        put(make(CMD_PRE, BANK_A));
        tick();
      end
      "tRFCpb_ACT", "tRFCpb_REF", "tRREFD_REF_ACT", "tRREFD_REF_REF": begin
        put(make(CMD_REFPB, BANK_A));
        tick();
        wait_gap(gap);
        case (rule)
          "tRFCpb_ACT": put(make(CMD_ACT, BANK_A, 5));
          "tRFCpb_REF": put(make(CMD_REFPB, BANK_A));
          "tRREFD_REF_ACT": put(make(CMD_ACT, BANK_B, 5));
          default: put(make(CMD_REFPB, BANK_B));
        endcase
        tick();
      end
      "tRREFD_ACT_REF": begin
        put(make(CMD_ACT, BANK_A, 5));
        tick();
        wait_gap(gap);
        put(make(CMD_REFPB, BANK_B));
        tick();
      end
      "tCCD_L", "tWTR_L": begin
        put(make(CMD_ACT, BANK_A, 5));
        tick();
        wait_gap(3);
        put(make(CMD_ACT, BANK_B, 5));
        tick();
        wait_gap(6);
        if (rule == "tCCD_L") put(make(CMD_RD, BANK_A, 0, 1));
        else put_write(BANK_A, 1, '0, '0);
        tick();
        wait_gap(gap);
        put(make(CMD_RD, BANK_B, 0, 1));
        tick();
      end
      "tCCD_S", "tWTR_S", "tRTW": begin
        put(make(CMD_ACT, BANK_A, 5));
        tick();
        wait_gap(2);
        put(make(CMD_ACT, BANK_C, 5));
        tick();
        wait_gap(6);
        if (rule == "tWTR_S") put_write(BANK_A, 1, '0, '0);
        else put(make(CMD_RD, BANK_A, 0, 1));
        tick();
        wait_gap(gap);
        if (rule == "tRTW") put_write(BANK_C, 1, '0, '0);
        else put(make(CMD_RD, BANK_C, 0, 1));
        tick();
      end
      "tRRD_L", "tRRD_S": begin
        put(make(CMD_ACT, BANK_A, 5));
        tick();
        wait_gap(gap);
        put(make(CMD_ACT, rule == "tRRD_L" ? BANK_B : BANK_C, 5));
        tick();
      end
      "tFAW": begin
        for (int group = 0; group < 4; group++) begin
          put(make(CMD_ACT, bk(0, group, 0), 5));
          tick();
          if (group < 3) wait_gap(2);
        end
        wait_gap(gap - 6);
        put(make(CMD_ACT, bk(0, 0, 1), 5));
        tick();
      end
      "tRFCab", "tMRD": begin
        put(rule == "tRFCab" ? make(CMD_REFAB) : make(CMD_MRW, 0, 0, 0, 3, 'h5A));
        tick();
        wait_gap(gap);
        put(make(CMD_ACT, BANK_A, 5));
        tick();
      end
      "tRP_REFAB": begin
        put(make(CMD_ACT, BANK_A, 5));
        tick();
        wait_gap(20);
        put(make(CMD_PRE, BANK_A));
        tick();
        wait_gap(gap);
        put(make(CMD_REFAB));
        tick();
      end
      default: check(1'b0, {"no sequence for ", rule});
    endcase
    idle(10);
    u_large.set_timing(base_timing);
  endtask

  // At the minimum gap nothing is raised, one cycle closer exactly one violation of `counted`
  task automatic timing_rule(string rule, string counted, int min_gap);
    for (int closer = 0; closer < 2; closer++) begin
      int unsigned total;
      int unsigned of_rule;
      settle();
      total   = u_large.violation_count();
      of_rule = u_large.violations_of(counted);
      run_rule(rule, min_gap - closer);
      check(u_large.violations_of(counted
            ) == of_rule + closer && u_large.violation_count() == total + closer, $sformatf(
            "%s at gap %0d: %0d of %s, %0d in all (expected %0d)",
            rule,
            min_gap - closer,
            u_large.violations_of(
                counted
            ) - of_rule,
            counted,
            u_large.violation_count() - total,
            closer
            ));
    end
  endtask

  // A sequence of one illegal command; `counted` must go up by one and nothing else
  task automatic state_rule(string counted);
    int unsigned total;
    int unsigned of_rule;
    phy_cmd_t c;
    settle();
    total   = u_large.violation_count();
    of_rule = u_large.violations_of(counted);
    if (!(counted inside {"RD_CLOSED", "WR_CLOSED", "CODE", "WDATA_UNEXPECTED"})) begin
      put(make(CMD_ACT, BANK_A, 5));
      tick();
      idle(30);
    end
    case (counted)
      "ACT_OPEN": put(make(CMD_ACT, BANK_A, 6));
      "RD_CLOSED": put(make(CMD_RD, BANK_A, 0, 2));
      "WR_CLOSED": put_write(BANK_A, 2, '0, '0);
      "REFPB_OPEN": put(make(CMD_REFPB, BANK_A));
      "REFAB_OPEN": put(make(CMD_REFAB));
      "MRW_OPEN": put(make(CMD_MRW, 0, 0, 0, 2, 'h11));
      "BANK_TWICE": begin
        put(make(CMD_PRE, BANK_A));
        put(make(CMD_RD, BANK_A, 0, 2));
      end
      "SLOT": pending[2] = make(CMD_PRE, BANK_B);
      "CODE": begin
        c = make(CMD_PRE);
        c.cmd = cmd_e'(4'hC);
        c.par = cmd_parity(c);
        pending[3] = c;
      end
      "FIELDS": put(make(CMD_RD, BANK_A, 5, 2));
      "CMD_PARITY": begin
        c = make(CMD_ACT, BANK_C, 5);
        c.par = !c.par;
        put(c);
      end
      "WDATA_MISSING": put(make(CMD_WR, BANK_A, 0, 2));
      "WDATA_UNEXPECTED": plan[model_now()+3] = word('0, '0);
      "WDATA_PARITY": put_write(BANK_A, 2, random_data(), random_check(), 1'b0);
      default: check(1'b0, {"no sequence for ", counted});
    endcase
    tick();
    idle(20);
    if (counted == "CMD_PARITY") begin
      put(clear_write());
      tick();
      idle(10);
    end
    check(u_large.violations_of(counted) == of_rule + 1 && u_large.violation_count() == total + 1,
          $sformatf(
          "%s: %0d of it, %0d in all (expected 1 and 1)",
          counted,
          u_large.violations_of(
              counted
          ) - of_rule,
          u_large.violation_count() - total
          ));
  endtask

  // Legal traffic at the minimum spacings of the test timing set

  task automatic legal_traffic();
    int unsigned total;
    longint start;
    settle();
    total = u_large.violation_count();
    for (int group = 0; group < 4; group++) begin
      put(make(CMD_ACT, bk(0, group, 0), 9));
      tick();
      if (group == 0) start = cur;
      wait_gap(2);
    end
    put(make(CMD_ACT, bk(1, 0, 0), 9));
    tick();
    wait_gap(2);
    put(make(CMD_ACT, bk(0, 0, 1), 9));
    tick();
    check(cur == start + 10, "fifth ACT of stack ID 0 two cycles after the tFAW window");

    // Reads across bank groups every cycle, then a write stream after tRTW
    wait_gap(6);
    for (int group = 0; group < 4; group++) begin
      put(make(CMD_RD, bk(0, group, 0), 0, group));
      tick();
    end
    put(make(CMD_RD, bk(0, 0, 1), 0, 7));
    tick();
    put(make(CMD_RD, bk(1, 0, 0), 0, 7));
    tick();
    wait_gap(6);
    for (int group = 0; group < 4; group++) begin
      put_write(bk(0, group, 0), 8 + group, random_data(), random_check());
      tick();
    end
    wait_gap(5);
    put(make(CMD_RD, bk(1, 0, 0), 0, 2));
    tick();

    // One command in every slot: PRE, ACT, RD and REFPB on four banks
    idle(12);
    put(make(CMD_PRE, bk(0, 1, 0)));
    put(make(CMD_ACT, bk(2, 0, 0), 4));
    put(make(CMD_RD, bk(0, 2, 0), 0, 1));
    put(make(CMD_REFPB, bk(3, 0, 0)));
    tick();

    // Precharge of a closed bank, the clearing write with banks open, then PREA and REFAB
    put(make(CMD_PRE, bk(0, 1, 1)));
    tick();
    put(clear_write());
    tick();
    wait_gap(14);
    put(make(CMD_PREA));
    tick();
    wait_gap(6);
    put(make(CMD_REFAB));
    tick();
    wait_gap(140);
    put(make(CMD_MRW, 0, 0, 0, 4, 'h21));
    tick();
    wait_gap(6);
    put(make(CMD_REFPB, bk(2, 3, 3)));
    tick();
    idle(20);
    check(u_large.violation_count() == total, $sformatf(
          "legal traffic raised %0d violations", u_large.violation_count() - total));
    check(u_large.mode_register(4) == 8'h21, "mode register 4 written");
  endtask

  // Write, read back, latencies and the backdoor

  task automatic expect_read(longint read_cycle, int latency, line_data_t data, check_t check_bits,
                             string what, bit parity_matches = 1'b1);
    longint due = read_cycle + longint'(latency);
    bit ok;
    ok = seen_large.exists(due) && !seen_large.exists(due - 1) && !seen_large.exists(due + 1);
    check(ok, $sformatf("%s: read data exactly %0d cycles after RD @%0d", what, latency, read_cycle
          ));
    if (!ok) return;
    check(seen_large[due].data == data && seen_large[due].check == check_bits, {
          what, ": data and check bits as stored"});
    check((seen_large[due].par == pin_parity(seen_large[due].data, seen_large[due].check
          )) == parity_matches, {what, ": beat-group parity"});
  endtask

  task automatic round_trip();
    line_data_t data = random_data();
    check_t check_bits = random_check();
    line_data_t peek_data;
    check_t peek_check;
    longint write_cycle;
    longint read_cycle;
    dram_addr_t addr = addr_of(bk(2, 1, 3), 77, 2);
    settle();
    put(make(CMD_ACT, bk(2, 1, 3), 77));
    tick();
    wait_gap(6);
    put_write(bk(2, 1, 3), 2, data, check_bits);
    tick();
    write_cycle = cur;
    idle(3);
    check(!u_large.peek(addr, peek_data, peek_check) || peek_data != data,
          "line not stored before WL");
    tick();
    check(u_large.peek(addr, peek_data, peek_check
          ) && peek_data == data && peek_check == check_bits, "line stored as received at WL");
    wait_gap(7 - 4);
    put(make(CMD_RD, bk(2, 1, 3), 0, 2));
    tick();
    read_cycle = cur;
    check(read_cycle == write_cycle + 7, "read placed at tWTR_L");
    idle(12);
    expect_read(read_cycle, 8, data, check_bits, "round trip");

    put(make(CMD_RD, bk(2, 1, 3), 0, 3));
    tick();
    read_cycle = cur;
    idle(12);
    expect_read(read_cycle, 8, '0, '0, "unwritten line");
    check(!wpe_seen.exists(write_cycle + 6), "no write-parity error on clean data");

    u_large.set_phy_rd_delay(3);
    put(make(CMD_RD, bk(2, 1, 3), 0, 2));
    tick();
    read_cycle = cur;
    idle(14);
    expect_read(read_cycle, 11, data, check_bits, "PHY read delay 3");
    u_large.set_phy_rd_delay(0);

    data = random_data();
    u_large.poke(addr, data, '1);
    put(make(CMD_RD, bk(2, 1, 3), 0, 2));
    tick();
    read_cycle = cur;
    idle(12);
    expect_read(read_cycle, 8, data, '1, "poked line");

    // Address map: bg, col, ba, sid, row from the least significant line bit up
    addr = u_large.map_line(line_addr_t'({15'd77, 2'd2, 2'd3, 4'd2, 2'd1}), 1'b0);
    check(addr == addr_of(bk(2, 1, 3), 77, 2), "address map of the large build");
    addr = u_large.map_line(line_addr_t'({15'd77, 2'd2, 2'd3, 4'd2, 2'd1}), 1'b1);
    check(addr == addr_of(bk(2, 1 ^ 3, 3 ^ 1), 77, 2), "address map with bank hashing");
    addr = u_small.map_line(line_addr_t'({2'd3, 15'd77, 2'd3, 4'd2, 2'd1}), 1'b0);
    check(addr == addr_of(bk(0, 1, 3), 77, 2), "address map of the small build ignores high bits");
  endtask

  // Alert: drop until the clearing write

  // Command log and read probe: RD to bank C legal once tRCD and tWTR_S have passed
  task automatic command_log();
    longint act_cycle;
    longint write_cycle;
    longint failed_write;
    int unsigned total;
    ilo_stack_pkg::cmd_record_t record;
    ilo_stack_pkg::cmd_record_t expected[$];
    settle();
    total = u_large.violation_count();
    u_large.set_cmd_log(1'b1);
    u_large.probe_read(BANK_C, 5);
    put(make(CMD_ACT, BANK_A, 3));
    tick();
    act_cycle = cur;
    wait_gap(2);
    put(make(CMD_ACT, BANK_C, 5));
    tick();
    wait_gap(4);
    put_write(BANK_A, 1, random_data(), random_check());
    tick();
    write_cycle = cur;
    wait_gap(6);
    u_large.write_parity_error();
    put_write(BANK_A, 2, random_data(), random_check());
    tick();
    failed_write = cur;
    idle(10);
    check(!u_large.read_was_legal(act_cycle + 1), "probe: RD to a closed bank not legal");
    check(!u_large.read_was_legal(write_cycle + 4), "probe: RD not legal within tWTR_S");
    check(u_large.read_was_legal(write_cycle + 5), "probe: RD legal at tWTR_S after the WR");
    u_large.probe_read(-1, 5);
    check(!u_large.read_was_legal(write_cycle + 5), "probe cleared");

    expected = '{
        '{cycle: act_cycle, kind: CMD_ACT, bank: BANK_A, row: 3, col: 0, cmd_cycle: act_cycle},
        '{cycle: act_cycle + 2, kind: CMD_ACT, bank: BANK_C, row: 5, col: 0, cmd_cycle: act_cycle + 2},
        '{cycle: write_cycle, kind: CMD_WR, bank: BANK_A, row: 3, col: 1, cmd_cycle: write_cycle},
        '{cycle: failed_write, kind: CMD_WR, bank: BANK_A, row: 3, col: 2, cmd_cycle: failed_write},
        '{cycle: failed_write + 6, kind: CMD_NOP, bank: -1, row: 0, col: 0, cmd_cycle: failed_write}
    };
    foreach (expected[index]) begin
      bit got = u_large.next_cmd_record(record);
      check(got && record == expected[index], $sformatf(
            "command log entry %0d: %s @%0d, got %s @%0d", index, expected[index].kind.name(), expected[index].cycle,
            record.kind.name(), record.cycle));
    end
    check(!u_large.next_cmd_record(record), "command log holds nothing more");
    u_large.set_cmd_log(1'b0);
    check(u_large.violation_count() == total, "command log run breaks no rule");
  endtask

  task automatic alert_sequence();
    line_data_t data = random_data();
    check_t check_bits = random_check();
    line_data_t peek_data;
    check_t peek_check;
    longint fail_cycle;
    int unsigned total;
    int unsigned alerts;
    int unsigned refreshes;
    int unsigned acts;
    int unsigned mode_writes;
    longint read_cycle;
    settle();
    put(make(CMD_ACT, BANK_A, 5));
    tick();
    wait_gap(6);
    put_write(BANK_A, 1, data, check_bits);
    tick();
    idle(20);
    total = u_large.violation_count();
    alerts = u_large.alert_count();
    refreshes = u_large.cmd_count(CMD_REFPB);
    acts = u_large.cmd_count(CMD_ACT);
    mode_writes = u_large.cmd_count(CMD_MRW);

    // The read in slot 2 fails: the ACT before it runs, the REFPB after it is dropped
    u_large.cmd_parity_error(2, int'(CMD_RD));
    put(make(CMD_ACT, BANK_C, 5));
    put(make(CMD_RD, BANK_A, 0, 1));
    put(make(CMD_REFPB, BANK_D));
    tick();
    fail_cycle = cur;
    tick();
    check(u_large.in_error_state(), "error state after a bad parity");
    put_write(BANK_A, 1, random_data(), random_check());
    tick();
    put(make(CMD_ACT, BANK_A, 6));
    tick();
    u_large.cmd_parity_error(-1, int'(CMD_RD));
    put(make(CMD_RD, BANK_A, 0, 1));
    tick();
    idle(12);
    check(alert_seen.exists(fail_cycle + 6) && alert_seen[fail_cycle+6] == 2,
          "alert with slot 2 exactly alert_lat after the failing command");
    check(!alert_seen.exists(fail_cycle + 5) && !alert_seen.exists(fail_cycle + 7),
          "alert is one cycle long");
    check(u_large.alert_count() == alerts + 1, "no second alert in the error state");
    check(u_large.cmd_count(CMD_ACT) == acts + 1, "ACT ahead of the failing slot executed");
    check(u_large.cmd_count(CMD_REFPB) == refreshes, "REFPB behind the failing slot dropped");
    check(u_large.dropped_count(CMD_REFPB) > 0, "dropped REFPB counted");
    check(!seen_large.exists(fail_cycle + 8) && !seen_large.exists(fail_cycle + 12),
          "dropped reads return nothing");
    check(u_large.peek(addr_of(BANK_A, 5, 1), peek_data, peek_check) && peek_data == data,
          "dropped write stored nothing");
    check(u_large.violation_count() == total, "dropped commands are not checked");

    // A clearing write with bad parity is dropped and raises a new alert
    u_large.cmd_parity_error(3, int'(CMD_MRW));
    put(clear_write());
    tick();
    fail_cycle = cur;
    idle(8);
    check(u_large.in_error_state(), "bad clearing write keeps the error state");
    check(alert_seen.exists(fail_cycle + 6) && alert_seen[fail_cycle+6] == 3,
          "bad clearing write raises an alert with slot 3");
    check(u_large.alert_count() == alerts + 2, "exactly one alert for the bad clearing write");

    // The clearing write runs with banks open, then the read returns the old line
    put(clear_write());
    tick();
    tick();
    check(!u_large.in_error_state(), "clearing write ends the error state");
    check(u_large.cmd_count(CMD_MRW) == mode_writes + 1, "clearing write executed");
    wait_gap(5);
    put(make(CMD_RD, BANK_A, 0, 1));
    tick();
    read_cycle = cur;
    idle(12);
    expect_read(read_cycle, 8, data, check_bits, "read after the clearing write");
    check(u_large.violation_count() == total, "clearing write legal with banks open");

    // A REFAB may be followed at once by the clearing write, not by anything else
    settle();
    total = u_large.violation_count();
    put(make(CMD_REFAB));
    tick();
    wait_gap(10);
    put(clear_write());
    tick();
    idle(140);
    check(u_large.violation_count() == total, "clearing write inside tRFCab is legal");
  endtask

  // Directed faults by count, on the clearing write and on a replay, and the
  // owed list that follows them
  task automatic owed_tracking();
    ilo_stack_pkg::recovery_t rec;
    int unsigned total;
    int unsigned reads;
    int unsigned alerts;
    longint fail_cycle;
    int unsigned first_record;
    settle();
    u_large.forget_owed();
    first_record = u_large.recovery_count();
    total = u_large.violation_count();
    alerts = u_large.alert_count();
    put(make(CMD_ACT, BANK_A, 7));
    tick();
    put(make(CMD_ACT, BANK_D, 3));
    tick();
    wait_gap(6);

    // The second RD to bank A fails, the RD to bank D behind it is owed
    u_large.cmd_parity_error_nth(2, int'(CMD_RD), 1, BANK_A);
    put(make(CMD_RD, BANK_D, 0, 2));
    tick();
    tick();
    reads = u_large.cmd_count(CMD_RD);
    put(make(CMD_RD, BANK_A, 0, 3));
    tick();
    check(!u_large.in_error_state(), "first matching RD passes");
    put(make(CMD_RD, BANK_A, 0, 4));
    tick();
    fail_cycle = cur;
    tick();
    check(u_large.in_error_state(), "second matching RD fails");
    put(make(CMD_RD, BANK_D, 0, 5));
    tick();
    idle(3);
    check(u_large.owed_left() == 2, "both dropped reads owed");
    check(u_large.line_drops(addr_of(BANK_A, 7, 4)) == 1, "drop counted on the line");
    check(u_large.recovery_count() == first_record + 1, "one recovery record");
    rec = u_large.recovery(first_record);
    check(rec.fail_cycle == fail_cycle && rec.alert_cycle == fail_cycle + 6 && rec.slot == 2,
          "recovery record names the failing command");

    // The next clearing write fails, the one after it clears
    u_large.clear_write_error();
    put(clear_write());
    tick();
    idle(2);
    check(u_large.in_error_state() && u_large.alert_count() == alerts + 2,
          "directed fault on the clearing write");
    put(clear_write());
    tick();
    idle(6);
    check(!u_large.in_error_state(), "good clearing write");

    // The replay of the older read fails, then both are replayed in order
    u_large.replay_error();
    put(make(CMD_RD, BANK_A, 0, 4));
    tick();
    idle(2);
    check(u_large.in_error_state() && u_large.owed_left() == 2, "replay fault keeps both owed");
    put(clear_write());
    tick();
    idle(6);
    put(make(CMD_RD, BANK_A, 0, 4));
    tick();
    tick();
    put(make(CMD_RD, BANK_D, 0, 5));
    tick();
    idle(12);
    check(u_large.owed_left() == 0 && u_large.replay_order_errors() == 0, "owed reads replayed in order");
    check(u_large.line_reads(addr_of(BANK_A, 7, 4)) == 1, "replayed read executed once");
    check(u_large.cmd_count(CMD_RD) == reads + 3, "executed reads counted");
    rec = u_large.recovery(u_large.recovery_count() - 1);
    check(rec.first_column > rec.alert_cycle && rec.first_column == rec.first_replay,
          "first replay after the last alert");

    // Out of order replay is counted
    u_large.cmd_parity_error_nth(2, int'(CMD_RD));
    put(make(CMD_RD, BANK_A, 0, 6));
    tick();
    tick();
    put(make(CMD_RD, BANK_D, 0, 7));
    tick();
    idle(8);
    put(clear_write());
    tick();
    idle(6);
    put(make(CMD_RD, BANK_D, 0, 7));
    tick();
    tick();
    put(make(CMD_RD, BANK_A, 0, 6));
    tick();
    idle(12);
    check(u_large.replay_order_errors() == 1, "replay out of order counted");

    // A REFPB fails beside an executed RD: the record names that RD
    u_large.beside_column_error(int'(CMD_REFPB));
    put(make(CMD_REFPB, 2));
    tick();
    idle(2);
    check(!u_large.in_error_state(), "no fault on a REFPB without a column command beside it");
    put(make(CMD_RD, BANK_D, 0, 9));
    put(make(CMD_REFPB, 3));
    tick();
    idle(2);
    rec = u_large.recovery(u_large.recovery_count() - 1);
    check(u_large.in_error_state() && rec.kind == CMD_REFPB && rec.beside_valid && rec.beside_kind == CMD_RD &&
          rec.beside == addr_of(BANK_D, 3, 9), "fault beside a column command, which the record names");
    check(u_large.line_reads(addr_of(BANK_D, 3, 9)) == 1, "the RD beside the fault executed");
    put(clear_write());
    tick();
    idle(8);
    check(u_large.violation_count() == total, "no violation in the owed sequence");
    u_large.forget_owed();
    check(u_large.owed_left() == 0, "owed list dropped");
  endtask

  // Injections

  task automatic write_parity_injection();
    line_data_t data = random_data();
    check_t check_bits = random_check();
    line_data_t peek_data;
    check_t peek_check;
    longint write_cycle;
    int unsigned wpe_before;
    int flipped = 0;
    int injected_before;
    settle();
    put(make(CMD_ACT, BANK_A, 9));
    tick();
    wait_gap(6);
    wpe_before = u_large.wpe_raised();
    u_large.write_parity_error(1, 5, 2);
    put_write(BANK_A, 3, data, check_bits);
    tick();
    write_cycle = cur;
    idle(10);
    check(u_large.peek(addr_of(BANK_A, 9, 3), peek_data, peek_check), "flipped write stored");
    check(peek_data == (data ^ (line_data_t'(1) << 46)) && peek_check == check_bits,
          "stored as received: bit 6 of symbol 5 of codeword 0 flipped");
    check(wpe_seen.exists(write_cycle + 6) && !wpe_seen.exists(write_cycle + 5) && !wpe_seen.exists(
          write_cycle + 7), "wpe exactly wpe_lat after the write");
    check(u_large.wpe_raised() == wpe_before + 1, "one write-parity error");

    // Random rate on a fixed seed
    injected_before = u_large.injected("write_parity");
    wpe_before = u_large.wpe_raised();
    u_large.set_seed(5);
    u_large.set_write_parity_rate(0.5);
    for (int col = 0; col < 16; col++) begin
      put_write(BANK_A, col, data, check_bits);
      tick();
      wait_gap(2);
    end
    idle(10);
    u_large.set_write_parity_rate(0.0);
    for (int col = 0; col < 16; col++) begin
      void'(u_large.peek(addr_of(BANK_A, 9, col), peek_data, peek_check));
      flipped += int'(peek_data != data || peek_check != check_bits);
    end
    check(flipped == u_large.injected("write_parity"
          ) - injected_before && flipped > 0 && flipped < 16, $sformatf(
          "random write parity: %0d lines flipped", flipped));
    check(u_large.wpe_raised() - wpe_before == flipped, "one wpe per flipped write");
  endtask

  task automatic read_and_check(int bank, int col, output phy_data_t seen, output bit arrived);
    longint read_cycle;
    put(make(CMD_RD, bank, 0, col));
    tick();
    read_cycle = cur;
    idle(10);
    arrived = seen_large.exists(read_cycle + 8);
    seen = arrived ? seen_large[read_cycle+8] : '0;
  endtask

  task automatic link_injection();
    line_data_t data = random_data();
    check_t check_bits = random_check();
    line_data_t peek_data;
    check_t peek_check;
    phy_data_t seen;
    bit arrived;
    bit pattern_a[16];
    bit pattern_b[16];
    int corrupted;
    settle();
    u_large.poke(addr_of(BANK_A, 3, 4), data, check_bits);
    put(make(CMD_ACT, BANK_A, 3));
    tick();
    wait_gap(6);

    u_large.link_error(1, 0, 1'b1);
    read_and_check(BANK_A, 4, seen, arrived);
    check(arrived && symbols_differ(seen.data, seen.check, data, check_bits, 0
          ) == 1 && symbols_differ(seen.data, seen.check, data, check_bits, 1) == 0,
          "caught link error: one symbol of codeword 0");
    check(seen.par != pin_parity(seen.data, seen.check), "caught link error: parity mismatch");
    check(u_large.peek(addr_of(BANK_A, 3, 4), peek_data, peek_check
          ) && peek_data == data && peek_check == check_bits, "link error leaves the stored line");

    u_large.link_error(2, -1, 1'b0);
    read_and_check(BANK_A, 4, seen, arrived);
    check(arrived && symbols_differ(seen.data, seen.check, data, check_bits, 0
          ) == 2 && symbols_differ(seen.data, seen.check, data, check_bits, 1) == 2,
          "missed link error: two symbols of each codeword");
    check(seen.par == pin_parity(seen.data, seen.check), "missed link error: parity consistent");

    u_large.link_error_mask(line_data_t'(1), '0, 1'b1);
    read_and_check(BANK_A, 4, seen, arrived);
    check(arrived && seen.data == (data ^ line_data_t'(1)) && seen.check == check_bits,
          "masked link error flips data bit 0");
    check((seen.par ^ pin_parity(seen.data, seen.check)) == 4'b0001,
          "masked link error shows in beat group 0 only");

    u_large.read_loss();
    read_and_check(BANK_A, 4, seen, arrived);
    check(!arrived, "lost read returns nothing");
    read_and_check(BANK_A, 4, seen, arrived);
    check(arrived && seen.data == data && seen.par == pin_parity(data, check_bits),
          "next read clean");

    // Same seed, same pattern
    for (int run = 0; run < 2; run++) begin
      int baseline = u_large.injected("link");
      corrupted = 0;
      u_large.set_seed(77);
      u_large.set_link_error_rate(0.5, 1, -1, 1'b1);
      for (int index = 0; index < 16; index++) begin
        read_and_check(BANK_A, 4, seen, arrived);
        if (run == 0) pattern_a[index] = seen.data != data || seen.check != check_bits;
        else pattern_b[index] = seen.data != data || seen.check != check_bits;
        corrupted += int'(seen.data != data || seen.check != check_bits);
      end
      u_large.set_link_error_rate(0.0);
      check(corrupted == u_large.injected("link") - baseline && corrupted > 0 && corrupted < 16,
            $sformatf("random link errors: %0d of 16 reads", corrupted));
    end
    check(pattern_a == pattern_b, "random link errors repeat with the seed");
  endtask

  task automatic stuck_pin_injection();
    line_data_t data;
    check_t check_bits;
    line_data_t peek_data;
    check_t peek_check;
    phy_data_t seen;
    bit arrived;
    longint write_cycle;
    settle();
    put(make(CMD_ACT, BANK_A, 11));
    tick();
    wait_gap(6);

    // Dead inside the stack: both codewords lose symbol 3, parity agrees
    u_large.stuck_pin(3, 1'b1);
    read_and_check(BANK_A, 0, seen, arrived);
    data = '0;
    data[8*3+:8] = 8'hFF;
    data[8*35+:8] = 8'hFF;
    check(arrived && seen.data == data && seen.check == '0, "pin 3 stuck at 1 on a zero line");
    check(seen.par == pin_parity(seen.data, seen.check), "stack-side stuck pin: parity agrees");
    wait_gap(6);
    put_write(BANK_A, 1, '0, '0);
    tick();
    write_cycle = cur;
    idle(10);
    check(u_large.peek(addr_of(BANK_A, 11, 1), peek_data, peek_check) && peek_data == data,
          "pin 3 stuck at 1 on a written zero line");
    check(!wpe_seen.exists(write_cycle + 6), "stack-side stuck pin: no wpe");
    u_large.release_pin(3);

    // Dead on the link: check symbol 1 reads 0, the sender's parity disagrees
    check_bits = '0;
    check_bits[8*1+:8] = 8'h01;
    check_bits[8*5+:8] = 8'h01;
    u_large.poke(addr_of(BANK_A, 11, 2), '0, check_bits);
    u_large.stuck_pin(33, 1'b0, -1, 1'b1);
    read_and_check(BANK_A, 2, seen, arrived);
    check(arrived && seen.check == '0 && seen.data == '0, "pin 33 stuck at 0 on the link");
    check(seen.par == pin_parity('0, check_bits) && seen.par != pin_parity('0, '0),
          "link stuck pin: parity of what was sent");
    wait_gap(6);
    put_write(BANK_A, 3, '0, check_bits);
    tick();
    write_cycle = cur;
    idle(10);
    check(wpe_seen.exists(write_cycle + 6), "link stuck pin on a write raises wpe");
    check(u_large.peek(addr_of(BANK_A, 11, 3), peek_data, peek_check) && peek_check == '0,
          "link stuck pin: stored as received");
    u_large.release_pin(33);

    // Random rate: one pin, once
    u_large.set_seed(3);
    u_large.set_stuck_pin_rate(1.0);
    for (int index = 0; index < 4; index++) read_and_check(BANK_A, 0, seen, arrived);
    check(u_large.injected("stuck_pin") == 1, "random stuck pin fires once");
    u_large.clear_faults();
  endtask

  task automatic cell_injection();
    line_data_t data = random_data();
    check_t check_bits = random_check();
    line_data_t peek_data;
    check_t peek_check;
    phy_data_t seen;
    bit arrived;
    int changed = 0;
    int baseline;
    settle();
    u_large.poke(addr_of(BANK_A, 12, 0), data, check_bits);
    put(make(CMD_ACT, BANK_A, 12));
    tick();
    wait_gap(6);

    u_large.cell_error(addr_of(BANK_A, 12, 0), 1, 7, 8'h5A);
    data[8*(32+7)+:8] ^= 8'h5A;
    read_and_check(BANK_A, 0, seen, arrived);
    check(arrived && seen.data == data && seen.check == check_bits,
          "cell error on symbol 7 of cw 1");
    check(seen.par == pin_parity(seen.data, seen.check), "cell error: parity of the stored line");

    u_large.cell_error_next_read(2);
    read_and_check(BANK_A, 0, seen, arrived);
    check(arrived && symbols_differ(seen.data, seen.check, data, check_bits, 0
          ) == 2 && symbols_differ(seen.data, seen.check, data, check_bits, 1) == 2,
          "next-read cell error: two symbols per codeword");
    check(u_large.peek(addr_of(BANK_A, 12, 0), peek_data, peek_check
          ) && peek_data == seen.data && peek_check == seen.check, "cell error stays in the array");

    baseline = u_large.injected("cell");
    u_large.set_cell_error_rate(0.5, 1, 0);
    for (int index = 0; index < 16; index++) begin
      void'(u_large.peek(addr_of(BANK_A, 12, 0), data, check_bits));
      read_and_check(BANK_A, 0, seen, arrived);
      changed += int'(seen.data != data || seen.check != check_bits);
    end
    u_large.set_cell_error_rate(0.0);
    check(changed == u_large.injected("cell") - baseline && changed > 0 && changed < 16, $sformatf(
          "random cell errors: %0d of 16 reads", changed));
  endtask

  // Random command parity errors on clearing writes: each one alerts, the next write clears it
  task automatic random_cmd_parity();
    int unsigned alerts;
    int baseline;
    settle();
    alerts   = u_large.alert_count();
    baseline = u_large.injected("cmd_parity");
    u_large.set_seed(11);
    u_large.set_cmd_parity_rate(0.5);
    for (int index = 0; index < 40; index++) begin
      put(clear_write());
      tick();
      wait_gap(6);
    end
    u_large.set_cmd_parity_rate(0.0);
    put(clear_write());
    tick();
    idle(10);
    check(u_large.alert_count() - alerts == u_large.injected("cmd_parity"
          ) - baseline && u_large.alert_count() - alerts > 0 && u_large.alert_count() - alerts < 40,
          $sformatf("random command parity: %0d alerts", u_large.alert_count() - alerts));
    check(!u_large.in_error_state(), "random command parity: cleared at the end");
  endtask

  // Small build: bank range and refresh accounting

  task automatic small_build();
    timing_cfg_t timing = u_small.test_timing();
    int unsigned total;
    longint start;
    bit debts_ok = 1'b1;
    use_small = 1'b1;
    timing.t_refi = 100;
    timing.t_rfc_ab = 10;
    timing.t_rfc_pb = 10;
    u_small.set_timing(timing);
    u_small.set_postpone(2);
    idle(5);

    put(make(CMD_ACT, bk(1, 0, 0), 1));
    tick();
    idle(3);
    check(u_small.violations_of("BANK_RANGE") == 1 && u_small.violation_count() == 1,
          "stack ID 1 is out of range in the small build");

    check(!u_small.ref_accounting(), "no refresh accounting baseline the first refresh");
    for (int interval = 0; interval < 5; interval++) begin
      for (int bank = 0; bank < 16; bank++) begin
        put(make(CMD_REFPB, bank));
        tick();
        if (interval == 0 && bank == 0) start = cur;
        if (bank < 15) wait_gap(6);
        if (interval == 0 && bank == 0)
          check(u_small.ref_debt(0) == 0 && u_small.ref_debt(1) == 1,
                "first refresh starts the count");
      end
      wait_gap(int'(start + 100 * (longint'(interval) + 1) - cur));
    end
    check(u_small.ref_worst_lag() == 1, $sformatf(
          "rotation keeps every bank within one refresh (worst %0d)", u_small.ref_worst_lag()));

    // Stop refreshing: debt passes limit + 1 = 3 at the eighth boundary
    total = u_small.violation_count();
    while (u_small.now() < start + 800) tick();
    check(u_small.violations_of("REF_LATE") == 0, "no late refresh baseline the limit");
    tick();
    check(u_small.violations_of("REF_LATE") == 16 && u_small.violation_count() == total + 16,
          $sformatf("every bank late at once (%0d)", u_small.violations_of("REF_LATE")));
    check(u_small.ref_worst_lag() == 4, "worst lag reported");

    // Early refreshes earn at most the postponement limit
    for (int index = 0; index < 8; index++) begin
      put(make(CMD_REFAB));
      tick();
      wait_gap(10);
    end
    for (int bank = 0; bank < 16; bank++) debts_ok &= u_small.ref_debt(bank) == -2;
    check(debts_ok, $sformatf("credit capped at the limit (bank 0 owes %0d)", u_small.ref_debt(0)));
    idle(10);
    use_small = 1'b0;
  endtask

  task automatic collision_and_config();
    int unsigned total;
    settle();
    put(make(CMD_ACT, BANK_A, 5));
    tick();
    wait_gap(6);
    total = u_large.violation_count();
    u_large.set_phy_rd_delay(3);
    put(make(CMD_RD, BANK_A, 0, 0));
    tick();
    tick();
    u_large.set_phy_rd_delay(0);
    wait_gap(2);
    put(make(CMD_RD, BANK_A, 0, 1));
    tick();
    idle(12);
    check(u_large.violations_of("RDATA_COLLISION") == 1 && u_large.violation_count() == total + 1,
          "read data collision after a delay change");
    u_large.set_phy_rd_delay(9);
    check(u_large.violations_of("CONFIG") == 1, "PHY read delay out of range");

    // Not listening: nothing on the inputs counts
    total = u_large.violation_count();
    u_large.set_listen(1'b0);
    put(make(CMD_ACT, BANK_A, 5));
    tick();
    idle(3);
    u_large.set_listen(1'b1);
    check(u_large.violation_count() == total, "inputs ignored while not listening");

    // A reset cuts the data of a WR already taken
    begin
      line_data_t before_data;
      line_data_t after_data;
      check_t     before_check;
      check_t     after_check;
      bit         held = u_large.peek(addr_of(BANK_A, 5, 3), before_data, before_check);
      put(make(CMD_WR, BANK_A, 0, 3));
      tick();
      tick();
      u_large.set_listen(1'b0);
      tick();
      u_large.set_listen(1'b1);
      idle(model_wl() + 4);
      check(u_large.violation_count() == total && u_large.writes_cut() == 1,
            $sformatf("WR cut by a reset: %0d violations, %0d cut", u_large.violation_count() - total,
                      u_large.writes_cut()));
      check(u_large.peek(addr_of(BANK_A, 5, 3), after_data, after_check) == held && after_data == before_data &&
            after_check == before_check, "a cut WR leaves its line as it was");
    end
  endtask


  typedef struct {
    string steps;
    string rule;
    int    min_gap;
  } timing_case_t;

  timing_case_t timing_rules[] = '{
      '{"tRCD_RD", "tRCD", 6},
      '{"tRCD_WR", "tRCD", 6},
      '{"tRP", "tRP", 6},
      '{"tRP_REFPB", "tRP", 6},
      '{"tRP_REFAB", "tRP", 6},
      '{"tRAS", "tRAS", 14},
      '{"tRC", "tRC", 20},
      '{"tRTP", "tRTP", 2},
      '{"tWR", "tWR", 10},
      '{"tRFCpb_ACT", "tRFCpb", 64},
      '{"tRFCpb_REF", "tRFCpb", 64},
      '{"tCCD_L", "tCCD_L", 2},
      '{"tCCD_S", "tCCD_S", 2},
      '{"tRRD_L", "tRRD_L", 3},
      '{"tRRD_S", "tRRD_S", 2},
      '{"tFAW", "tFAW", 10},
      '{"tWTR_L", "tWTR_L", 7},
      '{"tWTR_S", "tWTR_S", 5},
      '{"tRTW", "tRTW", 6},
      '{"tRREFD_REF_ACT", "tRREFD", 4},
      '{"tRREFD_ACT_REF", "tRREFD", 4},
      '{"tRREFD_REF_REF", "tRREFD", 4},
      '{"tRFCab", "tRFCab", 140},
      '{"tMRD", "tMRD", 6}
  };

  string state_rules[] = '{
      "ACT_OPEN",
      "RD_CLOSED",
      "WR_CLOSED",
      "REFPB_OPEN",
      "REFAB_OPEN",
      "MRW_OPEN",
      "BANK_TWICE",
      "SLOT",
      "CODE",
      "FIELDS",
      "CMD_PARITY",
      "WDATA_MISSING",
      "WDATA_UNEXPECTED",
      "WDATA_PARITY"
  };

  initial begin
    base_timing = u_large.test_timing();
    base_timing.t_refi = 16'hFFFF;
    u_large.set_timing(base_timing);
    idle(2);

    legal_traffic();

    foreach (timing_rules[index])
    timing_rule(timing_rules[index].steps, timing_rules[index].rule, timing_rules[index].min_gap);

    foreach (state_rules[index]) state_rule(state_rules[index]);

    round_trip();
    command_log();
    alert_sequence();
    owed_tracking();
    write_parity_injection();
    link_injection();
    stuck_pin_injection();
    cell_injection();
    random_cmd_parity();
    collision_and_config();
    small_build();

    u_large.report();
    u_small.report();
    $display("ilo_stack_tb: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "stack model self-test failed");
    $finish;
  end


endmodule
