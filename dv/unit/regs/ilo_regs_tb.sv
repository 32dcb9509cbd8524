// Unit testbench of ilo_regs, its error logs and ilo_phy_seq, checked against the register map
module ilo_regs_tb;
  import ilo_pkg::*;

`ifdef SMALL
  localparam int unsigned NUM_PC = 1;
  localparam int unsigned NUM_SID = 1;
  localparam int unsigned WR_ENTRIES = 16;
`else
  localparam int unsigned NUM_PC = 2;
  localparam int unsigned NUM_SID = 4;
  localparam int unsigned WR_ENTRIES = 48;
`endif

  localparam bit [31:0] VERSION_RESET = (NUM_PC == 2) ? 32'h0042_0100 : 32'h0011_0100;
  localparam bit [31:0] SCHED0_RESET = (NUM_PC == 2) ? 32'h0020_1020 : 32'h0020_060C;
  localparam bit [31:0] MRW_ARG_RESET = (NUM_PC == 2) ? 32'h0003_0000 : 32'h0001_0000;
  localparam bit [31:0] PC_BITS = (NUM_PC == 2) ? 32'h3 : 32'h1;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = !clk;

  // DUT connections
  apb_req_t apb_req;
  apb_rsp_t apb_rsp;
  timing_cfg_t timing;
  sched_cfg_t sched_cfg;
  mr_table_t mr_table;
  logic scrub_enable;
  logic [23:0] scrub_interval;
  chan_status_t [NUM_PC-1:0] chan_status;
  logic [NUM_PC-1:0] error_unhandled;
  rd_event_t [NUM_PC-1:0] rd_event;
  cmd_event_t [NUM_PC-1:0] cmd_event;
  logic [NUM_PC-1:0] dead_pin_mark;
  dead_pin_t [NUM_PC-1:0] dead_pin;
  logic [NUM_PC-1:0] scrub_pos_valid;
  line_addr_t [NUM_PC-1:0] scrub_pos;
  dead_pin_cfg_t [NUM_PC-1:0] dead_pin_cfg;
  logic ref_hold;
  logic mrw_req;
  mr_addr_t mrw_addr;
  mr_data_t mrw_data;
  logic [NUM_PC-1:0] mrw_pc_mask;
  logic train_req;
  logic [15:0] settle_cycles;
  logic init_done;
  logic seq_busy_any;
  logic train_busy;
  logic mrw_done;
  logic train_done;
  logic train_timeout;
  logic align_fail;
  logic seq_timeout;
  logic rd_delay_valid;
  logic [2:0] rd_delay;
  logic irq;
  phy_cmd_t [NUM_PC-1:0] seq_cmd;
  logic [NUM_PC-1:0] seq_valid;
  logic [NUM_PC-1:0] seq_gnt;
  logic [NUM_PC-1:0] seq_busy;
  logic [NUM_PC-1:0] seq_ref_hold;
  logic [NUM_PC-1:0] issue_hold;
  phy_cmd_slots_t [NUM_PC-1:0] phy_slots;
  phy_alert_t [NUM_PC-1:0] phy_alert = '0;
  logic [NUM_PC-1:0] ref_owed;
  logic [NUM_PC-1:0] rd_data_valid;
  logic phy_init_start;
  logic phy_init_done;
  logic phy_train_req;
  logic phy_train_ack;

  ilo_regs #(
      .NUM_PC(NUM_PC),
      .NUM_SID(NUM_SID),
      .WR_ENTRIES(WR_ENTRIES)
  ) u_regs (
      .clk_i(clk),
      .rst_ni(rst_n),
      .apb_i(apb_req),
      .apb_o(apb_rsp),
      .timing_o(timing),
      .sched_cfg_o(sched_cfg),
      .mr_table_o(mr_table),
      .scrub_enable_o(scrub_enable),
      .scrub_interval_o(scrub_interval),
      .chan_status_i(chan_status),
      .error_unhandled_i(error_unhandled),
      .rd_event_i(rd_event),
      .cmd_event_i(cmd_event),
      .dead_pin_mark_i(dead_pin_mark),
      .dead_pin_i(dead_pin),
      .scrub_pos_valid_i(scrub_pos_valid),
      .scrub_pos_i(scrub_pos),
      .dead_pin_cfg_o(dead_pin_cfg),
      .ref_hold_o(ref_hold),
      .mrw_req_o(mrw_req),
      .mrw_addr_o(mrw_addr),
      .mrw_data_o(mrw_data),
      .mrw_pc_mask_o(mrw_pc_mask),
      .train_req_o(train_req),
      .settle_cycles_o(settle_cycles),
      .init_done_i(init_done),
      .seq_busy_i(seq_busy_any),
      .train_busy_i(train_busy),
      .mrw_done_i(mrw_done),
      .train_done_i(train_done),
      .train_timeout_i(train_timeout),
      .align_fail_i(align_fail),
      .seq_timeout_i(seq_timeout),
      .rd_delay_valid_i(rd_delay_valid),
      .rd_delay_i(rd_delay),
      .irq_o(irq)
  );

  ilo_phy_seq #(
      .NUM_PC(NUM_PC)
  ) u_seq (
      .clk_i(clk),
      .rst_ni(rst_n),
      .timing_i(timing),
      .sched_cfg_i(sched_cfg),
      .mr_table_i(mr_table),
      .settle_cycles_i(settle_cycles),
      .mrw_req_i(mrw_req),
      .mrw_addr_i(mrw_addr),
      .mrw_data_i(mrw_data),
      .mrw_pc_mask_i(mrw_pc_mask),
      .mrw_done_o(mrw_done),
      .train_req_i(train_req),
      .train_done_o(train_done),
      .train_timeout_o(train_timeout),
      .align_fail_o(align_fail),
      .seq_timeout_o(seq_timeout),
      .rd_delay_valid_o(rd_delay_valid),
      .rd_delay_o(rd_delay),
      .init_done_o(init_done),
      .pc_cleared_o(),
      .pc_refresh_on_o(),
      .busy_o(seq_busy_any),
      .train_busy_o(train_busy),
      .seq_cmd_o(seq_cmd),
      .seq_valid_o(seq_valid),
      .seq_gnt_i(seq_gnt),
      .seq_busy_o(seq_busy),
      .ref_hold_o(seq_ref_hold),
      .issue_hold_o(issue_hold),
      .ref_owed_i(ref_owed),
      .rd_data_valid_i(rd_data_valid),
      .phy_cmd_i(phy_slots),
      .phy_alert_i(phy_alert),
      .phy_init_start_o(phy_init_start),
      .phy_init_done_i(phy_init_done),
      .phy_train_req_o(phy_train_req),
      .phy_train_ack_i(phy_train_ack)
  );

  int errors = 0;
  int checks = 0;

  // Waits at falling edges until cond holds or limit cycles have passed
  `define WAIT_FOR(cond, limit, what) \
  begin \
    int waited = 0; \
    while (!(cond) && waited < (limit)) begin \
      @(negedge clk); \
      waited++; \
    end \
    check((cond), what); \
  end

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      $display("%0t ERROR: %s", $time, what);
    end
  endfunction

  // Issue stage model: random grants, command log, read data after rl + delay
  logic [NUM_PC-1:0] grant_roll;
  bit grants_on = 1'b1;
  phy_cmd_t cmd_log[NUM_PC][$];
  int rd_countdown[NUM_PC] = '{default: 0};
  int phy_delay[NUM_PC];
  int train_ack_after;
  int train_req_cycles;

  assign seq_gnt = seq_valid & grant_roll & {NUM_PC{grants_on}};

  always @(posedge clk) begin
    grant_roll <= NUM_PC'($urandom);
    for (int pc = 0; pc < NUM_PC; pc++) begin
      phy_slots[pc] <= '0;
      if (seq_valid[pc] && seq_gnt[pc]) begin
        case (seq_cmd[pc].cmd)
          CMD_PRE, CMD_PREA: phy_slots[pc][SLOT_PRE] <= seq_cmd[pc];
          CMD_ACT: phy_slots[pc][SLOT_ACT] <= seq_cmd[pc];
          CMD_RD, CMD_WR: phy_slots[pc][SLOT_COL] <= seq_cmd[pc];
          default: phy_slots[pc][SLOT_MNT] <= seq_cmd[pc];
        endcase
      end
      if (seq_valid[pc] && seq_gnt[pc]) begin
        cmd_log[pc].push_back(seq_cmd[pc]);
        if (seq_cmd[pc].cmd == CMD_RD) begin
          rd_countdown[pc] <= int'(timing.rl) + phy_delay[pc] + 1;
        end
      end else if (rd_countdown[pc] > 0) begin
        rd_countdown[pc] <= rd_countdown[pc] - 1;
      end
    end
  end

  always_comb begin
    for (int pc = 0; pc < NUM_PC; pc++) rd_data_valid[pc] = rd_countdown[pc] == 1;
  end

  // Every pseudo-channel is held while the sequencer is busy
  always @(negedge clk) begin
    if (rst_n) check(seq_busy == {NUM_PC{seq_busy_any}}, "seq_busy on every PC");
  end

  // PHY control model
  int init_start_cycles;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phy_init_done <= 1'b0;
      init_start_cycles <= 0;
      phy_train_ack <= 1'b0;
      train_req_cycles <= 0;
    end else begin
      if (phy_init_start) init_start_cycles <= init_start_cycles + 1;
      if (init_start_cycles == 4) phy_init_done <= 1'b1;
      train_req_cycles <= phy_train_req ? train_req_cycles + 1 : 0;
      if (phy_train_req && train_ack_after >= 0 && train_req_cycles == train_ack_after) begin
        phy_train_ack <= 1'b1;
      end else if (!phy_train_req) begin
        phy_train_ack <= 1'b0;
      end
    end
  end

  // APB master, drives after the rising edge and samples at the falling edge.
  // last_wait is the number of access cycles with pready low.
  int last_wait;

  task automatic apb_access(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                            input logic [3:0] strb, output logic [31:0] rdata, output bit err);
    @(posedge clk);
    #1;
    apb_req.psel = 1'b1;
    apb_req.penable = 1'b0;
    apb_req.pwrite = write;
    apb_req.paddr = addr;
    apb_req.pwdata = wdata;
    apb_req.pstrb = strb;
    @(posedge clk);
    #1;
    apb_req.penable = 1'b1;
    last_wait = -1;
    do begin
      @(negedge clk);
      last_wait++;
    end while (!apb_rsp.pready);
    rdata = apb_rsp.prdata;
    err   = apb_rsp.pslverr;
    @(posedge clk);
    #1;
    apb_req.psel = 1'b0;
    apb_req.penable = 1'b0;
  endtask

  task automatic rd(input logic [11:0] addr, output logic [31:0] data, output bit err);
    apb_access(1'b0, addr, '0, 4'h0, data, err);
  endtask

  task automatic wr(input logic [11:0] addr, input logic [31:0] data, input logic [3:0] strb,
                    output bit err);
    logic [31:0] unused;
    apb_access(1'b1, addr, data, strb, unused, err);
  endtask

  task automatic expect_read(input logic [11:0] addr, input logic [31:0] expected, string what);
    logic [31:0] data;
    bit err;
    rd(addr, data, err);
    check(!err && data === expected, $sformatf(
          "%s: read 0x%03h = 0x%08h err %0d, expected 0x%08h", what, addr, data, err, expected));
  endtask

  task automatic expect_write(input logic [11:0] addr, input logic [31:0] data,
                              input bit expect_err, string what);
    bit err;
    wr(addr, data, 4'hF, err);
    check(err == expect_err, $sformatf(
          "%s: write 0x%03h = 0x%08h err %0d, expected %0d", what, addr, data, err, expect_err));
  endtask

  task automatic expect_read_err(input logic [11:0] addr, string what);
    logic [31:0] data;
    bit err;
    rd(addr, data, err);
    check(err && data == 32'h0, $sformatf("%s: read 0x%03h returned no error", what, addr));
  endtask

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  function automatic logic [11:0] pc_reg(int pc, int offset);
    return 12'(32'h100 + 32'h80 * pc + offset);
  endfunction

  function automatic phy_cmd_t mrw_cmd(int addr, int data);
    phy_cmd_t cmd = '0;
    cmd.valid = 1'b1;
    cmd.cmd = CMD_MRW;
    cmd.mr_addr = mr_addr_t'(addr);
    cmd.mr_data = mr_data_t'(data);
    cmd.par = ^{cmd.cmd, cmd.bank, cmd.row, cmd.col, cmd.mr_addr, cmd.mr_data};
    return cmd;
  endfunction

  function automatic phy_cmd_t plain_cmd(cmd_e kind);
    phy_cmd_t cmd = '0;
    cmd.valid = 1'b1;
    cmd.cmd   = kind;
    cmd.par   = ^{cmd.cmd, cmd.bank, cmd.row, cmd.col, cmd.mr_addr, cmd.mr_data};
    return cmd;
  endfunction

  task automatic check_log(int pc, phy_cmd_t expected[$], string what);
    check(cmd_log[pc].size() == expected.size(), $sformatf(
          "%s PC%0d: %0d commands, expected %0d", what, pc, cmd_log[pc].size(), expected.size()));
    for (int i = 0; i < expected.size() && i < cmd_log[pc].size(); i++) begin
      check(cmd_log[pc][i] === expected[i], $sformatf(
            "%s PC%0d command %0d: %p, expected %p", what, pc, i, cmd_log[pc][i], expected[i]));
    end
    cmd_log[pc].delete();
  endtask

  task automatic set_idle(bit idle);
    for (int pc = 0; pc < NUM_PC; pc++) chan_status[pc].idle = idle;
  endtask

  task automatic quiesce();
    logic [31:0] ctrl;
    bit err;
    rd(12'h008, ctrl, err);
    check(!err, "read refused");
    expect_write(12'h008, ctrl & ~32'h1, 1'b0, "clear enable");
    set_idle(1'b1);
    expect_read(12'h00C, 32'h1 | 32'h2 | (PC_BITS << 16), "quiesced status");
  endtask

  // Reset values from the register map
  typedef struct {
    logic [11:0] addr;
    logic [31:0] value;
    logic [31:0] writable;
    string name;
  } reg_spec_t;

  reg_spec_t common_regs[$];

  initial begin
    common_regs = '{
        '{12'h000, 32'h494C_4F48, 32'h0, "ID"},
        '{12'h004, VERSION_RESET, 32'h0, "VERSION"},
        '{12'h008, 32'h0000_0883, 32'h0000_0FFF, "CTRL"},
        '{12'h010, 32'h0, 32'h0, "CMD"},
        '{12'h014, MRW_ARG_RESET, (PC_BITS << 16) | 32'h0000_FF0F, "MRW_ARG"},
        '{12'h018, 32'h0000_0100, 32'h0000_FFFF, "INIT_SETTLE"},
        '{12'h020, 32'h140E_0606, 32'hFFFF_FFFF, "TIMING0"},
        '{12'h024, 32'h0201_0A02, 32'hFFFF_FFFF, "TIMING1"},
        '{12'h028, 32'h0508_0302, 32'hFFFF_FFFF, "TIMING2"},
        '{12'h02C, 32'h0440_0607, 32'hFFFF_FFFF, "TIMING3"},
        '{12'h030, 32'h0006_008C, 32'h00FF_03FF, "TIMING4"},
        '{12'h034, 32'h0000_0618, 32'h0000_FFFF, "TIMING5"},
        '{12'h038, 32'h0606_0308, 32'h1F1F_1F1F, "LATENCY"},
        '{12'h03C, 32'h0, 32'h0000_0007, "PHY_RD_DELAY"},
        '{12'h040, SCHED0_RESET, 32'h00FF_7F7F, "SCHED0"},
        '{12'h044, 32'h0200_0100, 32'h03FF_03FF, "SCHED1"},
        '{12'h048, 32'h0000_0100, 32'h0000_03FF, "SCHED2"},
        '{12'h050, 32'h0, 32'hFFFF_FFFF, "MR_TABLE0"},
        '{12'h054, 32'h0, 32'hFFFF_FFFF, "MR_TABLE1"},
        '{12'h058, 32'h0, 32'hFFFF_FFFF, "MR_TABLE2"},
        '{12'h05C, 32'h0100_0000, 32'hFFFF_FFFF, "MR_TABLE3"},
        '{12'h060, 32'h0, 32'h0000_0001, "SCRUB_CTRL"},
        '{12'h064, 32'h0000_1000, 32'h00FF_FFFF, "SCRUB_RATE"},
        '{12'h070, 32'h0, 32'h0, "INT_STATUS"},
        '{12'h074, 32'h0, 32'h0000_003F, "INT_ENABLE"}
    };
  end

  // Tests
  task automatic test_reset_and_init();
    phy_cmd_t expected[$];
    // STATUS before the channels report idle: sequencer busy only
    expect_read(12'h00C, 32'h4, "STATUS out of reset");
    foreach (common_regs[i]) begin
      if (common_regs[i].addr != 12'h070) begin
        expect_read(common_regs[i].addr, common_regs[i].value, {common_regs[i].name, " reset"});
      end
    end
    for (int pc = 0; pc < NUM_PC; pc++) begin
      for (int offset = 0; offset < 'h80; offset += 4) begin
        if (offset == 'h2C || offset >= 'h60) expect_read_err(pc_reg(pc, offset), "error-log hole");
        else if (offset == 'h58) expect_read(pc_reg(pc, offset), 32'h0800_0000, "DEAD_PIN reset");
        else expect_read(pc_reg(pc, offset), 32'h0, "error log reset");
      end
    end

    // Init sequence on every PC
    `WAIT_FOR(init_done, 2000, "init done")
    wait_cycles(2);
    expected = {mrw_cmd(15, 1), plain_cmd(CMD_PREA)};
    for (int i = 0; i < 9; i++) expected.push_back(plain_cmd(CMD_REFAB));
    for (int i = 0; i < 16; i++) expected.push_back(mrw_cmd(i, (i == 15) ? 1 : 0));
    // Read-data alignment ends the initialization
    expected.push_back(plain_cmd(CMD_ACT));
    expected.push_back(plain_cmd(CMD_RD));
    expected.push_back(plain_cmd(CMD_PREA));
    for (int pc = 0; pc < NUM_PC; pc++) check_log(pc, expected, "init");
    expect_read(12'h070, 32'h1, "INT_STATUS init done");
    expect_read(12'h00C, 32'h1, "STATUS after init, channels busy");
  endtask

  task automatic test_unmapped_and_read_only();
    logic [11:0] holes[$] = '{
        12'h01C,
        12'h04C,
        12'h068,
        12'h078,
        12'h0FC,
        12'h12C,
        12'h160,
        12'h17C,
        12'h200,
        12'h800,
        12'hFFC
    };
    if (NUM_PC == 1) holes.push_back(12'h180);
    foreach (holes[i]) begin
      expect_read_err(holes[i], "unmapped read");
      expect_write(holes[i], 32'hFFFF_FFFF, 1'b1, "unmapped write");
    end

    // Read-only registers refuse writes and keep their value
    expect_write(12'h000, 32'h0, 1'b1, "ID write");
    expect_write(12'h004, 32'h0, 1'b1, "VERSION write");
    expect_write(12'h00C, 32'hFFFF_FFFF, 1'b1, "STATUS write");
    expect_read(12'h000, 32'h494C_4F48, "ID after write");
    for (int pc = 0; pc < NUM_PC; pc++) begin
      expect_write(pc_reg(pc, 'h24), 32'h1, 1'b1, "SCRUB_POS write");
      expect_write(pc_reg(pc, 'h34), 32'h1, 1'b1, "FIRST_CE_SYM0 write");
      expect_write(pc_reg(pc, 'h4C), 32'h1, 1'b1, "FIRST_UE_SYMC write");
      expect_write(pc_reg(pc, 'h38), 32'h1, 1'b1, "FIRST_CE_SYM1 write");
      expect_write(pc_reg(pc, 'h44), 32'h1, 1'b1, "FIRST_UE_SYM0 write");
    end
  endtask

  task automatic test_lock_rule();
    logic [31:0] data;
    bit err;
    // Enabled: locked registers refuse writes and keep their value
    set_idle(1'b1);
    expect_write(12'h020, 32'h0101_0101, 1'b1, "TIMING0 while enabled");
    expect_write(12'h038, 32'h0, 1'b1, "LATENCY while enabled");
    expect_write(12'h03C, 32'h5, 1'b1, "PHY_RD_DELAY while enabled");
    expect_write(12'h050, 32'hFF, 1'b1, "MR_TABLE0 while enabled");
    expect_write(12'h014, 32'h1, 1'b1, "MRW_ARG while enabled");
    expect_read(12'h020, 32'h140E_0606, "TIMING0 unchanged");
    expect_read(12'h038, 32'h0606_0308, "LATENCY unchanged");
    expect_read(12'h050, 32'h0, "MR_TABLE0 unchanged");
    check(timing.t_rcd == 8'd6 && timing.rl == 5'd8, "timing output unchanged");

    // CTRL: a locked field change is refused whole, other fields pass
    expect_write(12'h008, 32'h0000_088B, 1'b1, "CTRL bank_hash while enabled");
    expect_read(12'h008, 32'h0000_0883, "CTRL unchanged");
    expect_write(12'h008, 32'h0000_0487, 1'b1, "CTRL ref_mode while enabled");
    expect_write(12'h008, 32'h0000_0473, 1'b0, "CTRL unlocked fields");
    expect_read(12'h008, 32'h0000_0473, "CTRL unlocked fields written");
    check(sched_cfg.ref_postpone == 4'd7 && sched_cfg.alert_fatal == 4'd4 && sched_cfg.enable,
          "sched_cfg follows CTRL");
    expect_write(12'h008, 32'h0000_0403, 1'b0, "CTRL postpone 0");
    expect_read(12'h008, 32'h0000_0413, "CTRL postpone 0 stored as 1");
    expect_write(12'h008, 32'h0000_04F3, 1'b0, "CTRL postpone 15");
    expect_read(12'h008, 32'h0000_0483, "CTRL postpone 15 stored as 8");
    expect_write(12'h008, 32'h0000_0883, 1'b0, "CTRL back");

    // Disabled but a channel busy: still locked
    expect_write(12'h008, 32'h0000_0882, 1'b0, "clear enable");
    chan_status[NUM_PC-1].idle = 1'b0;
    expect_read(12'h00C, 32'h1 | ((PC_BITS >> 1) << 16), "not quiesced with a busy channel");
    expect_write(12'h020, 32'h0101_0101, 1'b1, "TIMING0 with a busy channel");
    check(last_wait == 256, "TIMING0 refused after the wait limit");
    expect_write(12'h010, 32'h1, 1'b1, "CMD with a busy channel");
    check(last_wait == 256, "CMD refused after the wait limit");
    check(!mrw_req, "no request with a busy channel");

    // Quiesced: every locked register takes its writable bits
    set_idle(1'b1);
    expect_read(12'h00C, 32'h3 | (PC_BITS << 16), "quiesced");
    expect_write(12'h008, 32'h0000_088E, 1'b0, "CTRL bank_hash while quiesced");
    expect_read(12'h008, 32'h0000_088E, "CTRL bank_hash written");
    check(sched_cfg.bank_hash && sched_cfg.ref_mode == REF_ALL_BANK, "sched_cfg hash and mode");
    foreach (common_regs[i]) begin
      if (common_regs[i].writable != 0 && common_regs[i].addr != 12'h008) begin
        expect_write(common_regs[i].addr, 32'hFFFF_FFFF, 1'b0, {common_regs[i].name, " ones"});
        expect_read(common_regs[i].addr, common_regs[i].writable, {common_regs[i].name, " ones"});
        expect_write(common_regs[i].addr, 32'h0, 1'b0, {common_regs[i].name, " zeros"});
        expect_read(common_regs[i].addr, 32'h0, {common_regs[i].name, " zeros"});
        expect_write(common_regs[i].addr, common_regs[i].value, 1'b0, {
                     common_regs[i].name, " restore"});
      end
    end
    check(
        timing.t_rcd == 8'd6 && timing.t_rfc_ab == 10'd140 && timing.t_refi == 16'd1560 &&
              timing.wl == 5'd3 && timing.wpe_lat == 5'd6,
        "timing output restored");
    check(mr_table[15] == 8'h01 && mr_table[0] == 8'h00, "mr_table restored");

    // Byte strobes: only the selected lanes change
    wr(12'h020, 32'hAABB_CCDD, 4'b0101, err);
    check(!err, "strobed TIMING0 write");
    expect_read(12'h020, 32'h14BB_06DD, "strobed TIMING0");
    check(timing.t_rcd == 8'hDD && timing.t_rp == 8'h06 && timing.t_ras == 8'hBB, "strobed timing");
    expect_write(12'h020, 32'h140E_0606, 1'b0, "TIMING0 restore");
    wr(12'h052, 32'h1234_5678, 4'b1000, err);
    check(!err, "strobed MR_TABLE0 write, low address bits ignored");
    expect_read(12'h050, 32'h1200_0000, "strobed MR_TABLE0");
    expect_write(12'h050, 32'h0, 1'b0, "MR_TABLE0 restore");
    expect_write(12'h008, 32'h0000_0882, 1'b0, "CTRL hash off");

    // Setting enable closes the lock again
    expect_write(12'h008, 32'h0000_0883, 1'b0, "set enable");
    expect_write(12'h03C, 32'h1, 1'b1, "PHY_RD_DELAY after enable");
    rd(12'h03C, data, err);
    check(!err, "read refused");
    check(data == 32'h0, "PHY_RD_DELAY unchanged");
  endtask

  task automatic test_mrw_command();
    phy_cmd_t expected[$];
    logic [31:0] data;
    bit err;
    quiesce();
    expect_write(12'h014, 32'h0001_5A03, 1'b0, "MRW_ARG on PC 0");
    expect_write(12'h074, 32'h2, 1'b0, "enable MRW_DONE interrupt");
    grants_on = 1'b0;
    expect_write(12'h010, 32'h1, 1'b0, "CMD.MRW");
    expect_read(12'h010, 32'h1, "CMD.MRW pending");
    rd(12'h00C, data, err);
    check(!err, "read refused");
    check(data[2] && !data[1], "sequencer busy and not quiesced during MRW");
    expect_write(12'h020, 32'h0, 1'b1, "TIMING0 while a request is pending");
    check(last_wait == 0, "refused at once while a request is pending");
    expect_write(12'h010, 32'h2, 1'b1, "second request while pending");
    grants_on = 1'b1;
    `WAIT_FOR(irq, 200, "MRW done interrupt")
    expect_read(12'h010, 32'h0, "CMD.MRW cleared");
    expect_read(12'h070, 32'h3, "INT_STATUS MRW done");
    expected = {plain_cmd(CMD_PREA), mrw_cmd(3, 'h5A)};
    check_log(0, expected, "single MRW");
    if (NUM_PC == 2) check_log(1, '{}, "single MRW, other PC");

    // Write one to clear
    expect_write(12'h070, 32'h2, 1'b0, "clear MRW_DONE");
    expect_read(12'h070, 32'h1, "INT_STATUS after clear");
    wait_cycles(2);
    check(!irq, "irq low after clear");
    expect_write(12'h070, 32'h1, 1'b0, "clear INIT_DONE");
    expect_write(12'h074, 32'h0, 1'b0, "interrupts off");
    expect_write(12'h014, MRW_ARG_RESET, 1'b0, "MRW_ARG restore");
  endtask

  task automatic test_retrain();
    phy_cmd_t expected[$];
    // Acknowledged training with delay 3 on every PC
    quiesce();
    for (int pc = 0; pc < NUM_PC; pc++) phy_delay[pc] = 3;
    train_ack_after = 10;
    ref_owed = '1;
    expect_write(12'h010, 32'h2, 1'b0, "CMD.RETRAIN");
    wait_cycles(40);
    check(!phy_train_req, "no training request while a refresh is owed");
    ref_owed = '0;
    `WAIT_FOR(train_done, 300, "training done")
    wait_cycles(2);
    expect_read(12'h03C, 32'h3, "PHY_RD_DELAY measured");
    expect_read(12'h00C, 32'h3 | (PC_BITS << 16), "STATUS after training");
    expect_read(12'h070, 32'h4, "INT_STATUS training done");
    expected = {plain_cmd(CMD_PREA), plain_cmd(CMD_ACT), plain_cmd(CMD_RD), plain_cmd(CMD_PREA)};
    for (int pc = 0; pc < NUM_PC; pc++) check_log(pc, expected, "retrain");
    expect_write(12'h070, 32'h1F, 1'b0, "clear interrupts");

    // Delay out of range: alignment fails, delay kept
    for (int pc = 0; pc < NUM_PC; pc++) phy_delay[pc] = 9;
    expect_write(12'h010, 32'h2, 1'b0, "CMD.RETRAIN out of range");
    `WAIT_FOR(train_done, 300, "training done")
    wait_cycles(2);
    expect_read(12'h03C, 32'h3, "PHY_RD_DELAY kept");
    expect_read(12'h00C, 32'h23 | (PC_BITS << 16), "STATUS align fail");
    expect_read(12'h070, 32'h14, "INT_STATUS align fail");
    expect_write(12'h070, 32'h1F, 1'b0, "clear interrupts");
    for (int pc = 0; pc < NUM_PC; pc++) cmd_log[pc].delete();

    // PCs that disagree
    if (NUM_PC == 2) begin
      phy_delay[0] = 1;
      phy_delay[1] = 2;
      expect_write(12'h010, 32'h2, 1'b0, "CMD.RETRAIN disagreeing PCs");
      `WAIT_FOR(train_done, 300, "training done")
      wait_cycles(2);
      expect_read(12'h03C, 32'h3, "PHY_RD_DELAY kept");
      expect_read(12'h070, 32'h14, "INT_STATUS align fail");
      expect_write(12'h070, 32'h1F, 1'b0, "clear interrupts");
      for (int pc = 0; pc < NUM_PC; pc++) cmd_log[pc].delete();
    end

    // No acknowledge: budget of two intervals with REF_POSTPONE 3 and T_REFI 40
    train_ack_after = -1;
    expect_write(12'h034, 32'd40, 1'b0, "short T_REFI");
    expect_write(12'h008, 32'h0000_0832, 1'b0, "REF_POSTPONE 3");
    expect_write(12'h010, 32'h2, 1'b0, "CMD.RETRAIN without ack");
    `WAIT_FOR(phy_train_req, 100, "training request")
    begin
      int held = 0;
      while (phy_train_req && held < 200) begin
        @(negedge clk);
        held++;
      end
      check(held == 80, $sformatf("training request held %0d cycles, expected 80", held));
    end
    wait_cycles(3);
    expect_read(12'h00C, 32'h13 | (PC_BITS << 16), "STATUS train timeout");
    expect_read(12'h070, 32'hC, "INT_STATUS train timeout");
    expect_read(12'h03C, 32'h3, "PHY_RD_DELAY kept after timeout");
    for (int pc = 0; pc < NUM_PC; pc++) check_log(pc, '{plain_cmd(CMD_PREA)}, "timeout");
    expect_write(12'h070, 32'h1F, 1'b0, "clear interrupts");
    expect_write(12'h034, 32'd1560, 1'b0, "T_REFI restore");
    expect_write(12'h03C, 32'h0, 1'b0, "PHY_RD_DELAY restore");
    expect_write(12'h008, 32'h0000_0883, 1'b0, "CTRL restore");
  endtask

  // Error-log offsets and interrupt bits of the register map
  localparam int unsigned CNT_OFFSET[10] = '{'h00, 'h04, 'h08, 'h0C, 'h10, 'h14, 'h18, 'h1C, 'h20, 'h28};
  localparam int unsigned CNT_INT_BIT[10] = '{0, 1, 2, 3, 4, 5, 6, 7, 8, 10};
  localparam int unsigned OFF_SCRUB_POS = 'h24;
  localparam int unsigned OFF_FIRST_CE = 'h30;
  localparam int unsigned OFF_FIRST_UE = 'h40;
  localparam int unsigned OFF_INT_STATUS = 'h50;
  localparam int unsigned OFF_INT_ENABLE = 'h54;
  localparam int unsigned OFF_DEAD_PIN = 'h58;
  localparam int unsigned OFF_FIRST_ALERT = 'h5C;

  // Counter events, in counter order: corrected, uncorrectable, link retry,
  // write-parity resend, alert, link exhausted, scrub corrected, merge
  // uncorrectable, fatal, write-parity exhausted
  task automatic set_event(int pc, int index, line_addr_t line, sym_mask_t symbols);
    case (index)
      0: rd_event[pc].corrected = 1'b1;
      1: rd_event[pc].uncorrectable = 1'b1;
      2: rd_event[pc].link_retry = 1'b1;
      3: cmd_event[pc].wpe_replay = 1'b1;
      4: cmd_event[pc].alert = 1'b1;
      5: rd_event[pc].link_exhausted = 1'b1;
      6: rd_event[pc].scrub_corrected = 1'b1;
      7: rd_event[pc].merge_uncorrectable = 1'b1;
      8: cmd_event[pc].fatal = 1'b1;
      default: cmd_event[pc].wpe_exhausted = 1'b1;
    endcase
    if (index inside {0, 1, 2, 5, 6, 7}) begin
      rd_event[pc].line = line;
      rd_event[pc].symbols = symbols;
    end
  endtask

  task automatic clear_events();
    rd_event = '0;
    cmd_event = '0;
    dead_pin_mark = '0;
  endtask

  // Drives one event on a PC for one cycle
  task automatic pulse_event(int pc, int index, line_addr_t line, sym_mask_t symbols);
    @(posedge clk);
    #1;
    clear_events();
    set_event(pc, index, line, symbols);
    @(posedge clk);
    #1;
    clear_events();
  endtask

  task automatic pulse_alert(int pc, dram_addr_t addr, logic [1:0] slot);
    @(posedge clk);
    #1;
    cmd_event[pc].alert = 1'b1;
    cmd_event[pc].alert_addr = addr;
    cmd_event[pc].alert_slot = slot;
    @(posedge clk);
    #1;
    clear_events();
  endtask

  // Runs an APB write with a counter event in its access cycle
  task automatic write_with_event(input logic [11:0] addr, input logic [31:0] data, int pc,
                                  int index, line_addr_t line, string what);
    fork
      expect_write(addr, data, 1'b0, what);
      begin
        @(posedge clk);
        @(posedge clk);
        #1;
        set_event(pc, index, line, '0);
        @(posedge clk);
        #1;
        clear_events();
      end
    join
  endtask

  // FIRST_ALERT of an event. The event carries the open row of a column
  // command, which the register drops: ROW is kept for an ACT (slot 1) only
  // and COLUMN for a RD or WR (slot 2) only.
  function automatic logic [31:0] alert_word(dram_addr_t addr, logic [1:0] slot);
    return 32'h8000_0000 | (32'(slot) << 28) | (32'(addr.bank.sid) << 24) |
        (32'(addr.bank.bg) << 22) | (32'(addr.bank.ba) << 20) |
        ((slot == 2'd2) ? (32'(addr.col) << 16) : 32'h0) | ((slot == 2'd1) ? 32'(addr.row) : 32'h0);
  endfunction

  task automatic test_error_log();
    logic [31:0] data;
    bit err;
    sym_mask_t symbols;
    dram_addr_t alert_a;
    dram_addr_t alert_b;
    for (int pc = 0; pc < NUM_PC; pc++) begin
      // Each counter counts its own event and sets its interrupt bit
      for (int e = 0; e < 10; e++) begin
        for (int n = 0; n <= e; n++) pulse_event(pc, e, line_addr_t'(100 + n), '0);
      end
      for (int e = 0; e < 10; e++) begin
        expect_read(pc_reg(pc, CNT_OFFSET[e]), e + 1, $sformatf("PC%0d counter %0d", pc, e));
      end
      expect_read(pc_reg(pc, OFF_INT_STATUS), 32'h5FF, "PC_INT_STATUS from every counter");
      if (NUM_PC == 2) expect_read(pc_reg(1 - pc, OFF_INT_STATUS), 32'h0, "other PC untouched");

      // Interrupt enable and summary
      check(!irq, "irq low without enables");
      expect_write(pc_reg(pc, OFF_INT_ENABLE), 32'hFFFF_FFFF, 1'b0, "enable all");
      expect_read(pc_reg(pc, OFF_INT_ENABLE), 32'hFFF, "PC_INT_ENABLE has twelve bits");
      expect_write(pc_reg(pc, OFF_INT_ENABLE), 32'h0000_0010, 1'b0, "enable ALERT");
      wait_cycles(2);
      check(irq, "irq on enabled ALERT");
      expect_read(12'h070, 32'h1 << (16 + pc), "INT_STATUS PC summary");
      expect_write(pc_reg(pc, OFF_INT_STATUS), 32'h0000_0010, 1'b0, "clear ALERT");
      wait_cycles(2);
      check(!irq, "irq low after clearing ALERT");
      expect_read(12'h070, 32'h0, "INT_STATUS PC summary clear");
      expect_read(pc_reg(pc, OFF_INT_STATUS), 32'h5EF, "PC_INT_STATUS after clear");
      // Masked: a set bit without its enable raises nothing
      expect_write(pc_reg(pc, OFF_INT_ENABLE), 32'h0000_0800, 1'b0, "enable DEAD_PIN only");
      wait_cycles(2);
      check(!irq, "irq low with only a masked bit set");
      expect_write(pc_reg(pc, OFF_INT_STATUS), 32'hFFFF_FFFF, 1'b0, "clear all");
      expect_read(pc_reg(pc, OFF_INT_STATUS), 32'h0, "PC_INT_STATUS all clear");

      // Hardware dead-pin mark sets bit 11 and the enabled interrupt
      @(posedge clk);
      #1;
      dead_pin_mark[pc] = 1'b1;
      @(posedge clk);
      #1;
      dead_pin_mark[pc] = 1'b0;
      expect_read(pc_reg(pc, OFF_INT_STATUS), 32'h800, "DEAD_PIN interrupt");
      wait_cycles(1);
      check(irq, "irq on enabled DEAD_PIN");
      // An event in the cycle of the clearing write keeps the bit set
      fork
        expect_write(pc_reg(pc, OFF_INT_STATUS), 32'h800, 1'b0, "clear DEAD_PIN with a mark");
        begin
          @(posedge clk);
          @(posedge clk);
          #1;
          dead_pin_mark[pc] = 1'b1;
          @(posedge clk);
          #1;
          dead_pin_mark[pc] = 1'b0;
        end
      join
      expect_read(pc_reg(pc, OFF_INT_STATUS), 32'h800, "DEAD_PIN kept by an event in the clearing cycle");
      expect_write(pc_reg(pc, OFF_INT_STATUS), 32'h800, 1'b0, "clear DEAD_PIN");
      expect_read(pc_reg(pc, OFF_INT_STATUS), 32'h0, "DEAD_PIN cleared");
      expect_write(pc_reg(pc, OFF_INT_ENABLE), 32'h0, 1'b0, "disable");
      wait_cycles(2);
      check(!irq, "irq low after disable");

      // Unhandled error edge
      error_unhandled[pc] = 1'b1;
      wait_cycles(3);
      expect_read(pc_reg(pc, OFF_INT_STATUS), 32'h200, "ERROR_UNHANDLED interrupt");
      rd(12'h00C, data, err);
      check(!err, "read refused");
      check(data[12+pc], "STATUS.ERROR_UNHANDLED");
      expect_write(pc_reg(pc, OFF_INT_STATUS), 32'h200, 1'b0, "clear ERROR_UNHANDLED");
      wait_cycles(3);
      expect_read(pc_reg(pc, OFF_INT_STATUS), 32'h0, "level does not set it again");
      error_unhandled[pc] = 1'b0;

      // Any write clears a counter, whatever the data and strobes
      expect_write(pc_reg(pc, 'h08), 32'hFFFF_FFFF, 1'b0, "clear LINK_RETRY");
      expect_read(pc_reg(pc, 'h08), 32'h0, "LINK_RETRY cleared");
      wr(pc_reg(pc, 'h28), 32'h0, 4'h0, err);
      check(!err, "strobeless write to CNT_WPE_EXHAUSTED");
      expect_read(pc_reg(pc, 'h28), 32'h0, "WPE_EXHAUSTED cleared by a strobeless write");
      expect_read(pc_reg(pc, 'h0C), 32'h4, "WPE_REPLAY kept");

      // Events of every source in one cycle are all counted
      for (int e = 0; e < 10; e++) expect_write(pc_reg(pc, CNT_OFFSET[e]), 32'h0, 1'b0, "clear");
      @(posedge clk);
      #1;
      rd_event[pc].scrub_corrected = 1'b1;
      rd_event[pc].link_exhausted = 1'b1;
      cmd_event[pc].alert = 1'b1;
      cmd_event[pc].wpe_exhausted = 1'b1;
      cmd_event[pc].fatal = 1'b1;
      dead_pin_mark[pc] = 1'b1;
      @(posedge clk);
      #1;
      clear_events();
      @(posedge clk);
      #1;
      rd_event[pc].link_retry = 1'b1;
      cmd_event[pc].wpe_replay = 1'b1;
      @(posedge clk);
      #1;
      clear_events();
      expect_read(pc_reg(pc, 'h18), 32'h1, "scrub corrected with retry events");
      expect_read(pc_reg(pc, 'h14), 32'h1, "link exhausted with a write-parity exhaust");
      expect_read(pc_reg(pc, 'h28), 32'h1, "write-parity exhaust with a link exhaust");
      expect_read(pc_reg(pc, 'h10), 32'h1, "alert with read events");
      expect_read(pc_reg(pc, 'h20), 32'h1, "fatal with read events");
      expect_read(pc_reg(pc, 'h08), 32'h1, "link retry with a resend");
      expect_read(pc_reg(pc, 'h0C), 32'h1, "resend with a link retry");
      expect_read(pc_reg(pc, 'h00), 32'h0, "no corrected AXI read");
      expect_read(pc_reg(pc, OFF_INT_STATUS), 32'hD7C, "interrupts of both sources");
      expect_write(pc_reg(pc, OFF_INT_STATUS), 32'hFFFF_FFFF, 1'b0, "clear all");

      // First corrected line and its symbols: pin 5 of both codewords, check 2 of codeword 1
      symbols = '0;
      symbols[5] = 1'b1;
      symbols[RS_N+5] = 1'b1;
      symbols[RS_N+RS_K+2] = 1'b1;
      expect_write(pc_reg(pc, OFF_FIRST_CE), 32'h0, 1'b0, "clear FIRST_CE");
      pulse_event(pc, 0, line_addr_t'(25'h1AB_CDEF), symbols);
      pulse_event(pc, 6, line_addr_t'(25'h000_0042), '1);
      expect_read(pc_reg(pc, OFF_FIRST_CE), 32'h8000_0000 | 32'h1AB_CDEF, "FIRST_CE_ADDR");
      expect_read(pc_reg(pc, 'h34), 32'h20, "FIRST_CE_SYM0");
      expect_read(pc_reg(pc, 'h38), 32'h20, "FIRST_CE_SYM1");
      expect_read(pc_reg(pc, 'h3C), 32'h400, "FIRST_CE_SYMC");
      expect_write(pc_reg(pc, OFF_FIRST_CE), 32'h0, 1'b0, "clear FIRST_CE");
      expect_read(pc_reg(pc, OFF_FIRST_CE), 32'h0, "FIRST_CE cleared");
      expect_read(pc_reg(pc, 'h34), 32'h0, "FIRST_CE_SYM0 cleared");
      pulse_event(pc, 6, line_addr_t'(25'h000_0042), '1);
      expect_read(pc_reg(pc, OFF_FIRST_CE), 32'h8000_0042, "FIRST_CE_ADDR from a scrub");
      expect_read(pc_reg(pc, 'h3C), 32'hF0F, "FIRST_CE_SYMC all");
      expect_read(pc_reg(pc, 'h34), 32'hFFFF_FFFF, "FIRST_CE_SYM0 all");
      // A corrected read in the cycle of the clearing write is captured
      write_with_event(pc_reg(pc, OFF_FIRST_CE), 32'h0, pc, 0, line_addr_t'(25'h0AB_0001),
                       "clear FIRST_CE with an event");
      expect_read(pc_reg(pc, OFF_FIRST_CE), 32'h80AB_0001, "FIRST_CE captured in the clearing cycle");
      expect_read(pc_reg(pc, 'h00), 32'h2, "counted twice");

      // First uncorrectable line, from a merge read, then AXI and scrub reads ignored
      expect_write(pc_reg(pc, OFF_FIRST_UE), 32'h0, 1'b0, "clear FIRST_UE");
      pulse_event(pc, 7, line_addr_t'(25'h000_0777), '0);
      pulse_event(pc, 1, line_addr_t'(25'h000_0888), '0);
      expect_read(pc_reg(pc, OFF_FIRST_UE), 32'h8000_0777, "FIRST_UE_ADDR");
      expect_read(pc_reg(pc, 'h44), 32'h0, "FIRST_UE_SYM0");
      expect_write(pc_reg(pc, OFF_FIRST_UE), 32'h0, 1'b0, "clear FIRST_UE");
      pulse_event(pc, 1, line_addr_t'(25'h000_0999), '0);
      expect_read(pc_reg(pc, OFF_FIRST_UE), 32'h8000_0999, "FIRST_UE_ADDR from a read");
      // A write-parity exhaust is not an uncorrectable line
      expect_write(pc_reg(pc, OFF_FIRST_UE), 32'h0, 1'b0, "clear FIRST_UE");
      pulse_event(pc, 9, line_addr_t'(25'h000_0555), '0);
      pulse_event(pc, 5, line_addr_t'(25'h000_0556), '0);
      expect_read(pc_reg(pc, OFF_FIRST_UE), 32'h0, "no FIRST_UE from exhausted retries");

      // First alert and its command
      alert_a = '0;
      alert_a.bank.sid = 2'd2;
      alert_a.bank.bg = 2'd1;
      alert_a.bank.ba = 2'd3;
      alert_a.row = 15'h1234;
      alert_a.col = 4'hA;
      alert_b = '0;
      alert_b.row = 15'h7FFF;
      alert_b.bank.sid = 2'd3;
      // The alerts of the counter check came first, with no command fields
      expect_read(pc_reg(pc, OFF_FIRST_ALERT), 32'h8000_0000, "FIRST_ALERT of the counter check");
      expect_write(pc_reg(pc, OFF_FIRST_ALERT), 32'h0, 1'b0, "clear FIRST_ALERT");
      expect_read(pc_reg(pc, OFF_FIRST_ALERT), 32'h0, "FIRST_ALERT empty");
      pulse_alert(pc, alert_a, 2'd2);
      pulse_alert(pc, alert_b, 2'd3);
      expect_read(pc_reg(pc, OFF_FIRST_ALERT), 32'hA27A_0000,
                  "FIRST_ALERT of a failing RD: slot, bank and column, row zero");
      check(alert_word(alert_a, 2'd2) == 32'hA27A_0000, "alert word layout");
      expect_write(pc_reg(pc, OFF_FIRST_ALERT), 32'hFFFF_FFFF, 1'b0, "clear FIRST_ALERT");
      expect_read(pc_reg(pc, OFF_FIRST_ALERT), 32'h0, "FIRST_ALERT cleared");
      pulse_alert(pc, alert_b, 2'd1);
      expect_read(pc_reg(pc, OFF_FIRST_ALERT), 32'h9300_7FFF, "FIRST_ALERT of an ACT keeps its row");
      expect_write(pc_reg(pc, OFF_FIRST_ALERT), 32'h0, 1'b0, "clear FIRST_ALERT");
      // Precharge and maintenance slots carry no row either
      pulse_alert(pc, alert_a, 2'd0);
      expect_read(pc_reg(pc, OFF_FIRST_ALERT), 32'h8270_0000, "FIRST_ALERT of slot 0, bank only");
      expect_write(pc_reg(pc, OFF_FIRST_ALERT), 32'h0, 1'b0, "clear FIRST_ALERT");
      pulse_alert(pc, alert_b, 2'd3);
      expect_read(pc_reg(pc, OFF_FIRST_ALERT), 32'hB300_0000, "FIRST_ALERT of slot 3, bank only");
      expect_write(pc_reg(pc, OFF_FIRST_ALERT), 32'h0, 1'b0, "clear FIRST_ALERT");
      expect_write(pc_reg(pc, OFF_INT_STATUS), 32'hFFFF_FFFF, 1'b0, "clear all");

      // Scrub position follows its inputs
      scrub_pos[pc] = line_addr_t'(25'h0F0_F0F0);
      expect_read(pc_reg(pc, OFF_SCRUB_POS), 32'h0F0_F0F0, "SCRUB_POS before the first scrub");
      scrub_pos_valid[pc] = 1'b1;
      expect_read(pc_reg(pc, OFF_SCRUB_POS), 32'h80F0_F0F0, "SCRUB_POS");
      scrub_pos_valid[pc] = 1'b0;
      scrub_pos[pc] = '0;
    end

    // An event in the cycle of the clearing write leaves the counter at 1
    write_with_event(pc_reg(0, 'h00), 32'h0, 0, 0, '0, "clear CORRECTED with an event");
    expect_read(pc_reg(0, 'h00), 32'h1, "event in the clearing cycle");
    write_with_event(pc_reg(0, 'h28), 32'h0, 0, 9, '0, "clear WPE_EXHAUSTED with an event");
    expect_read(pc_reg(0, 'h28), 32'h1, "write-parity exhaust in the clearing cycle");
    expect_write(pc_reg(0, OFF_INT_STATUS), 32'hFFFF_FFFF, 1'b0, "clear all");

    // Saturation, and the interrupt bit is still set at the saturated count
    @(posedge clk);
    #1;
    cmd_event[0].alert = 1'b1;
    cmd_event[0].wpe_exhausted = 1'b1;
    rd_event[0].corrected = 1'b1;
    repeat (70000) @(posedge clk);
    #1;
    clear_events();
    expect_read(pc_reg(0, 'h10), 32'hFFFF, "ALERT saturates");
    expect_read(pc_reg(0, 'h28), 32'hFFFF, "WPE_EXHAUSTED saturates");
    expect_read(pc_reg(0, 'h00), 32'hFFFF, "CORRECTED saturates");
    expect_write(pc_reg(0, 'h00), 32'h0, 1'b0, "clear CORRECTED counter");
    expect_write(pc_reg(0, OFF_FIRST_CE), 32'h0, 1'b0, "clear FIRST_CE");
    expect_write(pc_reg(0, OFF_INT_STATUS), 32'hFFFF_FFFF, 1'b0, "clear all");
    pulse_event(0, 4, '0, '0);
    expect_read(pc_reg(0, 'h10), 32'hFFFF, "ALERT stays saturated");
    expect_read(pc_reg(0, OFF_INT_STATUS), 32'h10, "ALERT bit set by a saturated counter");
    expect_write(pc_reg(0, 'h10), 32'h0, 1'b0, "clear ALERT counter");
    expect_read(pc_reg(0, 'h10), 32'h0, "ALERT counter cleared");
    expect_write(pc_reg(0, 'h28), 32'h0, 1'b0, "clear WPE_EXHAUSTED counter");
    expect_write(pc_reg(0, OFF_INT_STATUS), 32'hFFFF_FFFF, 1'b0, "clear all");
  endtask

  // Dead-pin register: pulses to the channel, refusal of pins past 35
  int pin_sets[NUM_PC];
  int pin_clears[NUM_PC];
  dead_pin_cfg_t pin_last[NUM_PC];

  always @(posedge clk) begin
    for (int pc = 0; pc < NUM_PC; pc++) begin
      if (dead_pin_cfg[pc].set) pin_sets[pc]++;
      if (dead_pin_cfg[pc].clear) pin_clears[pc]++;
      if (dead_pin_cfg[pc].set || dead_pin_cfg[pc].clear) pin_last[pc] = dead_pin_cfg[pc];
    end
  end

  task automatic expect_pulses(int pc, int sets, int clears, string what);
    wait_cycles(3);
    check(pin_sets[pc] == sets && pin_clears[pc] == clears, $sformatf(
          "%s: %0d set and %0d clear pulses, expected %0d and %0d", what, pin_sets[pc],
          pin_clears[pc], sets, clears));
    pin_sets[pc]   = 0;
    pin_clears[pc] = 0;
  endtask

  task automatic test_dead_pin();
    bit err;
    for (int pc = 0; pc < NUM_PC; pc++) begin
      pin_sets[pc]   = 0;
      pin_clears[pc] = 0;
      expect_read(pc_reg(pc, OFF_DEAD_PIN), 32'h0800_0000, "DEAD_PIN reset");
      check(dead_pin_cfg[pc].threshold == 8'd8, "threshold output at reset");

      // A read shows the channel's mark
      dead_pin[pc].valid = 1'b1;
      dead_pin[pc].pin = pin_t'(7);
      dead_pin[pc].level = 1'b1;
      expect_read(pc_reg(pc, OFF_DEAD_PIN), 32'h0801_0107, "DEAD_PIN shows the mark");

      // Set pin 5 stuck at 1, threshold 16
      expect_write(pc_reg(pc, OFF_DEAD_PIN), 32'h1001_0105, 1'b0, "set pin 5");
      expect_pulses(pc, 1, 0, "set pin 5");
      check(pin_last[pc].pin == pin_t'(5) && pin_last[pc].level, "set pulse carries pin 5 level 1");
      check(dead_pin_cfg[pc].threshold == 8'd16, "threshold output 16");
      expect_read(pc_reg(pc, OFF_DEAD_PIN), 32'h1001_0107, "DEAD_PIN still shows the channel's mark");

      // Pins past 35 clear the mark, without an error
      expect_write(pc_reg(pc, OFF_DEAD_PIN), 32'h2001_0024, 1'b0, "set pin 36");
      expect_pulses(pc, 0, 1, "set pin 36 clears");
      expect_write(pc_reg(pc, OFF_DEAD_PIN), 32'h1001_013F, 1'b0, "set pin 63");
      expect_pulses(pc, 0, 1, "set pin 63 clears");
      check(dead_pin_cfg[pc].threshold == 8'h10, "threshold written with a cleared mark");
      expect_write(pc_reg(pc, OFF_DEAD_PIN), 32'h1001_0023, 1'b0, "set pin 35");
      expect_pulses(pc, 1, 0, "set pin 35");
      check(pin_last[pc].pin == pin_t'(35) && !pin_last[pc].level, "set pulse carries pin 35 level 0");

      // A clear ignores the pin
      expect_write(pc_reg(pc, OFF_DEAD_PIN), 32'h1000_0128, 1'b0, "clear with pin 40");
      expect_pulses(pc, 0, 1, "clear");

      // Threshold alone: the other lanes rewrite the current mark, which
      // neither sets nor clears it
      wr(pc_reg(pc, OFF_DEAD_PIN), 32'h3300_0000, 4'b1000, err);
      check(!err, "threshold-only write");
      expect_pulses(pc, 0, 0, "threshold-only write leaves the mark");
      check(dead_pin_cfg[pc].threshold == 8'h33, "threshold output 0x33");
      dead_pin[pc] = '0;
      wr(pc_reg(pc, OFF_DEAD_PIN), 32'h3400_0000, 4'b1000, err);
      check(!err, "threshold-only write without a mark");
      expect_pulses(pc, 0, 0, "threshold-only write keeps no mark");
      dead_pin[pc].valid = 1'b1;
      dead_pin[pc].pin = pin_t'(7);
      dead_pin[pc].level = 1'b1;

      // Lane 2 only: pin and level come from the current mark, so VALID set
      // changes nothing and VALID clear clears
      wr(pc_reg(pc, OFF_DEAD_PIN), 32'h0001_0000, 4'b0100, err);
      check(!err, "valid-lane write");
      expect_pulses(pc, 0, 0, "valid-lane write of the current mark");
      wr(pc_reg(pc, OFF_DEAD_PIN), 32'h0000_0000, 4'b0100, err);
      check(!err, "valid-lane clear");
      expect_pulses(pc, 0, 1, "valid-lane clear");

      // A hardware mark does not come from a software write
      expect_read(pc_reg(pc, OFF_INT_STATUS), 32'h0, "no DEAD_PIN interrupt from software");
      dead_pin[pc] = '0;
      expect_write(pc_reg(pc, OFF_DEAD_PIN), 32'h0800_0000, 1'b0, "threshold back");
      expect_pulses(pc, 0, 0, "restore without a mark");
    end
  endtask

  // Locked writes while disabled: held until quiesced, refreshes held meanwhile
  // Quiesce after a retraining, whose result bits stay in STATUS
  task automatic quiesce_after_training();
    logic [31:0] data;
    bit err;
    expect_write(12'h008, 32'h0000_0882, 1'b0, "clear enable");
    set_idle(1'b1);
    rd(12'h00C, data, err);
    check(!err && data[1:0] == 2'b11 && data[17:16] == PC_BITS[1:0], $sformatf(
          "quiesced status 0x%08h", data));
  endtask

  task automatic test_lock_wait();
    logic [31:0] data;
    bit err;
    int hold_seen;
    quiesce_after_training();

    // Quiesced: no wait states
    expect_write(12'h024, 32'h0201_0A03, 1'b0, "TIMING1 quiesced");
    check(last_wait == 0, $sformatf("quiesced write waited %0d cycles", last_wait));

    // Held until the busy channel goes idle in access cycle 30
    chan_status[0].idle = 1'b0;
    hold_seen = 0;
    fork
      expect_write(12'h024, 32'h0201_0A04, 1'b0, "TIMING1 held until idle");
      begin
        @(negedge clk iff (apb_req.psel && apb_req.penable));
        repeat (10) @(posedge clk);
        #1;
        check(!apb_rsp.pready && ref_hold, "pready low and refreshes held during the wait");
        check(timing.t_rtp == 8'd3, "timing unchanged during the wait");
        repeat (19) @(posedge clk);
        #1;
        chan_status[0].idle = 1'b1;
      end
    join
    check(last_wait == 29, $sformatf("held write waited %0d cycles, expected 29", last_wait));
    check(timing.t_rtp == 8'd4, "timing written when quiesced");
    wait_cycles(2);
    check(!ref_hold, "refresh hold dropped after the write");

    // Never quiesced: refused after 256 wait cycles, nothing changed
    chan_status[NUM_PC-1].idle = 1'b0;
    fork
      expect_write(12'h024, 32'h0201_0A05, 1'b1, "TIMING1 never quiesced");
      begin
        @(negedge clk iff (apb_req.psel && apb_req.penable));
        while (apb_req.penable) begin
          @(negedge clk);
          if (ref_hold) hold_seen++;
        end
      end
    join
    check(last_wait == 256, $sformatf("refused write waited %0d cycles, expected 256", last_wait));
    check(hold_seen >= 255, $sformatf("refresh hold in %0d cycles of the wait", hold_seen));
    expect_read(12'h024, 32'h0201_0A04, "TIMING1 unchanged by the refused write");
    wait_cycles(2);
    check(!ref_hold, "refresh hold dropped after the refusal");

    // A CTRL.REF_MODE change and a CMD request wait too
    fork
      expect_write(12'h008, 32'h0000_0886, 1'b0, "REF_MODE held until idle");
      begin
        repeat (40) @(posedge clk);
        #1;
        chan_status[NUM_PC-1].idle = 1'b1;
      end
    join
    check(last_wait > 0 && last_wait < 256, $sformatf("REF_MODE write waited %0d", last_wait));
    expect_read(12'h008, 32'h0000_0886, "REF_MODE written");
    expect_write(12'h008, 32'h0000_0882, 1'b0, "REF_MODE back");

    // Unlocked writes never wait
    chan_status[0].idle = 1'b0;
    expect_write(12'h064, 32'h0000_1000, 1'b0, "SCRUB_RATE while not quiesced");
    check(last_wait == 0, "unlocked write without wait states");
    expect_write(12'h008, 32'h0000_0892, 1'b0, "CTRL postpone change while not quiesced");
    check(last_wait == 0, "CTRL without locked fields without wait states");
    rd(12'h020, data, err);
    check(!err && last_wait == 0, "read without wait states");

    // Enabled: refused at once
    expect_write(12'h008, 32'h0000_0883, 1'b0, "enable");
    expect_write(12'h024, 32'h0201_0A06, 1'b1, "TIMING1 while enabled");
    check(last_wait == 0, "enabled refusal without wait states");
    set_idle(1'b1);
    expect_write(12'h024, 32'h0201_0A06, 1'b1, "TIMING1 while enabled and idle");
    check(last_wait == 0, "enabled refusal without wait states");
    quiesce_after_training();
    expect_write(12'h024, 32'h0201_0A02, 1'b0, "TIMING1 restore");
    expect_write(12'h008, 32'h0000_0883, 1'b0, "CTRL restore");
  endtask

  task automatic test_status_inputs();
    logic [31:0] data;
    bit err;
    chan_status[0].fatal = 1'b1;
    rd(12'h00C, data, err);
    check(!err, "read refused");
    check(data[8] && !data[9], "STATUS.FATAL PC0");
    chan_status[0].fatal = 1'b0;
    check(scrub_interval == 24'd4096 && !scrub_enable, "scrub outputs at reset");
  endtask

  // Access rules across the map: every locked register and CMD request
  // refused at once while enabled, the scrub registers live at any time, the
  // common interrupt bits masked and cleared bit by bit, a sequencer time-out
  // reported and cleared, and the read-only and unmapped error-log offsets
  task automatic test_access_rules();
    logic [11:0] locked[13] = '{
        12'h014,
        12'h020,
        12'h024,
        12'h028,
        12'h02C,
        12'h030,
        12'h034,
        12'h038,
        12'h03C,
        12'h050,
        12'h054,
        12'h058,
        12'h05C
    };
    logic [31:0] ctrl;
    logic [31:0] held_value;
    logic [31:0] data;
    bit err;

    // Enabled: refused without wait states, nothing changes
    rd(12'h008, ctrl, err);
    check(!err, "read refused");
    expect_write(12'h008, ctrl | 32'h1, 1'b0, "set enable");
    set_idle(1'b1);
    foreach (locked[i]) begin
      rd(locked[i], held_value, err);
      check(!err, "read refused");
      expect_write(locked[i], ~held_value, 1'b1, "locked register while enabled");
      check(last_wait == 0, $sformatf("0x%03h refused without wait states", locked[i]));
      expect_read(locked[i], held_value, "locked register unchanged after a refused write");
    end
    expect_write(12'h010, 32'h1, 1'b1, "CMD.MRW while enabled");
    check(last_wait == 0 && !mrw_req, "CMD.MRW refused at once, no request");
    expect_write(12'h010, 32'h2, 1'b1, "CMD.RETRAIN while enabled");
    check(last_wait == 0 && !train_req, "CMD.RETRAIN refused at once, no request");
    expect_write(12'h010, 32'h0, 1'b0, "CMD written with zeros is not locked");
    expect_read(12'h010, 32'h0, "no request pending");

    // Scrub registers take effect while enabled
    expect_write(12'h064, 32'hFF12_3456, 1'b0, "SCRUB_RATE while enabled");
    expect_read(12'h064, 32'h0012_3456, "SCRUB_RATE bits 31:24 reserved");
    check(scrub_interval == 24'h12_3456, "scrub interval output follows SCRUB_RATE");
    expect_write(12'h060, 32'hFFFF_FFFF, 1'b0, "SCRUB_CTRL while enabled");
    expect_read(12'h060, 32'h1, "SCRUB_CTRL has one bit");
    check(scrub_enable, "scrub enable output follows SCRUB_CTRL");
    wr(12'h060, 32'h0, 4'b1110, err);
    check(!err && scrub_enable, "SCRUB_CTRL keeps ENABLE when byte lane 0 is not strobed");
    expect_write(12'h060, 32'h0, 1'b0, "SCRUB_CTRL off");
    check(!scrub_enable, "scrub enable output off");
    expect_write(12'h064, 32'h0000_1000, 1'b0, "SCRUB_RATE restore");

    // A CMD.MRW whose commands are never granted times out. STATUS still
    // shows the training result of an earlier test, so only QUIESCED is checked.
    expect_write(12'h008, ctrl & ~32'h1, 1'b0, "clear enable");
    rd(12'h00C, data, err);
    check(!err && data[1], "quiesced");
    expect_write(12'h070, 32'h3F, 1'b0, "clear interrupts");
    expect_write(12'h074, 32'h0, 1'b0, "interrupts off");
    grants_on = 1'b0;
    expect_write(12'h010, 32'h1, 1'b0, "CMD.MRW never granted");
    `WAIT_FOR(!mrw_req, 17000, "abandoned CMD.MRW ends")
    grants_on = 1'b1;
    wait_cycles(2);
    for (int pc = 0; pc < NUM_PC; pc++) check_log(pc, '{}, "abandoned MRW sends nothing");
    expect_read(12'h010, 32'h0, "CMD.MRW clear after the time-out");
    rd(12'h00C, data, err);
    check(!err && data[6], "STATUS.SEQ_TIMEOUT set");
    expect_read(12'h070, 32'h22, "INT_STATUS SEQ_TIMEOUT and MRW_DONE");
    check(!irq, "irq low with every interrupt disabled");

    // Per-bit enables, registered irq
    expect_write(12'h074, 32'h1, 1'b0, "enable INIT_DONE only");
    wait_cycles(2);
    check(!irq, "irq low with only a masked bit set");
    expect_write(12'h074, 32'h20, 1'b0, "enable SEQ_TIMEOUT");
    wait_cycles(2);
    check(irq, "irq on enabled SEQ_TIMEOUT");

    // W1C honours pstrb, and the PC summary bits are read-only
    wr(12'h070, 32'hFFFF_FFFF, 4'b1110, err);
    check(!err, "strobed INT_STATUS write");
    expect_read(12'h070, 32'h22, "W1C bits keep their value without their strobe");
    expect_write(pc_reg(0, OFF_INT_ENABLE), 32'h4, 1'b0, "enable LINK_RETRY of PC0");
    pulse_event(0, 2, '0, '0);
    expect_read(12'h070, 32'h0001_0022, "INT_STATUS.PC0 with an enabled PC bit");
    expect_write(12'h070, 32'h0003_0000, 1'b0, "write ones to INT_STATUS.PC");
    expect_read(12'h070, 32'h0001_0022, "INT_STATUS.PC is read-only");
    expect_write(12'h070, 32'h20, 1'b0, "clear SEQ_TIMEOUT alone");
    expect_read(12'h070, 32'h0001_0002, "SEQ_TIMEOUT cleared, MRW_DONE kept");
    wait_cycles(2);
    check(irq, "irq from the PC summary, which INT_ENABLE does not mask");
    expect_write(pc_reg(0, OFF_INT_STATUS), 32'h4, 1'b0, "clear LINK_RETRY of PC0");
    expect_read(12'h070, 32'h2, "INT_STATUS.PC0 clear");
    wait_cycles(2);
    check(!irq, "irq low once no enabled bit is set");
    expect_write(pc_reg(0, OFF_INT_ENABLE), 32'h0, 1'b0, "PC0 interrupts off");
    expect_write(pc_reg(0, 'h08), 32'h0, 1'b0, "clear CNT_LINK_RETRY");

    // The next CMD request clears STATUS.SEQ_TIMEOUT
    expect_write(12'h010, 32'h1, 1'b0, "CMD.MRW after the time-out");
    rd(12'h00C, data, err);
    check(!err && !data[6], "STATUS.SEQ_TIMEOUT cleared by the next request");
    `WAIT_FOR(!mrw_req, 400, "CMD.MRW done")
    wait_cycles(2);
    for (int pc = 0; pc < NUM_PC; pc++) cmd_log[pc].delete();
    expect_write(12'h070, 32'h3F, 1'b0, "clear interrupts");
    expect_write(12'h074, 32'h0, 1'b0, "interrupts off");

    // Error-log offsets without a writable field, holes and missing PCs
    for (int pc = 0; pc < NUM_PC; pc++) begin
      expect_write(pc_reg(pc, 'h3C), 32'h1, 1'b1, "FIRST_CE_SYMC write");
      expect_write(pc_reg(pc, 'h48), 32'h1, 1'b1, "FIRST_UE_SYM1 write");
      expect_write(pc_reg(pc, 'h2C), 32'h1, 1'b1, "error-log hole write");
      for (int offset = 'h60; offset < 'h80; offset += 4) begin
        expect_write(pc_reg(pc, offset), 32'hFFFF_FFFF, 1'b1, "error-log hole write");
      end
    end
    for (int pc = NUM_PC; pc < 2; pc++) begin
      for (int offset = 0; offset < 'h80; offset += 4) begin
        expect_read_err(pc_reg(pc, offset), "block of a PC the build does not have");
        expect_write(pc_reg(pc, offset), 32'hFFFF_FFFF, 1'b1, "block of a PC the build does not have");
      end
    end
    expect_write(12'h008, ctrl | 32'h1, 1'b0, "CTRL restore");
  endtask

  // Reset in mid-access: nothing is accepted in reset, an access started in
  // the first cycle after reset completes normally
  task automatic test_reset_mid_access();
    phy_cmd_t expected[$];
    @(posedge clk);
    #1;
    apb_req.psel = 1'b1;
    apb_req.penable = 1'b0;
    apb_req.pwrite = 1'b1;
    apb_req.paddr = 12'h018;
    apb_req.pwdata = 32'h77;
    apb_req.pstrb = 4'hF;
    @(posedge clk);
    #1;
    apb_req.penable = 1'b1;
    #1;
    rst_n = 1'b0;
    #1;
    check(!apb_rsp.pready && !apb_rsp.pslverr, "pready low in reset");
    wait_cycles(3);
    check(!apb_rsp.pready && !phy_init_start && seq_busy_any && !init_done, "outputs in reset");
    check(!irq, "irq low in reset");
    apb_req = '0;

    // Setup phase in the first cycle after reset
    @(posedge clk);
    #1;
    rst_n = 1'b1;
    apb_req.psel = 1'b1;
    apb_req.pwrite = 1'b1;
    apb_req.paddr = 12'h064;
    apb_req.pwdata = 32'h5;
    apb_req.pstrb = 4'hF;
    #1;
    check(!apb_rsp.pready, "pready low in the first cycle after reset");
    check(!irq, "irq low in the first cycle after reset");
    @(posedge clk);
    #1;
    apb_req.penable = 1'b1;
    @(negedge clk);
    check(apb_rsp.pready && !apb_rsp.pslverr, "access after reset answered");
    @(posedge clk);
    #1;
    apb_req = '0;
    expect_read(12'h064, 32'h5, "SCRUB_RATE written after reset");
    expect_read(12'h018, 32'h100, "write cut by reset not taken");
    expect_read(12'h020, 32'h140E_0606, "TIMING0 reset again");
    for (int pc = 0; pc < NUM_PC; pc++) cmd_log[pc].delete();
    `WAIT_FOR(init_done, 2000, "init done after reset")
    wait_cycles(2);
    expected = {mrw_cmd(15, 1), plain_cmd(CMD_PREA)};
    for (int i = 0; i < 9; i++) expected.push_back(plain_cmd(CMD_REFAB));
    for (int i = 0; i < 16; i++) expected.push_back(mrw_cmd(i, (i == 15) ? 1 : 0));
    // Read-data alignment ends the initialization
    expected.push_back(plain_cmd(CMD_ACT));
    expected.push_back(plain_cmd(CMD_RD));
    expected.push_back(plain_cmd(CMD_PREA));
    for (int pc = 0; pc < NUM_PC; pc++) check_log(pc, expected, "init after reset");
  endtask

  initial begin
    apb_req = '0;
    chan_status = '0;
    error_unhandled = '0;
    rd_event = '0;
    cmd_event = '0;
    dead_pin_mark = '0;
    dead_pin = '0;
    scrub_pos_valid = '0;
    scrub_pos = '0;
    ref_owed = '0;
    train_ack_after = 5;
    for (int pc = 0; pc < NUM_PC; pc++) phy_delay[pc] = 0;
    wait_cycles(3);
    @(negedge clk);
    rst_n = 1'b1;

    test_reset_and_init();
    test_unmapped_and_read_only();
    test_lock_rule();
    test_mrw_command();
    test_retrain();
    test_error_log();
    test_dead_pin();
    test_lock_wait();
    test_status_inputs();
    test_access_rules();
    test_reset_mid_access();

    if (errors == 0 && checks > 0) begin
      $display("PASS ilo_regs_tb NUM_PC=%0d: %0d checks", NUM_PC, checks);
      $finish;
    end else begin
      $fatal(1, "FAIL ilo_regs_tb NUM_PC=%0d: %0d of %0d checks failed", NUM_PC, errors, checks);
    end
  end

  initial begin
    #5ms;
    $fatal(1, "FAIL ilo_regs_tb: watchdog");
  end

endmodule
