// Rules, storage and fault injection of the stack model
package ilo_stack_pkg;
  import ilo_pkg::*;

  localparam longint NEVER = -(64'sd1 <<< 40);
  localparam int unsigned FAW_ACTS = 4;
  localparam int unsigned STACK_SIDS = 1 << SID_W;
  localparam int unsigned STACK_BANKS = STACK_SIDS * BANKS_PER_SID;
  localparam int unsigned STACK_GROUPS = STACK_SIDS << BG_W;

  localparam timing_cfg_t TEST_TIMING = '{
      t_rcd: 6,
      t_rp: 6,
      t_ras: 14,
      t_rc: 20,
      t_rtp: 2,
      t_wr: 10,
      t_ccd_s: 1,
      t_ccd_l: 2,
      t_rrd_s: 2,
      t_rrd_l: 3,
      t_faw: 8,
      t_wtr_s: 5,
      t_wtr_l: 7,
      t_rtw: 6,
      t_rfc_pb: 64,
      t_rfc_ab: 140,
      t_rrefd: 4,
      t_mrd: 6,
      t_refi: 1560,
      rl: 8,
      wl: 3,
      alert_lat: 6,
      wpe_lat: 6,
      phy_rd_delay: 0
  };

  typedef struct packed {
    line_data_t data;
    check_t     check;
  } line_t;

  typedef struct {
    longint      cmd_cycle;
    int unsigned key;
    bit          execute;
    bit          flip;
    int          group;
    int          symbol;
    int          bit_index;
    bit          cut;
  } write_due_t;

  typedef struct {
    longint cycle;
    int     group;
    int     bank;
    cmd_e   kind;
  } last_cmd_t;

  // Which commands a directed command fault may hit
  typedef enum int {
    HIT_ANY,
    HIT_LIVE,
    HIT_CLEAR,
    HIT_REPLAY,
    HIT_BESIDE_COLUMN,
    HIT_OWED_REFRESH
  } fault_target_e;

  typedef struct {
    longint        at;
    int            slot;
    int            cmd;
    int            bank;
    int            skip;
    fault_target_e target;
  } cmd_fault_t;

  // A dropped read, write or mode-register write that the controller owes
  typedef struct {
    cmd_e     kind;
    int       bank;
    row_t     row;
    col_t     col;
    mr_addr_t mr_addr;
    longint   drop_cycle;
    longint   window_cycle;
  } owed_cmd_t;

  // One alert and the first commands that made good on it
  typedef struct {
    longint fail_cycle;
    longint alert_cycle;
    int     slot;
    cmd_e   kind;
    phy_cmd_t command;
    longint first_replay;
    longint first_column;
    longint last_column;
    int     column_bank;
    bit     refresh_wait;
    bit         beside_valid;
    cmd_e       beside_kind;
    dram_addr_t beside;
  } recovery_t;

  typedef struct {
    longint at;
    int     group;
    int     symbol;
    int     bit_index;
  } write_fault_t;

  // One executed command, or the cycle of a write-parity error (kind CMD_NOP)
  typedef struct {
    longint cycle;
    cmd_e   kind;
    int     bank;
    row_t   row;
    col_t   col;
    longint cmd_cycle;
  } cmd_record_t;

  typedef struct {
    longint at;
    line_t  flip;
    bit     caught;
    bit     lost;
  } link_fault_t;

  typedef struct {
    longint at;
    int     symbols;
    int     codeword;
  } cell_fault_t;

  // One read as the stack sent it, beside the line the controller last wrote
  typedef struct {
    longint      cycle;
    int unsigned key;
    line_t       sent;
    beat_par_t   par;
    line_t       written;
    bit          lost;
  } read_copy_t;

  // Timing rules, named as counted
  typedef enum int {
    RULE_TRCD,
    RULE_TRP,
    RULE_TRAS,
    RULE_TRC,
    RULE_TRTP,
    RULE_TWR,
    RULE_TCCD_S,
    RULE_TCCD_L,
    RULE_TRRD_S,
    RULE_TRRD_L,
    RULE_TFAW,
    RULE_TWTR_S,
    RULE_TWTR_L,
    RULE_TRTW,
    RULE_TRFCPB,
    RULE_TRFCAB,
    RULE_TRREFD,
    RULE_TMRD
  } timing_rule_e;

  function automatic string rule_name(timing_rule_e rule);
    case (rule)
      RULE_TRCD: return "tRCD";
      RULE_TRP: return "tRP";
      RULE_TRAS: return "tRAS";
      RULE_TRC: return "tRC";
      RULE_TRTP: return "tRTP";
      RULE_TWR: return "tWR";
      RULE_TCCD_S: return "tCCD_S";
      RULE_TCCD_L: return "tCCD_L";
      RULE_TRRD_S: return "tRRD_S";
      RULE_TRRD_L: return "tRRD_L";
      RULE_TFAW: return "tFAW";
      RULE_TWTR_S: return "tWTR_S";
      RULE_TWTR_L: return "tWTR_L";
      RULE_TRTW: return "tRTW";
      RULE_TRFCPB: return "tRFCpb";
      RULE_TRFCAB: return "tRFCab";
      RULE_TRREFD: return "tRREFD";
      default: return "tMRD";
    endcase
  endfunction

  // Commands

  function automatic string cmd_name(cmd_e kind);
    case (kind)
      CMD_PRE: return "PRE";
      CMD_PREA: return "PREA";
      CMD_ACT: return "ACT";
      CMD_RD: return "RD";
      CMD_WR: return "WR";
      CMD_REFPB: return "REFPB";
      CMD_REFAB: return "REFAB";
      CMD_MRW: return "MRW";
      default: return $sformatf("CMD_%0h", kind);
    endcase
  endfunction

  function automatic string cmd_text(cmd_e kind, int bank);
    if (kind inside {CMD_PREA, CMD_REFAB, CMD_MRW}) return cmd_name(kind);
    return $sformatf("%s bank %0d", cmd_name(kind), bank);
  endfunction

  function automatic string bank_text(int bank);
    if (bank < 0) return "the channel";
    return $sformatf(
        "bank %0d (sid %0d bg %0d ba %0d)",
        bank,
        bank >> (BG_W + BA_W),
        (bank >> BA_W) % (1 << BG_W),
        bank % (1 << BA_W)
    );
  endfunction

  function automatic bit known_cmd(cmd_e kind);
    return kind inside {CMD_PRE, CMD_PREA, CMD_ACT, CMD_RD, CMD_WR, CMD_REFPB, CMD_REFAB, CMD_MRW};
  endfunction

  function automatic int slot_of(cmd_e kind);
    case (kind)
      CMD_PRE, CMD_PREA: return SLOT_PRE;
      CMD_ACT: return SLOT_ACT;
      CMD_RD, CMD_WR: return SLOT_COL;
      default: return SLOT_MNT;
    endcase
  endfunction

  function automatic bit per_bank(cmd_e kind);
    return kind inside {CMD_PRE, CMD_ACT, CMD_RD, CMD_WR, CMD_REFPB};
  endfunction

  function automatic bit is_clear(phy_cmd_t c);
    return c.cmd == CMD_MRW && c.mr_addr == MR_CLEAR_ADDR && c.mr_data == MR_CLEAR_DATA;
  endfunction

  // Every field a command does not use must be zero
  function automatic bit fields_clean(phy_cmd_t c);
    bit uses_bank = per_bank(c.cmd);
    bit uses_row = c.cmd == CMD_ACT;
    bit uses_col = c.cmd inside {CMD_RD, CMD_WR};
    bit uses_mr = c.cmd == CMD_MRW;
    return (uses_bank || c.bank == '0) && (uses_row || c.row == '0) && (uses_col || c.col == '0)
        && (uses_mr || (c.mr_addr == '0 && c.mr_data == '0));
  endfunction

  // Data layout. These stay out of line, because inlined and unrolled they make the Verilator
  // build many times larger.

  function automatic symbol_t symbol_of(line_t line, int codeword, int symbol);
    /* verilator no_inline_task */
    if (symbol < RS_K) return line.data[8*(RS_K*codeword+symbol)+:8];
    return line.check[8*(RS_CHECK*codeword+symbol-RS_K)+:8];
  endfunction

  function automatic line_t with_symbol(line_t line, int codeword, int symbol, symbol_t value);
    /* verilator no_inline_task */
    if (symbol < RS_K) line.data[8*(RS_K*codeword+symbol)+:8] = value;
    else line.check[8*(RS_CHECK*codeword+symbol-RS_K)+:8] = value;
    return line;
  endfunction

  // Bits of beat group 2c+h: bits 4h..4h+3 of every symbol of codeword c
  function automatic line_t group_bits(int group);
    line_t mask = '0;
    for (int symbol = 0; symbol < RS_N; symbol++) begin
      mask = with_symbol(mask, group / 2, symbol, (group % 2 == 1) ? 8'hF0 : 8'h0F);
    end
    return mask;
  endfunction

  function automatic int unsigned line_key(dram_addr_t addr);
    return 32'({addr.bank, addr.row, addr.col});
  endfunction

  // One pseudo-channel of the stack. The module ilo_stack_model wraps it.

  class ilo_stack;
    int unsigned num_sid;
    int unsigned bank_count;
    int unsigned pc;

    // Configuration
    timing_cfg_t timing = TEST_TIMING;
    int unsigned rd_delay = 0;
    int ref_limit = 8;
    bit listening = 1'b1;

    // Time and device state
    longint cycle = 0;
    bit in_error = 1'b0;
    mr_data_t mode_reg[NUM_MR];

    // Bank state and per-bank history
    bit bank_open[STACK_BANKS];
    row_t bank_row[STACK_BANKS];
    int unsigned open_count = 0;
    longint last_act[STACK_BANKS];
    longint last_pre[STACK_BANKS];
    cmd_e pre_kind[STACK_BANKS];
    longint last_rd[STACK_BANKS];
    longint last_wr[STACK_BANKS];
    longint last_ref[STACK_BANKS];
    longint bank_cycle[STACK_BANKS];
    cmd_e bank_cycle_cmd[STACK_BANKS];

    // Bank group and stack ID history
    longint group_col[STACK_GROUPS];
    cmd_e group_col_kind[STACK_GROUPS];
    int group_col_bank[STACK_GROUPS];
    longint group_wr[STACK_GROUPS];
    int group_wr_bank[STACK_GROUPS];
    longint group_act[STACK_GROUPS];
    int group_act_bank[STACK_GROUPS];
    longint faw_act[STACK_SIDS*FAW_ACTS];
    int faw_bank[STACK_SIDS*FAW_ACTS];
    int faw_next[STACK_SIDS];

    // Latest column command and write, and the latest in any other bank group
    last_cmd_t col_latest;
    last_cmd_t col_other;
    last_cmd_t wr_latest;
    last_cmd_t wr_other;

    // Channel history
    longint last_rd_any = NEVER;
    int last_rd_bank = 0;
    longint last_refab = NEVER;
    longint last_mrw = NEVER;

    // Storage and scheduled transfers
    line_t store[int unsigned];
    line_t written[int unsigned];
    bit log_reads = 1'b0;
    read_copy_t read_log[$];
    phy_data_t read_out[longint];
    write_due_t write_due[longint];
    int alert_due[longint];
    bit wpe_due[longint];

    // Refresh accounting
    bit ref_started = 1'b0;
    longint ref_next_boundary = NEVER;
    int ref_intervals = 0;
    int ref_paid[STACK_BANKS];
    int ref_worst = 0;
    int ref_worst_bank = 0;
    longint ref_worst_cycle = 0;
    int unsigned ref_unpaid = 0;

    // Statistics
    int unsigned violations = 0;
    int unsigned rule_count[string];
    // Pairs of commands at exactly the spacing of their rule, per rule
    int unsigned rule_tight[timing_rule_e];
    int unsigned executed[16];
    int unsigned dropped[16];
    int unsigned alerts = 0;
    int unsigned wpe_count = 0;
    int unsigned reads_returned = 0;
    int unsigned writes_stored = 0;
    int unsigned writes_cut = 0;
    int unsigned injections[string];

    // Owed commands and recoveries, seen from the stack
    row_t shadow_row[STACK_BANKS];
    owed_cmd_t owed[$];
    // Writes that took a write-parity error and are not yet stored cleanly
    // or given up: the cycle of their first WR and their error count
    longint wpe_first[int unsigned];
    int unsigned wpe_errors[int unsigned];
    int ref_owed[STACK_BANKS];
    int refab_owed = 0;
    recovery_t recoveries[$];
    // Opt-in command log and the read legality of one bank, cycle by cycle
    bit log_cmds = 1'b0;
    cmd_record_t cmd_log[$];
    int probe_bank = -1;
    row_t probe_row = '0;
    bit probe_legal[longint];
    longint column_cycle = NEVER;
    cmd_e column_kind = CMD_RD;
    dram_addr_t column_addr = '0;
    int unsigned replays = 0;
    int unsigned replay_order = 0;
    int unsigned owed_refreshes = 0;
    int unsigned line_reads[int unsigned];
    int unsigned line_writes[int unsigned];
    int unsigned line_drops[int unsigned];

    // Error injection
    cmd_fault_t cmd_faults[$];
    write_fault_t write_faults[$];
    link_fault_t link_faults[$];
    cell_fault_t cell_faults[$];
    bit pin_stuck[NUM_PINS];
    bit pin_ever_stuck[NUM_PINS];
    bit pin_value[NUM_PINS];
    bit pin_on_link[NUM_PINS];
    longint pin_from[NUM_PINS];
    real cmd_parity_rate = 0.0;
    real write_parity_rate = 0.0;
    real link_rate = 0.0;
    int link_symbols = 1;
    int link_codeword = -1;
    bit link_caught = 1'b1;
    real loss_rate = 0.0;
    real cell_rate = 0.0;
    int cell_symbols = 1;
    int cell_codeword = -1;
    real stuck_rate = 0.0;
    bit stuck_on_link = 1'b0;
    bit random_pin_used = 1'b0;

    line_t group_mask[BEAT_GROUPS];
    int unsigned pins_stuck = 0;

    // xorshift64, independent of the simulator's own generator
    longint unsigned rng_state = 64'h0;
    bit rng_ready = 1'b0;

    function new(int unsigned stack_ids, int unsigned channel);
      num_sid = stack_ids;
      pc = channel;
      bank_count = ilo_pkg::num_banks(stack_ids);
      foreach (bank_open[bank]) begin
        bank_open[bank] = 1'b0;
        last_act[bank] = NEVER;
        last_pre[bank] = NEVER;
        pre_kind[bank] = CMD_PRE;
        last_rd[bank] = NEVER;
        last_wr[bank] = NEVER;
        last_ref[bank] = NEVER;
        bank_cycle[bank] = NEVER;
        bank_cycle_cmd[bank] = CMD_NOP;
        ref_paid[bank] = 0;
        shadow_row[bank] = '0;
        ref_owed[bank] = 0;
      end
      foreach (group_col[group]) begin
        group_col[group] = NEVER;
        group_col_kind[group] = CMD_RD;
        group_col_bank[group] = 0;
        group_wr[group] = NEVER;
        group_wr_bank[group] = 0;
        group_act[group] = NEVER;
        group_act_bank[group] = 0;
      end
      foreach (faw_act[index]) begin
        faw_act[index]  = NEVER;
        faw_bank[index] = 0;
      end
      foreach (faw_next[sid]) faw_next[sid] = 0;
      col_latest = '{cycle: NEVER, group: -1, bank: 0, kind: CMD_RD};
      col_other  = col_latest;
      wr_latest  = '{cycle: NEVER, group: -1, bank: 0, kind: CMD_WR};
      wr_other   = wr_latest;
      foreach (executed[kind]) begin
        executed[kind] = 0;
        dropped[kind]  = 0;
      end
      foreach (pin_stuck[pin]) pin_stuck[pin] = 1'b0;
      foreach (pin_ever_stuck[pin]) pin_ever_stuck[pin] = 1'b0;
      foreach (mode_reg[index]) mode_reg[index] = '0;
      foreach (group_mask[group]) group_mask[group] = group_bits(group);
    endfunction

    function beat_par_t group_parity(line_t line);
      beat_par_t par;
      foreach (group_mask[group]) par[group] = ^(line & group_mask[group]);
      return par;
    endfunction

    // Reporting

    function void violation(string rule, int bank, string text);
      violations++;
      if (rule_count.exists(rule)) rule_count[rule]++;
      else rule_count[rule] = 1;
      $error("[stack PC%0d] cycle %0d: %s violated on %s: %s", pc, cycle, rule, bank_text(bank),
             text);
    endfunction

    // A command of kind `kind` to `bank` now must be at least `min_gap` after `first`
    function void gap(timing_rule_e rule, longint first, cmd_e first_kind, int first_bank,
                      cmd_e kind, int bank, int min_gap);
      string earlier;
      string later;
      if (cycle - first == longint'(min_gap)) begin
        if (rule_tight.exists(rule)) rule_tight[rule]++;
        else rule_tight[rule] = 1;
      end
      if (cycle - first >= longint'(min_gap)) return;
      earlier = $sformatf("%s @%0d", cmd_text(first_kind, first_bank), first);
      later   = $sformatf("%s @%0d", cmd_text(kind, bank), cycle);
      violation(rule_name(rule), bank, $sformatf(
                "%s -> %s, gap %0d < %0d", earlier, later, cycle - first, min_gap));
    endfunction

    function void count_injection(string kind);
      if (injections.exists(kind)) injections[kind]++;
      else injections[kind] = 1;
    endfunction

    // Random numbers

    function void set_seed(longint unsigned seed);
      rng_state = (seed + 1) * 64'h9E37_79B9_7F4A_7C15 + 64'(pc);
      if (rng_state == 0) rng_state = 64'h1;
      rng_ready = 1'b1;
    endfunction

    function int unsigned rand32();
      if (!rng_ready) begin
        longint unsigned seed = 1;
        if (!$value$plusargs("STACK_SEED=%d", seed)) void'($value$plusargs("SEED=%d", seed));
        set_seed(seed);
      end
      rng_state ^= rng_state << 13;
      rng_state ^= rng_state >> 7;
      rng_state ^= rng_state << 17;
      return rng_state[63:32];
    endfunction

    function bit chance(real rate);
      if (rate <= 0.0) return 1'b0;
      if (rate >= 1.0) return 1'b1;
      return real'(rand32()) < rate * 4294967296.0;
    endfunction

    function int pick(int range, int fixed);
      if (fixed >= 0) return fixed;
      return int'(rand32() % range);
    endfunction

    // Nonzero random values on `symbols` distinct symbols of one or both codewords
    function line_t random_flips(int symbols, int codeword);
      line_t flip = '0;
      for (int cw = 0; cw < NUM_CW; cw++) begin
        int placed = 0;
        if (codeword >= 0 && cw != codeword) continue;
        while (placed < symbols && placed < RS_N) begin
          int symbol = int'(rand32() % RS_N);
          if (symbol_of(flip, cw, symbol) != 8'h00) continue;
          flip = with_symbol(flip, cw, symbol, 8'(1 + rand32() % 255));
          placed++;
        end
      end
      return flip;
    endfunction

    // Caught: the parity is that of the data before the error, so at least one group mismatches
    function line_t link_flip(int symbols, int codeword, bit caught);
      line_t flip = random_flips(symbols, codeword);
      if (!caught || group_parity(flip) != '0) return flip;
      for (int cw = 0; cw < NUM_CW; cw++) begin
        for (int symbol = 0; symbol < RS_N; symbol++) begin
          symbol_t value = symbol_of(flip, cw, symbol);
          if (value == 8'h00) continue;
          value ^= (value == 8'h01) ? 8'h02 : 8'h01;
          return with_symbol(flip, cw, symbol, value);
        end
      end
      return flip;
    endfunction

    function line_t force_pins(line_t line, longint when, bit on_link);
      if (pins_stuck == 0) return line;
      for (int pin = 0; pin < NUM_PINS; pin++) begin
        if (!pin_stuck[pin] || pin_on_link[pin] != on_link || when < pin_from[pin]) continue;
        for (int cw = 0; cw < NUM_CW; cw++) line = with_symbol(line, cw, pin, {8{pin_value[pin]}});
      end
      return line;
    endfunction

    function void stick_pin(int pin, bit value, longint from, bit on_link);
      if (!pin_stuck[pin]) pins_stuck++;
      pin_stuck[pin] = 1'b1;
      pin_ever_stuck[pin] = 1'b1;
      pin_value[pin] = value;
      pin_from[pin] = from < 0 ? cycle : from;
      pin_on_link[pin] = on_link;
    endfunction

    function void release_pin(int pin);
      if (pin_stuck[pin]) pins_stuck--;
      pin_stuck[pin] = 1'b0;
    endfunction

    function void maybe_stick_random_pin(longint when);
      if (random_pin_used || !chance(stuck_rate)) return;
      stick_pin(int'(rand32() % NUM_PINS), rand32() % 2 == 1, when, stuck_on_link);
      random_pin_used = 1'b1;
      count_injection("stuck_pin");
    endfunction

    function int unsigned bank_key(int bank, row_t row, col_t col);
      dram_addr_t addr;
      addr.bank = bank_addr_t'(bank);
      addr.row  = row;
      addr.col  = col;
      return line_key(addr);
    endfunction

    // Refresh accounting

    function void ref_pay(int bank);
      if (ref_intervals - ref_paid[bank] > -ref_limit) ref_paid[bank]++;
      else ref_unpaid++;
    endfunction

    function void ref_seen();
      if (ref_started) return;
      ref_started = 1'b1;
      ref_intervals = 1;
      ref_next_boundary = cycle + longint'(timing.t_refi);
    endfunction

    function void ref_tick();
      if (!ref_started || cycle < ref_next_boundary) return;
      ref_intervals++;
      ref_next_boundary += longint'(timing.t_refi);
      for (int bank = 0; bank < bank_count; bank++) begin
        int debt = ref_intervals - ref_paid[bank];
        if (debt > ref_worst) begin
          ref_worst = debt;
          ref_worst_bank = bank;
          ref_worst_cycle = cycle;
        end
        if (debt > ref_limit + 1)
          violation("REF_LATE", bank, $sformatf(
                    "owes %0d refreshes, limit %0d + 1, last REFPB @%0d, last REFAB @%0d",
                    debt,
                    ref_limit,
                    last_ref[bank],
                    last_refab
                    ));
      end
    endfunction

    function int ref_debt(int bank);
      return ref_started ? ref_intervals - ref_paid[bank] : 0;
    endfunction

    // Per-command rules and execution

    function void close_bank(int bank, cmd_e kind);
      gap(RULE_TRAS, last_act[bank], CMD_ACT, bank, kind, bank, int'(timing.t_ras));
      gap(RULE_TRTP, last_rd[bank], CMD_RD, bank, kind, bank, int'(timing.t_rtp));
      gap(RULE_TWR, last_wr[bank], CMD_WR, bank, kind, bank, int'(timing.t_wr));
      bank_open[bank] = 1'b0;
      open_count--;
      last_pre[bank] = cycle;
      pre_kind[bank] = kind;
    endfunction

    // Only the latest command of another bank group can bind the short spacings
    function void column_spacing(cmd_e kind, int bank, int group);
      last_cmd_t other = col_latest.group != group ? col_latest : col_other;
      gap(RULE_TCCD_L, group_col[group], group_col_kind[group], group_col_bank[group], kind, bank,
          int'(timing.t_ccd_l));
      gap(RULE_TCCD_S, other.cycle, other.kind, other.bank, kind, bank, int'(timing.t_ccd_s));
      if (kind == CMD_RD) begin
        other = wr_latest.group != group ? wr_latest : wr_other;
        gap(RULE_TWTR_L, group_wr[group], CMD_WR, group_wr_bank[group], kind, bank,
            int'(timing.t_wtr_l));
        gap(RULE_TWTR_S, other.cycle, CMD_WR, other.bank, kind, bank, int'(timing.t_wtr_s));
      end
    endfunction

    function void note_column(cmd_e kind, int bank, int group);
      last_cmd_t now_cmd = '{cycle: cycle, group: group, bank: bank, kind: kind};
      if (col_latest.group != group) col_other = col_latest;
      col_latest = now_cmd;
      group_col[group] = cycle;
      group_col_kind[group] = kind;
      group_col_bank[group] = bank;
      if (kind != CMD_WR) return;
      if (wr_latest.group != group) wr_other = wr_latest;
      wr_latest = now_cmd;
      group_wr[group] = cycle;
      group_wr_bank[group] = bank;
    endfunction

    // Whether a RD to `bank` on `row` in this cycle meets every rule against
    // the commands of earlier cycles, without reporting anything
    function bit read_legal(int bank, row_t row);
      int group = bank >> BA_W;
      last_cmd_t other = col_latest.group != group ? col_latest : col_other;
      last_cmd_t other_wr = wr_latest.group != group ? wr_latest : wr_other;
      if (in_error || !bank_open[bank] || bank_row[bank] != row) return 1'b0;
      if (cycle - last_act[bank] < longint'(timing.t_rcd)) return 1'b0;
      if (cycle - group_col[group] < longint'(timing.t_ccd_l)) return 1'b0;
      if (cycle - other.cycle < longint'(timing.t_ccd_s)) return 1'b0;
      if (cycle - group_wr[group] < longint'(timing.t_wtr_l)) return 1'b0;
      if (cycle - other_wr.cycle < longint'(timing.t_wtr_s)) return 1'b0;
      if (cycle - last_refab < longint'(timing.t_rfc_ab)) return 1'b0;
      return cycle - last_mrw >= longint'(timing.t_mrd);
    endfunction

    // REFPB to other banks of the stack ID, and ACT to them when `kind` is REFPB
    function void refresh_spacing(cmd_e kind, int bank);
      int first = bank - bank % BANKS_PER_SID;
      for (int other = first; other < first + BANKS_PER_SID; other++) begin
        if (other == bank) continue;
        gap(RULE_TRREFD, last_ref[other], CMD_REFPB, other, kind, bank, int'(timing.t_rrefd));
        if (kind == CMD_REFPB)
          gap(RULE_TRREFD, last_act[other], CMD_ACT, other, kind, bank, int'(timing.t_rrefd));
      end
    endfunction

    function bit do_activate(int bank, row_t row);
      int sid = bank / BANKS_PER_SID;
      int group = bank >> BA_W;
      int oldest = sid * FAW_ACTS + faw_next[sid];
      if (bank_open[bank]) begin
        violation("ACT_OPEN", bank, $sformatf(
                  "ACT @%0d to a bank open since ACT @%0d", cycle, last_act[bank]));
        return 1'b0;
      end
      gap(RULE_TRP, last_pre[bank], pre_kind[bank], bank, CMD_ACT, bank, int'(timing.t_rp));
      gap(RULE_TRC, last_act[bank], CMD_ACT, bank, CMD_ACT, bank, int'(timing.t_rc));
      gap(RULE_TRFCPB, last_ref[bank], CMD_REFPB, bank, CMD_ACT, bank, int'(timing.t_rfc_pb));
      for (int other = sid << BG_W; other < (sid + 1) << BG_W; other++) begin
        bit same = other == group;
        gap(same ? RULE_TRRD_L : RULE_TRRD_S, group_act[other], CMD_ACT, group_act_bank[other],
            CMD_ACT, bank, same ? int'(timing.t_rrd_l) : int'(timing.t_rrd_s));
      end
      gap(RULE_TFAW, faw_act[oldest], CMD_ACT, faw_bank[oldest], CMD_ACT, bank, int'(timing.t_faw));
      refresh_spacing(CMD_ACT, bank);

      bank_open[bank] = 1'b1;
      open_count++;
      bank_row[bank] = row;
      last_act[bank] = cycle;
      group_act[group] = cycle;
      group_act_bank[group] = bank;
      faw_act[oldest] = cycle;
      faw_bank[oldest] = bank;
      faw_next[sid] = (faw_next[sid] + 1) % FAW_ACTS;
      return 1'b1;
    endfunction

    function bit do_read(int bank, col_t col);
      int group = bank >> BA_W;
      int unsigned key;
      longint when;
      line_t line;
      line_t sent;
      beat_par_t par;
      bit lost = 1'b0;
      if (!bank_open[bank]) begin
        violation("RD_CLOSED", bank, $sformatf(
                  "RD @%0d, closed by %s @%0d", cycle, cmd_name(pre_kind[bank]), last_pre[bank]));
        return 1'b0;
      end
      gap(RULE_TRCD, last_act[bank], CMD_ACT, bank, CMD_RD, bank, int'(timing.t_rcd));
      column_spacing(CMD_RD, bank, group);
      last_rd[bank] = cycle;
      last_rd_any   = cycle;
      last_rd_bank  = bank;
      note_column(CMD_RD, bank, group);

      // Stored line, with any new cell error kept in the array
      key  = bank_key(bank, bank_row[bank], col);
      line = store.exists(key) ? store[key] : '0;
      if (cell_faults.size() > 0 && cell_faults[0].at <= cycle) begin
        line ^= random_flips(cell_faults[0].symbols, cell_faults[0].codeword);
        void'(cell_faults.pop_front());
        store[key] = line;
        count_injection("cell");
      end else if (chance(cell_rate)) begin
        line ^= random_flips(cell_symbols, cell_codeword);
        store[key] = line;
        count_injection("cell");
      end

      // What the stack drives, then what the link delivers
      when = cycle + longint'(timing.rl) + longint'(rd_delay);
      maybe_stick_random_pin(when);
      sent = force_pins(line, when, 1'b0);
      par  = group_parity(sent);
      if (link_faults.size() > 0 && link_faults[0].at <= cycle) begin
        lost = link_faults[0].lost;
        sent ^= link_faults[0].flip;
        if (!link_faults[0].caught) par = group_parity(sent);
        void'(link_faults.pop_front());
        count_injection(lost ? "read_loss" : "link");
      end else if (chance(loss_rate)) begin
        lost = 1'b1;
        count_injection("read_loss");
      end else if (chance(link_rate)) begin
        sent ^= link_flip(link_symbols, link_codeword, link_caught);
        if (!link_caught) par = group_parity(sent);
        count_injection("link");
      end
      sent = force_pins(sent, when, 1'b1);
      if (log_reads)
        read_log.push_back('{cycle: cycle, key: key, sent: sent, par: par, lost: lost,
                             written: written.exists(key) ? written[key] : '0});
      if (lost) return 1'b1;
      if (read_out.exists(when))
        violation("RDATA_COLLISION", bank, $sformatf(
                  "read data of RD @%0d lands in cycle %0d on earlier read data", cycle, when));
      read_out[when] = '{valid: 1'b1, data: sent.data, check: sent.check, par: par};
      reads_returned++;
      return 1'b1;
    endfunction

    function bit do_write(int bank, col_t col);
      int group = bank >> BA_W;
      longint when = cycle + longint'(timing.wl);
      write_due_t due = write_due[when];
      if (!bank_open[bank]) begin
        violation("WR_CLOSED", bank, $sformatf(
                  "WR @%0d, closed by %s @%0d", cycle, cmd_name(pre_kind[bank]), last_pre[bank]));
        return 1'b0;
      end
      gap(RULE_TRCD, last_act[bank], CMD_ACT, bank, CMD_WR, bank, int'(timing.t_rcd));
      column_spacing(CMD_WR, bank, group);
      gap(RULE_TRTW, last_rd_any, CMD_RD, last_rd_bank, CMD_WR, bank, int'(timing.t_rtw));
      last_wr[bank] = cycle;
      note_column(CMD_WR, bank, group);

      due.execute = 1'b1;
      due.key = bank_key(bank, bank_row[bank], col);
      if (write_faults.size() > 0 && write_faults[0].at <= cycle) begin
        due.flip = 1'b1;
        due.group = pick(BEAT_GROUPS, write_faults[0].group);
        due.symbol = pick(RS_N, write_faults[0].symbol);
        due.bit_index = pick(4, write_faults[0].bit_index);
        void'(write_faults.pop_front());
      end else if (chance(write_parity_rate)) begin
        due.flip = 1'b1;
        due.group = pick(BEAT_GROUPS, -1);
        due.symbol = pick(RS_N, -1);
        due.bit_index = pick(4, -1);
      end
      write_due[when] = due;
      return 1'b1;
    endfunction

    function bit do_precharge_all();
      if (open_count == 0) return 1'b1;
      for (int bank = 0; bank < bank_count; bank++) begin
        if (!bank_open[bank]) continue;
        close_bank(bank, CMD_PREA);
        bank_cycle[bank] = cycle;
        bank_cycle_cmd[bank] = CMD_PREA;
      end
      return 1'b1;
    endfunction

    function bit do_refresh_bank(int bank);
      if (bank_open[bank]) begin
        violation("REFPB_OPEN", bank, $sformatf(
                  "REFPB @%0d to a bank open since ACT @%0d", cycle, last_act[bank]));
        return 1'b0;
      end
      gap(RULE_TRP, last_pre[bank], pre_kind[bank], bank, CMD_REFPB, bank, int'(timing.t_rp));
      gap(RULE_TRFCPB, last_ref[bank], CMD_REFPB, bank, CMD_REFPB, bank, int'(timing.t_rfc_pb));
      refresh_spacing(CMD_REFPB, bank);
      last_ref[bank] = cycle;
      ref_seen();
      ref_pay(bank);
      return 1'b1;
    endfunction

    function int first_open_bank();
      for (int bank = 0; bank < bank_count; bank++) if (bank_open[bank]) return bank;
      return -1;
    endfunction

    function bit do_refresh_all();
      int latest = 0;
      int open_bank = first_open_bank();
      if (open_bank >= 0) begin
        violation("REFAB_OPEN", open_bank, $sformatf(
                  "REFAB @%0d with %0d open banks, this one since ACT @%0d",
                  cycle,
                  open_count,
                  last_act[open_bank]
                  ));
        return 1'b0;
      end
      for (int bank = 1; bank < bank_count; bank++) begin
        if (last_pre[bank] > last_pre[latest]) latest = bank;
      end
      gap(RULE_TRP, last_pre[latest], pre_kind[latest], latest, CMD_REFAB, -1, int'(timing.t_rp));
      last_refab = cycle;
      ref_seen();
      for (int bank = 0; bank < bank_count; bank++) ref_pay(bank);
      return 1'b1;
    endfunction

    function bit do_mode_write(phy_cmd_t c);
      int open_bank = first_open_bank();
      if (!is_clear(c) && open_bank >= 0) begin
        violation("MRW_OPEN", open_bank, $sformatf(
                  "MRW @%0d with %0d open banks, this one since ACT @%0d",
                  cycle,
                  open_count,
                  last_act[open_bank]
                  ));
        return 1'b0;
      end
      last_mrw = cycle;
      mode_reg[c.mr_addr] = c.mr_data;
      return 1'b1;
    endfunction

    function void execute(phy_cmd_t c);
      int bank = int'(c.bank);
      int subject = per_bank(c.cmd) ? bank : -1;
      bit done;
      if (!is_clear(c))
        gap(RULE_TRFCAB, last_refab, CMD_REFAB, -1, c.cmd, subject, int'(timing.t_rfc_ab));
      gap(RULE_TMRD, last_mrw, CMD_MRW, -1, c.cmd, subject, int'(timing.t_mrd));
      if (per_bank(c.cmd)) begin
        if (bank_cycle[bank] == cycle) begin
          string text = $sformatf(
              "%s and %s in cycle %0d", cmd_name(bank_cycle_cmd[bank]), cmd_name(c.cmd), cycle
          );
          violation("BANK_TWICE", bank, text);
          return;
        end
        bank_cycle[bank] = cycle;
        bank_cycle_cmd[bank] = c.cmd;
      end
      case (c.cmd)
        CMD_PRE: begin
          if (bank_open[bank]) close_bank(bank, CMD_PRE);
          done = 1'b1;
        end
        CMD_PREA: done = do_precharge_all();
        CMD_ACT: done = do_activate(bank, c.row);
        CMD_RD: done = do_read(bank, c.col);
        CMD_WR: done = do_write(bank, c.col);
        CMD_REFPB: done = do_refresh_bank(bank);
        CMD_REFAB: done = do_refresh_all();
        default: done = do_mode_write(c);
      endcase
      if (done) begin
        executed[c.cmd]++;
        if (log_cmds)
          cmd_log.push_back('{cycle: cycle, kind: c.cmd, bank: bank, row: c.cmd == CMD_ACT ? c.row : bank_row[bank],
                              col: c.col, cmd_cycle: cycle});
        note_executed(c);
      end
    endfunction

    // The first pending directed fault that matches, else the random rate. A
    // fault with `skip` left lets that many matching commands pass first.
    function bit take_cmd_fault(int slot, phy_cmd_t c);
      foreach (cmd_faults[index]) begin
        cmd_fault_t fault = cmd_faults[index];
        if (fault.at > cycle) continue;
        if (fault.slot >= 0 && fault.slot != slot) continue;
        if (fault.cmd >= 0 && fault.cmd != int'(c.cmd)) continue;
        if (fault.bank >= 0 && (!per_bank(c.cmd) || fault.bank != int'(c.bank))) continue;
        case (fault.target)
          HIT_LIVE: if (in_error) continue;
          HIT_CLEAR: if (!is_clear(c)) continue;
          HIT_REPLAY: if (in_error || owed_index(c, shadow_row[int'(c.bank)]) < 0) continue;
          HIT_BESIDE_COLUMN: if (in_error || column_cycle != cycle) continue;
          HIT_OWED_REFRESH: if (in_error || !owed_bank_refreshing()) continue;
          default: ;
        endcase
        if (fault.skip > 0) begin
          cmd_faults[index].skip--;
          continue;
        end
        cmd_faults.delete(index);
        count_injection("cmd_parity");
        return 1'b1;
      end
      // Random faults spare the error state; directed ones can hit the clearing write
      if (!in_error && chance(cmd_parity_rate)) begin
        count_injection("cmd_parity");
        return 1'b1;
      end
      return 1'b0;
    endfunction

    // Owed commands

    function bit owes_replay(cmd_e kind);
      return kind inside {CMD_RD, CMD_WR, CMD_MRW};
    endfunction

    function int owed_index(phy_cmd_t c, row_t row);
      foreach (owed[index]) begin
        if (owed[index].kind != c.cmd) continue;
        if (c.cmd == CMD_MRW) begin
          if (owed[index].mr_addr == c.mr_addr) return index;
        end else if (owed[index].bank == int'(c.bank) && owed[index].row == row &&
                     owed[index].col == c.col) begin
          return index;
        end
      end
      return -1;
    endfunction

    function void count_line(ref int unsigned counts[int unsigned], input int unsigned key);
      if (counts.exists(key)) counts[key]++;
      else counts[key] = 1;
    endfunction

    // A dropped command stays owed until the stack executes it. A replay that
    // is dropped again is the same owed command, not a new one.
    function void note_dropped(phy_cmd_t c);
      int bank = int'(c.bank);
      if (c.cmd == CMD_ACT) shadow_row[bank] = c.row;
      if (c.cmd inside {CMD_RD, CMD_WR})
        count_line(line_drops, bank_key(bank, shadow_row[bank], c.col));
      if (c.cmd == CMD_REFPB) ref_owed[bank]++;
      if (c.cmd == CMD_REFAB) refab_owed++;
      if (!owes_replay(c.cmd) || is_clear(c) || owed_index(c, shadow_row[bank]) >= 0) return;
      begin
        // A dropped write-parity resend keeps the place of its first WR in
        // the command window, so it goes ahead of younger owed commands
        int unsigned key = bank_key(bank, shadow_row[bank], c.col);
        longint place = (c.cmd == CMD_WR && wpe_first.exists(key)) ? wpe_first[key] : cycle;
        int at = owed.size();
        owed_cmd_t entry = '{kind: c.cmd, bank: bank, row: shadow_row[bank], col: c.col,
                             mr_addr: c.mr_addr, drop_cycle: cycle, window_cycle: place};
        foreach (owed[index]) begin
          if (owed[index].window_cycle > place) begin
            at = index;
            break;
          end
        end
        owed.insert(at, entry);
      end
    endfunction

    function int first_owed_column();
      foreach (owed[index]) if (owed[index].kind inside {CMD_RD, CMD_WR}) return index;
      return -1;
    endfunction

    function bit owed_column_on(int bank);
      foreach (owed[index]) if (owed[index].kind inside {CMD_RD, CMD_WR} && owed[index].bank == bank) return 1'b1;
      return 1'b0;
    endfunction

    // A per-bank refresh that the stack executed in an earlier cycle is still
    // running on the bank of the oldest owed read or write
    function bit owed_bank_refreshing();
      int index = first_owed_column();
      int bank;
      if (index < 0) return 1'b0;
      bank = owed[index].bank;
      return last_ref[bank] != NEVER && last_ref[bank] < cycle &&
          last_ref[bank] + longint'(timing.t_rfc_pb) > cycle;
    endfunction

    function void note_replay(bit column, int bank);
      recovery_t rec;
      int last = recoveries.size() - 1;
      replays++;
      if (last < 0) return;
      rec = recoveries[last];
      if (rec.first_replay < 0) rec.first_replay = cycle;
      if (column) begin
        if (rec.first_column < 0) begin
          rec.first_column = cycle;
          rec.column_bank = bank;
          rec.refresh_wait = last_ref[bank] != NEVER &&
              last_ref[bank] + longint'(timing.t_rfc_pb) > rec.alert_cycle;
        end
        rec.last_column = cycle;
      end
      recoveries[last] = rec;
    endfunction

    function void note_executed(phy_cmd_t c);
      int bank = int'(c.bank);
      int index;
      if (c.cmd == CMD_ACT) shadow_row[bank] = c.row;
      if (c.cmd == CMD_RD) count_line(line_reads, bank_key(bank, bank_row[bank], c.col));
      if (c.cmd == CMD_WR) count_line(line_writes, bank_key(bank, bank_row[bank], c.col));
      if (c.cmd inside {CMD_RD, CMD_WR}) begin
        column_cycle = cycle;
        column_kind = c.cmd;
        column_addr.bank = c.bank;
        column_addr.row = bank_row[bank];
        column_addr.col = c.col;
      end
      if (c.cmd == CMD_REFPB && owed_column_on(bank)) owed_refreshes++;
      if (c.cmd == CMD_REFPB && ref_owed[bank] > 0) begin
        ref_owed[bank]--;
        note_replay(1'b0, bank);
      end
      if (c.cmd == CMD_REFAB && refab_owed > 0) begin
        refab_owed--;
        note_replay(1'b0, -1);
      end
      if (!owes_replay(c.cmd) || is_clear(c)) return;
      index = owed_index(c, c.cmd == CMD_MRW ? row_t'(0) : bank_row[bank]);
      if (index < 0) return;
      if (c.cmd != CMD_MRW && index != first_owed_column()) begin
        replay_order++;
        $display("[stack PC%0d] cycle %0d: %s bank %0d col %0d replayed ahead of an older owed command",
                 pc, cycle, cmd_name(c.cmd), bank, c.col);
      end
      owed.delete(index);
      note_replay(c.cmd != CMD_MRW, bank);
    endfunction

    function void note_alert(int slot, phy_cmd_t c);
      recoveries.push_back('{fail_cycle: cycle, alert_cycle: cycle + longint'(timing.alert_lat),
                             slot: slot, kind: c.cmd, command: c, first_replay: -1, first_column: -1,
                             last_column: -1, column_bank: -1, refresh_wait: 1'b0,
                             beside_valid: column_cycle == cycle, beside_kind: column_kind,
                             beside: column_addr});
    endfunction

    // After a controller reset nothing dropped before it is owed any more
    function void forget_owed();
      owed.delete();
      wpe_first.delete();
      wpe_errors.delete();
      foreach (ref_owed[bank]) ref_owed[bank] = 0;
      refab_owed = 0;
    endfunction

    function int unsigned owed_left();
      return owed.size();
    endfunction

    function int unsigned line_count(dram_addr_t addr, cmd_e kind, bit drops);
      int unsigned key = line_key(addr);
      if (drops) return line_drops.exists(key) ? line_drops[key] : 0;
      if (kind == CMD_RD) return line_reads.exists(key) ? line_reads[key] : 0;
      return line_writes.exists(key) ? line_writes[key] : 0;
    endfunction

    function void take_command(int slot, phy_cmd_t c);
      bit sent_ok = c.par == cmd_parity(c);
      bit known = known_cmd(c.cmd);

      // What the controller sent
      if (!sent_ok) begin
        string text = $sformatf("%s in slot %0d has bad parity", cmd_name(c.cmd), slot);
        violation("CMD_PARITY", -1, text);
      end
      if (!known)
        violation("CODE", -1, $sformatf("unknown command code %0h in slot %0d", c.cmd, slot));
      else begin
        if (slot_of(c.cmd) != slot)
          violation("SLOT", -1, $sformatf("%s in slot %0d", cmd_name(c.cmd), slot));
        if (!fields_clean(c))
          violation("FIELDS", -1, $sformatf(
                    "%s in slot %0d has nonzero unused fields", cmd_name(c.cmd), slot));
      end

      // The controller sends data for every write it issues, executed or not
      if (c.cmd == CMD_WR)
        write_due[cycle+longint'(timing.wl)] = '{cmd_cycle: cycle, execute: 1'b0, default: 0};

      // What the stack received
      if (!(sent_ok ^ take_cmd_fault(slot, c))) begin
        dropped[c.cmd]++;
        if (known) note_dropped(c);
        // In the error state only a bad clearing write raises a new alert
        if (!in_error || is_clear(c)) begin
          in_error = 1'b1;
          alert_due[cycle+longint'(timing.alert_lat)] = slot;
          alerts++;
          note_alert(slot, c);
        end
        return;
      end
      if (in_error && !is_clear(c)) begin
        dropped[c.cmd]++;
        if (known) note_dropped(c);
        return;
      end
      if (is_clear(c)) in_error = 1'b0;
      if (!known) return;
      if (per_bank(c.cmd) && int'(c.bank.sid) >= num_sid) begin
        violation("BANK_RANGE", -1, $sformatf(
                  "%s to stack ID %0d of %0d", cmd_name(c.cmd), c.bank.sid, num_sid));
        return;
      end
      execute(c);
    endfunction

    // Parity of the data as sent, or, under a dead-pin mark of the
    // controller, of the data with one pin that is or was stuck at its level.
    // The mark outlives a pin that the test releases.
    function bit parity_as_sent(line_t line, beat_par_t par);
      if (group_parity(line) == par) return 1'b1;
      for (int pin = 0; pin < NUM_PINS; pin++) begin
        line_t forced = line;
        if (!pin_ever_stuck[pin]) continue;
        for (int cw = 0; cw < NUM_CW; cw++) forced = with_symbol(forced, cw, pin, {8{pin_value[pin]}});
        if (group_parity(forced) == par) return 1'b1;
      end
      return 1'b0;
    endfunction

    function void take_write_data(phy_data_t wdata);
      write_due_t due;
      line_t received;
      if (!write_due.exists(cycle)) begin
        if (wdata.valid)
          violation("WDATA_UNEXPECTED", -1, $sformatf(
                    "write data with no WR @%0d", cycle - longint'(timing.wl)));
        return;
      end
      due = write_due[cycle];
      write_due.delete(cycle);

      // Data cut off by a controller reset
      if (due.cut) begin
        if (wdata.valid)
          violation("WDATA_UNEXPECTED", -1, $sformatf(
                    "write data after a controller reset, for WR @%0d", due.cmd_cycle));
        if (due.execute) writes_cut++;
        return;
      end
      if (!wdata.valid) begin
        violation("WDATA_MISSING", -1, $sformatf("no write data for WR @%0d", due.cmd_cycle));
        return;
      end
      received = '{data: wdata.data, check: wdata.check};
      if (!parity_as_sent(received, wdata.par))
        violation("WDATA_PARITY", -1, $sformatf(
                  "write data of WR @%0d has bad beat-group parity", due.cmd_cycle));
      if (!due.execute) return;
      written[due.key] = '{data: wdata.data, check: wdata.check};

      maybe_stick_random_pin(cycle);
      received = force_pins(received, cycle, 1'b1);
      if (due.flip) begin
        int codeword = due.group / 2;
        int position = 4 * (due.group % 2) + due.bit_index;
        symbol_t value = symbol_of(received, codeword, due.symbol) ^ symbol_t'(1 << position);
        received = with_symbol(received, codeword, due.symbol, value);
        count_injection("write_parity");
      end
      if (group_parity(received) != wdata.par) begin
        longint when = due.cmd_cycle + longint'(timing.wpe_lat);
        if (when <= cycle) when = cycle + 1;
        wpe_due[when] = 1'b1;
        wpe_count++;
        if (log_cmds)
          cmd_log.push_back('{cycle: when, kind: CMD_NOP, bank: -1, row: '0, col: '0, cmd_cycle: due.cmd_cycle});
        // The fourth error ends the resends, and the write is confirmed
        if (!wpe_first.exists(due.key)) begin
          wpe_first[due.key]  = due.cmd_cycle;
          wpe_errors[due.key] = 0;
        end
        wpe_errors[due.key]++;
        if (wpe_errors[due.key] >= 4) begin
          wpe_first.delete(due.key);
          wpe_errors.delete(due.key);
        end
      end else if (wpe_first.exists(due.key)) begin
        wpe_first.delete(due.key);
        wpe_errors.delete(due.key);
      end
      store[due.key] = force_pins(received, cycle, 1'b0);
      writes_stored++;
    endfunction

    // One clock edge: the inputs of the cycle that ends, the outputs of the next one
    function void step(phy_cmd_slots_t cmd, phy_data_t wdata, output phy_data_t rdata,
                       output phy_alert_t alert, output logic wpe);
      longint next = cycle + 1;
      if (probe_bank >= 0) probe_legal[cycle] = read_legal(probe_bank, probe_row);
      if (!listening) write_due.delete(cycle);
      if (listening) begin
        take_write_data(wdata);
        for (int slot = 0; slot < NUM_SLOTS; slot++) begin
          if (cmd[slot].valid && cmd[slot].cmd != CMD_NOP) take_command(slot, cmd[slot]);
        end
      end
      ref_tick();

      rdata = '0;
      if (read_out.exists(next)) begin
        rdata = read_out[next];
        read_out.delete(next);
      end
      alert = '0;
      if (alert_due.exists(next)) begin
        int slot = alert_due[next];
        alert = '{valid: 1'b1, slot: slot[1:0]};
        alert_due.delete(next);
      end
      wpe = wpe_due.exists(next);
      if (wpe) wpe_due.delete(next);
      cycle = next;
    endfunction

    // Configuration, backdoor and statistics

    // The model stops listening while the controller is in reset, and a
    // controller in reset cannot send the data of a WR it has already
    // issued. Such a WR is not a fault. An executed one leaves its line as
    // it was, which is one of the values an undriven write may leave.
    function void set_listen(bit on);
      if (!on) foreach (write_due[when]) write_due[when].cut = 1'b1;
      listening = on;
    endfunction

    function void set_timing(timing_cfg_t value);
      timing = value;
      if (value.rl < 1 || value.wl < 1 || value.alert_lat < 1 || value.wpe_lat <= value.wl ||
          value.t_refi < 1)
        violation("CONFIG", -1, "need rl, wl, alert_lat, t_refi >= 1 and wpe_lat > wl");
    endfunction

    function void set_phy_rd_delay(int delay);
      if (delay < 0 || delay > 7) violation("CONFIG", -1, $sformatf("PHY read delay %0d", delay));
      else rd_delay = delay;
    endfunction

    function dram_addr_t map_line(line_addr_t line, bit hash);
      dram_addr_t  addr = '0;
      int unsigned sid_w = $clog2(num_sid);
      addr.bank.bg = line[1:0];
      addr.col = line[5:2];
      addr.bank.ba = line[7:6];
      addr.bank.sid = sid_t'((32'(line) >> 8) & ((1 << sid_w) - 1));
      addr.row = row_t'(32'(line) >> (8 + sid_w));
      if (hash) begin
        addr.bank.ba ^= addr.row[1:0];
        addr.bank.bg ^= addr.row[3:2];
      end
      return addr;
    endfunction

    function void cell_error(dram_addr_t addr, int codeword, int symbol, symbol_t flip);
      int unsigned key = line_key(addr);
      line_t line = store.exists(key) ? store[key] : '0;
      store[key] = with_symbol(line, codeword, symbol, symbol_of(line, codeword, symbol) ^ flip);
      count_injection("cell");
    endfunction

    function void clear_faults();
      cmd_faults.delete();
      write_faults.delete();
      link_faults.delete();
      cell_faults.delete();
      foreach (pin_stuck[pin]) pin_stuck[pin] = 1'b0;
      pins_stuck = 0;
      cmd_parity_rate = 0.0;
      write_parity_rate = 0.0;
      link_rate = 0.0;
      loss_rate = 0.0;
      cell_rate = 0.0;
      stuck_rate = 0.0;
    endfunction

    function void report();
      $display("[stack PC%0d] %0d cycles, %0d violations", pc, cycle, violations);
      foreach (rule_count[rule]) $display("[stack PC%0d]   %s: %0d", pc, rule, rule_count[rule]);
      $display(
          "[stack PC%0d] executed ACT %0d PRE %0d PREA %0d RD %0d WR %0d REFPB %0d REFAB %0d MRW %0d",
          pc, executed[CMD_ACT], executed[CMD_PRE], executed[CMD_PREA], executed[CMD_RD],
          executed[CMD_WR], executed[CMD_REFPB], executed[CMD_REFAB], executed[CMD_MRW]);
      $display("[stack PC%0d] reads returned %0d, writes stored %0d, cut by a reset %0d, lines held %0d", pc,
               reads_returned, writes_stored, writes_cut, store.num());
      $display("[stack PC%0d] alerts %0d, write-parity errors %0d", pc, alerts, wpe_count);
      $display("[stack PC%0d] replays %0d, out of order %0d, still owed %0d, refreshes of owed banks %0d", pc,
               replays, replay_order, owed.size(), owed_refreshes);
      foreach (recoveries[index]) begin
        recovery_t rec = recoveries[index];
        $display("[stack PC%0d]   alert %0d: %s in slot %0d @%0d, alert @%0d, first replay %0d, first column %0d%s",
                 pc, index, cmd_name(rec.kind), rec.slot, rec.fail_cycle, rec.alert_cycle,
                 rec.first_replay < 0 ? -1 : rec.first_replay - rec.alert_cycle,
                 rec.first_column < 0 ? -1 : rec.first_column - rec.alert_cycle,
                 rec.refresh_wait ? " behind a refresh of its bank" : "");
      end
      if (!ref_started) $display("[stack PC%0d] refresh: none seen", pc);
      else
        $display(
            "[stack PC%0d] refresh: worst debt %0d on bank %0d at cycle %0d (limit %0d + 1)",
            pc,
            ref_worst,
            ref_worst_bank,
            ref_worst_cycle,
            ref_limit
        );
      if (ref_unpaid != 0)
        $display(
            "[stack PC%0d] refresh: %0d refreshes earned nothing past the credit limit",
            pc,
            ref_unpaid
        );
      foreach (injections[kind]) begin
        $display("[stack PC%0d]   injected %s: %0d", pc, kind, injections[kind]);
      end
    endfunction

  endclass

endpackage
