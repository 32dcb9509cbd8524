// Stack side of the unit testbench: the stack rules on the slot registers,
// kept apart from the design's own timers, plus the stack's error behaviour
// (command parity faults, dropping until the clearing write, alerts and
// write-parity errors), read data returned at the read latency with link
// losses on request, and a count of how often each read and write executed
module issue_rule_checker
  import ilo_pkg::*;
#(
    parameter int unsigned NUM_SID = 4
) (
    input  logic           clk_i,
    input  phy_cmd_slots_t slots_i,
    input  col_issue_t     col_issue_i,
    input  timing_cfg_t    timing_i,
    input  int unsigned    postpone_i,
    output phy_alert_t     alert_o,
    output logic           wpe_o,
    output phy_data_t      rdata_o
);

  localparam int unsigned NumBanks = NUM_SID * BANKS_PER_SID;
  localparam int unsigned NumGroups = NUM_SID * 4;
  localparam longint Never = -1000000;

  longint      cycle = 0;
  int unsigned violations = 0;
  int unsigned commands          [    cmd_e];
  int unsigned column_cycles = 0;

  // Per bank
  bit          open              [ NumBanks];
  longint      last_act          [ NumBanks];
  longint      last_pre          [ NumBanks];
  longint      last_rd           [ NumBanks];
  longint      last_wr           [ NumBanks];
  longint      last_refpb        [ NumBanks];

  // Per bank group and stack ID
  longint      last_col_group    [NumGroups];
  longint      last_wr_group     [NumGroups];
  longint      last_act_group    [NumGroups];
  longint      last_act_sid      [  NUM_SID];
  longint      act_history       [  NUM_SID] [4];

  // Channel
  longint      last_col;
  longint      last_rd_any;
  longint      last_wr_any;
  longint      last_refab;
  longint      last_mrw;

  // Error state and injected faults. A fault hits the first command at or
  // after its cycle that matches its slot and command (-1 matches any).
  typedef struct {
    longint at;
    int     slot;
    int     cmd;
  } fault_t;

  fault_t      faults            [$];
  bit          in_error = 0;
  int          alert_due         [longint];
  bit          wpe_due           [longint];
  int unsigned alerts = 0;
  int unsigned dropped           [cmd_e];
  int unsigned clears_executed = 0;
  longint      last_alert_cmd = -1;
  longint      first_drop = -1;
  real         fault_rate = 0.0;

  // Executions per read entry and write tag, write-parity failures per write,
  // and whether each read was dropped, by cycle
  int unsigned rd_exec           [rd_tag_t];
  int unsigned wr_exec           [wr_tag_t];
  int unsigned wr_fails          [wr_tag_t];
  int unsigned wr_plan           [wr_tag_t];
  longint      wr_last_ok        [wr_tag_t];
  bit          rd_dropped_at     [longint];
  real         wpe_rate = 0.0;

  // Replay order. Each read and write is known by its tag and keyed by the
  // cycle its picker sent it (a replay or resend keeps the key). The stack
  // owes every dropped one until it executes, and an owed command that
  // executes must have the smallest key of all owed ones. Window order and
  // drop order differ for a resend dropped behind younger commands.
  longint      order_key         [int];
  longint      owed_key          [int];
  longint      owed_drop         [int];
  int unsigned order_checked = 0;
  int unsigned order_errors = 0;
  int unsigned order_split = 0;
  int unsigned wpe_injected = 0;

  // Read data on the link: every executed read returns the all-zero
  // codeword, unless its data is lost on the way
  typedef struct {
    rd_tag_t entry;
    bit      lost;
    longint  at;
  } rd_result_t;

  rd_result_t  rd_results        [$];
  bit          rdata_due         [longint];
  int unsigned lose_reads = 0;
  real         lose_rate = 0.0;
  int unsigned reads_lost = 0;
  int unsigned rd_lost           [rd_tag_t];

  // Error events the retry engine must report, in order of their returns
  typedef struct {
    longint     due;
    bit         alert;
    int         slot;
    dram_addr_t addr;
    wr_tag_t    entry;
    bit         exhausted;
  } cmd_expect_t;

  cmd_expect_t cmd_expect        [$];
  row_t        open_row          [ NumBanks];

  // Refresh debt, counted from the first refresh seen
  longint      first_refresh;
  longint      paid              [ NumBanks];
  int          worst_debt;

  initial begin
    for (int b = 0; b < NumBanks; b++) begin
      open[b] = 0;
      last_act[b] = Never;
      last_pre[b] = Never;
      last_rd[b] = Never;
      last_wr[b] = Never;
      last_refpb[b] = Never;
      paid[b] = 0;
    end
    for (int g = 0; g < NumGroups; g++) begin
      last_col_group[g] = Never;
      last_wr_group[g]  = Never;
      last_act_group[g] = Never;
    end
    for (int s = 0; s < NUM_SID; s++) begin
      last_act_sid[s] = Never;
      for (int i = 0; i < 4; i++) act_history[s][i] = Never;
    end
    last_col = Never;
    last_rd_any = Never;
    last_wr_any = Never;
    last_refab = Never;
    last_mrw = Never;
    first_refresh = -1;
    worst_debt = -100;
  end

  function automatic int bank_of(bank_addr_t bank);
    return int'(bank) % NumBanks;
  endfunction

  function automatic int group_of(bank_addr_t bank);
    return bank_of(bank) / 4;
  endfunction

  function automatic int sid_of(bank_addr_t bank);
    return bank_of(bank) / 16;
  endfunction

  task automatic fail(string rule, int slot, phy_cmd_t cmd, longint earlier);
    violations++;
    $display(
        "ERROR: cycle %0d: %s broken by %s in slot %0d (bank %0d), earlier command at cycle %0d",
        cycle, rule, cmd.cmd.name(), slot, bank_of(cmd.bank), earlier);
  endtask

  task automatic need(bit ok, string rule, int slot, phy_cmd_t cmd, longint earlier);
    if (!ok) fail(rule, slot, cmd, earlier);
  endtask

  function automatic bit is_clear(phy_cmd_t cmd);
    return cmd.cmd == CMD_MRW && cmd.mr_addr == MR_CLEAR_ADDR && cmd.mr_data == MR_CLEAR_DATA;
  endfunction

  function automatic bit take_fault(int slot, phy_cmd_t cmd);
    foreach (faults[i]) begin
      if (faults[i].at > cycle) continue;
      if (faults[i].slot >= 0 && faults[i].slot != slot) continue;
      if (faults[i].cmd >= 0 && faults[i].cmd != int'(cmd.cmd)) continue;
      faults.delete(i);
      return 1;
    end
    // Random faults spare the error state, as on the stack model
    if (!in_error && fault_rate > 0.0 && $urandom_range(999999) < int'(fault_rate * 1e6)) return 1;
    return 0;
  endfunction

  function automatic int tag_id(col_issue_t tag);
    return tag.write ? (1 << 16) | int'(tag.wr) : int'(tag.rd.entry);
  endfunction

  task automatic note_order(bit drop, longint t);
    int id;
    bit split;
    id = tag_id(col_issue_i);
    if (!order_key.exists(id)) order_key[id] = t;
    if (drop) begin
      if (!owed_key.exists(id)) begin
        owed_key[id]  = order_key[id];
        owed_drop[id] = t;
      end
      return;
    end
    if (!owed_key.exists(id)) return;
    split = 0;
    foreach (owed_key[o]) begin
      if (o == id) continue;
      if (owed_key[o] < owed_key[id]) begin
        order_errors++;
        $display("ERROR: cycle %0d: %s of tag %0h (sent at %0d) replayed ahead of tag %0h (sent at %0d)",
                 t, col_issue_i.write ? "write" : "read", id, owed_key[id], o, owed_key[o]);
      end
      if (owed_drop[o] < owed_drop[id]) split = 1;
    end
    if (split) order_split++;
    order_checked++;
    owed_key.delete(id);
    owed_drop.delete(id);
  endtask

  // What the stack does with a command: drop it, or execute it under the rules
  task automatic take_slot(int slot, phy_cmd_t cmd);
    bit fault;
    longint t;
    t = cycle;

    // Slot class and parity as sent
    case (slot)
      SLOT_PRE: need(cmd.cmd inside {CMD_PRE, CMD_PREA}, "slot class", slot, cmd, t);
      SLOT_ACT: need(cmd.cmd == CMD_ACT, "slot class", slot, cmd, t);
      SLOT_COL: need(cmd.cmd inside {CMD_RD, CMD_WR}, "slot class", slot, cmd, t);
      default:  need(cmd.cmd inside {CMD_REFPB, CMD_REFAB, CMD_MRW}, "slot class", slot, cmd, t);
    endcase
    need(cmd.par == cmd_parity(cmd), "parity", slot, cmd, t);
    need(int'(cmd.bank.sid) < NUM_SID, "stack ID range", slot, cmd, t);

    fault = take_fault(slot, cmd);
    if (fault) begin
      // In the error state only a bad clearing write raises a new alert
      if (!in_error || is_clear(cmd)) begin
        cmd_expect_t ev;
        alert_due[t+longint'(timing_i.alert_lat)] = slot;
        alerts++;
        last_alert_cmd = t;
        ev = '{due: t + longint'(timing_i.alert_lat) + 3, alert: 1, slot: slot, addr: '0,
               entry: '0, exhausted: 0};
        case (cmd.cmd)
          CMD_PRE, CMD_REFPB: ev.addr.bank = cmd.bank;
          CMD_ACT: begin
            ev.addr.bank = cmd.bank;
            ev.addr.row  = cmd.row;
          end
          CMD_RD, CMD_WR: begin
            ev.addr.bank = cmd.bank;
            ev.addr.row  = open_row[bank_of(cmd.bank)];
            ev.addr.col  = cmd.col;
          end
          default: ;
        endcase
        cmd_expect.push_back(ev);
      end
      in_error = 1;
    end
    if (slot == SLOT_COL && col_issue_i.valid) note_order(fault || in_error, t);
    if (fault || (in_error && !is_clear(cmd))) begin
      dropped[cmd.cmd]++;
      if (first_drop < 0) first_drop = t;
      if (cmd.cmd == CMD_RD && col_issue_i.valid) rd_dropped_at[t] = 1;
      return;
    end
    if (is_clear(cmd)) begin
      in_error = 0;
      clears_executed++;
    end

    // Executed reads and writes, and write-parity errors on writes
    if (cmd.cmd == CMD_RD && col_issue_i.valid) begin
      bit lost;
      rd_dropped_at[t] = 0;
      rd_exec[col_issue_i.rd.entry]++;
      lost = (lose_reads != 0) ||
             (lose_rate > 0.0 && $urandom_range(999999) < int'(lose_rate * 1e6));
      if (lose_reads != 0) lose_reads--;
      if (lost) begin
        reads_lost++;
        if (!rd_lost.exists(col_issue_i.rd.entry)) rd_lost[col_issue_i.rd.entry] = 0;
        rd_lost[col_issue_i.rd.entry]++;
      end else begin
        rdata_due[t+longint'(timing_i.rl)+longint'(timing_i.phy_rd_delay)] = 1;
      end
      rd_results.push_back('{entry: col_issue_i.rd.entry, lost: lost, at: t});
    end
    if (cmd.cmd == CMD_WR && col_issue_i.valid) begin
      wr_tag_t tag;
      bit fail;
      tag = col_issue_i.wr;
      wr_exec[tag]++;
      fail = 0;
      if (wr_plan.exists(tag) && wr_plan[tag] > 0) begin
        wr_plan[tag]--;
        fail = 1;
      end else if (wpe_rate > 0.0 && $urandom_range(999999) < int'(wpe_rate * 1e6)) begin
        fail = 1;
      end
      if (fail) begin
        wr_fails[tag]++;
        wpe_due[t+longint'(timing_i.wpe_lat)] = 1;
        cmd_expect.push_back('{due: t + longint'(timing_i.wpe_lat) + 3, alert: 0, slot: 0,
                               addr: '0, entry: tag, exhausted: wr_fails[tag] > 3});
        wpe_injected++;
        wr_last_ok.delete(tag);
      end else begin
        wr_last_ok[tag] = t;
      end
    end

    check_slot(slot, cmd);
  endtask

  task automatic check_slot(int slot, phy_cmd_t cmd);
    int b, g, s;
    longint t;
    t = cycle;
    b = bank_of(cmd.bank);
    g = group_of(cmd.bank);
    s = sid_of(cmd.bank);

    // Quiet times after all-bank commands
    if (!is_clear(cmd)) need(t - last_refab >= timing_i.t_rfc_ab, "tRFCab", slot, cmd, last_refab);
    need(t - last_mrw >= timing_i.t_mrd, "tMRD", slot, cmd, last_mrw);

    case (cmd.cmd)
      CMD_PRE: begin
        if (open[b]) begin
          need(t - last_act[b] >= timing_i.t_ras, "tRAS", slot, cmd, last_act[b]);
          need(t - last_rd[b] >= timing_i.t_rtp, "tRTP", slot, cmd, last_rd[b]);
          need(t - last_wr[b] >= timing_i.t_wr, "tWR", slot, cmd, last_wr[b]);
        end
        open[b] = 0;
        last_pre[b] = t;
      end
      CMD_PREA: begin
        for (int i = 0; i < NumBanks; i++) begin
          if (open[i]) begin
            need(t - last_act[i] >= timing_i.t_ras, "tRAS (PREA)", slot, cmd, last_act[i]);
            need(t - last_rd[i] >= timing_i.t_rtp, "tRTP (PREA)", slot, cmd, last_rd[i]);
            need(t - last_wr[i] >= timing_i.t_wr, "tWR (PREA)", slot, cmd, last_wr[i]);
          end
          open[i] = 0;
          last_pre[i] = t;
        end
      end
      CMD_ACT: begin
        need(!open[b], "ACT to a closed bank", slot, cmd, t);
        need(t - last_pre[b] >= timing_i.t_rp, "tRP", slot, cmd, last_pre[b]);
        need(t - last_act[b] >= timing_i.t_rc, "tRC", slot, cmd, last_act[b]);
        need(t - last_refpb[b] >= timing_i.t_rfc_pb, "tRFCpb", slot, cmd, last_refpb[b]);
        need(t - last_act_group[g] >= timing_i.t_rrd_l, "tRRD_L", slot, cmd, last_act_group[g]);
        need(t - last_act_sid[s] >= timing_i.t_rrd_s, "tRRD_S", slot, cmd, last_act_sid[s]);
        need(t - act_history[s][3] >= timing_i.t_faw, "tFAW", slot, cmd, act_history[s][3]);
        for (int i = s * 16; i < s * 16 + 16; i++) begin
          if (i != b)
            need(t - last_refpb[i] >= timing_i.t_rrefd, "tRREFD", slot, cmd, last_refpb[i]);
        end
        open[b] = 1;
        open_row[b] = cmd.row;
        last_act[b] = t;
        last_act_group[g] = t;
        last_act_sid[s] = t;
        for (int i = 3; i > 0; i--) act_history[s][i] = act_history[s][i-1];
        act_history[s][0] = t;
      end
      CMD_RD, CMD_WR: begin
        need(open[b], "column command to an open bank", slot, cmd, t);
        need(t - last_act[b] >= timing_i.t_rcd, "tRCD", slot, cmd, last_act[b]);
        need(t - last_col_group[g] >= timing_i.t_ccd_l, "tCCD_L", slot, cmd, last_col_group[g]);
        need(t - last_col >= timing_i.t_ccd_s, "tCCD_S", slot, cmd, last_col);
        if (cmd.cmd == CMD_RD) begin
          need(t - last_wr_group[g] >= timing_i.t_wtr_l, "tWTR_L", slot, cmd, last_wr_group[g]);
          need(t - last_wr_any >= timing_i.t_wtr_s, "tWTR_S", slot, cmd, last_wr_any);
          last_rd[b]  = t;
          last_rd_any = t;
        end else begin
          need(t - last_rd_any >= timing_i.t_rtw, "tRTW", slot, cmd, last_rd_any);
          last_wr[b] = t;
          last_wr_any = t;
          last_wr_group[g] = t;
        end
        last_col_group[g] = t;
        last_col = t;
        column_cycles++;
      end
      CMD_REFPB: begin
        need(!open[b], "REFPB to a closed bank", slot, cmd, t);
        need(t - last_pre[b] >= timing_i.t_rp, "tRP (REFPB)", slot, cmd, last_pre[b]);
        need(t - last_refpb[b] >= timing_i.t_rfc_pb, "tRFCpb (REFPB)", slot, cmd, last_refpb[b]);
        for (int i = s * 16; i < s * 16 + 16; i++) begin
          if (i != b) begin
            need(t - last_refpb[i] >= timing_i.t_rrefd, "tRREFD (REFPB)", slot, cmd, last_refpb[i]);
            need(t - last_act[i] >= timing_i.t_rrefd, "tRREFD (ACT)", slot, cmd, last_act[i]);
          end
        end
        last_refpb[b] = t;
        paid[b]++;
        if (first_refresh < 0) first_refresh = t;
      end
      CMD_REFAB: begin
        for (int i = 0; i < NumBanks; i++) begin
          need(!open[i], "REFAB with every bank closed", slot, cmd, t);
          need(t - last_pre[i] >= timing_i.t_rp, "tRP (REFAB)", slot, cmd, last_pre[i]);
          paid[i]++;
        end
        last_refab = t;
        if (first_refresh < 0) first_refresh = t;
      end
      CMD_MRW: begin
        if (!is_clear(cmd)) begin
          for (int i = 0; i < NumBanks; i++)
          need(!open[i], "MRW with every bank closed", slot, cmd, t);
        end
        last_mrw = t;
      end
      default: fail("known command", slot, cmd, t);
    endcase
  endtask

  // Debt of every bank: one refresh per tREFI since the first refresh, at
  // most postpone refreshes of credit
  task automatic check_refresh();
    longint owed;
    if (first_refresh < 0) return;
    for (int b = 0; b < NumBanks; b++) begin
      owed = (cycle - first_refresh) / timing_i.t_refi + 1 - paid[b];
      if (owed < -longint'(postpone_i)) begin
        paid[b] -= (-longint'(postpone_i) - owed);
        owed = -longint'(postpone_i);
      end
      if (owed > worst_debt) worst_debt = int'(owed);
      if (owed > longint'(postpone_i) + 1) begin
        violations++;
        $display("ERROR: cycle %0d: bank %0d owes %0d refreshes, limit %0d", cycle, b, owed,
                 postpone_i + 1);
        paid[b]++;
      end
    end
  endtask

  always @(posedge clk_i) begin
    bit [NumBanks-1:0] touched;
    touched = '0;
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      if (slots_i[slot].valid) begin
        phy_cmd_t cmd;
        cmd = slots_i[slot];
        commands[cmd.cmd]++;
        if (cmd.cmd inside {CMD_PRE, CMD_ACT, CMD_RD, CMD_WR, CMD_REFPB}) begin
          if (touched[bank_of(cmd.bank)]) fail("one command per bank per cycle", slot, cmd, cycle);
          touched[bank_of(cmd.bank)] = 1;
        end
        take_slot(slot, cmd);
      end
    end
    check_refresh();

    // Returns due in the next cycle
    alert_o <= '0;
    if (alert_due.exists(cycle + 1)) begin
      alert_o <= '{valid: 1'b1, slot: 2'(alert_due[cycle+1])};
      alert_due.delete(cycle + 1);
    end
    wpe_o <= wpe_due.exists(cycle + 1);
    if (wpe_due.exists(cycle + 1)) wpe_due.delete(cycle + 1);
    rdata_o <= '0;
    if (rdata_due.exists(cycle + 1)) begin
      rdata_o.valid <= 1'b1;
      rdata_due.delete(cycle + 1);
    end
    cycle++;
  end

  initial begin
    alert_o = '0;
    wpe_o   = 1'b0;
    rdata_o = '0;
  end

endmodule
