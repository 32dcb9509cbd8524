// Scheduler unit testbench: ilo_sched against a trivial issue stage, bank model and data paths

module ilo_sched_tb
  import ilo_pkg::*;
#(
    parameter int unsigned NUM_SID    = 1,
    parameter int unsigned RD_ENTRIES = 32,
    parameter int unsigned WR_ENTRIES = 16
);

  localparam int unsigned NumBanks = NUM_SID * BANKS_PER_SID;
  localparam int unsigned RdQueue = RD_ENTRIES + RD_RESERVED;
  localparam int unsigned WrQueue = WR_ENTRIES + WR_RESERVED;

  // Model latencies in cycles after the command is on the PHY
  localparam int unsigned ReadLat = 6;
  localparam int unsigned MergeLat = 2;
  localparam int unsigned ConfirmLat = 10;
  localparam int unsigned IdleLimit = 24;

  // Clock, reset, cycle count
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cycle = 0;
  int errors = 0;
  string test_name;
  int seed;

  always #5 clk = ~clk;

  // Knobs set by the tests
  int ok_pct = 100;  // chance that each ok bit is high
  int rd_ok_pct = 100;  // the same for rd_ok and rd_ok_now
  int wr_ok_pct = 100;  // the same for wr_ok and wr_ok_now
  int gnt_pct = 100;  // chance that the issue stage grants a pick
  int hold_pct = 0;  // chance of a hold cycle
  int wph_pct = 0;  // chance of wr_pick_hold
  int fail_pct = 0;  // chance of a link failure on a read
  int poison_pct = 0;  // chance of an uncorrectable merge read
  int scrub_fix_pct = 50;  // chance that a scrub read needs correction
  int merge_lat = MergeLat;  // merge latency of the data path model
  int ref_pct = 0;  // chance of a refresh claim or block per bank and cycle
  int block_pct = 0;  // chance of each issue-stage pick block per cycle
  bit bank_now = 1'b0;  // bank_open_i already includes the slots of this cycle
  bit idle_on = 1'b1;  // idle_expired model on
  bit timed = 1'b0;  // ok vectors from the same-bank timing model below
  logic [NumBanks-1:0] pre_force_off = '0;  // test-held low pre_ok bits
  logic [NumBanks-1:0] rd_force_off = '0;  // test-held low rd_ok bits
  logic [NumBanks-1:0] wr_force_off = '0;  // test-held low wr_ok bits
  logic [NumBanks-1:0] ref_block_force = '0;  // test-held high ref_block bits
  logic [NumBanks-1:0] ref_claim_force = '0;  // test-held high ref_claim bits
  int refpb_bank = -1;  // bank of a REFPB the issue stage model should send
  longint refpb_cycle = -1;  // cycle in which it was sent

  // DUT signals
  sched_cfg_t cfg;
  timing_cfg_t timing;
  logic hold;
  logic enq_valid;
  enq_req_t enq;
  enq_grant_t enq_grant;
  logic enq_rd_ready;
  logic enq_wr_ready;
  logic enq_scrub_ready;
  wr_tag_t wr_free_entry;
  logic [NumBanks-1:0] bank_open;
  row_t [NumBanks-1:0] bank_row;
  logic [NumBanks-1:0] idle_expired;
  logic [NumBanks-1:0] act_ok;
  logic [NumBanks-1:0] pre_ok;
  logic [NumBanks-1:0] rd_ok;
  logic [NumBanks-1:0] wr_ok;
  slot_hold_t slot_hold;
  logic [NumBanks-1:0] act_ok_now;
  logic [NumBanks-1:0] pre_ok_now;
  logic [NumBanks-1:0] rd_ok_now;
  logic [NumBanks-1:0] wr_ok_now;
  logic [NumBanks-1:0] ref_block;
  logic [NumBanks-1:0] ref_claim;
  logic [NumBanks-1:0] bank_pending;
  pick_block_t pick_block;
  logic col_block;
  logic act_block;
  logic pre_block;
  logic [NUM_SID-1:0] act_sid_block;
  col_pick_t col_pick;
  act_pick_t act_pick;
  pre_pick_t pre_pick;
  logic col_gnt;
  logic act_gnt;
  logic pre_gnt;
  logic col_gnt_en;
  logic act_gnt_en;
  logic pre_gnt_en;
  phy_cmd_slots_t slots;
  col_issue_t col_issue;
  rd_done_t rd_done;
  merge_done_t merge_done;
  wr_confirm_t wr_confirm;
  logic wr_pick_hold;
  line_addr_t rd_done_line;
  logic [7:0] rd_pending;
  logic [6:0] wr_pending;
  logic idle;

  // The grant of the front end, which also names the kind; the scheduler
  // checks it against its own readies
  assign enq_grant.rd = enq_valid && (enq.kind == ENQ_READ);
  assign enq_grant.wr = enq_valid && (enq.kind == ENQ_WRITE);
  assign enq_grant.partial = enq_valid && (enq.kind == ENQ_WRITE) && !enq.full;
  assign enq_grant.scrub = enq_valid && (enq.kind == ENQ_SCRUB);

  // The front end registers the payload, so it follows its grant by a cycle
  enq_req_t enq_q;

  always_ff @(posedge clk) enq_q <= enq;

  assign col_gnt = col_pick.valid && col_gnt_en;
  assign act_gnt = act_pick.valid && act_gnt_en;
  assign pre_gnt = pre_pick.valid && pre_gnt_en;

  ilo_sched #(
      .NUM_SID   (NUM_SID),
      .RD_ENTRIES(RD_ENTRIES),
      .WR_ENTRIES(WR_ENTRIES)
  ) dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .cfg_i            (cfg),
      .timing_i         (timing),
      .hold_i           (hold),
      .enq_grant_i      (enq_grant),
      .enq_i            (enq_q),
      .enq_rd_ready_o   (enq_rd_ready),
      .enq_wr_ready_o   (enq_wr_ready),
      .enq_scrub_ready_o(enq_scrub_ready),
      .wr_free_entry_o  (wr_free_entry),
      .bank_open_i      (bank_open),
      .bank_row_i       (bank_row),
      .idle_expired_i   (idle_expired),
      .act_ok_i         (act_ok),
      .pre_ok_i         (pre_ok),
      .rd_ok_i          (rd_ok),
      .wr_ok_i          (wr_ok),
      .slot_hold_i      (slot_hold),
      .ref_block_i      (ref_block),
      .ref_claim_i      (ref_claim),
      .bank_pending_o   (bank_pending),
      .block_i          (pick_block),
      .col_pick_o       (col_pick),
      .col_gnt_i        (col_gnt),
      .act_pick_o       (act_pick),
      .act_gnt_i        (act_gnt),
      .pre_pick_o       (pre_pick),
      .pre_gnt_i        (pre_gnt),
      .slots_i          (slots),
      .col_issue_i      (col_issue),
      .rd_done_i        (rd_done),
      .merge_done_i     (merge_done),
      .wr_confirm_i     (wr_confirm),
      .wr_pick_hold_i   (wr_pick_hold),
      .rd_done_line_o   (rd_done_line),
      .rd_pending_o     (rd_pending),
      .wr_pending_o     (wr_pending),
      .idle_o           (idle)
  );

  // Stage-two rules per bank, decoded from the slots, the holds and the
  // blocks as the scheduler document states them
  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      bank_addr_t bank;
      logic busy;
      logic same_col_group;
      logic same_act_group;
      bank = bank_addr_t'(b);
      busy = (slots[SLOT_PRE].valid && (slots[SLOT_PRE].cmd == CMD_PREA ||
                                        slots[SLOT_PRE].bank == bank)) ||
             (slots[SLOT_ACT].valid && slots[SLOT_ACT].bank == bank) ||
             (slots[SLOT_MNT].valid && (slots[SLOT_MNT].cmd != CMD_REFPB ||
                                        slots[SLOT_MNT].bank == bank));
      same_col_group = slots[SLOT_COL].bank.sid == bank.sid && slots[SLOT_COL].bank.bg == bank.bg;
      same_act_group = slots[SLOT_ACT].bank.sid == bank.sid && slots[SLOT_ACT].bank.bg == bank.bg;
      rd_ok_now[b] = !busy && !slot_hold.rd_all && !(slot_hold.rd_group && same_col_group);
      wr_ok_now[b] = !busy && !slot_hold.wr_all && !(slot_hold.wr_group && same_col_group);
      act_ok_now[b] = !busy && !slot_hold.act_all && !(slot_hold.act_group && same_act_group) &&
          !(slot_hold.act_sid && slots[SLOT_ACT].bank.sid == bank.sid) &&
          !(slot_hold.ref_sid && slots[SLOT_MNT].bank.sid == bank.sid);
      pre_ok_now[b] = !busy && !slot_hold.pre_all &&
          !(slot_hold.pre_col_bank && slots[SLOT_COL].bank == bank);
    end
    for (int s = 0; s < NUM_SID; s++) act_sid_block[s] = pick_block.act_sid[s];
  end

  assign col_block = pick_block.col;
  assign act_block = pick_block.act;
  assign pre_block = pick_block.pre;

  // Address map of the specification, line to bank, row and column
  function automatic dram_addr_t map_line(line_addr_t line);
    dram_addr_t a;
    a.bank.bg = line[1:0];
    a.col = line[5:2];
    a.bank.ba = line[7:6];
    if (NUM_SID == 1) begin
      a.bank.sid = '0;
      a.row = line[22:8];
    end else begin
      a.bank.sid = line[9:8];
      a.row = line[24:10];
    end
    return a;
  endfunction

  function automatic line_addr_t make_line(int bank, int row, int col);
    bank_addr_t b;
    line_addr_t line;
    b = bank_addr_t'(bank);
    line = '0;
    line[1:0] = b.bg;
    line[5:2] = col_t'(col);
    line[7:6] = b.ba;
    if (NUM_SID == 1) line[22:8] = row_t'(row);
    else begin
      line[9:8]   = b.sid;
      line[24:10] = row_t'(row);
    end
    return line;
  endfunction

  function automatic line_addr_t unmap(bank_addr_t bank, row_t row, col_t col);
    return make_line(int'(bank), int'(row), int'(col));
  endfunction

  // Transaction model
  typedef enum int {
    OP_READ,
    OP_WRITE,
    OP_SCRUB
  } op_kind_e;

  typedef enum int {
    ST_WAIT,
    ST_ISSUED,
    ST_RETIRED
  } op_state_e;

  typedef enum int {
    MG_NONE,
    MG_READ,
    MG_READ_ISSUED,
    MG_MERGING
  } merge_state_e;

  typedef struct {
    op_kind_e     kind;
    line_addr_t   line;
    bit           full;
    int           wr_entry;
    op_state_e    state;
    merge_state_e merge;
    int           tries;
    int           merge_tries;
    bit           poison;
    longint       enq_cycle;
    longint       issue_cycle;
    longint       merge_cycle;
    longint       cancel_cycle;
  } op_t;

  op_t ops[$];
  int rd_owner[int];  // read entry -> op
  bit rd_is_merge[int];
  int wr_owner[int];  // write entry -> op
  int model_rd_entries = 0;
  int model_wr_entries = 0;
  int model_wr_queued = 0;
  int cancels = 0;
  int cancel_with_confirm = 0;

  // Log of column commands for the directed tests
  typedef struct {
    longint cycle;
    int     op;
    bit     write;
    bit     merge;
  } col_log_t;

  typedef struct {
    longint cycle;
    int     bank;
    bit     act;
    int     row;
  } row_log_t;

  col_log_t col_log[$];
  row_log_t row_log[$];

  // Stimulus
  typedef struct {
    op_kind_e   kind;
    line_addr_t line;
    bit         full;
    longint     not_before;
  } stim_t;

  stim_t stim[$];

  task automatic push(op_kind_e kind, line_addr_t line, bit full = 1'b1, longint delay = 0);
    stim_t s;
    s.kind = kind;
    s.line = line;
    s.full = full;
    s.not_before = cycle + delay;
    stim.push_back(s);
  endtask

  // Completion events
  typedef enum int {
    EV_RD_DONE,
    EV_MERGE_DONE,
    EV_CONFIRM
  } ev_kind_e;

  typedef struct {
    longint   due;
    ev_kind_e kind;
    int       entry;
    int       status;
    bit       poison;
  } ev_t;

  ev_t events[$];

  function automatic void error(string msg);
    $display("ERROR %0d: %s", cycle, msg);
    errors++;
  endfunction

  function automatic int head_of(line_addr_t line);
    foreach (ops[i]) begin
      if (ops[i].line == line && ops[i].state != ST_RETIRED) return i;
    end
    return -1;
  endfunction

  // Bank model: state after the commands on the PHY before this cycle
  logic [NumBanks-1:0] tb_open_q;
  row_t [NumBanks-1:0] tb_row_q;
  int idle_count[NumBanks];

  // State after the commands on the PHY now
  logic [NumBanks-1:0] now_open;
  row_t [NumBanks-1:0] now_row;

  always_comb begin
    now_open = tb_open_q;
    now_row  = tb_row_q;
    if (slots[SLOT_PRE].valid && slots[SLOT_PRE].cmd == CMD_PREA) now_open = '0;
    if (slots[SLOT_PRE].valid && slots[SLOT_PRE].cmd == CMD_PRE)
      now_open[slots[SLOT_PRE].bank[$clog2(NumBanks)-1:0]] = 1'b0;
    if (slots[SLOT_ACT].valid && slots[SLOT_ACT].cmd == CMD_ACT) begin
      now_open[slots[SLOT_ACT].bank[$clog2(NumBanks)-1:0]] = 1'b1;
      now_row[slots[SLOT_ACT].bank[$clog2(NumBanks)-1:0]]  = slots[SLOT_ACT].row;
    end
  end

  assign bank_open = bank_now ? now_open : tb_open_q;
  assign bank_row  = bank_now ? now_row : tb_row_q;

  // Stage-one vectors of the cycle before, for the compliance checks
  logic [NumBanks-1:0] act_ok_q, pre_ok_q, rd_ok_q, wr_ok_q, ref_block_q, ref_claim_q;
  logic hold_q;
  logic exp_valid;
  logic exp_rd_ready, exp_wr_ready, exp_scrub_ready;
  int exp_rd_pending, exp_wr_pending;

  function automatic logic [NumBanks-1:0] rand_vec(int pct);
    logic [NumBanks-1:0] v;
    for (int b = 0; b < NumBanks; b++) v[b] = ($urandom_range(99) < pct);
    return v;
  endfunction

  function automatic void check_pick(string what, int bank, logic ok1, logic ok2);
    if (!ok1) error($sformatf("%s to bank %0d without its stage-one ok", what, bank));
    if (!ok2) error($sformatf("%s to bank %0d without its ok_now", what, bank));
    if (ref_claim_q[bank]) error($sformatf("%s to bank %0d claimed by refresh", what, bank));
  endfunction

  // Picks granted this cycle: legality, then the transaction model
  task automatic on_picks();
    int cb, ab, pb;
    cb = int'(col_pick.bank);
    ab = int'(act_pick.bank);
    pb = int'(pre_pick.bank);
    if (hold && (col_pick.valid || act_pick.valid || pre_pick.valid)) error("pick while held");
    if (wr_pick_hold && col_pick.valid && col_pick.write) error("write pick under wr_pick_hold");

    if (act_gnt) begin
      check_pick("ACT", ab, act_ok_q[ab], act_ok_now[ab]);
      if (ref_block_q[ab]) error($sformatf("ACT to bank %0d with refresh due", ab));
      if (now_open[ab]) error($sformatf("ACT to open bank %0d", ab));
      row_log.push_back('{cycle, ab, 1'b1, int'(act_pick.row)});
    end
    if (pre_gnt) begin
      check_pick("PRE", pb, pre_ok_q[pb], pre_ok_now[pb]);
      if (!now_open[pb]) error($sformatf("PRE to closed bank %0d", pb));
      row_log.push_back('{cycle, pb, 1'b0, -1});
    end
    if (col_gnt) begin
      if (col_pick.write) check_pick("WR", cb, wr_ok_q[cb], wr_ok_now[cb]);
      else check_pick("RD", cb, rd_ok_q[cb], rd_ok_now[cb]);
      if (!now_open[cb] || now_row[cb] != col_pick.row)
        error($sformatf("column command to bank %0d not open on row %0d", cb, col_pick.row));
    end
    if (col_gnt && col_block) error($sformatf("column pick to bank %0d while blocked", cb));
    if (act_gnt && (act_block || act_sid_block[ab/16]))
      error($sformatf("ACT pick to blocked bank %0d", ab));
    if (pre_gnt && pre_block) error($sformatf("PRE pick to bank %0d while blocked", pb));
    if ((col_gnt && act_gnt && cb == ab) || (col_gnt && pre_gnt && cb == pb) ||
        (act_gnt && pre_gnt && ab == pb))
      error("two commands to one bank in one cycle");

    if (col_gnt) on_column();
  endtask

  task automatic on_column();
    line_addr_t line;
    int h;
    ev_t ev;
    line = unmap(col_pick.bank, col_pick.row, col_pick.col);
    h = head_of(line);
    if (h < 0) begin
      error($sformatf("column command to line %0h with nothing queued", line));
      return;
    end

    if (col_pick.write) begin
      if (ops[h].kind == OP_READ || ops[h].state != ST_WAIT || ops[h].merge != MG_NONE ||
          ops[h].wr_entry != int'(col_pick.wr)) begin
        error($sformatf("write entry %0d issued out of line order (head op %0d)", col_pick.wr, h));
        return;
      end
      if (col_pick.poison != ops[h].poison) error("write poison differs from its merge");
      ops[h].state = ST_ISSUED;
      ops[h].issue_cycle = cycle;
      model_wr_queued--;
      col_log.push_back('{cycle, h, 1'b1, 1'b0});
      ev = '{cycle + 1 + ConfirmLat, EV_CONFIRM, int'(col_pick.wr), 0, 1'b0};
      events.push_back(ev);
      return;
    end

    if (col_pick.rd.dest == DEST_AXI) begin
      if (ops[h].kind != OP_READ || ops[h].state != ST_WAIT) begin
        error($sformatf("read of line %0h issued out of line order (head op %0d)", line, h));
        return;
      end
      if (col_pick.rd.last_try != (ops[h].tries == 3)) error("last_try flag wrong");
      ops[h].state = ST_ISSUED;
      ops[h].issue_cycle = cycle;
      rd_owner[int'(col_pick.rd.entry)] = h;
      rd_is_merge[int'(col_pick.rd.entry)] = 1'b0;
      col_log.push_back('{cycle, h, 1'b0, 1'b0});
    end else begin
      if (ops[h].kind == OP_READ || ops[h].merge != MG_READ ||
          ops[h].wr_entry != int'(col_pick.rd.wr_entry)) begin
        error($sformatf("merge read of line %0h out of line order (head op %0d)", line, h));
        return;
      end
      if ((col_pick.rd.dest == DEST_SCRUB) != (ops[h].kind == OP_SCRUB)) error("merge dest wrong");
      if (col_pick.rd.last_try != (ops[h].merge_tries == 3)) error("merge last_try flag wrong");
      ops[h].merge = MG_READ_ISSUED;
      if (ops[h].merge_cycle < 0) ops[h].merge_cycle = cycle;
      rd_owner[int'(col_pick.rd.entry)] = h;
      rd_is_merge[int'(col_pick.rd.entry)] = 1'b1;
      col_log.push_back('{cycle, h, 1'b0, 1'b1});
    end

    ev.due = cycle + 1 + ReadLat;
    ev.kind = EV_RD_DONE;
    ev.entry = int'(col_pick.rd.entry);
    ev.poison = 1'b0;
    if (!col_pick.rd.last_try && $urandom_range(99) < fail_pct) ev.status = int'(RD_LINK_FAIL);
    else if (col_pick.rd.dest != DEST_AXI && $urandom_range(99) < poison_pct)
      ev.status = int'(RD_POISON);
    else if (col_pick.rd.dest == DEST_SCRUB && $urandom_range(99) < scrub_fix_pct)
      ev.status = int'(RD_CORRECTED);
    else ev.status = int'(RD_CLEAN);
    events.push_back(ev);
  endtask

  // Completions driven this cycle
  task automatic on_completions();
    int h;
    if (rd_done.valid) begin
      h = rd_owner[int'(rd_done.entry)];
      if (rd_done_line != ops[h].line) error("rd_done_line is not the line of the finished read");
      if (rd_is_merge[int'(rd_done.entry)]) begin
        if (rd_done.status == RD_LINK_FAIL) begin
          ops[h].merge = MG_READ;
          ops[h].merge_tries++;
        end else begin
          ops[h].merge = MG_MERGING;
          model_rd_entries--;
          // A scrub writes back only a corrected line
          events.push_back('{cycle + merge_lat, EV_MERGE_DONE, ops[h].wr_entry,
                           (ops[h].kind == OP_SCRUB) && (rd_done.status != RD_CORRECTED),
                           rd_done.status == RD_POISON});
        end
      end else if (rd_done.status == RD_LINK_FAIL) begin
        ops[h].state = ST_WAIT;
        ops[h].tries++;
      end else begin
        ops[h].state = ST_RETIRED;
        model_rd_entries--;
      end
    end
    if (merge_done.valid) begin
      h = wr_owner[int'(merge_done.entry)];
      ops[h].merge = MG_NONE;
      ops[h].poison = merge_done.poison;
      if (merge_done.cancel) begin
        ops[h].state = ST_RETIRED;
        ops[h].cancel_cycle = cycle;
        wr_owner.delete(int'(merge_done.entry));
        model_wr_entries--;
        model_wr_queued--;
        cancels++;
        if (wr_confirm.valid) cancel_with_confirm++;
      end
    end
    if (wr_confirm.valid) begin
      h = wr_owner[int'(wr_confirm.entry)];
      ops[h].state = ST_RETIRED;
      wr_owner.delete(int'(wr_confirm.entry));
      model_wr_entries--;
    end
  endtask

  // Enqueue that fires this cycle
  task automatic on_enqueue();
    op_t  o;
    logic fire;
    if (!enq_valid) return;
    case (enq.kind)
      ENQ_READ:  fire = enq_rd_ready;
      ENQ_WRITE: fire = enq_wr_ready;
      default:   fire = enq_scrub_ready;
    endcase
    if (!fire) return;
    o.kind = (enq.kind == ENQ_READ) ? OP_READ : (enq.kind == ENQ_WRITE) ? OP_WRITE : OP_SCRUB;
    o.line = enq.line;
    o.full = enq.full;
    o.wr_entry = -1;
    o.state = ST_WAIT;
    o.merge = MG_NONE;
    o.tries = 0;
    o.merge_tries = 0;
    o.poison = 1'b0;
    o.enq_cycle = cycle;
    o.issue_cycle = -1;
    o.merge_cycle = -1;
    o.cancel_cycle = -1;
    if (o.kind == OP_READ) model_rd_entries++;
    else begin
      o.wr_entry = int'(wr_free_entry);
      if (wr_owner.exists(o.wr_entry))
        error($sformatf("write entry %0d handed out twice", o.wr_entry));
      wr_owner[o.wr_entry] = ops.size();
      model_wr_entries++;
      model_wr_queued++;
      if (o.kind == OP_SCRUB || !o.full) begin
        o.merge = MG_READ;
        model_rd_entries++;
      end
    end
    ops.push_back(o);
    void'(stim.pop_front());
  endtask

  // Same-bank timing model: last ACT, PRE, RD and WR cycle per bank
  int t_rcd = 6;
  int t_ras = 14;
  int t_rfc_pb = 0;
  localparam int TRp = 6;
  localparam int TRc = 20;
  localparam int TRtp = 2;
  localparam int TWr = 10;

  // The same figures for the scheduler's start limit. The model has no bus
  // turnaround and no write latency.
  always_comb begin
    timing          = '0;
    timing.t_rcd    = timer_t'(t_rcd);
    timing.t_ras    = timer_t'(t_ras);
    timing.t_rp     = timer_t'(TRp);
    timing.t_rc     = timer_t'(TRc);
    timing.t_rtp    = timer_t'(TRtp);
    timing.t_wr     = timer_t'(TWr);
    timing.t_rfc_pb = timer_t'(t_rfc_pb);
  end

  longint last_act[NumBanks];
  longint last_pre[NumBanks];
  longint last_rd [NumBanks];
  longint last_wr [NumBanks];
  longint last_ref[NumBanks];

  initial begin
    for (int b = 0; b < NumBanks; b++) begin
      last_act[b] = -1000;
      last_pre[b] = -1000;
      last_rd[b]  = -1000;
      last_wr[b]  = -1000;
      last_ref[b] = -1000;
    end
  end

  // Earliest legal cycle of each kind from the history
  function automatic longint act_from(int b);
    longint t;
    t = last_pre[b] + TRp;
    if (last_act[b] + TRc > t) t = last_act[b] + TRc;
    if (last_ref[b] + t_rfc_pb > t) t = last_ref[b] + t_rfc_pb;
    return t;
  endfunction

  function automatic longint col_from(int b);
    return last_act[b] + t_rcd;
  endfunction

  function automatic longint pre_from(int b);
    longint t;
    t = last_act[b] + t_ras;
    if (last_rd[b] + TRtp > t) t = last_rd[b] + TRtp;
    if (last_wr[b] + TWr > t) t = last_wr[b] + TWr;
    return t;
  endfunction

  // Every command the slots carry must meet the model
  function automatic void check_timing(phy_cmd_slots_t s, longint at);
    int b;
    if (!timed) return;
    if (s[SLOT_PRE].valid && s[SLOT_PRE].cmd == CMD_PRE) begin
      b = int'(s[SLOT_PRE].bank);
      if (at < pre_from(b)) error($sformatf("PRE to bank %0d too early", b));
    end
    if (s[SLOT_ACT].valid) begin
      b = int'(s[SLOT_ACT].bank);
      if (at < act_from(b)) error($sformatf("ACT to bank %0d too early", b));
    end
    if (s[SLOT_COL].valid) begin
      b = int'(s[SLOT_COL].bank);
      if (at < col_from(b)) error($sformatf("column command to bank %0d too early", b));
    end
  endfunction

  function automatic void record(phy_cmd_slots_t s, longint at);
    if (s[SLOT_PRE].valid && s[SLOT_PRE].cmd == CMD_PREA)
      for (int b = 0; b < NumBanks; b++) if (now_open[b]) last_pre[b] = at;
    if (s[SLOT_PRE].valid && s[SLOT_PRE].cmd == CMD_PRE) last_pre[int'(s[SLOT_PRE].bank)] = at;
    if (s[SLOT_ACT].valid) last_act[int'(s[SLOT_ACT].bank)] = at;
    if (s[SLOT_COL].valid && s[SLOT_COL].cmd == CMD_RD) last_rd[int'(s[SLOT_COL].bank)] = at;
    if (s[SLOT_COL].valid && s[SLOT_COL].cmd == CMD_WR) last_wr[int'(s[SLOT_COL].bank)] = at;
    if (s[SLOT_MNT].valid && s[SLOT_MNT].cmd == CMD_REFPB) last_ref[int'(s[SLOT_MNT].bank)] = at;
  endfunction

  // Per-cycle process
  always @(posedge clk) begin
    phy_cmd_slots_t next;
    next = '0;
    cycle <= cycle + 1;
    if (!rst_n) begin
      slots <= '0;
      col_issue <= '0;
      exp_valid <= 1'b0;
    end else begin
      // Readies and status of this cycle against the model of the cycle before
      if (exp_valid) begin
        if (enq_rd_ready !== exp_rd_ready) error("enq_rd_ready differs from the model");
        if (enq_wr_ready !== exp_wr_ready) error("enq_wr_ready differs from the model");
        if (enq_scrub_ready !== exp_scrub_ready) error("enq_scrub_ready differs from the model");
        if (int'(rd_pending) != exp_rd_pending) error("rd_pending differs from the model");
        if (int'(wr_pending) != exp_wr_pending) error("wr_pending differs from the model");
        if (idle != (exp_rd_pending == 0 && exp_wr_pending == 0))
          error("idle differs from the model");
      end

      on_picks();
      on_completions();
      on_enqueue();

      exp_valid <= 1'b1;
      exp_rd_ready <= (model_rd_entries < RD_ENTRIES);
      exp_wr_ready <= (model_wr_entries < WR_ENTRIES) && (model_rd_entries < RdQueue);
      exp_scrub_ready <= (model_wr_entries < WrQueue) && (model_rd_entries < RdQueue);
      exp_rd_pending <= model_rd_entries;
      exp_wr_pending <= model_wr_entries;

      // Slot registers: granted picks, and other sources while the pickers are held
      next = '0;
      if (pre_gnt)
        next[SLOT_PRE] = '{valid: 1'b1, cmd: CMD_PRE, bank: pre_pick.bank, default: '0};
      if (act_gnt)
        next[SLOT_ACT] = '{
            valid: 1'b1,
            cmd: CMD_ACT,
            bank: act_pick.bank,
            row: act_pick.row,
            default: '0
        };
      if (col_gnt)
        next[SLOT_COL] = '{
            valid: 1'b1,
            cmd: col_pick.write ? CMD_WR : CMD_RD,
            bank: col_pick.bank,
            row: col_pick.row,
            col: col_pick.col,
            default: '0
        };
      if (hold && $urandom_range(99) < 20) begin
        int b;
        bit prea_ok;
        b = $urandom_range(NumBanks - 1);
        prea_ok = 1'b1;
        for (int k = 0; k < NumBanks; k++)
        if (timed && now_open[k] && cycle + 1 < pre_from(k)) prea_ok = 1'b0;
        if ($urandom_range(2) == 0) begin
          if (prea_ok) next[SLOT_PRE] = '{valid: 1'b1, cmd: CMD_PREA, default: '0};
        end else if ($urandom_range(1) == 0) begin
          if (!now_open[b] && (!timed || cycle + 1 >= act_from(b)))
            next[SLOT_MNT] = '{valid: 1'b1, cmd: CMD_REFPB, bank: bank_addr_t'(b), default: '0};
        end else if (!now_open[b] && (!timed || cycle + 1 >= act_from(b))) begin
          next[SLOT_ACT] = '{
              valid: 1'b1,
              cmd: CMD_ACT,
              bank: bank_addr_t'(b),
              row: row_t'($urandom_range(3)),
              default: '0
          };
        end
      end

      // The test's REFPB goes only to a closed bank that was claimed in the
      // cycle the pickers saw, as the issue stage grants urgent refreshes
      if (refpb_bank >= 0 && !next[SLOT_MNT].valid && ref_claim_q[refpb_bank] &&
          !now_open[refpb_bank] && cycle + 1 >= act_from(refpb_bank) &&
          !(next[SLOT_ACT].valid && int'(next[SLOT_ACT].bank) == refpb_bank)) begin
        next[SLOT_MNT] = '{
            valid: 1'b1,
            cmd: CMD_REFPB,
            bank: bank_addr_t'(refpb_bank),
            default: '0
        };
        refpb_cycle = cycle;
        refpb_bank = -1;
      end
      slots <= next;

      // next is on the PHY in the coming cycle
      check_timing(next, cycle + 1);
      record(next, cycle + 1);
      col_issue <= '{
          valid: col_gnt,
          write: col_pick.write,
          rd: col_pick.rd,
          wr: col_pick.wr,
          poison: col_pick.poison
      };

      tb_open_q <= now_open;
      tb_row_q <= now_row;
      for (int b = 0; b < NumBanks; b++) begin
        if (!now_open[b] || (col_gnt && int'(col_pick.bank) == b) ||
            (act_gnt && int'(act_pick.bank) == b))
          idle_count[b] <= 0;
        else idle_count[b] <= idle_count[b] + 1;
      end
    end

    // Inputs of the next cycle
    act_ok_q <= act_ok;
    pre_ok_q <= pre_ok;
    rd_ok_q <= rd_ok;
    wr_ok_q <= wr_ok;
    ref_block_q <= ref_block;
    ref_claim_q <= ref_claim;
    hold_q <= hold;

    begin
      logic [NumBanks-1:0] t_act, t_pre, t_col;
      longint now;

      // Stage one looks two cycles ahead against everything
      now = cycle + 1;
      for (int b = 0; b < NumBanks; b++) begin
        t_act[b] = !timed || (now + 2 >= act_from(b));
        t_pre[b] = !timed || (now + 2 >= pre_from(b));
        t_col[b] = !timed || (now + 2 >= col_from(b));
      end
      act_ok <= rand_vec(ok_pct) & t_act;
      pre_ok <= rand_vec(ok_pct) & ~pre_force_off & t_pre;
      rd_ok <= rand_vec(ok_pct < rd_ok_pct ? ok_pct : rd_ok_pct) & ~rd_force_off & t_col;
      wr_ok <= rand_vec(ok_pct < wr_ok_pct ? ok_pct : wr_ok_pct) & ~wr_force_off & t_col;
      // Stage two: the holds of the coming slots. The same-bank rules of
      // an ACT or PRE are the scheduler's own busy banks, and a column
      // command holds precharges to its bank back through tWR or tRTP.
      slot_hold.rd_all <= ($urandom_range(99) >= (ok_pct < rd_ok_pct ? ok_pct : rd_ok_pct));
      slot_hold.wr_all <= ($urandom_range(99) >= (ok_pct < wr_ok_pct ? ok_pct : wr_ok_pct));
      slot_hold.act_all <= ($urandom_range(99) >= ok_pct);
      slot_hold.pre_all <= ($urandom_range(99) >= ok_pct);
      slot_hold.rd_group <= ($urandom_range(99) >= ok_pct);
      slot_hold.wr_group <= ($urandom_range(99) >= ok_pct);
      slot_hold.act_group <= ($urandom_range(99) >= ok_pct);
      slot_hold.act_sid <= ($urandom_range(99) >= ok_pct);
      slot_hold.ref_sid <= ($urandom_range(99) >= ok_pct);
      slot_hold.pre_col_bank <= ($urandom_range(99) >= ok_pct) ||
          (timed && next[SLOT_COL].valid && (next[SLOT_COL].cmd == CMD_WR || TRtp > 1));
    end
    ref_block  <= rand_vec(ref_pct) | ref_block_force;
    ref_claim  <= rand_vec(ref_pct) | ref_claim_force;
    pick_block.col <= ($urandom_range(99) < block_pct);
    pick_block.act <= ($urandom_range(99) < block_pct);
    pick_block.pre <= ($urandom_range(99) < block_pct);
    for (int s = 0; s < MAX_SID; s++) pick_block.act_sid[s] <= ($urandom_range(99) < 2 * block_pct);
    hold <= ($urandom_range(99) < hold_pct) || !rst_n;
    wr_pick_hold <= ($urandom_range(99) < wph_pct);
    col_gnt_en <= ($urandom_range(99) < gnt_pct);
    act_gnt_en <= ($urandom_range(99) < gnt_pct);
    pre_gnt_en <= ($urandom_range(99) < gnt_pct);
    for (int b = 0; b < NumBanks; b++) begin
      idle_expired[b] <= idle_on && now_open[b] && (idle_count[b] >= IdleLimit);
    end

    // Completions due next cycle, one of each kind at most
    rd_done <= '0;
    merge_done <= '0;
    wr_confirm <= '0;
    begin
      int due_count[3];
      due_count = '{0, 0, 0};
      foreach (events[i]) if (events[i].due == cycle + 1) due_count[int'(events[i].kind)]++;
      foreach (due_count[k])
      if (due_count[k] > 1) error("two completions of one kind in one cycle");
    end
    for (int i = events.size() - 1; i >= 0; i--) begin
      if (events[i].due == cycle + 1) begin
        case (events[i].kind)
          EV_RD_DONE:
          rd_done <= '{
              valid: 1'b1,
              entry: rd_tag_t'(events[i].entry),
              status: rd_status_e'(events[i].status)
          };
          EV_MERGE_DONE:
          merge_done <= '{
              valid: 1'b1,
              entry: wr_tag_t'(events[i].entry),
              poison: events[i].poison,
              cancel: events[i].status != 0
          };
          default: wr_confirm <= '{valid: 1'b1, entry: wr_tag_t'(events[i].entry)};
        endcase
        events.delete(i);
      end
    end

    // Enqueue request of the next cycle
    enq_valid <= 1'b0;
    enq <= '0;
    if (stim.size() > 0 && stim[0].not_before <= cycle + 1) begin
      enq_valid <= 1'b1;
      enq.kind <= (stim[0].kind == OP_READ) ? ENQ_READ :
          (stim[0].kind == OP_WRITE) ? ENQ_WRITE : ENQ_SCRUB;
      enq.line <= stim[0].line;
      enq.addr <= map_line(stim[0].line);
      enq.rob <= rob_tag_t'($urandom_range(127));
      enq.full <= stim[0].full;
    end
  end

  // Helpers for the tests
  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  function automatic bit all_retired();
    foreach (ops[i]) if (ops[i].state != ST_RETIRED) return 1'b0;
    return (stim.size() == 0);
  endfunction

  task automatic drain(int limit);
    int n;
    n = 0;
    while (!all_retired() && n < limit) begin
      @(posedge clk);
      n++;
    end
    if (!all_retired()) begin
      error($sformatf("traffic did not finish within %0d cycles", limit));
      foreach (ops[i]) begin
        if (ops[i].state != ST_RETIRED)
          $display(
              "  stuck op %0d kind %s line %0h state %s merge %s",
              i,
              ops[i].kind.name(),
              ops[i].line,
              ops[i].state.name(),
              ops[i].merge.name()
          );
      end
    end
  endtask

  function automatic longint issue_of(int op);
    return ops[op].issue_cycle;
  endfunction

  // Open bank b on row r with a read and wait for it
  task automatic open_row(int bank, int row);
    push(OP_READ, make_line(bank, row, 15));
    drain(200);
  endtask

  // Directed tests
  task automatic test_frfcfs();
    int miss, hit1, hit2;
    longint pre_cycle;
    idle_on = 1'b0;
    open_row(0, 1);

    // The miss is older, but its precharge waits while hits are pending
    rd_force_off[0] = 1'b1;
    pre_force_off[0] = 1'b1;
    miss = ops.size();
    push(OP_READ, make_line(0, 2, 0));
    hit1 = miss + 1;
    push(OP_READ, make_line(0, 1, 1));
    hit2 = miss + 2;
    push(OP_READ, make_line(0, 1, 2));
    wait_cycles(10);
    rd_force_off[0]  = 1'b0;
    pre_force_off[0] = 1'b0;
    drain(200);

    if (!(issue_of(hit1) < issue_of(hit2) && issue_of(hit2) < issue_of(miss)))
      error($sformatf(
            "FR-FCFS order wrong: miss %0d hit1 %0d hit2 %0d",
            issue_of(
                miss
            ),
            issue_of(
                hit1
            ),
            issue_of(
                hit2
            )
            ));
    pre_cycle = -1;
    foreach (row_log[i])
      if (row_log[i].bank == 0 && !row_log[i].act && row_log[i].cycle > ops[hit1].enq_cycle)
        pre_cycle = (pre_cycle < 0) ? row_log[i].cycle : pre_cycle;
    if (pre_cycle <= issue_of(hit2)) error("bank precharged before its pending hits issued");
  endtask

  task automatic test_age_order();
    int first[$];
    int expect_op[$];
    idle_on = 1'b0;
    for (int b = 0; b < 12; b++) push(OP_READ, make_line(b, 1, 15));
    drain(300);

    // Even banks hold their reads so the odd entries free up and are reused
    rd_force_off = '0;
    for (int b = 0; b < 8; b += 2) rd_force_off[b] = 1'b1;
    for (int b = 0; b < 8; b++) begin
      first.push_back(ops.size() + stim.size());
      push(OP_READ, make_line(b, 1, 0));
    end
    wait_cycles(40);
    for (int b = 0; b < 12; b++) rd_force_off[b] = 1'b1;
    for (int i = 0; i < 4; i++) begin
      expect_op.push_back(ops.size() + stim.size());
      push(OP_READ, make_line(8 + i, 1, 0));
    end
    wait_cycles(20);
    rd_force_off = '0;
    drain(300);

    // Oldest first: the held even-bank reads, then the later ones
    begin
      int order[$];
      longint last;
      order = '{
          first[0],
          first[2],
          first[4],
          first[6],
          expect_op[0],
          expect_op[1],
          expect_op[2],
          expect_op[3]
      };
      last = -1;
      foreach (order[i]) begin
        if (issue_of(order[i]) <= last) error($sformatf("read %0d not issued in age order", i));
        last = issue_of(order[i]);
      end
    end
  endtask

  task automatic test_aged_miss();
    int miss;
    idle_on = 1'b0;
    timed = 1'b1;
    cfg.rd_age_limit = 10'd60;
    open_row(0, 1);

    // A hit every other cycle keeps one pending at every cycle
    for (int i = 0; i < 10; i++) push(OP_READ, make_line(0, 1, i % 15), 1'b1, 2 * i);
    miss = ops.size() + 10;
    push(OP_READ, make_line(0, 2, 0), 1'b1, 19);
    for (int i = 10; i < 200; i++) push(OP_READ, make_line(0, 1, i % 15), 1'b1, 2 * i);
    drain(2000);
    if (issue_of(miss) - ops[miss].enq_cycle < 60)
      error($sformatf(
            "miss served after %0d cycles, before its age limit, while hits were pending",
            issue_of(
                miss
            ) - ops[miss].enq_cycle
            ));
    if (issue_of(miss) - ops[miss].enq_cycle > 60 + 40)
      error($sformatf("aged miss waited %0d cycles", issue_of(miss) - ops[miss].enq_cycle));
  endtask

  // Two aged misses to other rows of one bank must both be served
  task automatic test_aged_pair();
    int miss_a, miss_b;
    idle_on = 1'b0;
    timed = 1'b1;
    cfg.rd_age_limit = 10'd40;
    open_row(0, 1);

    // A hit every other cycle keeps one pending at every cycle
    for (int i = 0; i < 10; i++) push(OP_READ, make_line(0, 1, i % 15), 1'b1, 2 * i);
    miss_a = ops.size() + 10;
    push(OP_READ, make_line(0, 2, 0), 1'b1, 19);
    for (int i = 10; i < 12; i++) push(OP_READ, make_line(0, 1, i % 15), 1'b1, 2 * i);
    miss_b = ops.size() + 13;
    push(OP_READ, make_line(0, 3, 0), 1'b1, 23);
    for (int i = 12; i < 300; i++) push(OP_READ, make_line(0, 1, i % 15), 1'b1, 2 * i);
    drain(3000);
    if (issue_of(miss_a) < 0 || issue_of(miss_a) - ops[miss_a].enq_cycle > 40 + 60)
      error($sformatf("first aged miss waited %0d cycles", issue_of(miss_a) - ops[miss_a].enq_cycle
            ));
    if (issue_of(miss_b) < 0 || issue_of(miss_b) - ops[miss_b].enq_cycle > 40 + 90)
      error($sformatf("second aged miss waited %0d cycles", issue_of(miss_b) - ops[miss_b].enq_cycle
            ));
  endtask

  // An aged read and an aged write to other rows of one bank, with t_ras below
  // t_rcd, so a precharge is legal before the column command of the row just
  // opened. The write ages a little before or after the read, on a new bank
  // each round, so that the activate of one meets the claim of the other.
  // Both must be served in every round.
  task automatic test_aged_pair_tras();
    int miss_rd, miss_wr;
    longint rd_wait, wr_wait;
    idle_on = 1'b0;
    timed = 1'b1;
    t_rcd = 9;
    t_ras = 2;
    cfg.rd_age_limit = 10'd40;
    for (int round = 0; round < 12; round++) begin
      int bank = round % NumBanks;
      cfg.wr_age_limit = 10'(34 + round);
      open_row(bank, 1);

      // A read hit every other cycle keeps the bank on row 1
      for (int i = 0; i < 10; i++) push(OP_READ, make_line(bank, 1, i % 15), 1'b1, 2 * i);
      miss_rd = ops.size() + 10;
      push(OP_READ, make_line(bank, 2, 0), 1'b1, 19);
      miss_wr = miss_rd + 1;
      push(OP_WRITE, make_line(bank, 3, 0), 1'b1, 20);
      for (int i = 10; i < 100; i++) push(OP_READ, make_line(bank, 1, i % 15), 1'b1, 2 * i + 2);
      drain(3000);
      rd_wait = issue_of(miss_rd) < 0 ? -1 : issue_of(miss_rd) - ops[miss_rd].enq_cycle;
      wr_wait = issue_of(miss_wr) < 0 ? -1 : issue_of(miss_wr) - ops[miss_wr].enq_cycle;
      if (rd_wait < 0 || rd_wait > 40 + 90)
        error($sformatf("round %0d: aged read miss waited %0d cycles", round, rd_wait));
      if (wr_wait < 0 || wr_wait > 40 + 90)
        error($sformatf("round %0d: aged write miss waited %0d cycles", round, wr_wait));
    end
  endtask

  // Reads to every bank but the last, one per cycle, for the drain tests
  task automatic read_stream(int count, int start_delay);
    for (int i = 0; i < count; i++) begin
      push(OP_READ, make_line(i % (NumBanks - 1), 1, (i / (NumBanks - 1)) % 16), 1'b1,
           start_delay + i);
    end
  endtask

  task automatic test_drain_mark();
    int writes[$];
    int hi, lo;
    hi = 8;
    lo = 3;
    rd_ok_pct = 30;
    cfg.wr_age_limit = 10'd1023;
    cfg.wr_hi_mark = 7'(hi);
    cfg.wr_lo_mark = 7'(lo);

    // Interleave a slow trickle of writes into a dense read stream
    for (int i = 0; i < 600; i++) begin
      if (i % 25 == 12) begin
        writes.push_back(ops.size() + stim.size());
        push(OP_WRITE, make_line(NumBanks - 1, 2, (i / 25) % 16), 1'b1, i);
      end else begin
        push(OP_READ, make_line(i % (NumBanks - 1), 1, (i / (NumBanks - 1)) % 16), 1'b1, i);
      end
    end
    drain(3000);

    // Each write burst starts only after the queue reached the high mark
    begin
      bit in_burst;
      int bursts;
      in_burst = 1'b0;
      bursts   = 0;
      foreach (col_log[i]) begin
        if (col_log[i].write && !in_burst) begin
          int queued;
          if (col_log[i].cycle < ops[writes[writes.size()-1]].enq_cycle) bursts++;
          queued = 0;
          foreach (writes[w])
          if (ops[writes[w]].enq_cycle <= col_log[i].cycle &&
                                  ops[writes[w]].issue_cycle >= col_log[i].cycle)
            queued++;
          if (queued < hi && col_log[i].cycle < ops[writes[writes.size()-1]].enq_cycle)
            error($sformatf("write drain began with %0d queued writes", queued));
          in_burst = 1'b1;
        end else if (!col_log[i].write && in_burst) begin
          int queued;
          queued = 0;
          foreach (writes[w])
          if (ops[writes[w]].enq_cycle <= col_log[i].cycle &&
                                  ops[writes[w]].issue_cycle > col_log[i].cycle)
            queued++;
          if (queued > lo) error($sformatf("write drain ended with %0d queued writes", queued));
          in_burst = 1'b0;
        end
      end
      if (bursts < 2) error($sformatf("only %0d write drains while reads streamed", bursts));
    end
  endtask

  task automatic test_drain_wait();
    int w, r;
    rd_ok_pct = 30;
    read_stream(60, 0);
    w = ops.size() + stim.size();
    push(OP_WRITE, make_line(NumBanks - 1, 2, 0), 1'b1, 60);
    r = w + 1;
    push(OP_READ, make_line(NumBanks - 1, 2, 0), 1'b1, 61);
    read_stream(500, 62);
    drain(3000);
    if (issue_of(w) - ops[w].enq_cycle > 40)
      error($sformatf(
            "write that a read waits on issued after %0d cycles", issue_of(w) - ops[w].enq_cycle));
    if (issue_of(r) < issue_of(w) + ConfirmLat) error("read passed the write it waits on");
  endtask

  task automatic test_merge_fill();
    for (int i = 0; i < 3 * WR_ENTRIES; i++) begin
      push(OP_WRITE, make_line(i % NumBanks, 3, (i / NumBanks) % 16), 1'b0, i);
    end
    read_stream(200, 0);
    drain(4000);
  endtask

  task automatic test_starve();
    int r1, w, r2;
    cfg.drain_limit = 10'd64;
    cfg.wr_hi_mark = 7'd4;
    cfg.wr_lo_mark = 7'd2;
    r1 = ops.size();
    push(OP_READ, make_line(0, 5, 0));
    w = r1 + 1;
    push(OP_WRITE, make_line(0, 5, 0), 1'b1, 1);
    r2 = r1 + 2;
    push(OP_READ, make_line(0, 5, 0), 1'b1, 2);

    // Full-line writes on other lines keep the queue above the high mark
    rd_force_off[0] = 1'b1;
    for (int i = 0; i < 400; i++)
      push(OP_WRITE, make_line(1 + i % (NumBanks - 1), 6, (i / 8) % 16), 1'b1, 3);
    wait_cycles(20);
    rd_force_off[0] = 1'b0;
    drain(6000);
    if (issue_of(r1) - ops[r1].enq_cycle > 64 + 80)
      error($sformatf("R1 starved for %0d cycles", issue_of(r1) - ops[r1].enq_cycle));
    if (!(issue_of(r1) < issue_of(w) && issue_of(w) < issue_of(r2)))
      error("R1, W, R2 out of order");
  endtask

  // A merge read that hits must not starve behind a stream of write hits
  task automatic test_merge_starve();
    int p;
    idle_on = 1'b0;
    cfg.rd_age_limit = 10'd60;
    cfg.wr_hi_mark = 7'd4;
    cfg.wr_lo_mark = 7'd2;
    for (int b = 0; b < NumBanks; b++) push(OP_READ, make_line(b, b == 0 ? 1 : 6, 15));
    drain(300);
    p = ops.size();
    push(OP_WRITE, make_line(0, 1, 0), 1'b0, 20);
    for (int i = 0; i < 400; i++)
      push(OP_WRITE, make_line(1 + i % (NumBanks - 1), 6, (i / 15) % 15), 1'b1, 0);
    drain(4000);
    if (ops[p].merge_cycle - ops[p].enq_cycle > 60 + 40)
      error($sformatf(
            "merge read waited %0d cycles behind write hits", ops[p].merge_cycle - ops[p].enq_cycle
            ));
  endtask

  task automatic test_aged_write();
    int w;
    rd_ok_pct = 30;
    cfg.wr_age_limit = 10'd100;
    read_stream(5, 0);
    w = ops.size() + stim.size();
    push(OP_WRITE, make_line(NumBanks - 1, 2, 0), 1'b1, 5);
    read_stream(600, 6);
    drain(3000);
    if (issue_of(w) - ops[w].enq_cycle < 100) error("lone write drained while reads streamed");
    if (issue_of(w) - ops[w].enq_cycle > 100 + 40)
      error($sformatf("aged write waited %0d cycles", issue_of(w) - ops[w].enq_cycle));
  endtask

  // Bounds of the aged turn tests. A row change is a precharge after tRAS,
  // tWR or tRTP, an activate after tRP and tRC, and the column command tRCD
  // later, all counted from a cycle after which the bank saw no other command.
  // TurnLat covers the enqueue or count update, the mode register and the two
  // pick stages ahead of the first command of a new mode.
  localparam int TurnLat = 6;

  function automatic int row_change();
    int gap;
    gap = TRc;
    if (t_ras + TRp > gap) gap = t_ras + TRp;
    if (TWr + TRp > gap) gap = TWr + TRp;
    if (TRtp + TRp > gap) gap = TRtp + TRp;
    return gap + t_rcd;
  endfunction

  function automatic bit is_issued(int op);
    return op < ops.size() && ops[op].issue_cycle >= 0;
  endfunction

  function automatic longint first_issue(int list[$]);
    longint first;
    first = -1;
    foreach (list[i])
    if (is_issued(list[i]) && (first < 0 || issue_of(list[i]) < first)) first = issue_of(list[i]);
    return first;
  endfunction

  function automatic longint last_issue(int list[$]);
    longint last;
    last = -1;
    foreach (list[i]) begin
      if (!is_issued(list[i])) return -1;
      if (issue_of(list[i]) > last) last = issue_of(list[i]);
    end
    return last;
  endfunction

  // Every request issues within its own age limit and a turn, counted from
  // its enqueue or from the end of the test's holds, whichever is later
  function automatic void check_no_starve(longint held_until, int bound);
    foreach (ops[i]) begin
      longint start;
      longint limit;
      start = ops[i].enq_cycle > held_until ? ops[i].enq_cycle : held_until;
      limit = (ops[i].kind == OP_READ ? int'(cfg.rd_age_limit) : int'(cfg.wr_age_limit)) + bound;
      if (!is_issued(i)) error($sformatf("op %0d (%s) never issued", i, ops[i].kind.name()));
      else if (issue_of(i) - start > limit)
        error($sformatf("op %0d waited %0d cycles from %0d", i, issue_of(i) - start, start));
    end
  endfunction

  // A read turn whose first read needs a row change on a bank where aged
  // writes wait on another row. The drain before the turn opens the write row
  // but its writes to that bank are held off, and two writes to another bank
  // start the drain limit. The turn must reach its read within a row change,
  // and the aged writes must follow in the drain after it.
  task automatic test_aged_turn_read();
    int bank, other, read;
    int writes[$];
    longint start, deadline, held_until, first_read, first_write;
    int turn_bound, back_bound;
    bank = 2;
    other = 5;
    idle_on = 1'b0;
    timed = 1'b1;
    cfg.drain_limit = 10'd8;
    cfg.wr_age_limit = 10'd20;
    cfg.rd_age_limit = 10'd400;

    // The drain may run out its limit after the read is ready
    turn_bound = TurnLat + int'(cfg.drain_limit) + row_change();
    back_bound = TurnLat + row_change();

    // Drain with the bank's writes held, all aged by the time the read comes
    wr_force_off[bank] = 1'b1;
    for (int i = 0; i < 6; i++) begin
      writes.push_back(ops.size() + stim.size());
      push(OP_WRITE, make_line(bank, 3, i), 1'b1, i);
    end
    for (int i = 0; i < 2; i++) push(OP_WRITE, make_line(other, 3, i), 1'b1, 6 + i);
    wait_cycles(60);
    if (!tb_open_q[bank] || tb_row_q[bank] != row_t'(3)) error("drain did not open the write row");

    read = ops.size() + stim.size();
    push(OP_READ, make_line(bank, 7, 0));
    deadline = cycle + cfg.rd_age_limit + 200;
    while (!is_issued(read) && cycle < deadline) @(posedge clk);
    held_until = cycle;
    wr_force_off[bank] = 1'b0;
    drain(1000);

    start = ops[read].enq_cycle;
    first_read = is_issued(read) ? issue_of(read) : -1;
    first_write = first_issue(writes);
    $display("read enqueued %0d, issued %0d, bound %0d", start, first_read, start + turn_bound);
    $display("first aged write %0d, bound %0d", first_write, first_read + back_bound);
    if (first_read < 0 || first_read - start > turn_bound)
      error($sformatf("first read of the turn came after cycle %0d", start + turn_bound));
    if (first_write < 0 || first_write - first_read > back_bound)
      error($sformatf("aged write came after cycle %0d", first_read + back_bound));
    check_no_starve(held_until, turn_bound);
  endtask

  // The same for a drain. Aged reads on one row of a bank are held off in
  // read mode, then writes to another row of that bank reach the high mark.
  // The drain must reach its first write within a row change, and the aged
  // reads must follow in the read mode after it.
  task automatic test_aged_turn_drain();
    int bank;
    int reads [$];
    int writes[$];
    longint start, deadline, held_until, first_write, last_write, first_read;
    int bound;
    bank = 2;
    idle_on = 1'b0;
    timed = 1'b1;
    cfg.rd_age_limit = 10'd20;
    cfg.wr_age_limit = 10'd400;
    cfg.wr_hi_mark = 7'd4;
    cfg.wr_lo_mark = 7'd0;
    bound = TurnLat + row_change();

    // Reads open their row, cannot issue and age
    rd_force_off[bank] = 1'b1;
    for (int i = 0; i < 6; i++) begin
      reads.push_back(ops.size() + stim.size());
      push(OP_READ, make_line(bank, 7, i), 1'b1, i);
    end
    wait_cycles(40);
    if (!tb_open_q[bank] || tb_row_q[bank] != row_t'(7)) error("reads did not open their row");

    // Writes to another row reach the high mark
    for (int i = 0; i < 4; i++) begin
      writes.push_back(ops.size() + stim.size());
      push(OP_WRITE, make_line(bank, 3, i), 1'b1, i);
    end
    deadline = cycle + cfg.wr_age_limit + 200;
    while (!is_issued(writes[0]) && cycle < deadline) @(posedge clk);
    held_until = cycle;
    rd_force_off[bank] = 1'b0;
    drain(1000);

    start = ops[writes[3]].enq_cycle;
    first_write = first_issue(writes);
    last_write = last_issue(writes);
    first_read = first_issue(reads);
    $display("high mark %0d, first write %0d, bound %0d", start, first_write, start + bound);
    $display("last write %0d, first aged read %0d, bound %0d", last_write, first_read,
             last_write + bound);
    if (first_write < 0 || first_write - start > bound)
      error($sformatf("first write of the drain came after cycle %0d", start + bound));
    if (first_read < 0 || last_write < 0 || first_read - last_write > bound)
      error($sformatf("aged read came after cycle %0d", last_write + bound));
    check_no_starve(held_until, bound);
  endtask

  // Start limit of a drain or read turn, from the timings the scheduler gets
  function automatic int start_limit();
    int turn;
    turn = int'(timing.t_rtw) > int'(timing.t_wtr_l) ? int'(timing.t_rtw) : int'(timing.t_wtr_l);
    return turn + int'(timing.wl) + int'(timing.t_wr) + int'(timing.t_rc) + int'(timing.t_rcd) + 8;
  endfunction

  // The refresh tests need a refresh that outlasts the start limit, and a
  // turn of DRAIN_LIMIT that outlasts the refresh with a row change before
  // and after it
  function automatic void check_refresh_setup();
    if (t_rfc_pb <= start_limit())
      error($sformatf("t_rfc_pb %0d within the start limit %0d", t_rfc_pb, start_limit()));
    if (2 * row_change() + t_rfc_pb + 2 * TurnLat >= int'(cfg.drain_limit))
      error($sformatf("drain limit %0d too short for the refresh", cfg.drain_limit));
  endfunction

  // Per-bank refresh of a bank once it is closed. The refresh manager claims
  // it, the issue stage model sends the REFPB, and the claim and the due bit
  // drop one cycle later.
  task automatic refresh_bank(int bank, output longint sent);
    longint deadline;
    deadline = cycle + 2000;
    while (tb_open_q[bank] && cycle < deadline) @(posedge clk);
    ref_claim_force[bank] = 1'b1;
    refpb_bank = bank;
    while (refpb_bank >= 0 && cycle < deadline) @(posedge clk);
    sent = refpb_cycle;
    if (refpb_bank >= 0) begin
      error($sformatf("bank %0d never closed for its refresh", bank));
      refpb_bank = -1;
      sent = cycle;
    end
    @(posedge clk);
    ref_claim_force[bank] = 1'b0;
    ref_block_force[bank] = 1'b0;
  endtask

  function automatic int first_act(int bank, longint from);
    foreach (row_log[i])
    if (row_log[i].act && row_log[i].bank == bank && row_log[i].cycle >= from) return i;
    return -1;
  endfunction

  // Column commands of one class (AXI reads or writes) in [from, to)
  function automatic int columns_between(bit write, longint from, longint to);
    int count;
    count = 0;
    foreach (col_log[i])
    if (col_log[i].write == write && !col_log[i].merge && col_log[i].cycle >= from &&
        col_log[i].cycle < to)
      count++;
    return count;
  endfunction

  // After a refresh sent at sent, the first activate of the bank must open
  // the row of the waiting request within TurnLat of the end of tRFCpb, and
  // its column command must follow within tRCD and TurnLat
  // Settings of the drain refresh tests: a refresh that outlasts the start
  // limit, a write that ages early and reads that do not
  function automatic void drain_refresh_setup();
    idle_on = 1'b0;
    timed = 1'b1;
    rd_ok_pct = 30;
    t_rfc_pb = 120;
    cfg.wr_age_limit = 10'd20;
    cfg.rd_age_limit = 10'd1000;
    check_refresh_setup();
  endfunction

  // The aged write of a refresh test: its row first after the refresh, and
  // its WR before a read turn of DRAIN_LIMIT could have ended
  function automatic void check_aged_write(int bank, int write, longint sent, longint aged);
    check_after_refresh("write", bank, 2, write, sent);
    if (!is_issued(write) || issue_of(write) >= aged + cfg.drain_limit)
      error($sformatf("aged write came after cycle %0d", aged + cfg.drain_limit));
  endfunction

  function automatic void check_after_refresh(string what, int bank, int row, int op, longint sent);
    int act;
    longint refresh_end;
    refresh_end = sent + t_rfc_pb;
    act = first_act(bank, sent);
    if (act < 0) begin
      error($sformatf("bank %0d not activated after its refresh", bank));
      return;
    end
    $display("refresh of bank %0d %0d to %0d, activate of row %0d at %0d, %s at %0d", bank, sent,
             refresh_end, row_log[act].row, row_log[act].cycle, what,
             is_issued(op) ? issue_of(op) : -1);
    if (row_log[act].row != row)
      error($sformatf("first activate after the refresh opened row %0d, not row %0d of the %s",
                      row_log[act].row, row, what));
    if (row_log[act].cycle > refresh_end + TurnLat)
      error($sformatf("first activate after the refresh came after cycle %0d",
                      refresh_end + TurnLat));
    if (!is_issued(op) || issue_of(op) - row_log[act].cycle > t_rcd + TurnLat)
      error($sformatf("%s came after cycle %0d", what, row_log[act].cycle + t_rcd + TurnLat));
  endfunction

  // A forced drain whose only write waits out a per-bank refresh of its bank.
  // Reads hold the bank open on their row until the write has aged, then the
  // write closes it and the refresh runs for t_rfc_pb, well past the start
  // limit. Reads to other banks must have the bus during the refresh, the
  // write's row must be the first opened after it, and the write must issue
  // before a read turn of DRAIN_LIMIT, which starts no earlier than the
  // write's age, could have ended.
  task automatic test_drain_ref_lend();
    int bank, write, lent;
    longint aged, sent;
    bank = NumBanks - 1;
    drain_refresh_setup();

    // Hits to the write's bank that stay queued, then a stream to the others
    rd_force_off[bank]  = 1'b1;
    pre_force_off[bank] = 1'b1;
    for (int i = 0; i < 4; i++) push(OP_READ, make_line(bank, 1, i));
    read_stream(40, 4);
    write = ops.size() + stim.size();
    push(OP_WRITE, make_line(bank, 2, 0), 1'b1, 44);
    read_stream(1500, 45);

    // The refresh of the open bank is put off
    while (!tb_open_q[bank] && cycle < 200) @(posedge clk);
    if (!tb_open_q[bank] || tb_row_q[bank] != row_t'(1)) error("reads did not open their row");
    ref_block_force[bank] = 1'b1;

    // The aged write closes the bank for its refresh
    while (write >= ops.size()) @(posedge clk);
    aged = ops[write].enq_cycle + cfg.wr_age_limit;
    while (cycle < aged) @(posedge clk);
    pre_force_off[bank] = 1'b0;
    refresh_bank(bank, sent);
    rd_force_off[bank] = 1'b0;
    drain(6000);

    lent = columns_between(1'b0, sent, sent + t_rfc_pb);
    $display("write aged %0d, %0d reads during the refresh, turn bound %0d", aged, lent,
             aged + cfg.drain_limit);
    if (lent == 0) error("no read issued while the drain's write waited on the refresh");
    check_aged_write(bank, write, sent, aged);
  endtask

  // The mirror case for a read turn. Writes hold the read's bank open on
  // their row and the count above the high mark until the drain limit gives
  // reads a turn. The aged read then closes the bank, which takes a per-bank
  // refresh. Writes to the other bank must have the bus during the refresh,
  // the read's row must be the first opened after it, and the read must
  // issue before a drain of DRAIN_LIMIT after the turn could have ended.
  task automatic test_turn_ref_lend();
    int bank, other, read, lent;
    longint deadline, first_write, turn_from, sent;
    bank = 3;
    other = 5;
    idle_on = 1'b0;
    timed = 1'b1;
    wr_ok_pct = 40;
    t_rfc_pb = 120;
    cfg.rd_age_limit = 10'd20;
    cfg.wr_age_limit = 10'd1000;
    cfg.wr_hi_mark = 7'd4;
    cfg.wr_lo_mark = 7'd2;
    check_refresh_setup();

    // Writes to two banks, slower than they arrive, and the read among them
    pre_force_off[bank] = 1'b1;
    for (int i = 0; i < 8; i++) push(OP_WRITE, make_line(i % 2 ? other : bank, 6, i / 2));
    read = ops.size() + stim.size();
    push(OP_READ, make_line(bank, 7, 0), 1'b1, 10);
    for (int i = 8; i < 600; i++) push(OP_WRITE, make_line(i % 2 ? other : bank, 6, (i / 2) % 16));

    // The refresh of the open bank is put off
    while (!tb_open_q[bank] && cycle < 200) @(posedge clk);
    if (!tb_open_q[bank] || tb_row_q[bank] != row_t'(6)) error("writes did not open their row");
    ref_block_force[bank] = 1'b1;

    // The turn cannot start before the drain limit, counted from the first write
    deadline = cycle + 2000;
    while (columns_between(1'b1, 0, cycle + 1) == 0 && cycle < deadline) @(posedge clk);
    first_write = -1;
    foreach (col_log[i]) if (col_log[i].write && first_write < 0) first_write = col_log[i].cycle;
    turn_from = first_write + cfg.drain_limit;
    while (cycle < turn_from) @(posedge clk);
    pre_force_off[bank] = 1'b0;
    refresh_bank(bank, sent);
    drain(6000);

    lent = columns_between(1'b1, sent, sent + t_rfc_pb);
    $display("first write %0d, turn from %0d, %0d writes during the refresh, drain bound %0d",
             first_write, turn_from, lent, turn_from + cfg.drain_limit);
    if (lent == 0) error("no write issued while the turn's read waited on the refresh");
    check_after_refresh("read", bank, 7, read, sent);
    if (!is_issued(read) || issue_of(read) >= turn_from + cfg.drain_limit)
      error($sformatf("aged read came after cycle %0d", turn_from + cfg.drain_limit));
  endtask

  // A drain whose write and every ready read wait on refreshes, so the bus
  // cannot be lent. The reads' banks are refreshed first, so both classes
  // wait longer than the start limit, and the write's bank a start limit
  // later, so the reads may go before the write can. The drain must hold
  // through the wait, and its write must follow its own refresh, not a read
  // turn.
  task automatic test_drain_ref_both();
    int bank, write, lent;
    int read_banks[2];
    longint aged, sent, reads_end;
    longint read_sent[2];
    bank = 2;
    read_banks = '{0, 1};
    drain_refresh_setup();

    // Every bank of the test is closed and owes a refresh
    ref_block_force[bank] = 1'b1;
    foreach (read_banks[i]) ref_block_force[read_banks[i]] = 1'b1;
    foreach (read_banks[i]) push(OP_READ, make_line(read_banks[i], 1, 0));
    write = ops.size() + stim.size();
    push(OP_WRITE, make_line(bank, 2, 0), 1'b1, 2);
    for (int i = 0; i < 600; i++)
      push(OP_READ, make_line(read_banks[i%2], 1, (i / 2) % 16), 1'b1, 3 + i);

    while (write >= ops.size()) @(posedge clk);
    aged = ops[write].enq_cycle + cfg.wr_age_limit;
    while (cycle < aged) @(posedge clk);

    // Reads' banks first, the write's bank once the start limit has passed
    reads_end = 0;
    foreach (read_banks[i]) begin
      refresh_bank(read_banks[i], read_sent[i]);
      if (read_sent[i] + t_rfc_pb > reads_end) reads_end = read_sent[i] + t_rfc_pb;
    end
    while (cycle < aged + start_limit() + 8) @(posedge clk);
    refresh_bank(bank, sent);
    drain(6000);

    lent = columns_between(1'b0, reads_end, sent + t_rfc_pb);
    $display("write aged %0d, reads' refreshes end %0d, %0d reads before the write's, bound %0d",
             aged, reads_end, lent, aged + cfg.drain_limit);
    if (reads_end + TurnLat >= sent + t_rfc_pb) error("the reads' refreshes ended too late");
    if (lent == 0) error("no read issued between the ends of the two refreshes");
    check_aged_write(bank, write, sent, aged);
  endtask

  // A scrub that reads clean retires at its merge without a write. The read
  // and write behind it on the line go on, and its entry is handed out again.
  task automatic test_scrub_cancel();
    int scrub, read, write, count;
    scrub_fix_pct = 0;
    scrub = ops.size();
    push(OP_SCRUB, make_line(2, 4, 1));
    read = scrub + 1;
    push(OP_READ, make_line(2, 4, 1), 1'b1, 1);
    write = scrub + 2;
    push(OP_WRITE, make_line(2, 4, 1), 1'b1, 2);
    drain(500);
    if (ops[scrub].cancel_cycle < 0) error("clean scrub was not cancelled");
    if (issue_of(scrub) >= 0) error("cancelled scrub issued a write");
    if (issue_of(read) <= ops[scrub].cancel_cycle) error("read passed the scrub it waits on");
    if (issue_of(write) <= issue_of(read)) error("write passed the read it waits on");

    // Three queues' worth of scrubs among full writes. With the longer merge
    // latency a merge read picked right after a write cancels in the cycle
    // of that write's confirmation.
    merge_lat = MergeLat + 1;
    count = 3 * WrQueue;
    for (int i = 0; i < count; i++) begin
      push(OP_WRITE, make_line((i + 3) % NumBanks, 6, (i / NumBanks) % 16), 1'b1, 4 * i);
      push(OP_SCRUB, make_line(i % NumBanks, 5, (i / NumBanks) % 16), 1'b1, 4 * i + i % 5);
    end
    drain(8000);
    if (cancels != count + 1)
      error($sformatf("%0d scrubs cancelled, expected %0d", cancels, count + 1));
    if (cancel_with_confirm == 0) error("no cancel met a confirmation in one cycle");
    if (dut.wr_queued_q != '0) error($sformatf("write count %0d after the drain", dut.wr_queued_q));
  endtask

  // Random mix on a small set of lines, with every disturbance on
  task automatic random_traffic(int count);
    line_addr_t pool[$];
    for (int i = 0; i < 48; i++) begin
      pool.push_back(make_line($urandom_range(NumBanks - 1), $urandom_range(2), $urandom_range(15)
                     ));
    end
    for (int i = 0; i < count; i++) begin
      int k;
      op_kind_e kind;
      bit full;
      k = $urandom_range(99);
      full = 1'b1;
      if (k < 55) kind = OP_READ;
      else if (k < 85) kind = OP_WRITE;
      else if (k < 97) begin
        kind = OP_WRITE;
        full = 1'b0;
      end else kind = OP_SCRUB;
      push(kind, pool[$urandom_range(pool.size()-1)], full, $urandom_range(1));
      while (stim.size() > 8) @(posedge clk);
    end
  endtask

  task automatic test_random();
    ok_pct = 80;
    gnt_pct = 90;
    hold_pct = 3;
    wph_pct = 5;
    fail_pct = 10;
    poison_pct = 20;
    ref_pct = 2;
    block_pct = 3;
    bank_now = seed[0];
    timed = seed[1];
    cfg.rd_age_limit = 10'd100;
    cfg.wr_age_limit = 10'd200;
    cfg.drain_limit = 10'd100;
    random_traffic(1500);

    // Reset in mid-traffic, then start again from an empty model
    rst_n <= 1'b0;
    wait_cycles(3);
    ops.delete();
    events.delete();
    stim.delete();
    rd_owner.delete();
    rd_is_merge.delete();
    wr_owner.delete();
    model_rd_entries = 0;
    model_wr_entries = 0;
    model_wr_queued  = 0;
    rst_n <= 1'b1;
    wait_cycles(2);
    random_traffic(1500);

    ok_pct    = 100;
    hold_pct  = 0;
    ref_pct   = 0;
    block_pct = 0;
    drain(5000);
    if (!idle) error("queues not idle after the traffic finished");
    if (dut.wr_queued_q != '0) error($sformatf("write count %0d after the drain", dut.wr_queued_q));
    if (idle_closes == 0) error("no idle bank was closed");
    if (cancels == 0) error("no scrub was cancelled");
  endtask

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));

    cfg = '0;
    cfg.enable = 1'b1;
    cfg.ref_enable = 1'b1;
    cfg.ref_postpone = 4'd8;
    cfg.wr_hi_mark = 7'(WR_ENTRIES == 48 ? 32 : 12);
    cfg.wr_lo_mark = 7'(WR_ENTRIES == 48 ? 16 : 6);
    cfg.rd_age_limit = 10'd256;
    cfg.wr_age_limit = 10'd512;
    cfg.idle_close = 8'(IdleLimit);
    cfg.drain_limit = 10'd256;
    cfg.alert_fatal = 4'd8;

    wait_cycles(4);
    rst_n <= 1'b1;
    wait_cycles(2);

    case (test_name)
      "frfcfs": test_frfcfs();
      "age_order": test_age_order();
      "aged_miss": test_aged_miss();
      "aged_pair": test_aged_pair();
      "aged_pair_tras": test_aged_pair_tras();
      "drain_mark": test_drain_mark();
      "drain_wait": test_drain_wait();
      "merge_fill": test_merge_fill();
      "starve": test_starve();
      "aged_write": test_aged_write();
      "merge_starve": test_merge_starve();
      "scrub_cancel": test_scrub_cancel();
      "aged_turn_read": test_aged_turn_read();
      "aged_turn_drain": test_aged_turn_drain();
      "drain_ref_lend": test_drain_ref_lend();
      "turn_ref_lend": test_turn_ref_lend();
      "drain_ref_both": test_drain_ref_both();
      "random": test_random();
      default: error($sformatf("unknown test %s", test_name));
    endcase
    drain(5000);
    wait_cycles(5);

    if (ops.size() == 0) error("no traffic ran");
    if (errors == 0) begin
      $display("PASS %s seed %0d (%0d transactions, %0d cycles)", test_name, seed, ops.size(),
               cycle);
      $finish;
    end else begin
      $display("FAIL %s seed %0d (%0d errors)", test_name, seed, errors);
      $fatal(1);
    end
  end

  // Idle-close precharges seen, so the random test can show it ran them
  int idle_closes = 0;
  always @(posedge clk) if (rst_n && pre_gnt && dut.idle_sel) idle_closes <= idle_closes + 1;

  // Mode changes, for debugging with +TRACE
  bit trace;
  initial trace = $test$plusargs("TRACE");
  always @(posedge clk) begin
    if (trace && rst_n && (dut.u_mode.mode_d != dut.u_mode.mode_q))
      $display(
          "%0d mode -> %s queued %0d rd_ready %0d wr_ready %0d urgent %0d mark %0d turn %0d",
          cycle,
          dut.u_mode.mode_d.name(),
          dut.u_mode.wr_queued_i,
          dut.u_mode.rd_ready_i,
          dut.u_mode.wr_ready_i,
          dut.u_mode.wr_urgent_i,
          dut.u_mode.mark_q,
          dut.u_mode.turn_q
      );
    if (trace && col_gnt)
      $display(
          "%0d col %s bank %0d row %0d col %0d rd %0d wr %0d",
          cycle,
          col_pick.write ? "WR" : "RD",
          col_pick.bank,
          col_pick.row,
          col_pick.col,
          col_pick.rd.entry,
          col_pick.wr
      );
    if (trace && act_gnt) $display("%0d act bank %0d row %0d", cycle, act_pick.bank, act_pick.row);
    if (trace && slots[SLOT_MNT].valid && slots[SLOT_MNT].cmd == CMD_REFPB)
      $display("%0d refpb bank %0d", cycle, slots[SLOT_MNT].bank);
    if (trace && pre_gnt) $display("%0d pre bank %0d", cycle, pre_pick.bank);
    if (trace && enq_valid) $display("%0d enq %s line %0h", cycle, enq.kind.name(), enq.line);
  end

  // Watchdog
  initial begin
    #(10 * 200000);
    $display("FAIL %s watchdog", test_name);
    $fatal(1);
  end

endmodule
