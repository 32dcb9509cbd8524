// Behavioral model of one pseudo-channel of the DRAM stack
module ilo_stack_model
  import ilo_pkg::*;
  import ilo_stack_pkg::*;
#(
    parameter int unsigned NUM_SID = 4,
    parameter int unsigned PC = 0
) (
    input  logic           clk_i,
    input  phy_cmd_slots_t cmd_i,
    input  phy_data_t      wdata_i,
    output phy_data_t      rdata_o,
    output phy_alert_t     alert_o,
    output logic           wpe_o
);

  // The state lives in a class so that Verilator keeps its methods out of line
  ilo_stack stack = new(NUM_SID, PC);

  phy_data_t rdata_q = '0;
  phy_alert_t alert_q = '0;
  logic wpe_q = 1'b0;

  assign rdata_o = rdata_q;
  assign alert_o = alert_q;
  assign wpe_o   = wpe_q;

  always @(posedge clk_i) begin
    phy_data_t  rdata;
    phy_alert_t alert;
    logic       wpe;
    stack.step(cmd_i, wdata_i, rdata, alert, wpe);
    rdata_q <= rdata;
    alert_q <= alert;
    wpe_q   <= wpe;
  end

  // Configuration
  function automatic void set_timing(timing_cfg_t value);
    stack.set_timing(value);
  endfunction

  function automatic timing_cfg_t get_timing();
    return stack.timing;
  endfunction

  function automatic timing_cfg_t test_timing();
    return TEST_TIMING;
  endfunction

  function automatic void set_postpone(int limit);
    stack.ref_limit = limit;
  endfunction

  function automatic void set_phy_rd_delay(int delay);
    stack.set_phy_rd_delay(delay);
  endfunction

  // While off the stack ignores its command and write data inputs
  function automatic void set_listen(bit on);
    stack.set_listen(on);
  endfunction

  function automatic void set_seed(longint unsigned seed);
    stack.set_seed(seed);
  endfunction

  // Address map and backdoor
  function automatic dram_addr_t map_line(line_addr_t line, bit hash);
    return stack.map_line(line, hash);
  endfunction

  function automatic bit peek(dram_addr_t addr, output line_data_t data, output check_t check);
    int unsigned key = line_key(addr);
    line_t line = stack.store.exists(key) ? stack.store[key] : '0;
    data  = line.data;
    check = line.check;
    return stack.store.exists(key);
  endfunction

  function automatic void poke(dram_addr_t addr, line_data_t data, check_t check);
    stack.store[line_key(addr)] = '{data: data, check: check};
  endfunction

  function automatic void forget(dram_addr_t addr);
    stack.store.delete(line_key(addr));
  endfunction

  function automatic mr_data_t mode_register(mr_addr_t addr);
    return stack.mode_reg[addr];
  endfunction

  // Directed faults hit the first matching command at or after cycle `at` (-1: the next one)
  function automatic void cmd_parity_error(int slot = -1, int cmd = -1, longint at = -1);
    stack.cmd_faults.push_back('{at: at, slot: slot, cmd: cmd, bank: -1, skip: 0, target: HIT_ANY});
  endfunction

  // Outside the error state: skip `skip` matching commands and fail the next
  function automatic void cmd_parity_error_nth(int slot = -1, int cmd = -1, int skip = 0,
                                               int bank = -1, longint at = -1);
    stack.cmd_faults.push_back('{at: at, slot: slot, cmd: cmd, bank: bank, skip: skip,
                                 target: HIT_LIVE});
  endfunction

  // The next clearing write, in any state
  function automatic void clear_write_error(longint at = -1);
    stack.cmd_faults.push_back('{at: at, slot: SLOT_MNT, cmd: int'(CMD_MRW), bank: -1, skip: 0,
                                 target: HIT_CLEAR});
  endfunction

  // The next command that resends a dropped read, write or mode-register write
  function automatic void replay_error(int skip = 0, longint at = -1);
    stack.cmd_faults.push_back('{at: at, slot: -1, cmd: -1, bank: -1, skip: skip,
                                 target: HIT_REPLAY});
  endfunction

  // A maintenance command in a cycle whose column command the stack executed
  function automatic void beside_column_error(int cmd = -1, longint at = -1);
    stack.cmd_faults.push_back('{at: at, slot: SLOT_MNT, cmd: cmd, bank: -1, skip: 0,
                                 target: HIT_BESIDE_COLUMN});
  endfunction

  // The next command while the stack refreshes the bank of the oldest owed
  // read or write (a refresh it executed between a recovery's PREA and the
  // replay), so the next recovery starts with that bank busy
  function automatic void owed_refresh_error(longint at = -1);
    stack.cmd_faults.push_back('{at: at, slot: -1, cmd: -1, bank: -1, skip: 0,
                                 target: HIT_OWED_REFRESH});
  endfunction

  function automatic int unsigned faults_pending();
    return stack.cmd_faults.size();
  endfunction

  function automatic void write_parity_error(int group = -1, int symbol = -1, int bit_index = -1,
                                             longint at = -1);
    stack.write_faults.push_back('{at: at, group: group, symbol: symbol, bit_index: bit_index});
  endfunction

  function automatic void link_error(int symbols = 1, int codeword = -1, bit caught = 1'b1,
                                     longint at = -1);
    stack.link_faults.push_back('{at: at, flip: stack.link_flip(symbols, codeword, caught),
                                caught: caught, lost: 1'b0});
  endfunction

  function automatic void link_error_mask(line_data_t data_flip, check_t check_flip, bit caught,
                                          longint at = -1);
    stack.link_faults.push_back('{at: at, flip: '{data: data_flip, check: check_flip},
                                caught: caught, lost: 1'b0});
  endfunction

  function automatic void read_loss(longint at = -1);
    stack.link_faults.push_back('{at: at, flip: '0, caught: 1'b1, lost: 1'b1});
  endfunction

  // On the link the receiver sees the sender's parity; otherwise the pin is dead inside the stack
  function automatic void stuck_pin(int pin, bit value, longint from = -1, bit on_link = 1'b0);
    stack.stick_pin(pin, value, from, on_link);
  endfunction

  function automatic void release_pin(int pin);
    stack.release_pin(pin);
  endfunction

  function automatic void cell_error(dram_addr_t addr, int codeword, int symbol, symbol_t flip);
    stack.cell_error(addr, codeword, symbol, flip);
  endfunction

  function automatic void cell_error_next_read(int symbols = 1, int codeword = -1, longint at = -1);
    stack.cell_faults.push_back('{at: at, symbols: symbols, codeword: codeword});
  endfunction

  function automatic void set_cmd_parity_rate(real rate);
    stack.cmd_parity_rate = rate;
  endfunction

  function automatic void set_write_parity_rate(real rate);
    stack.write_parity_rate = rate;
  endfunction

  function automatic void set_link_error_rate(real rate, int symbols = 1, int codeword = -1,
                                              bit caught = 1'b1);
    stack.link_rate = rate;
    stack.link_symbols = symbols;
    stack.link_codeword = codeword;
    stack.link_caught = caught;
  endfunction

  function automatic void set_read_loss_rate(real rate);
    stack.loss_rate = rate;
  endfunction

  function automatic void set_cell_error_rate(real rate, int symbols = 1, int codeword = -1);
    stack.cell_rate = rate;
    stack.cell_symbols = symbols;
    stack.cell_codeword = codeword;
  endfunction

  function automatic void set_stuck_pin_rate(real rate, bit on_link = 1'b0);
    stack.stuck_rate = rate;
    stack.stuck_on_link = on_link;
    stack.random_pin_used = 1'b0;
  endfunction

  function automatic void clear_faults();
    stack.clear_faults();
  endfunction

  // Every executed read as sent, with the line the controller last wrote there
  function automatic void set_read_log(bit on);
    stack.log_reads = on;
    if (!on) stack.read_log.delete();
  endfunction

  function automatic bit next_read_copy(output read_copy_t copy);
    if (stack.read_log.size() == 0) return 1'b0;
    copy = stack.read_log.pop_front();
    return 1'b1;
  endfunction

  // Every executed command and write-parity error from now on, in order
  function automatic void set_cmd_log(bit on);
    stack.log_cmds = on;
    stack.cmd_log.delete();
  endfunction

  function automatic bit next_cmd_record(output cmd_record_t record);
    if (stack.cmd_log.size() == 0) return 1'b0;
    record = stack.cmd_log.pop_front();
    return 1'b1;
  endfunction

  // Per cycle, whether a RD to `bank` on `row` would meet every rule; -1 stops it
  function automatic void probe_read(int bank, row_t row);
    stack.probe_bank = bank;
    stack.probe_row  = row;
    stack.probe_legal.delete();
  endfunction

  function automatic bit read_was_legal(longint at);
    return stack.probe_legal.exists(at) ? stack.probe_legal[at] : 1'b0;
  endfunction

  // Statistics
  function automatic longint now();
    return stack.cycle;
  endfunction

  function automatic int unsigned violation_count();
    return stack.violations;
  endfunction

  function automatic int unsigned violations_of(string rule);
    return stack.rule_count.exists(rule) ? stack.rule_count[rule] : 0;
  endfunction

  function automatic int unsigned cmd_count(cmd_e kind);
    return stack.executed[kind];
  endfunction

  function automatic int unsigned tight_count(ilo_stack_pkg::timing_rule_e rule);
    return stack.rule_tight.exists(rule) ? stack.rule_tight[rule] : 0;
  endfunction

  function automatic int unsigned dropped_count(cmd_e kind);
    return stack.dropped[kind];
  endfunction

  function automatic int unsigned alert_count();
    return stack.alerts;
  endfunction

  function automatic int unsigned wpe_raised();
    return stack.wpe_count;
  endfunction

  // Executed WRs whose data a controller reset cut off
  function automatic int unsigned writes_cut();
    return stack.writes_cut;
  endfunction

  function automatic int unsigned injected(string kind);
    return stack.injections.exists(kind) ? stack.injections[kind] : 0;
  endfunction

  // Owed commands and recoveries
  function automatic int unsigned owed_left();
    return stack.owed_left();
  endfunction

  function automatic void forget_owed();
    stack.forget_owed();
  endfunction

  function automatic int unsigned replay_count();
    return stack.replays;
  endfunction

  function automatic int unsigned replay_order_errors();
    return stack.replay_order;
  endfunction

  // REFPB executed on a bank that an owed read or write still needs
  function automatic int unsigned owed_refresh_count();
    return stack.owed_refreshes;
  endfunction

  function automatic int unsigned recovery_count();
    return stack.recoveries.size();
  endfunction

  function automatic recovery_t recovery(int unsigned index);
    return stack.recoveries[index];
  endfunction

  function automatic int unsigned line_reads(dram_addr_t addr);
    return stack.line_count(addr, CMD_RD, 1'b0);
  endfunction

  function automatic int unsigned line_writes(dram_addr_t addr);
    return stack.line_count(addr, CMD_WR, 1'b0);
  endfunction

  function automatic int unsigned line_drops(dram_addr_t addr);
    return stack.line_count(addr, CMD_NOP, 1'b1);
  endfunction

  function automatic int unsigned refresh_owed(int bank);
    return bank < 0 ? stack.refab_owed : stack.ref_owed[bank];
  endfunction

  function automatic bit in_error_state();
    return stack.in_error;
  endfunction

  function automatic bit ref_accounting();
    return stack.ref_started;
  endfunction

  function automatic int ref_debt(int bank);
    if (stack == null) return 0;
    return stack.ref_debt(bank);
  endfunction

  function automatic int ref_worst_lag();
    return stack.ref_worst;
  endfunction

  function automatic void report();
    stack.report();
  endfunction

endmodule
