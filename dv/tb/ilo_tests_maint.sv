// Top-level tests: scrubber, error log, interrupts, registers and PHY training

localparam logic [APB_ADDR_W-1:0] REG_MRW_ARG = 12'h014;
localparam logic [APB_ADDR_W-1:0] REG_PHY_RD_DELAY = 12'h03C;
localparam logic [APB_ADDR_W-1:0] REG_SCRUB_CTRL = 12'h060;
localparam logic [APB_ADDR_W-1:0] REG_SCRUB_RATE = 12'h064;
localparam logic [APB_ADDR_W-1:0] REG_INT_STATUS = 12'h070;
localparam logic [APB_ADDR_W-1:0] REG_INT_ENABLE = 12'h074;

localparam int unsigned CMD_BIT_MRW = 0;
localparam int unsigned CMD_BIT_RETRAIN = 1;
localparam int unsigned INT_INIT_DONE = 0;
localparam int unsigned INT_MRW_DONE = 1;

// One register of the regs written from the C header
typedef struct {
  logic [APB_ADDR_W-1:0] offset;
  logic [31:0]           reset;
  string                 access;
  logic [31:0]           writable;
  string                 name;
} ilo_reg_entry_t;

function automatic void load_reg_table(ref ilo_reg_entry_t regs[$]);
  string          path;
  int             fd;
  int             fields;
  ilo_reg_entry_t entry;
  if (!$value$plusargs("REGS_FILE=%s", path)) path = {"build/tb/", BUILD, "/regs.txt"};
  fd = $fopen(path, "r");
  if (fd == 0) begin
    tb_error($sformatf("cannot open the register regs %s", path));
    return;
  end
  forever begin
    int unsigned offset;
    fields = $fscanf(fd, "%h %h %s %h %s\n", offset, entry.reset, entry.access, entry.writable, entry.name);
    if (fields != 5) break;
    entry.offset = APB_ADDR_W'(offset);
    regs.push_back(entry);
  end
  $fclose(fd);
  if (regs.size() == 0) tb_error($sformatf("no register in %s", path));
endfunction

function automatic int find_reg(ilo_reg_entry_t regs[$], logic [APB_ADDR_W-1:0] offset);
  foreach (regs[i]) if (regs[i].offset == offset) return i;
  return -1;
endfunction

// Every register of the header: reset value from the first cycles after
// reset, access type, and PSLVERR everywhere else in the map
task automatic test_reg_header();
  ilo_reg_entry_t regs[$];
  logic [31:0]    value;
  logic [31:0]    pattern;
  bit             slverr;
  int unsigned    unmapped = 0;
  int unsigned    checked[string];

  load_reg_table(regs);
  foreach (regs[i]) begin
    apb.read(regs[i].offset, value, slverr);
    // STATUS shows its reset value once the channels report idle
    if (regs[i].name == "STATUS") begin
      for (int n = 0; n < 32 && value !== regs[i].reset && !value[STATUS_INIT_DONE]; n++)
        apb.read(regs[i].offset, value, slverr);
    end
    require(!slverr, $sformatf("%s readable", regs[i].name));
    if (value !== regs[i].reset)
      tb_error($sformatf("%s at 0x%03h resets to 0x%08h, header says 0x%08h", regs[i].name, regs[i].offset, value,
                         regs[i].reset));
    requirements++;
  end
  wait_init();

  // The two low address bits are ignored
  for (int unsigned low = 1; low < 4; low++) begin
    apb.read_ok(REG_ID | APB_ADDR_W'(low), value);
    require(value == 32'h494C_4F48, "ID read at an unaligned address");
  end

  // Unmapped addresses refuse reads and writes
  for (int unsigned offset = 0; offset < (1 << APB_ADDR_W); offset += 4) begin
    if (find_reg(regs, APB_ADDR_W'(offset)) >= 0) continue;
    apb.read(APB_ADDR_W'(offset), value, slverr);
    if (!slverr) tb_error($sformatf("read of unmapped 0x%03h answered without PSLVERR", offset));
    apb.write(APB_ADDR_W'(offset), rng.next32(), slverr);
    if (!slverr) tb_error($sformatf("write to unmapped 0x%03h answered without PSLVERR", offset));
    unmapped++;
  end
  $display("%0d registers in the header table, %0d unmapped words checked", regs.size(), unmapped);
  require(unmapped == (1 << APB_ADDR_W) / 4 - regs.size(), "every unmapped word checked");

  // Read-only, plain read-write, clear-on-write and write-one-to-clear while enabled
  foreach (regs[i]) begin
    ilo_reg_entry_t r = regs[i];
    logic [31:0]    old_value;
    apb.read_ok(r.offset, old_value);
    case (r.access)
      "RO": begin
        apb.write(r.offset, ~old_value, slverr);
        require(slverr, $sformatf("write to RO %s answers PSLVERR", r.name));
        apb.read_ok(r.offset, value);
        if (r.name != "STATUS") require(value == old_value, $sformatf("RO %s unchanged by a write", r.name));
      end
      "RW": begin
        // CTRL has rules of its own and is checked below
        if (r.name == "CTRL") continue;
        pattern = rng.next32();
        apb.write_ok(r.offset, pattern);
        apb.read_ok(r.offset, value);
        if (value != (pattern & r.writable))
          tb_error($sformatf("RW %s: wrote 0x%08h, read 0x%08h, writable bits 0x%08h", r.name, pattern, value,
                             r.writable));
        requirements++;
        apb.write_ok(r.offset, r.reset);
      end
      "WC": begin
        apb.write_ok(r.offset, 32'hFFFF_FFFF);
        apb.read_ok(r.offset, value);
        require(value == 0, $sformatf("WC %s reads zero after a write", r.name));
      end
      "W1C": begin
        apb.write_ok(r.offset, 32'h0);
        apb.read_ok(r.offset, value);
        require(value == old_value, $sformatf("W1C %s keeps its bits on a write of zeros", r.name));
        apb.write_ok(r.offset, r.writable);
        apb.read_ok(r.offset, value);
        require((value & r.writable) == 0, $sformatf("W1C %s clears on a write of ones", r.name));
      end
      "W1S": begin
        apb.write_ok(r.offset, 32'h0);
        apb.read_ok(r.offset, value);
        require(value == 0, $sformatf("W1S %s unchanged by a write of zeros", r.name));
      end
      "RWL": begin
        apb.write(r.offset, ~old_value, slverr);
        require(slverr, $sformatf("RWL %s refused while enabled", r.name));
        apb.read_ok(r.offset, value);
        require(value == old_value, $sformatf("RWL %s unchanged after the refused write", r.name));
      end
      "RWA": begin
        // DEAD_PIN: THRESHOLD alone through its byte lane, then a mark set
        // and cleared; the mark fields read zero while no pin is marked
        logic [31:0] mark = {8'd5, 7'd0, 1'b1, 7'd0, 1'b1, 2'd0, 6'(rng.range(0, 35))};
        if (r.name.substr(r.name.len() - 8, r.name.len() - 1) != "DEAD_PIN") begin
          tb_error($sformatf("no RWA check for %s", r.name));
          continue;
        end
        apb.write_strb(r.offset, 32'h0500_0000, 4'b1000, slverr);
        apb.read_ok(r.offset, value);
        require(!slverr && value == 32'h0500_0000, $sformatf("%s THRESHOLD written alone", r.name));
        apb.write_ok(r.offset, mark);
        apb.read_ok(r.offset, value);
        require(value == mark, $sformatf("%s shows the mark software set", r.name));
        apb.write_ok(r.offset, mark & ~32'h0001_0000);
        apb.read_ok(r.offset, value);
        require(value == 32'h0500_0000, $sformatf("%s mark cleared, PIN and LEVEL read zero", r.name));
        apb.write_ok(r.offset, r.reset);
      end
      default: tb_error($sformatf("unknown access %s of %s in the header table", r.access, r.name));
    endcase
    checked[r.access]++;
  end

  // Byte strobes: lanes with a low strobe keep their value
  begin
    int idx = find_reg(regs, REG_SCHED1);
    apb.write_strb(REG_SCHED1, 32'hFFFF_FFFF, 4'b0001, slverr);
    require(!slverr, "SCHED1 byte write accepted");
    apb.read_ok(REG_SCHED1, value);
    require(idx >= 0 && value == ((regs[idx].reset & 32'hFFFF_FF00) | (32'h0000_00FF & regs[idx].writable)),
            "SCHED1 byte write changes byte 0 only");
    apb.write_ok(REG_SCHED1, regs[idx].reset);
  end

  // CTRL: REF_POSTPONE clamps, ALERT_FATAL and REF_ENABLE change while enabled
  apb.write_ok(REG_CTRL, ctrl_word(1'b1, 1'b0, 0));
  apb.read_ok(REG_CTRL, value);
  require(value[7:4] == 1, "CTRL.REF_POSTPONE of 0 stored as 1");
  apb.write_ok(REG_CTRL, ctrl_word(1'b1, 1'b0, 15));
  apb.read_ok(REG_CTRL, value);
  require(value[7:4] == 8, "CTRL.REF_POSTPONE above 8 stored as 8");
  apb.write_ok(REG_CTRL, (ctrl_word(1'b1, 1'b0, 8) & ~32'hF00) | 32'h300);
  apb.read_ok(REG_CTRL, value);
  require(value == 32'h0000_0383, "CTRL.ALERT_FATAL written while enabled");
  apb.write_ok(REG_CTRL, 32'h0000_0883);

  // Locked registers while quiesced, with refresh off so that no command
  // issues under the test patterns
  apb.write_ok(REG_CTRL, 32'h0000_0880);
  wait_status(STATUS_QUIESCED, 1'b1, 20000);
  foreach (regs[i]) begin
    ilo_reg_entry_t r = regs[i];
    if (r.access != "RWL") continue;
    pattern = rng.next32();
    write_quiesced(r.offset, pattern);
    apb.read_ok(r.offset, value);
    if (value != (pattern & r.writable))
      tb_error($sformatf("RWL %s: wrote 0x%08h while quiesced, read 0x%08h, writable bits 0x%08h", r.name, pattern,
                         value, r.writable));
    requirements++;
    write_quiesced(r.offset, r.reset);
    apb.read_ok(r.offset, value);
    require(value == r.reset, $sformatf("RWL %s restored", r.name));
  end

  // A single mode-register write through CMD, on every PC of the build
  begin
    mr_data_t mr_value = mr_data_t'(rng.range(1, 255));
    int unsigned waited = 0;
    write_quiesced(REG_MRW_ARG, {14'd0, 2'((1 << NUM_PC) - 1), mr_value, 4'd0, 4'd5});
    apb.write_ok(REG_INT_STATUS, 32'h1F);
    apb.write_ok(REG_CMD, 32'h1 << CMD_BIT_MRW);
    do begin
      apb.read_ok(REG_CMD, value);
      waited++;
    end while (value[CMD_BIT_MRW] && waited < 2000);
    require(!value[CMD_BIT_MRW], "CMD.MRW clears when the write is done");
    require(u_stack0.mode_register(5) == mr_value, "mode register 5 of PC 0 written through CMD.MRW");
    if (NUM_PC > 1) require(u_stack1.mode_register(5) == mr_value, "mode register 5 of PC 1 written through CMD.MRW");
    apb.read_ok(REG_INT_STATUS, value);
    require(value[INT_MRW_DONE], "INT_STATUS.MRW_DONE set");
    apb.write_ok(REG_INT_STATUS, 32'h1 << INT_MRW_DONE);
    write_quiesced(REG_MRW_ARG, {14'd0, 2'((1 << NUM_PC) - 1), 8'd0, 4'd0, 4'd0});
  end

  apb.write_ok(REG_CTRL, 32'h0000_0883);
  foreach (checked[kind]) $display("%s registers checked: %0d", kind, checked[kind]);
  cov_reg_header: cover (checked.num() == 7 && tb_errors == 0);

  // The channel still works with every register back at its reset value
  for (int p = 0; p < NUM_PC; p++) push_random(p, 200, default_shape());
  wait_idle();
endtask

// Error-log offsets not named by the other test files
localparam logic [APB_ADDR_W-1:0] REG_CNT_WPE_REPLAY = 12'h00C;
localparam logic [APB_ADDR_W-1:0] REG_CNT_ALERT = 12'h010;
localparam logic [APB_ADDR_W-1:0] REG_CNT_SCRUB_CORRECTED = 12'h018;
localparam logic [APB_ADDR_W-1:0] REG_CNT_FATAL = 12'h020;
localparam logic [APB_ADDR_W-1:0] REG_SCRUB_POS = 12'h024;
localparam logic [APB_ADDR_W-1:0] REG_FIRST_UE_SYM0 = 12'h044;
localparam logic [APB_ADDR_W-1:0] REG_PC_INT_STATUS = 12'h050;
localparam logic [APB_ADDR_W-1:0] REG_PC_INT_ENABLE = 12'h054;

// Counters in register order, and the PC_INT_STATUS bit of each
localparam int unsigned NUM_COUNTERS = 10;
localparam int unsigned CNT_CORRECTED = 0;
localparam int unsigned CNT_UNCORRECTABLE = 1;
localparam int unsigned CNT_LINK_RETRY = 2;
localparam int unsigned CNT_WPE_REPLAY = 3;
localparam int unsigned CNT_ALERT = 4;
localparam int unsigned CNT_LINK_EXHAUSTED = 5;
localparam int unsigned CNT_SCRUB_CORRECTED = 6;
localparam int unsigned CNT_MERGE_UNCORRECTABLE = 7;
localparam int unsigned CNT_FATAL = 8;
localparam int unsigned CNT_WPE_EXHAUSTED = 9;
localparam int unsigned PC_INT_ERROR_UNHANDLED = 9;
localparam int unsigned PC_INT_WPE_EXHAUSTED = 10;
localparam int unsigned PC_INT_BITS = 12;
localparam logic [APB_ADDR_W-1:0] REG_FIRST_ALERT = 12'h05C;

typedef int unsigned ilo_counts_t[NUM_COUNTERS];

localparam string COUNTER_NAME[NUM_COUNTERS] = '{
    "CNT_CORRECTED", "CNT_UNCORRECTABLE", "CNT_LINK_RETRY", "CNT_WPE_REPLAY", "CNT_ALERT",
    "CNT_LINK_EXHAUSTED", "CNT_SCRUB_CORRECTED", "CNT_MERGE_UNCORRECTABLE", "CNT_FATAL", "CNT_WPE_EXHAUSTED"};
localparam logic [APB_ADDR_W-1:0] COUNTER_OFFSET[NUM_COUNTERS] = '{
    12'h000, 12'h004, 12'h008, 12'h00C, 12'h010, 12'h014, 12'h018, 12'h01C, 12'h020, 12'h028};

// PC_INT_STATUS bit of each counter
function automatic logic [PC_INT_BITS-1:0] counter_bit(int unsigned counter);
  return counter == CNT_WPE_EXHAUSTED ? PC_INT_BITS'(1) << PC_INT_WPE_EXHAUSTED : PC_INT_BITS'(1) << counter;
endfunction

// Stack access by PC
function automatic dram_addr_t stack_map(int unsigned pc, longint unsigned line);
  return pc == 0 ? u_stack0.map_line(line_addr_t'(line), 1'b0) : u_stack1.map_line(line_addr_t'(line), 1'b0);
endfunction

function automatic bit stack_peek(int unsigned pc, longint unsigned line, output line_data_t data,
                                  output check_t check);
  dram_addr_t where = stack_map(pc, line);
  if (pc == 0) return u_stack0.peek(where, data, check);
  return u_stack1.peek(where, data, check);
endfunction

function automatic void stack_cell_error(int unsigned pc, longint unsigned line, int codeword, int symbol,
                                         symbol_t flip);
  dram_addr_t where = stack_map(pc, line);
  if (pc == 0) u_stack0.cell_error(where, codeword, symbol, flip);
  else u_stack1.cell_error(where, codeword, symbol, flip);
endfunction

function automatic void stack_cmd_parity(int unsigned pc, int slot, int kind);
  if (pc == 0) u_stack0.cmd_parity_error(slot, kind);
  else u_stack1.cmd_parity_error(slot, kind);
endfunction

function automatic void stack_write_parity(int unsigned pc);
  if (pc == 0) u_stack0.write_parity_error();
  else u_stack1.write_parity_error();
endfunction

function automatic int unsigned stack_count(int unsigned pc, string what);
  return pc == 0 ? u_stack0.injected(what) : u_stack1.injected(what);
endfunction

task automatic counters_read(int unsigned pc, output ilo_counts_t counts);
  logic [31:0] value;
  for (int i = 0; i < NUM_COUNTERS; i++) begin
    apb.read_ok(errlog_reg(pc, COUNTER_OFFSET[i]), value);
    counts[i] = value[15:0];
    if (value[31:16] != 0) tb_error($sformatf("PC%0d %s has bits above 15 set: 0x%08h", pc, COUNTER_NAME[i], value));
  end
endtask

task automatic counters_clear(int unsigned pc);
  for (int i = 0; i < NUM_COUNTERS; i++) apb.write_ok(errlog_reg(pc, COUNTER_OFFSET[i]), rng.next32());
  apb.write_ok(errlog_reg(pc, REG_FIRST_CE_ADDR), 32'h0);
  apb.write_ok(errlog_reg(pc, REG_FIRST_UE_ADDR), 32'h0);
  apb.write_ok(errlog_reg(pc, REG_FIRST_ALERT), 32'h0);
  apb.write_ok(errlog_reg(pc, REG_PC_INT_STATUS), 32'hFFF);
endtask

// Every counter against the expected counts; `either` marks counters that
// may also be one higher, where the specification leaves the count free
task automatic counters_check(int unsigned pc, ref ilo_counts_t expected, input string step,
                             input int unsigned either = 0);
  ilo_counts_t seen;
  counters_read(pc, seen);
  for (int i = 0; i < NUM_COUNTERS; i++) begin
    bit ok = seen[i] == expected[i] || (either[i] && seen[i] == expected[i] + 1);
    if (!ok)
      tb_error($sformatf("PC%0d after %s: %s is %0d, expected %0d", pc, step, COUNTER_NAME[i], seen[i], expected[i]));
    requirements++;
    if (either[i] && seen[i] == expected[i] + 1) expected[i]++;
  end
endtask

// irq_o is registered, so it follows a status or enable change a cycle later
task automatic irq_expect(bit level, string what);
  wait_cycles(3);
  require(irq === level, $sformatf("irq_o %0d %s", level, what));
endtask

// One event class: its status bits, irq_o masked, enabled, then cleared
task automatic interrupt_check(int unsigned pc, logic [PC_INT_BITS-1:0] expected, logic [PC_INT_BITS-1:0] optional,
                               string step);
  logic [31:0] value;
  apb.read_ok(errlog_reg(pc, REG_PC_INT_STATUS), value);
  if ((value[PC_INT_BITS-1:0] & ~optional) != expected || value[31:PC_INT_BITS] != 0)
    tb_error($sformatf("PC%0d after %s: PC_INT_STATUS 0x%03h, expected 0x%03h", pc, step, value, expected));
  requirements++;
  irq_expect(1'b0, {"with every enable clear after ", step});
  apb.read_ok(REG_INT_STATUS, value);
  require(value[16+pc] == 1'b0, "INT_STATUS.PC clear while the enables are clear");

  apb.write_ok(errlog_reg(pc, REG_PC_INT_ENABLE), 32'(~expected & ~optional));
  irq_expect(1'b0, {"with only other causes enabled after ", step});
  apb.write_ok(errlog_reg(pc, REG_PC_INT_ENABLE), 32'(expected));
  irq_expect(1'b1, {"once enabled after ", step});
  apb.read_ok(REG_INT_STATUS, value);
  require(value[16+pc] == 1'b1, "INT_STATUS.PC set for an enabled error status");

  apb.write_ok(errlog_reg(pc, REG_PC_INT_STATUS), 32'(expected | optional));
  irq_expect(1'b0, {"after the status was cleared after ", step});
  apb.read_ok(errlog_reg(pc, REG_PC_INT_STATUS), value);
  require(value[PC_INT_BITS-1:0] == 0, "PC_INT_STATUS clear after write one to clear");
  apb.write_ok(errlog_reg(pc, REG_PC_INT_ENABLE), 32'h0);
endtask

// Every error-log counter, the first-error captures and the interrupts
task automatic test_errlog();
  ilo_raw_word_t bad[$];
  logic [31:0]   value;

  load_uncorrectable(bad, NUM_PC);
  wait_init();

  // INT_STATUS.INIT_DONE through INT_ENABLE
  irq_expect(1'b0, "out of initialization with every enable clear");
  apb.read_ok(REG_INT_STATUS, value);
  require(value[INT_INIT_DONE], "INT_STATUS.INIT_DONE set by initialization");
  apb.write_ok(REG_INT_ENABLE, 32'h1 << INT_INIT_DONE);
  irq_expect(1'b1, "with INT_STATUS.INIT_DONE enabled");
  apb.write_ok(REG_INT_STATUS, 32'h1 << INT_INIT_DONE);
  irq_expect(1'b0, "after INT_STATUS.INIT_DONE was cleared");
  apb.write_ok(REG_INT_ENABLE, 32'h0);

  for (int p = 0; p < NUM_PC; p++) begin
    longint unsigned base = 64'h0400_0000 + 64'h1_0000 * rng.range(0, 255);
    longint unsigned addr[8];
    longint unsigned line[8];
    ilo_counts_t     expect_count = '{default: 0};
    int unsigned     ce_symbol;
    int unsigned     ce_check;
    ilo_axi_txn      rd;
    ilo_axi_txn      wr;

    // Eight lines in distinct banks and columns
    foreach (addr[i]) begin
      addr[i] = base + 64'h40 * (5 * i + 1);
      line[i] = sb[p].line_of(addr[i]);
    end
    begin
      longint unsigned list[$];
      foreach (addr[i]) list.push_back(addr[i]);
      write_lines(p, list);
    end
    counters_clear(p);
    counters_check(p, expect_count, "clearing");
    apb.read_ok(errlog_reg(p, REG_FIRST_CE_ADDR), value);
    require(value == 0, "FIRST_CE_ADDR clear");

    // Corrected read: one data symbol of codeword 0, one check symbol of codeword 1
    ce_symbol = rng.range(0, RS_K - 1);
    ce_check  = rng.range(0, RS_CHECK - 1);
    stack_cell_error(p, line[0], 0, ce_symbol, symbol_t'(rng.range(1, 255)));
    stack_cell_error(p, line[0], 1, RS_K + ce_check, symbol_t'(rng.range(1, 255)));
    rd = line_read(1, addr[0]);
    axi[p].push(rd);
    wait_idle();
    require(rd.slverr_beats == 0, "corrected read answers OKAY");
    expect_count[CNT_CORRECTED]++;
    counters_check(p, expect_count, "a corrected read");
    apb.read_ok(errlog_reg(p, REG_FIRST_CE_ADDR), value);
    require(value[31] && value[24:0] == 25'(line[0]), "FIRST_CE_ADDR holds the corrected line");
    apb.read_ok(errlog_reg(p, REG_FIRST_CE_SYM0), value);
    require(value == 32'h1 << ce_symbol, "FIRST_CE_SYM0 names the data symbol");
    apb.read_ok(errlog_reg(p, REG_FIRST_CE_SYM1), value);
    require(value == 32'h0, "FIRST_CE_SYM1 empty");
    apb.read_ok(errlog_reg(p, REG_FIRST_CE_SYMC), value);
    require(value == 32'h1 << (8 + ce_check), "FIRST_CE_SYMC names the check symbol of codeword 1");
    interrupt_check(p, 12'h1 << CNT_CORRECTED, 12'h0, "a corrected read");

    // A second corrected line leaves the capture alone until it is cleared
    ce_symbol = rng.range(0, RS_K - 1);
    stack_cell_error(p, line[1], 1, ce_symbol, symbol_t'(rng.range(1, 255)));
    axi[p].push(line_read(1, addr[1]));
    wait_idle();
    expect_count[CNT_CORRECTED]++;
    apb.read_ok(errlog_reg(p, REG_FIRST_CE_ADDR), value);
    require(value[24:0] == 25'(line[0]), "FIRST_CE_ADDR keeps the first line");
    apb.write_ok(errlog_reg(p, REG_FIRST_CE_ADDR), 32'h0);
    apb.read_ok(errlog_reg(p, REG_FIRST_CE_ADDR), value);
    require(value == 0, "a write clears FIRST_CE_ADDR");
    apb.read_ok(errlog_reg(p, REG_FIRST_CE_SYM0), value);
    require(value == 0, "a write to FIRST_CE_ADDR clears FIRST_CE_SYM0");
    apb.read_ok(errlog_reg(p, REG_FIRST_CE_SYMC), value);
    require(value == 0, "a write to FIRST_CE_ADDR clears FIRST_CE_SYMC");
    axi[p].push(line_read(1, addr[1]));
    wait_idle();
    expect_count[CNT_CORRECTED]++;
    apb.read_ok(errlog_reg(p, REG_FIRST_CE_ADDR), value);
    require(value[31] && value[24:0] == 25'(line[1]), "FIRST_CE_ADDR armed again captures the next line");
    apb.read_ok(errlog_reg(p, REG_FIRST_CE_SYM1), value);
    require(value == 32'h1 << ce_symbol, "FIRST_CE_SYM1 names the data symbol of codeword 1");
    counters_check(p, expect_count, "two more corrected reads");
    apb.write_ok(errlog_reg(p, REG_PC_INT_STATUS), 32'hFFF);

    // Uncorrectable read
    stack_poke(p, line_addr_t'(line[2]), bad[p].data, bad[p].check);
    sb[p].poison_line(line[2]);
    rd = line_read(2, addr[2]);
    axi[p].push(rd);
    wait_idle();
    require(rd.slverr_beats == 1, "uncorrectable read answers SLVERR");
    expect_count[CNT_UNCORRECTABLE]++;
    counters_check(p, expect_count, "an uncorrectable read");
    apb.read_ok(errlog_reg(p, REG_FIRST_UE_ADDR), value);
    require(value[31] && value[24:0] == 25'(line[2]), "FIRST_UE_ADDR holds the uncorrectable line");
    apb.read_ok(errlog_reg(p, REG_FIRST_UE_SYM0), value);
    require(value == 0, "FIRST_UE_SYM0 reads zero for an uncorrectable line");
    interrupt_check(p, 12'h1 << CNT_UNCORRECTABLE, 12'h0, "an uncorrectable read");

    // One link retry
    inject_link(p, 1);
    axi[p].push(line_read(3, addr[3]));
    wait_idle();
    expect_count[CNT_LINK_RETRY]++;
    counters_check(p, expect_count, "a link retry");
    interrupt_check(p, 12'h1 << CNT_LINK_RETRY, 12'h0, "a link retry");

    // Four link failures: three retries, the fourth copy corrected by ECC
    for (int f = 0; f < 4; f++) inject_link(p, 1);
    rd = line_read(3, addr[4]);
    axi[p].push(rd);
    wait_idle();
    require(rd.slverr_beats == 0, "fourth copy with one symbol per codeword answers OKAY");
    expect_count[CNT_LINK_RETRY] += 3;
    expect_count[CNT_LINK_EXHAUSTED]++;
    expect_count[CNT_CORRECTED]++;
    counters_check(p, expect_count, "an exhausted link retry");
    interrupt_check(p, (12'h1 << CNT_LINK_RETRY) | (12'h1 << CNT_LINK_EXHAUSTED) | (12'h1 << CNT_CORRECTED), 12'h0,
                    "an exhausted link retry");

    // Write-parity error on one write, resent once
    stack_write_parity(p);
    axi[p].push(line_write(4, addr[5]));
    wait_idle();
    wait_cycles(100);
    require(stack_count(p, "write_parity") == 1, "write-parity error injected");
    expect_count[CNT_WPE_REPLAY]++;
    counters_check(p, expect_count, "a write-parity error");
    interrupt_check(p, 12'h1 << CNT_WPE_REPLAY, 12'h0, "a write-parity error");
    axi[p].push(line_read(5, addr[5]));
    wait_idle();

    // Command-parity alert on a read
    stack_cmd_parity(p, SLOT_COL, CMD_RD);
    axi[p].push(line_read(6, addr[6]));
    wait_idle();
    wait_cycles(100);
    require(stack_count(p, "cmd_parity") == 1, "command-parity error injected");
    expect_count[CNT_ALERT]++;
    counters_check(p, expect_count, "an alert");
    begin
      dram_addr_t where = stack_map(p, line[6]);
      apb.read_ok(errlog_reg(p, REG_FIRST_ALERT), value);
      require(value == {1'b1, 1'b0, 2'(SLOT_COL), 2'b0, 2'(where.bank.sid), 2'(where.bank.bg), 2'(where.bank.ba),
                        4'(where.col), 1'b0, 15'd0},
              "FIRST_ALERT holds slot, bank and column of the failing read, row zero");
    end
    interrupt_check(p, 12'h1 << CNT_ALERT, 12'h0, "an alert");

    // Partial write to the poisoned line: its merge read is uncorrectable
    wr = line_write(7, addr[2]);
    wr.strb[0] = {32'h0, 32'hFFFF_FFFF};
    axi[p].push(wr);
    wait_idle();
    wait_cycles(100);
    expect_count[CNT_MERGE_UNCORRECTABLE]++;
    counters_check(p, expect_count, "an uncorrectable merge read");
    interrupt_check(p, 12'h1 << CNT_MERGE_UNCORRECTABLE, 12'h0, "an uncorrectable merge read");

    // Four write-parity errors on one write: three resends, the fourth error
    // counts as exhausted and the write stays as stored, one symbol off
    for (int f = 0; f < 4; f++) stack_write_parity(p);
    axi[p].push(line_write(8, addr[7]));
    wait_idle();
    wait_cycles(200);
    expect_count[CNT_WPE_REPLAY] += 3;
    expect_count[CNT_WPE_EXHAUSTED]++;
    counters_check(p, expect_count, "an exhausted write-parity resend");
    interrupt_check(p, (12'h1 << CNT_WPE_REPLAY) | (12'h1 << PC_INT_WPE_EXHAUSTED), 12'h0,
                    "an exhausted write-parity resend");
    rd = line_read(9, addr[7]);
    axi[p].push(rd);
    wait_idle();
    require(rd.slverr_beats == 0, "the write stored with a parity error reads back corrected");
    expect_count[CNT_CORRECTED]++;
    counters_check(p, expect_count, "reading the exhausted write");
    apb.write_ok(errlog_reg(p, REG_PC_INT_STATUS), 32'hFFF);

    // Counters clear on any write
    apb.write_ok(errlog_reg(p, COUNTER_OFFSET[CNT_LINK_RETRY]), 32'h0);
    expect_count[CNT_LINK_RETRY] = 0;
    counters_check(p, expect_count, "a write to CNT_LINK_RETRY");
  end

  // Two alerts in a row (a refresh, then its clearing write) with
  // CTRL.ALERT_FATAL of 2 make every PC fatal
  apb.write_ok(REG_CTRL, (32'h0000_0883 & ~32'hF00) | 32'h200);
  for (int p = 0; p < NUM_PC; p++) begin
    counters_clear(p);
    stack_cmd_parity(p, SLOT_MNT, CMD_REFPB);
    stack_cmd_parity(p, SLOT_MNT, CMD_MRW);
  end
  begin
    int unsigned waited = 0;
    do begin
      wait_cycles(50);
      apb.read_ok(REG_STATUS, value);
      waited += 50;
    end while (value[9:8] != 2'((1 << NUM_PC) - 1) && waited < 4000);
    require(value[9:8] == 2'((1 << NUM_PC) - 1), "STATUS.FATAL set on every PC after two alerts in a row");
  end
  for (int p = 0; p < NUM_PC; p++) begin
    ilo_counts_t expect_count = '{default: 0};
    expect_count[CNT_ALERT] = 2;
    expect_count[CNT_FATAL] = 1;
    counters_check(p, expect_count, "two alerts in a row");
    interrupt_check(p, (12'h1 << CNT_ALERT) | (12'h1 << CNT_FATAL), 12'h1 << PC_INT_ERROR_UNHANDLED, "the fatal state");
  end

  // Only a reset leaves the fatal state, and it clears the log
  set_reset(1'b0);
  stack_listen(1'b0);
  for (int p = 0; p < NUM_PC; p++) sb[p].controller_reset();
  wait_cycles(8);
  stack_listen(1'b1);
  set_reset(1'b1);
  wait_init();
  apb.read_ok(REG_STATUS, value);
  require(value[9:8] == 0, "STATUS.FATAL clear after reset");
  for (int p = 0; p < NUM_PC; p++) begin
    ilo_counts_t zero = '{default: 0};
    counters_check(p, zero, "the reset");
    push_random(p, 100, default_shape());
  end
  wait_idle();
  cov_errlog: cover (tb_errors == 0);
endtask

// PHY training and read-data alignment

localparam int unsigned STATUS_TRAIN_BUSY = 3;
localparam int unsigned STATUS_TRAIN_TIMEOUT = 4;
localparam int unsigned STATUS_ALIGN_FAIL = 5;
localparam int unsigned INT_TRAIN_DONE = 2;
localparam int unsigned INT_TRAIN_TIMEOUT = 3;
localparam int unsigned INT_ALIGN_FAIL = 4;

task automatic wait_train_request(int unsigned limit);
  for (int unsigned n = 0; n < limit && phy_train_req !== 1'b1; n++) @(posedge clk);
  if (phy_train_req !== 1'b1) tb_error($sformatf("no training request within %0d cycles", limit));
endtask

// CTRL.ENABLE alone, the other fields kept
task automatic ctrl_enable(bit on);
  logic [31:0] value;
  apb.read_ok(REG_CTRL, value);
  value[0] = on;
  apb.write_ok(REG_CTRL, value);
endtask

// Quiesce, request a retraining and wait for CMD.RETRAIN to clear
task automatic retrain(int unsigned limit, output int unsigned took);
  logic [31:0]     value;
  longint unsigned start;
  ctrl_enable(1'b0);
  write_quiesced(REG_CMD, 32'h1 << CMD_BIT_RETRAIN);
  start = cycle;
  do begin
    wait_cycles(16);
    apb.read_ok(REG_CMD, value);
  end while (value[CMD_BIT_RETRAIN] && cycle - start < limit);
  took = int'(cycle - start);
  if (value[CMD_BIT_RETRAIN]) tb_error($sformatf("CMD.RETRAIN still set %0d cycles after the request", limit));
endtask

// Reads and writes over a few hot lines, checked by the scoreboard
task automatic check_traffic(int unsigned count);
  ilo_traffic_t shape = default_shape();
  shape.hot_pct   = 70;
  shape.hot_lines = 32;
  shape.read_pct  = 60;
  for (int p = 0; p < NUM_PC; p++) push_random(p, count, shape);
  wait_idle();
endtask

// Every PC: no read went through link retries since the log was cleared
task automatic no_link_retries(string when);
  logic [31:0] value;
  for (int p = 0; p < NUM_PC; p++) begin
    apb.read_ok(errlog_reg(p, REG_CNT_LINK_RETRY), value);
    require(value == 0, $sformatf("PC%0d: no link retry %s", p, when));
    apb.read_ok(errlog_reg(p, REG_CNT_UNCORRECTABLE), value);
    require(value == 0, $sformatf("PC%0d: no uncorrectable read %s", p, when));
  end
endtask

task automatic train_result(int delay, string what);
  logic [31:0] value;
  apb.read_ok(REG_PHY_RD_DELAY, value);
  require(value == 32'(delay), $sformatf("PHY_RD_DELAY %0d %s", delay, what));
  apb.read_ok(REG_STATUS, value);
  require(!value[STATUS_ALIGN_FAIL] && !value[STATUS_TRAIN_TIMEOUT] && !value[STATUS_TRAIN_BUSY],
          $sformatf("STATUS shows a clean retraining %s", what));
  apb.read_ok(REG_INT_STATUS, value);
  require(value[INT_TRAIN_DONE] && !value[INT_TRAIN_TIMEOUT] && !value[INT_ALIGN_FAIL],
          $sformatf("INT_STATUS.TRAIN_DONE alone %s", what));
  apb.write_ok(REG_INT_STATUS, 32'h1F);
endtask

// Alignment finds every PHY read delay of the stack, 0 to 7 in random order
task automatic test_train_align();
  int          order[8] = '{0, 1, 2, 3, 4, 5, 6, 7};
  int unsigned took;
  wait_init();
  order.shuffle();
  foreach (order[i]) begin
    int unsigned requests = train_requests;
    train_cmds     = 0;
    train_rd_delay = order[i];
    for (int p = 0; p < NUM_PC; p++) counters_clear(p);
    apb.write_ok(REG_INT_STATUS, 32'h1F);
    retrain(4000, took);
    $display("retraining to PHY read delay %0d took %0d cycles", order[i], took);
    require(train_requests == requests + 1, "one training request per retraining");
    cov_train_align: cover (train_requests == requests + 1);
    require(train_cmds == 0, "no command on the PHY while the training request is high");
    train_result(order[i], $sformatf("after training to delay %0d", order[i]));
    ctrl_enable(1'b1);
    check_traffic(60);
    no_link_retries($sformatf("at PHY read delay %0d", order[i]));
  end
endtask

// Retraining requested as soon as the reads of a busy channel have drained,
// with new traffic queued at once behind it: no read data may land on a tag
// of the other delay (design review finding 8)
task automatic test_train_traffic();
  ilo_traffic_t shape = default_shape();
  int           delay = 0;
  shape.read_pct = 80;
  shape.max_len  = 7;
  wait_init();
  for (int round = 0; round < 4; round++) begin
    int          old_delay = delay;
    int unsigned tries = 0;
    bit          slverr = 1;
    logic [31:0] value;
    delay = rng.range(0, 7);
    for (int p = 0; p < NUM_PC; p++) begin
      counters_clear(p);
      feed_shape[p] = shape;
      feed_on[p]    = 1;
    end
    wait_cycles(rng.range(200, 600));
    for (int p = 0; p < NUM_PC; p++) feed_on[p] = 0;
    train_rd_delay = delay;
    train_cmds     = 0;
    apb.write_ok(REG_INT_STATUS, 32'h1F);

    // The request goes in as soon as the block takes it, then traffic is
    // queued at once behind the retraining
    ctrl_enable(1'b0);
    while (slverr && tries < 4000) begin
      apb.write(REG_CMD, 32'h1 << CMD_BIT_RETRAIN, slverr);
      tries++;
    end
    require(!slverr, "retraining request taken once the channel is quiet");
    ctrl_enable(1'b1);
    for (int p = 0; p < NUM_PC; p++) push_random(p, 40, shape);
    do begin
      wait_cycles(16);
      apb.read_ok(REG_CMD, value);
    end while (value[CMD_BIT_RETRAIN] && tries++ < 4000);
    $display("round %0d: delay %0d to %0d, last RD %0d cycles before the training request", round, old_delay,
             delay, train_rd_gap);
    require(train_rd_gap >= longint'(test_timing().rl) + old_delay + 2,
            "no read due when the training request rises");
    require(train_cmds == 0, "no command on the PHY while the training request is high");
    train_result(delay, $sformatf("in round %0d", round));
    wait_idle();
    check_traffic(40);
    no_link_retries($sformatf("in round %0d", round));
  end
  cov_train_traffic: cover (tb_errors == 0);
endtask

// A controller reset while the training request is high, and one during the
// alignment after the acknowledge; accesses wait from the first cycle after
task automatic test_train_reset();
  int unsigned took;
  wait_init();
  for (int p = 0; p < NUM_PC; p++) sb[p].model.track_reset = 1;
  for (int round = 0; round < 2; round++) begin
    ilo_axi_txn first[$];
    int unsigned acks = train_acks;
    logic [31:0] value;

    // Round 0 resets while the PHY holds back its acknowledge, round 1 a few
    // cycles after it; the delay stays 0 so that the stack and the reset
    // value of PHY_RD_DELAY agree
    train_rd_delay = 0;
    train_delay    = round == 0 ? 400 : 5;
    ctrl_enable(1'b0);
    write_quiesced(REG_CMD, 32'h1 << CMD_BIT_RETRAIN);
    if (round == 0) begin
      wait_train_request(5000);
      wait_cycles(rng.range(20, 300));
    end else begin
      wait_train_request(5000);
      for (int n = 0; n < 5000 && train_acks == acks; n++) @(posedge clk);
      wait_cycles(rng.range(1, 12));
    end
    $display("round %0d: reset %0d cycles after the training request rose", round, cycle - train_rise);
    set_reset(1'b0);
    #0.1;
    require(phy_train_req === 1'b0, "training request falls with rst_ni, before the next clock edge");
    stack_listen(1'b0);
    for (int p = 0; p < NUM_PC; p++) sb[p].controller_reset();
    wait_cycles(8);
    train_delay = 5;
    for (int p = 0; p < NUM_PC; p++) begin
      ilo_axi_txn burst[2];
      burst[0] = line_write(20, 64'h0008_0000 + 64'h40 * rng.range(0, 63));
      burst[1] = line_read(21, burst[0].ax.addr);
      foreach (burst[i]) begin
        axi[p].push(burst[i]);
        first.push_back(burst[i]);
      end
    end
    stack_listen(1'b1);
    set_reset(1'b1);
    wait_idle();
    foreach (first[i]) require(first[i].done, "access from the first cycle after reset performed");
    begin
      int unsigned done = 0;
      foreach (first[i]) done += first[i].done;
      cov_train_reset: cover (first.size() > 0 && done == first.size());
    end
    require(phy_train_req === 1'b0, "no training request after reset");
    apb.read_ok(REG_STATUS, value);
    require(!value[STATUS_TRAIN_BUSY], "STATUS.TRAIN_BUSY clear after reset");
    apb.read_ok(REG_PHY_RD_DELAY, value);
    require(value == 0, "PHY_RD_DELAY at its reset value");
    check_traffic(40);
  end

  // A retraining after the resets works
  train_rd_delay = rng.range(1, 7);
  for (int p = 0; p < NUM_PC; p++) counters_clear(p);
  apb.write_ok(REG_INT_STATUS, 32'h1F);
  retrain(4000, took);
  train_result(train_rd_delay, "after the resets");
  ctrl_enable(1'b1);
  check_traffic(60);
  no_link_retries("after the resets");
endtask

// The PHY never acknowledges: the request drops after the refresh budget of
// max(REF_POSTPONE - 1, 1) intervals and the time-out is reported
task automatic test_train_timeout();
  localparam int unsigned POSTPONE = 3;
  timing_cfg_t timing = test_timing();
  int unsigned budget = ((POSTPONE - 1) > 1 ? POSTPONE - 1 : 1) * timing.t_refi;
  int unsigned took;
  logic [31:0] value;

  apb.write_ok(REG_CTRL, ctrl_word(1'b1, 1'b0, POSTPONE));
  for (int p = 0; p < NUM_PC; p++) stack_setup(p, timing, POSTPONE);
  wait_init();
  check_traffic(40);

  train_ack_on   = 0;
  train_rd_delay = rng.range(1, 7);
  train_cmds     = 0;
  apb.write_ok(REG_INT_STATUS, 32'h1F);
  apb.write_ok(REG_CTRL, ctrl_word(1'b0, 1'b0, POSTPONE));
  write_quiesced(REG_CMD, 32'h1 << CMD_BIT_RETRAIN);
  wait_train_request(5000);
  while (phy_train_req === 1'b1 && cycle - train_rise < 2 * budget) @(posedge clk);
  // The watch records the fall at the edge the loop wakes on
  wait_cycles(1);
  $display("training request high for %0d cycles, budget %0d",
           phy_train_req === 1'b1 ? cycle - train_rise : train_fall - train_rise, budget);
  require(phy_train_req === 1'b0, "training request dropped without an acknowledge");
  require(phy_train_req === 1'b0 && train_fall - train_rise == budget,
          "training request high for exactly the refresh budget");
  require(train_cmds == 0, "no command on the PHY while the training request is high");
  wait_cycles(50);
  apb.read_ok(REG_CMD, value);
  require(!value[CMD_BIT_RETRAIN], "CMD.RETRAIN clear after the time-out");
  apb.read_ok(REG_STATUS, value);
  require(value[STATUS_TRAIN_TIMEOUT], "STATUS.TRAIN_TIMEOUT set");
  apb.read_ok(REG_INT_STATUS, value);
  require(value[INT_TRAIN_TIMEOUT] && value[INT_TRAIN_DONE], "INT_STATUS.TRAIN_TIMEOUT and TRAIN_DONE set");
  apb.read_ok(REG_PHY_RD_DELAY, value);
  require(value == 0, "PHY_RD_DELAY unchanged after the time-out");

  // The PHY kept its delay, so traffic still runs at delay 0
  apb.write_ok(REG_CTRL, ctrl_word(1'b1, 1'b0, POSTPONE));
  for (int p = 0; p < NUM_PC; p++) counters_clear(p);
  check_traffic(40);
  no_link_retries("after the time-out");

  // The next retraining clears the time-out status
  train_ack_on   = 1;
  train_rd_delay = rng.range(1, 7);
  apb.write_ok(REG_INT_STATUS, 32'h1F);
  apb.write_ok(REG_CTRL, ctrl_word(1'b0, 1'b0, POSTPONE));
  write_quiesced(REG_CMD, 32'h1 << CMD_BIT_RETRAIN);
  wait_train_request(5000);
  apb.read_ok(REG_STATUS, value);
  require(!value[STATUS_TRAIN_TIMEOUT], "STATUS.TRAIN_TIMEOUT cleared by the next request");
  cov_train_timeout: cover (!value[STATUS_TRAIN_TIMEOUT] && tb_errors == 0);
  begin
    logic [31:0] cmd_value;
    do begin
      wait_cycles(16);
      apb.read_ok(REG_CMD, cmd_value);
    end while (cmd_value[CMD_BIT_RETRAIN] && cycle - train_rise < 4000);
  end
  train_result(train_rd_delay, "after the time-out and a good retraining");
  apb.write_ok(REG_CTRL, ctrl_word(1'b1, 1'b0, POSTPONE));
  check_traffic(40);

  // An acknowledge that stays high keeps the request from rising at all
  begin
    int unsigned     requests = train_requests;
    longint unsigned start;
    train_ack_stuck = 1;
    wait_cycles(4);
    apb.write_ok(REG_INT_STATUS, 32'h1F);
    apb.write_ok(REG_CTRL, ctrl_word(1'b0, 1'b0, POSTPONE));
    write_quiesced(REG_CMD, 32'h1 << CMD_BIT_RETRAIN);
    start = cycle;
    do begin
      wait_cycles(32);
      apb.read_ok(REG_CMD, value);
    end while (value[CMD_BIT_RETRAIN] && cycle - start < 20000);
    $display("retraining with the acknowledge stuck high ended after %0d cycles", cycle - start);
    require(!value[CMD_BIT_RETRAIN] && cycle - start >= 16384 && cycle - start <= 16384 + 600,
            "retraining abandoned after 16,384 cycles without a request");
    require(train_requests == requests, "no training request while the acknowledge is high");
    apb.read_ok(REG_STATUS, value);
    require(value[STATUS_TRAIN_TIMEOUT], "STATUS.TRAIN_TIMEOUT set without a request");
    apb.read_ok(REG_PHY_RD_DELAY, value);
    require(value == 32'(train_rd_delay), "PHY_RD_DELAY kept");
    train_ack_stuck = 0;
    apb.write_ok(REG_CTRL, ctrl_word(1'b1, 1'b0, POSTPONE));
    check_traffic(40);
  end
endtask

// Training starts only when no refresh is owed. The PHY takes most of the
// budget to acknowledge, so a request that went out with refreshes owed
// would leave the stack late.
task automatic test_train_refresh();
  localparam int unsigned POSTPONE = 2;
  timing_cfg_t  timing = test_timing();
  ilo_traffic_t shape = default_shape();
  int unsigned  took;
  int           worst = -100;

  apb.write_ok(REG_CTRL, ctrl_word(1'b1, 1'b0, POSTPONE));
  for (int p = 0; p < NUM_PC; p++) stack_setup(p, timing, POSTPONE);
  wait_init();
  shape.read_pct = 50;
  shape.hot_pct  = 10;
  for (int round = 0; round < 4; round++) begin
    bit all_bank = round % 2;
    for (int p = 0; p < NUM_PC; p++) begin
      feed_shape[p] = shape;
      feed_on[p]    = 1;
    end
    wait_cycles(rng.range(300, 1500));
    for (int p = 0; p < NUM_PC; p++) feed_on[p] = 0;
    train_delay    = timing.t_refi - 100;
    train_rd_delay = rng.range(0, 7);
    apb.write_ok(REG_INT_STATUS, 32'h1F);
    retrain(2 * timing.t_refi + 4000, took);
    $display("round %0d: worst stack refresh debt %0d at the training request, %0d cycles", round, train_debt,
             took);
    if (train_debt > worst) worst = train_debt;
    require(train_debt <= 1, "no refresh owed when the training request rises");
    train_result(train_rd_delay, $sformatf("in round %0d", round));
    // Alternate the refresh mode while quiesced
    write_quiesced(REG_CTRL, ctrl_word(1'b0, all_bank, POSTPONE));
    apb.write_ok(REG_CTRL, ctrl_word(1'b1, all_bank, POSTPONE));
  end
  train_delay = 5;
  for (int p = 0; p < NUM_PC; p++) begin
    require(stack_worst_lag(p) <= POSTPONE + 1, "stack refresh debt within the limit");
    require(p == 0 ? u_stack0.ref_accounting() : u_stack1.ref_accounting(), "refresh seen by the stack");
  end
  check_traffic(40);
  cov_train_refresh: cover (tb_errors == 0);
endtask

// Patrol scrubber

localparam int unsigned SCRUB_MIN_INTERVAL = 16;
localparam longint unsigned PC_LINES = 64'd1 << (ADDR_W - LINE_OFFSET_W);

// Column commands of every PC with the line they address, the row taken from
// the last ACT of the bank (no bank hashing)
typedef struct {
  longint unsigned cycle;
  cmd_e            cmd;
  longint unsigned line;
} ilo_line_cmd_t;

bit            line_log_on = 0;
ilo_line_cmd_t line_log[NUM_PC][$];
row_t          open_row[NUM_PC][int unsigned];

// Line address of a command from the address map of the interface specification
function automatic longint unsigned line_of_command(bank_addr_t bank, row_t row, col_t col);
  longint unsigned line = longint'(bank.bg) | (longint'(col) << 2) | (longint'(bank.ba) << 6);
  if (NUM_SID > 1) return line | (longint'(bank.sid) << 8) | (longint'(row) << 10);
  return line | (longint'(row) << 8);
endfunction

always @(posedge clk) begin : line_monitor
  for (int p = 0; p < NUM_PC; p++) begin
    phy_cmd_t act;
    phy_cmd_t col;
    act = phy_cmd[p][SLOT_ACT];
    col = phy_cmd[p][SLOT_COL];
    if (act.valid && act.cmd == CMD_ACT) open_row[p][int'(act.bank)] = act.row;
    if (line_log_on && col.valid && (col.cmd == CMD_RD || col.cmd == CMD_WR)) begin
      row_t row;
      row = open_row[p].exists(int'(col.bank)) ? open_row[p][int'(col.bank)] : '0;
      line_log[p].push_back('{cycle: cycle, cmd: col.cmd, line: line_of_command(col.bank, row, col.col)});
    end
  end
end

function automatic int unsigned logged(int unsigned pc, cmd_e kind, longint unsigned line);
  int unsigned count = 0;
  foreach (line_log[pc][i]) if (line_log[pc][i].cmd == kind && line_log[pc][i].line == line) count++;
  return count;
endfunction

task automatic scrub_setup(bit enable, int unsigned interval);
  apb.write_ok(REG_SCRUB_RATE, 32'(interval));
  apb.write_ok(REG_SCRUB_CTRL, 32'(enable));
endtask

// SCRUB_POS.LINE, and SCRUB_POS.VALID in `valid`
task automatic scrub_position(int unsigned pc, output longint unsigned line, output bit valid);
  logic [31:0] value;
  apb.read_ok(errlog_reg(pc, REG_SCRUB_POS), value);
  line  = longint'(value[24:0]);
  valid = value[31];
endtask

// Wait until the scrubber of every PC has taken line `last`
task automatic scrub_reach(longint unsigned last, int unsigned limit);
  longint unsigned start = cycle;
  for (int p = 0; p < NUM_PC; p++) begin
    longint unsigned pos;
    bit              valid;
    do begin
      wait_cycles(32);
      scrub_position(p, pos, valid);
    end while (!(valid && pos >= last) && cycle - start < limit);
    if (!(valid && pos >= last))
      tb_error($sformatf("PC%0d: scrubber at line %0d (valid %0d), not %0d, after %0d cycles", p, pos, valid, last,
                         limit));
  end
endtask

// Rate and walk: every line in turn, one request per INTERVAL on an idle
// channel, the position kept while stopped
task automatic test_scrub_walk();
  int unsigned intervals[3] = '{SCRUB_MIN_INTERVAL, rng.range(SCRUB_MIN_INTERVAL + 1, 63), rng.range(64, 127)};
  int unsigned before_stop = rng.range(40, 60) * SCRUB_MIN_INTERVAL;
  longint unsigned next_line[NUM_PC];
  wait_init();
  line_log_on = 1;
  foreach (next_line[p]) next_line[p] = 0;
  foreach (intervals[k]) begin
    int unsigned     interval = intervals[k];
    int unsigned     window = 150 * interval;
    longint unsigned start;
    // A pause from the seed, so that each window meets the refresh rotation elsewhere
    wait_cycles(rng.range(0, 400));
    for (int p = 0; p < NUM_PC; p++) line_log[p].delete();
    apb.write_ok(REG_SCRUB_RATE, 32'(interval));
    start = cycle;
    apb.write_ok(REG_SCRUB_CTRL, 32'h1);
    wait_cycles(window);
    apb.write_ok(REG_SCRUB_CTRL, 32'h0);
    wait_cycles(200);
    for (int p = 0; p < NUM_PC; p++) begin
      longint unsigned pos;
      bit              pos_valid;
      int unsigned     reads = 0;
      bit              in_order = 1;
      longint unsigned first_cycle = 0;
      longint unsigned lines[$];
      // The scheduler may put a read whose bank is refreshing behind the
      // next one, so the reads are checked as a set of consecutive lines
      foreach (line_log[p][i]) begin
        if (line_log[p][i].cmd != CMD_RD) continue;
        if (reads == 0) first_cycle = line_log[p][i].cycle;
        lines.push_back(line_log[p][i].line);
        reads++;
      end
      lines.sort();
      foreach (lines[i]) begin
        if (lines[i] != next_line[p] + i && in_order) begin
          tb_error($sformatf("PC%0d: scrub reads of the window hold line %0d where line %0d was next", p, lines[i],
                             next_line[p] + i));
          in_order = 0;
        end
      end
      next_line[p] += reads;
      scrub_position(p, pos, pos_valid);
      $display("PC%0d: interval %0d, %0d scrub reads in %0d cycles, first %0d cycles after the enable, SCRUB_POS %0d",
               p, interval, reads, window, first_cycle - start, pos);
      require(pos_valid, "SCRUB_POS.VALID set once a request was taken");
      require(in_order, "scrub reads walk consecutive lines, each once");
      require(logged(p, CMD_WR, 0) == 0 && commands_in_log(p, CMD_WR) == 0, "no write on a clean line");
      require(reads >= window / interval - 2 && reads <= window / interval + 1, "one scrub read per INTERVAL");
      require(first_cycle >= start + interval, "first scrub request INTERVAL cycles after the start");
      require(pos + 1 == next_line[p], "SCRUB_POS is the last line read");
      cov_scrub_walk: cover (reads >= window / interval - 2 && reads <= window / interval + 1 && in_order);
    end
  end

  // Stopped with CTRL.ENABLE clear, resumed with the next line
  for (int p = 0; p < NUM_PC; p++) line_log[p].delete();
  apb.write_ok(REG_SCRUB_RATE, 32'(SCRUB_MIN_INTERVAL));
  apb.write_ok(REG_SCRUB_CTRL, 32'h1);
  wait_cycles(before_stop);
  ctrl_enable(1'b0);
  wait_cycles(300);
  for (int p = 0; p < NUM_PC; p++) begin
    int unsigned reads = 0;
    foreach (line_log[p][i]) if (line_log[p][i].cmd == CMD_RD) reads++;
    line_log[p].delete();
    require(reads >= 36, "scrubbing before CTRL.ENABLE was cleared");
    next_line[p] += reads;
  end
  wait_cycles(40 * SCRUB_MIN_INTERVAL);
  for (int p = 0; p < NUM_PC; p++) require(commands_in_log(p, CMD_RD) == 0, "no scrub while CTRL.ENABLE is clear");
  ctrl_enable(1'b1);
  wait_cycles(20 * SCRUB_MIN_INTERVAL);
  apb.write_ok(REG_SCRUB_CTRL, 32'h0);
  wait_cycles(200);
  for (int p = 0; p < NUM_PC; p++) begin
    longint unsigned lowest = PC_LINES;
    foreach (line_log[p][i]) if (line_log[p][i].cmd == CMD_RD && line_log[p][i].line < lowest) lowest = line_log[p][i].line;
    require(lowest == next_line[p], "scrub resumes with the next line");
  end
  line_log_on = 0;
endtask

function automatic int unsigned commands_in_log(int unsigned pc, cmd_e kind);
  int unsigned count = 0;
  foreach (line_log[pc][i]) if (line_log[pc][i].cmd == kind) count++;
  return count;
endfunction

// Lines the scrubber meets: clean, one or two cell errors per codeword
// (written back corrected), uncorrectable (logged, not written)
task automatic test_scrub_correct();
  ilo_raw_word_t bad[$];
  load_uncorrectable(bad, NUM_PC);
  wait_init();
  for (int p = 0; p < NUM_PC; p++) begin
    longint unsigned lines[$];
    longint unsigned addr[$];
    for (int l = 8; l < 48; l++) begin
      lines.push_back(l);
      addr.push_back(64 * l);
    end
    write_lines(p, addr);
    counters_clear(p);
  end

  begin
    // Lines and symbols from the seed. The lines keep their order and at
    // least three lines apart, so that the first correction is one_error
    // even when a refresh holds one scrub read behind the next.
    longint unsigned one_error = rng.range(8, 14);
    longint unsigned two_errors = rng.range(18, 24);
    longint unsigned uncorrectable = rng.range(27, 30);
    longint unsigned check_error = rng.range(33, 47);
    longint unsigned unwritten = rng.range(50, 76);
    line_data_t      good_data[NUM_PC][longint unsigned];
    check_t          good_check[NUM_PC][longint unsigned];
    longint unsigned fixed[4] = '{one_error, two_errors, check_error, unwritten};
    int unsigned     ce_symbol = rng.range(0, RS_K - 1);
    int unsigned     pair_first = rng.range(0, RS_N - 1);
    int unsigned     pair_second = (pair_first + rng.range(1, RS_N - 1)) % RS_N;
    int unsigned     two_other = rng.range(0, RS_N - 1);
    int unsigned     check_cw = rng.range(0, 1);
    int unsigned     check_symbol = RS_K + rng.range(0, RS_CHECK - 1);
    int unsigned     unwritten_cw = rng.range(0, 1);
    int unsigned     unwritten_symbol = rng.range(0, RS_N - 1);

    $display("one error on line %0d, two per codeword on %0d, check symbol on %0d, unwritten %0d, uncorrectable %0d",
             one_error, two_errors, check_error, unwritten, uncorrectable);
    for (int p = 0; p < NUM_PC; p++) begin
      foreach (fixed[i]) void'(stack_peek(p, fixed[i], good_data[p][fixed[i]], good_check[p][fixed[i]]));
      stack_cell_error(p, one_error, 0, ce_symbol, symbol_t'(rng.range(1, 255)));
      stack_cell_error(p, two_errors, 1, pair_first, symbol_t'(rng.range(1, 255)));
      stack_cell_error(p, two_errors, 1, pair_second, symbol_t'(rng.range(1, 255)));
      stack_cell_error(p, two_errors, 0, two_other, symbol_t'(rng.range(1, 255)));
      stack_cell_error(p, check_error, check_cw, check_symbol, symbol_t'(rng.range(1, 255)));
      stack_cell_error(p, unwritten, unwritten_cw, unwritten_symbol, symbol_t'(rng.range(1, 255)));
      stack_poke(p, line_addr_t'(uncorrectable), bad[p].data, bad[p].check);
      sb[p].poison_line(uncorrectable);
    end

    line_log_on = 1;
    scrub_setup(1'b1, SCRUB_MIN_INTERVAL);
    scrub_reach(80, 80 * 64);
    scrub_setup(1'b0, SCRUB_MIN_INTERVAL);
    wait_cycles(200);
    line_log_on = 0;

    for (int p = 0; p < NUM_PC; p++) begin
      ilo_counts_t expect_count = '{default: 0};
      logic [31:0] value;
      int unsigned writes = commands_in_log(p, CMD_WR);
      $display("PC%0d: %0d scrub reads and %0d writes on lines 0 to 80", p, commands_in_log(p, CMD_RD), writes);
      foreach (fixed[i]) begin
        line_data_t data;
        check_t     check;
        void'(stack_peek(p, fixed[i], data, check));
        require(logged(p, CMD_WR, fixed[i]) == 1, $sformatf("one write-back of corrected line %0d", fixed[i]));
        require(data == good_data[p][fixed[i]] && check == good_check[p][fixed[i]],
                $sformatf("line %0d holds its corrected codeword after the scrub", fixed[i]));
      end
      require(writes == 4, "no write on a clean line");
      cov_scrub_correct: cover (writes == 4);
      require(logged(p, CMD_WR, uncorrectable) == 0, "no write on an uncorrectable line");
      begin
        line_data_t data;
        check_t     check;
        void'(stack_peek(p, uncorrectable, data, check));
        require(data == bad[p].data && check == bad[p].check, "the uncorrectable line keeps what the stack holds");
      end
      expect_count[CNT_SCRUB_CORRECTED] = 4;
      expect_count[CNT_UNCORRECTABLE]   = 1;
      counters_check(p, expect_count, "the scrub");
      apb.read_ok(errlog_reg(p, REG_FIRST_CE_ADDR), value);
      require(value[31] && value[24:0] == 25'(one_error), "FIRST_CE_ADDR holds the first scrub-corrected line");
      apb.read_ok(errlog_reg(p, REG_FIRST_CE_SYM0), value);
      require(value == 32'h1 << ce_symbol, "FIRST_CE_SYM0 names the corrected symbol");
      apb.read_ok(errlog_reg(p, REG_FIRST_UE_ADDR), value);
      require(value[31] && value[24:0] == 25'(uncorrectable), "FIRST_UE_ADDR holds the uncorrectable line");
      apb.read_ok(errlog_reg(p, REG_FIRST_UE_SYM0), value);
      require(value == 0, "FIRST_UE_SYM0 reads zero for an uncorrectable line");
      interrupt_check(p, (12'h1 << CNT_SCRUB_CORRECTED) | (12'h1 << CNT_UNCORRECTABLE), 12'h0, "the scrub");

      // Reads see the data and no longer need correcting
      foreach (fixed[i]) axi[p].push(line_read(1, 64 * fixed[i]));
      axi[p].push(line_read(2, 64 * uncorrectable));
      wait_idle();
      expect_count[CNT_UNCORRECTABLE]++;
      counters_check(p, expect_count, "reading the scrubbed lines");
    end
  end
endtask

// The scrub meets AXI writes to its line: the AXI data always wins
task automatic test_scrub_race();
  localparam int unsigned INTERVAL = 24;
  localparam int unsigned LINES = 400;
  int unsigned     races[NUM_PC];
  ilo_axi_txn      sent[NUM_PC][$];
  longint unsigned start;
  wait_init();

  // Full lines with a cell error each, so that every scrub writes back
  for (int p = 0; p < NUM_PC; p++) begin
    longint unsigned addr[$];
    for (int l = 0; l < LINES + 40; l++) addr.push_back(64 * l);
    write_lines(p, addr);
    for (int l = 0; l < LINES + 40; l++) stack_cell_error(p, l, rng.range(0, 1), rng.range(0, RS_N - 1), 8'h81);
    counters_clear(p);
    axi[p].set_shape(0, 10);
  end

  line_log_on = 1;
  for (int p = 0; p < NUM_PC; p++) line_log[p].delete();
  scrub_setup(1'b1, INTERVAL);
  start = cycle;

  // Full-line writes aimed at the lines the scrubber is about to take, so
  // that every RD on the PHY is a scrub read
  while (cycle - start < LINES * INTERVAL) begin
    for (int p = 0; p < NUM_PC; p++) begin
      longint unsigned pos;
      bit              valid;
      scrub_position(p, pos, valid);
      if (axi[p].aw_queue.size() < 2) begin
        ilo_axi_txn wr = line_write(axi_id_t'(rng.range(0, 15)), 64 * (pos + rng.range(0, 2)));
        axi[p].push(wr);
        sent[p].push_back(wr);
      end
    end
    wait_cycles(rng.range(8, 40));
  end
  wait_idle();
  scrub_setup(1'b0, INTERVAL);
  wait_cycles(200);
  line_log_on = 0;

  // Writes whose data arrived within 16 cycles of the scrub read of their line
  for (int p = 0; p < NUM_PC; p++) begin
    longint unsigned rd_cycle[longint unsigned];
    foreach (line_log[p][i]) begin
      if (line_log[p][i].cmd == CMD_RD && !rd_cycle.exists(line_log[p][i].line))
        rd_cycle[line_log[p][i].line] = line_log[p][i].cycle;
    end
    foreach (sent[p][i]) begin
      longint unsigned line = sb[p].line_of(sent[p][i].ax.addr);
      if (!rd_cycle.exists(line)) continue;
      if (sent[p][i].w_end + 16 >= rd_cycle[line] && sent[p][i].w_end <= rd_cycle[line] + 16) races[p]++;
    end
  end

  // Every line reads back as its last AXI write
  for (int p = 0; p < NUM_PC; p++) begin
    logic [31:0] value;
    for (int l = 0; l < LINES + 40; l++) axi[p].push(line_read(axi_id_t'(16 + l % 8), 64 * l));
    apb.read_ok(errlog_reg(p, REG_CNT_SCRUB_CORRECTED), value);
    $display("PC%0d: %0d AXI writes, %0d within 16 cycles of the scrub read of their line, %0d scrub write-backs", p,
             sent[p].size(), races[p], value);
    require(races[p] >= 5, "AXI writes meet scrubs of their line");
    require(value >= 20, "scrub write-backs among the AXI writes");
    cov_scrub_race: cover (races[p] >= 5 && value >= 20);
  end
  wait_idle();
endtask

// Queues kept full of AXI traffic never stop the scrubber
task automatic test_scrub_traffic();
  localparam int unsigned INTERVAL = 64;
  localparam int unsigned WINDOW = 12000;
  ilo_traffic_t    shape = default_shape();
  longint unsigned pos0[NUM_PC];
  longint unsigned pos1[NUM_PC];
  bit              valid0[NUM_PC];
  bit              valid1[NUM_PC];
  longint unsigned fixed = 0;
  line_data_t      good_data[NUM_PC];
  check_t          good_check[NUM_PC];
  wait_init();

  // A cell error on a line the traffic never touches, ahead of the scrubber
  fixed = rng.range(WINDOW / INTERVAL / 4, WINDOW / INTERVAL / 2);
  for (int p = 0; p < NUM_PC; p++) begin
    void'(stack_peek(p, fixed, good_data[p], good_check[p]));
    stack_cell_error(p, fixed, rng.range(0, 1), rng.range(0, RS_N - 1), symbol_t'(rng.range(1, 255)));
    counters_clear(p);
  end

  shape.hot_base    = 64'h0100_0000;
  shape.partial_pct = 40;
  shape.max_len     = 31;
  feed_depth        = 32;
  for (int p = 0; p < NUM_PC; p++) begin
    axi[p].set_shape(0, 0);
    axi[p].max_reads  = 128;
    axi[p].max_writes = 128;
    feed_shape[p]     = shape;
    feed_on[p]        = 1;
  end
  wait_cycles(1000);
  scrub_setup(1'b1, INTERVAL);
  for (int p = 0; p < NUM_PC; p++) scrub_position(p, pos0[p], valid0[p]);
  wait_cycles(WINDOW);
  for (int p = 0; p < NUM_PC; p++) scrub_position(p, pos1[p], valid1[p]);
  scrub_setup(1'b0, INTERVAL);
  for (int p = 0; p < NUM_PC; p++) feed_on[p] = 0;
  wait_idle();

  for (int p = 0; p < NUM_PC; p++) begin
    // Requests taken in the window, counted from line 0 if none was before it
    longint unsigned taken = !valid1[p] ? 0 : valid0[p] ? pos1[p] - pos0[p] : pos1[p] + 1;
    line_data_t      data;
    check_t          check;
    logic [31:0]     value;
    $display("PC%0d: %0d scrubs taken in %0d cycles under traffic at interval %0d (%0d on an idle channel)", p, taken,
             WINDOW, INTERVAL, WINDOW / INTERVAL);
    require(taken >= WINDOW / INTERVAL / 2, "AXI traffic does not stop the scrubber");
    cov_scrub_traffic: cover (taken >= WINDOW / INTERVAL / 2);
    void'(stack_peek(p, fixed, data, check));
    require(data == good_data[p] && check == good_check[p], "cell error ahead of the scrubber corrected under traffic");
    apb.read_ok(errlog_reg(p, REG_CNT_SCRUB_CORRECTED), value);
    require(value == 1, "one scrub write-back under traffic");
    require(sb[p].reads_done > 200 && sb[p].writes_done > 100, "traffic in both directions");
  end
endtask

// A pin dead on the link, marked through DEAD_PIN, plus a new cell error in
// another symbol on every fourth line, and one more cell error that comes
// while the scrub write-back of the line is on its way: the scrub corrects
// each line and writes it back with the parity of the marked pin, the
// write-back replaces the late error, and every line reads back right
localparam logic [APB_ADDR_W-1:0] REG_DEAD_PIN = 12'h058;

task automatic test_scrub_dead_pin();
  localparam int unsigned LINES = 64;
  int unsigned pin = rng.range(0, RS_N - 1);
  bit          level = rng.chance(50);
  bit          late_errors;
  int unsigned late_count = 0;
  ilo_stack_pkg::line_t expected[NUM_PC][int unsigned];
  wait_init();
  for (int p = 0; p < NUM_PC; p++) begin
    longint unsigned addr[$];
    for (int l = 0; l < LINES; l++) addr.push_back(64 * l);
    write_lines(p, addr);
    // What the stack holds after a write-back: the line with the pin at its level
    for (int l = 2; l < LINES; l += 4) begin
      ilo_stack_pkg::line_t word;
      void'(stack_peek(p, l, word.data, word.check));
      for (int cw = 0; cw < NUM_CW; cw++) word = ilo_stack_pkg::with_symbol(word, cw, pin, {8{level}});
      expected[p][l] = word;
    end
  end

  // The pin fails on the wires from here on, and software marks it
  for (int p = 0; p < NUM_PC; p++) begin
    logic [31:0] value;
    if (p == 0) u_stack0.stuck_pin(pin, level, -1, 1'b1);
    else u_stack1.stuck_pin(pin, level, -1, 1'b1);
    apb.write_ok(errlog_reg(p, REG_DEAD_PIN), {8'd8, 7'd0, 1'b1, 7'd0, level, 2'd0, 6'(pin)});
    apb.read_ok(errlog_reg(p, REG_DEAD_PIN), value);
    require(value == {8'd8, 7'd0, 1'b1, 7'd0, level, 2'd0, 6'(pin)}, "DEAD_PIN shows the mark");
    for (int l = 2; l < LINES; l += 4) begin
      int symbol;
      do symbol = rng.range(0, RS_N - 1); while (symbol == int'(pin));
      stack_cell_error(p, l, rng.range(0, 1), symbol, symbol_t'(rng.range(1, 255)));
    end
    counters_clear(p);
  end
  $display("pin %0d dead on the link at %0d and marked", pin, level);

  line_log_on = 1;
  for (int p = 0; p < NUM_PC; p++) line_log[p].delete();
  scrub_setup(1'b1, SCRUB_MIN_INTERVAL);
  late_errors = 1;
  fork
    begin
      // A new cell error once the write-back command is on the PHY, before its data
      while (late_errors) begin
        @(posedge clk);
        for (int p = 0; p < NUM_PC; p++) begin
          if (line_log[p].size() > 0 && line_log[p][$].cmd == CMD_WR && line_log[p][$].cycle == cycle - 1 &&
              line_log[p][$].line % 4 == 2) begin
            int symbol;
            do symbol = rng.range(0, RS_N - 1); while (symbol == int'(pin));
            stack_cell_error(p, line_log[p][$].line, rng.range(0, 1), symbol, symbol_t'(rng.range(1, 255)));
            late_count++;
          end
        end
      end
    end
  join_none
  scrub_reach(LINES + 4, (LINES + 8) * 200);
  late_errors = 0;
  scrub_setup(1'b0, SCRUB_MIN_INTERVAL);
  wait_cycles(300);
  line_log_on = 0;

  for (int p = 0; p < NUM_PC; p++) begin
    ilo_counts_t seen;
    counters_read(p, seen);
    $display("PC%0d: %0d scrub write-backs, %0d link retries, %0d exhausted, %0d write-parity resends", p,
             seen[CNT_SCRUB_CORRECTED], seen[CNT_LINK_RETRY], seen[CNT_LINK_EXHAUSTED], seen[CNT_WPE_REPLAY]);
    for (int l = 2; l < LINES; l += 4) begin
      ilo_stack_pkg::line_t word;
      void'(stack_peek(p, l, word.data, word.check));
      require(logged(p, CMD_WR, l) == 1, $sformatf("line %0d with a dead pin and a cell error written back once", l));
      if (word != expected[p][l]) begin
        for (int cw = 0; cw < NUM_CW; cw++)
          for (int i = 0; i < RS_N; i++)
            if (ilo_stack_pkg::symbol_of(word, cw, i) != ilo_stack_pkg::symbol_of(expected[p][l], cw, i))
              $display("PC%0d: line %0d codeword %0d symbol %0d stored 0x%02h, expected 0x%02h", p, l, cw, i,
                       ilo_stack_pkg::symbol_of(word, cw, i), ilo_stack_pkg::symbol_of(expected[p][l], cw, i));
      end
      require(word == expected[p][l], $sformatf("line %0d stored corrected, the late error replaced", l));
    end
    require(seen[CNT_UNCORRECTABLE] == 0, "no line uncorrectable");
    require(seen[CNT_WPE_REPLAY] == 0, "write-backs carry the parity of the marked pin");
    require(seen[CNT_LINK_EXHAUSTED] <= LINES / 4, "only lines with a second bad symbol go through link retries");
    require(seen[CNT_SCRUB_CORRECTED] >= LINES / 4, "scrub corrections");
    cov_scrub_dead_pin: cover (seen[CNT_SCRUB_CORRECTED] >= LINES / 4 && seen[CNT_UNCORRECTABLE] == 0);
    for (int l = 0; l < LINES; l++) axi[p].push(line_read(axi_id_t'(l % 8), 64 * l));
  end
  require(late_count >= LINES / 8, "cell errors while write-backs were on their way");
  wait_idle();
  for (int p = 0; p < NUM_PC; p++) begin
    require(sb[p].cov_slverr == 0, "every line reads back right");
    apb.write_ok(errlog_reg(p, REG_DEAD_PIN), 32'h0800_0000);
  end
  u_stack0.clear_faults();
  u_stack1.clear_faults();
endtask

// A controller reset with the scrubber running under traffic: accesses from
// the first cycle after it complete, the scrubber restarts at line 0 only
// when enabled again, and no line is left wrong
task automatic test_reset_scrub();
  ilo_traffic_t shape = default_shape();
  ilo_axi_txn   first[$];
  logic [31:0]  value;
  shape.hot_base  = 64'h0;
  shape.hot_lines = 256;
  shape.hot_pct   = 70;
  wait_init();
  for (int p = 0; p < NUM_PC; p++) begin
    longint unsigned addr[$];
    for (int l = 0; l < 256; l++) addr.push_back(64 * l);
    write_lines(p, addr);
    for (int l = 0; l < 256; l += 3) stack_cell_error(p, l, rng.range(0, 1), rng.range(0, RS_N - 1), 8'h42);
    sb[p].model.track_reset = 1;
    feed_shape[p] = shape;
  end
  // The feeds start once every PC is loaded, because write_lines waits for
  // all AXI work to finish
  for (int p = 0; p < NUM_PC; p++) feed_on[p] = 1;
  scrub_setup(1'b1, SCRUB_MIN_INTERVAL);
  wait_cycles(rng.range(400, 2400));

  for (int p = 0; p < NUM_PC; p++) feed_on[p] = 0;
  set_reset(1'b0);
  stack_listen(1'b0);
  for (int p = 0; p < NUM_PC; p++) sb[p].controller_reset();
  wait_cycles(8);
  for (int p = 0; p < NUM_PC; p++) begin
    ilo_axi_txn burst[2];
    burst[0] = line_write(30, 64 * rng.range(0, 255));
    burst[1] = line_read(31, burst[0].ax.addr);
    foreach (burst[i]) begin
      axi[p].push(burst[i]);
      first.push_back(burst[i]);
    end
  end
  stack_listen(1'b1);
  set_reset(1'b1);
  wait_idle();
  foreach (first[i]) require(first[i].done, "access from the first cycle after reset performed");
  begin
    int unsigned done = 0;
    foreach (first[i]) done += first[i].done;
    cov_reset_scrub: cover (first.size() > 0 && done == first.size());
  end

  apb.read_ok(REG_SCRUB_CTRL, value);
  require(value == 0, "SCRUB_CTRL cleared by the reset");
  line_log_on = 1;
  for (int p = 0; p < NUM_PC; p++) begin
    line_log[p].delete();
    apb.read_ok(errlog_reg(p, REG_SCRUB_POS), value);
    require(value == 0, "SCRUB_POS cleared by the reset");
  end
  wait_cycles(2000);
  for (int p = 0; p < NUM_PC; p++) require(commands_in_log(p, CMD_RD) == 0, "no scrub after reset until enabled");

  // Enabled again it starts at line 0 and corrects what is left
  scrub_setup(1'b1, SCRUB_MIN_INTERVAL);
  scrub_reach(260, 300 * 64);
  scrub_setup(1'b0, SCRUB_MIN_INTERVAL);
  wait_cycles(200);
  line_log_on = 0;
  for (int p = 0; p < NUM_PC; p++) begin
    // Line 0 may come a little later than line 1 when its bank is refreshing
    int first_rd = -1;
    foreach (line_log[p][i])
      if (line_log[p][i].cmd == CMD_RD && line_log[p][i].line == 0 && first_rd < 0) first_rd = i;
    require(first_rd >= 0 && first_rd < 4, "the scrubber starts again at line 0");
    // The read from the first cycle after reset may have met its line before
    // the write did and counted a correction, so the count starts here
    apb.write_ok(errlog_reg(p, REG_CNT_CORRECTED), 32'h0);
    for (int l = 0; l < 256; l++) axi[p].push(line_read(axi_id_t'(l % 8), 64 * l));
  end
  wait_idle();
  for (int p = 0; p < NUM_PC; p++) begin
    apb.read_ok(errlog_reg(p, REG_CNT_CORRECTED), value);
    require(value == 0, "no line left with a cell error after the second walk");
  end
endtask

// Locked writes with CTRL.ENABLE clear and nothing outstanding are never
// refused: they are held with PREADY low while a refresh in the command
// window keeps STATUS.QUIESCED clear, for at most max(ALERT_LAT, WPE_LAT) + 4
// cycles, and as long again for each urgent refresh issued during the wait
task automatic test_lock_wait();
  localparam int unsigned WRITES = 300;
  timing_cfg_t           timing = test_timing();
  int unsigned           bound = ((timing.alert_lat > timing.wpe_lat) ? timing.alert_lat : timing.wpe_lat) + 4;
  logic [APB_ADDR_W-1:0] locked[12] = '{12'h014, 12'h020, 12'h024, 12'h028, 12'h02C, 12'h030, 12'h034, 12'h038,
                                        12'h03C, 12'h050, 12'h054, 12'h058};
  logic [31:0]           current[12];
  int unsigned           held = 0;
  int unsigned           worst = 0;
  int unsigned           worst_plain = 0;
  int unsigned           refused = 0;
  ilo_traffic_t          shape = default_shape();

  wait_init();
  apb.timeout = 300;
  foreach (locked[i]) apb.read_ok(locked[i], current[i]);

  // Per-bank refresh under traffic first, then software waits for its own
  // transactions and clears CTRL.ENABLE
  for (int p = 0; p < NUM_PC; p++) begin
    feed_shape[p] = shape;
    feed_on[p]    = 1;
  end
  wait_cycles(1500);
  for (int p = 0; p < NUM_PC; p++) feed_on[p] = 0;
  wait_idle();
  ctrl_enable(1'b0);

  // Posted writes can still be queued after the last B, so software waits for
  // QUIESCED once before the bound applies
  wait_status(STATUS_QUIESCED, 1'b1, 20000);

  for (int n = 0; n < WRITES; n++) begin
    int unsigned refreshes = 0;
    int unsigned i = rng.range(0, 11);
    logic [31:0] value = current[i];
    logic [31:0] readback;
    bit          slverr;
    int unsigned refs_before = 0;
    // Mode-register table entries take any value; the rest keep the test timing set
    if (locked[i] >= 12'h050) value = rng.next32();
    for (int p = 0; p < NUM_PC; p++) refs_before += commands(p, CMD_REFPB) + commands(p, CMD_REFAB);
    apb.write(locked[i], value, slverr);
    for (int p = 0; p < NUM_PC; p++) refreshes += commands(p, CMD_REFPB) + commands(p, CMD_REFAB);
    refreshes -= refs_before;
    if (slverr) begin
      refused++;
      tb_error($sformatf("locked write to 0x%03h refused after %0d wait states", locked[i], apb.last_wait));
    end else begin
      current[i] = value;
    end
    if (apb.last_wait > 0) held++;
    if (apb.last_wait > worst) worst = apb.last_wait;
    if (refreshes == 0 && apb.last_wait > worst_plain) worst_plain = apb.last_wait;
    if (apb.last_wait > bound * (1 + refreshes))
      tb_error($sformatf("locked write to 0x%03h held %0d cycles with %0d refreshes during the wait, bound %0d",
                         locked[i], apb.last_wait, refreshes, bound * (1 + refreshes)));
    requirements++;
    apb.read_ok(locked[i], readback);
    require(readback == current[i], "locked write performed");
    wait_cycles(rng.range(0, 40));
  end
  $display("%0d locked writes, %0d held with PREADY low, longest wait %0d cycles (%0d with no refresh issued during it), %0d refused",
           WRITES, held, worst, worst_plain, refused);
  require(held >= 10, "locked writes held while a refresh was in the command window");
  cov_lock_wait: cover (held >= 10);
  perf("locked write wait (longest, no refresh during it)", 0, real'(worst_plain), "cycles", "<=", real'(bound));

  // A scrub read taken just before CTRL.ENABLE was cleared must finish first
  ctrl_enable(1'b1);
  scrub_setup(1'b1, SCRUB_MIN_INTERVAL);
  for (int n = 0; n < 20; n++) begin
    bit slverr;
    wait_cycles(rng.range(20, 200));
    ctrl_enable(1'b0);
    apb.write(12'h050, current[9], slverr);
    require(!slverr, "locked write right after CTRL.ENABLE was cleared with the scrubber on");
    require(apb.last_wait <= 256, "held at most 256 cycles");
    if (apb.last_wait > worst) worst = apb.last_wait;
    ctrl_enable(1'b1);
  end
  scrub_setup(1'b0, SCRUB_MIN_INTERVAL);
  $display("longest wait with the scrubber on %0d cycles", worst);
  apb.timeout = 64;
  check_traffic(100);
endtask

`ILO_TEST("reg_header", test_reg_header())
`ILO_TEST("errlog", test_errlog())
`ILO_TEST("train_align", test_train_align())
`ILO_TEST("train_traffic", test_train_traffic())
`ILO_TEST("train_reset", test_train_reset())
`ILO_TEST("train_timeout", test_train_timeout())
`ILO_TEST("train_refresh", test_train_refresh())
`ILO_TEST("scrub_walk", test_scrub_walk())
`ILO_TEST("scrub_correct", test_scrub_correct())
`ILO_TEST("scrub_race", test_scrub_race())
`ILO_TEST("scrub_traffic", test_scrub_traffic())
`ILO_TEST("scrub_dead_pin", test_scrub_dead_pin())
`ILO_TEST("reset_scrub", test_reset_scrub())
`ILO_TEST("lock_wait", test_lock_wait())

// Every command on the PHY in slot order, kept while init_trace_on is set
bit       init_trace_on = 0;
phy_cmd_t init_trace[NUM_PC][$];

always @(posedge clk) begin : init_command_trace
  if (init_trace_on) begin
    for (int p = 0; p < NUM_PC; p++) begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (phy_cmd[p][s].valid && phy_cmd[p][s].cmd != CMD_NOP) init_trace[p].push_back(phy_cmd[p][s]);
      end
    end
  end
end

// After the last MRW of initialization, leaving refreshes aside: ACT of row 0
// of bank 0, RD of column 0, PREA
function automatic void check_init_alignment_commands(int unsigned pc, int delay);
  int       last_mrw = -1;
  phy_cmd_t after[$];
  foreach (init_trace[pc][i]) if (init_trace[pc][i].cmd == CMD_MRW) last_mrw = i;
  require(last_mrw >= 0, $sformatf("PC%0d: MRW during initialization at delay %0d", pc, delay));
  for (int i = last_mrw + 1; i < init_trace[pc].size() && after.size() < 3; i++) begin
    if (init_trace[pc][i].cmd != CMD_REFPB && init_trace[pc][i].cmd != CMD_REFAB) after.push_back(init_trace[pc][i]);
  end
  require(after.size() == 3 && after[0].cmd == CMD_ACT && after[0].bank == '0 && after[0].row == '0 &&
          after[1].cmd == CMD_RD && after[1].bank == '0 && after[1].col == '0 && after[2].cmd == CMD_PREA,
          $sformatf("PC%0d: ACT, RD, PREA after the last MRW of initialization at delay %0d", pc, delay));
endfunction

// The alignment at the end of initialization finds every PHY read delay of
// the stack, 0 to 7 in random order, each set before rst_ni rises, and the
// traffic after it needs no retraining
task automatic test_init_align();
  int order[8] = '{0, 1, 2, 3, 4, 5, 6, 7};
  order.shuffle();
  foreach (order[i]) begin
    logic [31:0] value;

    // Controller reset with the new delay in the stack; the first run
    // starts from the reset of the main block. The channel is quiesced
    // first, because a reset drops posted writes still in the buffer.
    if (i > 0) begin
      wait_idle();
      ctrl_enable(1'b0);
      wait_status(STATUS_QUIESCED, 1'b1, 20000);
      set_reset(1'b0);
      stack_listen(1'b0);
      for (int p = 0; p < NUM_PC; p++) sb[p].controller_reset();
      wait_cycles(8);
      stack_listen(1'b1);
    end
    u_stack0.set_phy_rd_delay(order[i]);
    u_stack1.set_phy_rd_delay(order[i]);
    for (int p = 0; p < NUM_PC; p++) init_trace[p].delete();
    init_trace_on = 1;
    set_reset(1'b1);
    wait_init();
    init_trace_on = 0;
    $display("initialization at PHY read delay %0d done at cycle %0d", order[i], cycle);

    for (int p = 0; p < NUM_PC; p++) check_init_alignment_commands(p, order[i]);
    apb.read_ok(REG_PHY_RD_DELAY, value);
    require(value == 32'(order[i]), $sformatf("PHY_RD_DELAY %0d after initialization", order[i]));
    apb.read_ok(REG_STATUS, value);
    require(!value[STATUS_ALIGN_FAIL] && !value[STATUS_TRAIN_BUSY],
            $sformatf("STATUS.ALIGN_FAIL clear after initialization at delay %0d", order[i]));
    apb.read_ok(REG_INT_STATUS, value);
    require(value[INT_INIT_DONE] && !value[INT_TRAIN_DONE] && !value[INT_ALIGN_FAIL],
            $sformatf("INT_STATUS.INIT_DONE alone after initialization at delay %0d", order[i]));
    check_traffic(60);
    no_link_retries($sformatf("after initialization at PHY read delay %0d", order[i]));
  end

  // The alignment read of initialization lost on every PC: initialization
  // still ends, with the failure shown, and a retraining finds the delay
  begin
    int unsigned took;
    logic [31:0] value;
    train_rd_delay = rng.range(1, 7);
    wait_idle();
    ctrl_enable(1'b0);
    wait_status(STATUS_QUIESCED, 1'b1, 20000);
    set_reset(1'b0);
    stack_listen(1'b0);
    for (int p = 0; p < NUM_PC; p++) sb[p].controller_reset();
    wait_cycles(8);
    stack_listen(1'b1);
    u_stack0.set_phy_rd_delay(train_rd_delay);
    u_stack1.set_phy_rd_delay(train_rd_delay);
    u_stack0.read_loss();
    u_stack1.read_loss();
    set_reset(1'b1);
    wait_init();
    apb.read_ok(REG_PHY_RD_DELAY, value);
    require(value == 0, "PHY_RD_DELAY stays 0 after a failed alignment at initialization");
    apb.read_ok(REG_STATUS, value);
    require(value[STATUS_ALIGN_FAIL], "STATUS.ALIGN_FAIL set by a failed alignment at initialization");
    apb.read_ok(REG_INT_STATUS, value);
    require(value[INT_INIT_DONE] && value[INT_ALIGN_FAIL] && !value[INT_TRAIN_DONE],
            "INT_STATUS.INIT_DONE and ALIGN_FAIL after a failed alignment at initialization");

    for (int p = 0; p < NUM_PC; p++) counters_clear(p);
    apb.write_ok(REG_INT_STATUS, 32'h1F);
    retrain(4000, took);
    train_result(train_rd_delay, "after a failed alignment at initialization");
    ctrl_enable(1'b1);
    check_traffic(60);
    no_link_retries("after a failed alignment at initialization");
  end
  cov_init_align: cover (tb_errors == 0);
endtask

`ILO_TEST("init_align", test_init_align())
