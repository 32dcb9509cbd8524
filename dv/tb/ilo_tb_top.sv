// Top-level testbench: AXI and APB masters, one stack model per PC, checks

`timescale 1ns / 1ps

module ilo_tb_top
  import ilo_pkg::*;
#(
    parameter int unsigned NUM_PC     = 2,
    parameter int unsigned NUM_SID    = 4,
    parameter int unsigned RD_ENTRIES = 96,
    parameter int unsigned WR_ENTRIES = 48,
    parameter int unsigned ROB_SLOTS  = 128,
    parameter int unsigned ADDR_W     = 31
);

  localparam int unsigned MAX_PC = 2;

  // Clock, reset and cycle count
  logic            clk = 1'b0;
  logic            rst_n = 1'b1;
  longint unsigned cycle = 0;

  always #1.25 clk = ~clk;

  // Reset falls before the first clock edge, so that the asynchronous reset
  // clears the random initial state before anything samples it
  initial #0.5 rst_n = 1'b0;

  always @(posedge clk) cycle <= cycle + 1;

  // DUT ports
  logic            [NUM_PC-1:0] aw_valid;
  logic            [NUM_PC-1:0] aw_ready;
  axi_ax_t         [NUM_PC-1:0] aw;
  logic            [NUM_PC-1:0] w_valid;
  logic            [NUM_PC-1:0] w_ready;
  axi_w_t          [NUM_PC-1:0] w;
  logic            [NUM_PC-1:0] b_valid;
  logic            [NUM_PC-1:0] b_ready;
  axi_b_t          [NUM_PC-1:0] b;
  logic            [NUM_PC-1:0] ar_valid;
  logic            [NUM_PC-1:0] ar_ready;
  axi_ax_t         [NUM_PC-1:0] ar;
  logic            [NUM_PC-1:0] r_valid;
  logic            [NUM_PC-1:0] r_ready;
  axi_r_t          [NUM_PC-1:0] r;
  phy_cmd_slots_t  [NUM_PC-1:0] phy_cmd;
  phy_data_t       [NUM_PC-1:0] phy_wdata;
  phy_data_t       [NUM_PC-1:0] phy_rdata;
  phy_alert_t      [NUM_PC-1:0] phy_alert;
  logic            [NUM_PC-1:0] phy_wpe;
  logic                         phy_init_start;
  logic                         phy_init_done = 1'b0;
  logic                         phy_train_req;
  logic                         phy_train_ack = 1'b0;
  logic                         irq;

  ilo_apb_if u_apb_if (.clk_i(clk));

  // ILO_NETLIST puts the synthesized netlist of the small build in place of
  // the RTL. It is fixed to that build and takes no parameters.
  ilo_hbmc
`ifndef ILO_NETLIST
  #(
      .NUM_PC    (NUM_PC),
      .NUM_SID   (NUM_SID),
      .RD_ENTRIES(RD_ENTRIES),
      .WR_ENTRIES(WR_ENTRIES),
      .ROB_SLOTS (ROB_SLOTS),
      .ADDR_W    (ADDR_W)
  )
`endif
  u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .axi_aw_valid_i  (aw_valid),
      .axi_aw_ready_o  (aw_ready),
      .axi_aw_i        (aw),
      .axi_w_valid_i   (w_valid),
      .axi_w_ready_o   (w_ready),
      .axi_w_i         (w),
      .axi_b_valid_o   (b_valid),
      .axi_b_ready_i   (b_ready),
      .axi_b_o         (b),
      .axi_ar_valid_i  (ar_valid),
      .axi_ar_ready_o  (ar_ready),
      .axi_ar_i        (ar),
      .axi_r_valid_o   (r_valid),
      .axi_r_ready_i   (r_ready),
      .axi_r_o         (r),
      .apb_i           (u_apb_if.req),
      .apb_o           (u_apb_if.rsp),
      .phy_cmd_o       (phy_cmd),
      .phy_wdata_o     (phy_wdata),
      .phy_rdata_i     (phy_rdata),
      .phy_alert_i     (phy_alert),
      .phy_wpe_i       (phy_wpe),
      .phy_init_start_o(phy_init_start),
      .phy_init_done_i (phy_init_done),
      .phy_train_req_o (phy_train_req),
      .phy_train_ack_i (phy_train_ack),
      .irq_o           (irq)
  );

  // AXI port of each PC
  virtual ilo_axi_if axi_vif[NUM_PC];

  for (genvar p = 0; p < NUM_PC; p++) begin : g_pc
    ilo_axi_if u_axi_if (.clk_i(clk));

    assign u_axi_if.rst_n    = rst_n;
    assign u_axi_if.cycle    = cycle;
    assign aw_valid[p]       = u_axi_if.aw_valid;
    assign aw[p]             = u_axi_if.aw;
    assign u_axi_if.aw_ready = aw_ready[p];
    assign w_valid[p]        = u_axi_if.w_valid;
    assign w[p]              = u_axi_if.w;
    assign u_axi_if.w_ready  = w_ready[p];
    assign u_axi_if.b_valid  = b_valid[p];
    assign u_axi_if.b        = b[p];
    assign b_ready[p]        = u_axi_if.b_ready;
    assign ar_valid[p]       = u_axi_if.ar_valid;
    assign ar[p]             = u_axi_if.ar;
    assign u_axi_if.ar_ready = ar_ready[p];
    assign u_axi_if.r_valid  = r_valid[p];
    assign u_axi_if.r        = r[p];
    assign r_ready[p]        = u_axi_if.r_ready;

    initial axi_vif[p] = u_axi_if;
  end

  // Stack models. Both are always built so that the hooks below can name them;
  // the second one sees no command in the one-PC build.
  phy_cmd_slots_t [MAX_PC-1:0] stack_cmd;
  phy_data_t      [MAX_PC-1:0] stack_wdata;
  phy_data_t      [MAX_PC-1:0] stack_rdata;
  phy_alert_t     [MAX_PC-1:0] stack_alert;
  logic           [MAX_PC-1:0] stack_wpe;

  for (genvar p = 0; p < MAX_PC; p++) begin : g_stack_bus
    if (p < NUM_PC) begin : g_used
      assign stack_cmd[p]   = phy_cmd[p];
      assign stack_wdata[p] = phy_wdata[p];
      assign phy_rdata[p]   = stack_rdata[p];
      assign phy_alert[p]   = stack_alert[p];
      assign phy_wpe[p]     = stack_wpe[p];
    end else begin : g_unused
      assign stack_cmd[p]   = '0;
      assign stack_wdata[p] = '0;
    end
  end

  ilo_stack_model #(
      .NUM_SID(NUM_SID),
      .PC     (0)
  ) u_stack0 (
      .clk_i  (clk),
      .cmd_i  (stack_cmd[0]),
      .wdata_i(stack_wdata[0]),
      .rdata_o(stack_rdata[0]),
      .alert_o(stack_alert[0]),
      .wpe_o  (stack_wpe[0])
  );

  ilo_stack_model #(
      .NUM_SID(NUM_SID),
      .PC     (1)
  ) u_stack1 (
      .clk_i  (clk),
      .cmd_i  (stack_cmd[1]),
      .wdata_i(stack_wdata[1]),
      .rdata_o(stack_rdata[1]),
      .alert_o(stack_alert[1]),
      .wpe_o  (stack_wpe[1])
  );

  // Stack hooks
  task automatic stack_setup(int unsigned pc, timing_cfg_t timing, int unsigned postpone);
    if (pc == 0) begin
      u_stack0.set_timing(timing);
      u_stack0.set_postpone(postpone);
      u_stack0.set_phy_rd_delay(int'(timing.phy_rd_delay));
    end else begin
      u_stack1.set_timing(timing);
      u_stack1.set_postpone(postpone);
      u_stack1.set_phy_rd_delay(int'(timing.phy_rd_delay));
    end
  endtask

  function automatic int unsigned stack_violations(int unsigned pc);
    return pc == 0 ? u_stack0.violation_count() : u_stack1.violation_count();
  endfunction

  function automatic int stack_worst_lag(int unsigned pc);
    return pc == 0 ? u_stack0.ref_worst_lag() : u_stack1.ref_worst_lag();
  endfunction

  // The stack keeps its state and time through a controller reset but stops
  // listening, because write data cut off by the reset is no rule violation
  function automatic void stack_listen(bit on);
    u_stack0.set_listen(on);
    u_stack1.set_listen(on);
  endfunction

  // Store a raw word (data and check bits) in the stack behind the controller
  function automatic void stack_poke(int unsigned pc, line_addr_t line, line_data_t data, check_t check);
    if (pc == 0) u_stack0.poke(u_stack0.map_line(line, 1'b0), data, check);
    else u_stack1.poke(u_stack1.map_line(line, 1'b0), data, check);
  endfunction

  function automatic void stack_report(int unsigned pc);
    if (pc == 0) u_stack0.report();
    else u_stack1.report();
  endfunction

  // PHY control: acknowledge init and training after a few cycles. The
  // training may leave a new PHY read delay in both stacks at its acknowledge.
  int unsigned     phy_delay = 5;
  bit              train_ack_on = 1;
  bit              train_ack_stuck = 0;
  int unsigned     train_delay = 5;
  int              train_rd_delay = -1;
  int unsigned     train_requests = 0;
  int unsigned     train_acks = 0;
  longint unsigned train_rise = 0;
  longint unsigned train_fall = 0;
  int unsigned     train_cmds = 0;
  int              train_debt = 0;
  longint unsigned train_rd_gap = 0;
  longint unsigned last_rd_cycle = 0;
  bit              train_req_q = 0;

  always @(posedge clk) begin : phy_control
    static int unsigned init_wait = 0;
    static int unsigned train_wait = 0;
    if (phy_init_start && !phy_init_done) begin
      init_wait++;
      if (init_wait >= phy_delay) phy_init_done <= 1'b1;
    end else begin
      init_wait = 0;
      if (!phy_init_start) phy_init_done <= 1'b0;
    end
    if (train_ack_stuck) begin
      phy_train_ack <= 1'b1;
    end else if (phy_train_req === 1'b1 && !phy_train_ack) begin
      train_wait++;
      if (train_ack_on && train_wait >= train_delay) begin
        phy_train_ack <= 1'b1;
        train_acks++;
        if (train_rd_delay >= 0) begin
          u_stack0.set_phy_rd_delay(train_rd_delay);
          u_stack1.set_phy_rd_delay(train_rd_delay);
        end
      end
    end else begin
      train_wait = 0;
      if (phy_train_req !== 1'b1) phy_train_ack <= 1'b0;
    end
  end

  // Training request edges, the stack's refresh debt at each rise, and any
  // command sent while the request is high
  function automatic int stack_debt_max();
    int worst = -1000;
    for (int p = 0; p < NUM_PC; p++) begin
      for (int bank = 0; bank < NUM_SID * BANKS_PER_SID; bank++) begin
        int debt = p == 0 ? u_stack0.ref_debt(bank) : u_stack1.ref_debt(bank);
        if (debt > worst) worst = debt;
      end
    end
    return worst;
  endfunction

  always @(posedge clk) begin : train_watch
    bit req;
    req = (phy_train_req === 1'b1) && rst_n;
    if (req && !train_req_q) begin
      train_requests++;
      train_rise   = cycle;
      train_debt   = stack_debt_max();
      train_rd_gap = cycle - last_rd_cycle;
    end
    if (!req && train_req_q) train_fall = cycle;
    // From the rise up to and including the first cycle after the fall
    if (req || train_req_q) begin
      for (int p = 0; p < NUM_PC; p++)
        for (int s = 0; s < NUM_SLOTS; s++) if (phy_cmd[p][s].valid) train_cmds++;
    end
    for (int p = 0; p < NUM_PC; p++)
      if (phy_cmd[p][SLOT_COL].valid && phy_cmd[p][SLOT_COL].cmd == CMD_RD) last_rd_cycle = cycle;
    train_req_q = req;
  end

  // Checks at the ports
  int unsigned tb_errors = 0;
  int unsigned tb_error_print = 20;

  initial void'($value$plusargs("ERROR_PRINT=%d", tb_error_print));

  function automatic void tb_error(string text);
    tb_errors++;
    if (tb_errors <= tb_error_print) $display("ERROR tb @%0d: %s", cycle, text);
  endfunction

  // Nothing is accepted while reset is low or before initialization has put
  // its last mode-register write on every PC
  int unsigned     mrw_seen        [NUM_PC];
  bit              init_on_phy = 0;

  always @(posedge clk or negedge rst_n) begin : port_checks
    if (!rst_n) begin
      foreach (mrw_seen[p]) mrw_seen[p] = 0;
      init_on_phy = 0;
    end else begin
      bit all_done;
      all_done = 1;
      for (int p = 0; p < NUM_PC; p++) begin
        if (phy_cmd[p][SLOT_MNT].valid && phy_cmd[p][SLOT_MNT].cmd == CMD_MRW) mrw_seen[p]++;
        if (mrw_seen[p] < NUM_MR + 1) all_done = 0;
      end
      if (all_done) init_on_phy = 1;
      if (!init_on_phy) begin
        for (int p = 0; p < NUM_PC; p++) begin
          if ((aw_valid[p] && aw_ready[p]) || (w_valid[p] && w_ready[p]) || (ar_valid[p] && ar_ready[p]))
            tb_error($sformatf("PC%0d accepted an AXI transfer before initialization finished", p));
        end
      end
    end
  end

  // Checked from the second clock edge of a reset on. A reset that is already
  // low when the random initial state is set makes no falling edge, so in
  // simulation flops take it only at the first clock edge.
  int unsigned reset_edges = 0;

  always @(posedge clk) begin : reset_checks
    if (rst_n) reset_edges = 0;
    else if (reset_edges++ > 0) begin
      if (|aw_ready || |w_ready || |ar_ready) tb_error("AXI ready high during reset");
      if (|b_valid || |r_valid) tb_error("AXI response valid during reset");
      if (u_apb_if.rsp.pready) tb_error("PREADY high during reset");
      if (phy_train_req !== 1'b0) tb_error("training request not low during reset");
      for (int p = 0; p < NUM_PC; p++) begin
        for (int s = 0; s < NUM_SLOTS; s++) if (phy_cmd[p][s].valid) tb_error($sformatf("PC%0d command in slot %0d during reset", p, s));
        if (phy_wdata[p].valid) tb_error($sformatf("PC%0d write data during reset", p));
      end
    end
  end

  // Command counts and the data-bus window
  int unsigned     cmd_count    [NUM_PC][cmd_e];
  bit              window_on = 0;
  longint unsigned window_cycles = 0;
  longint unsigned col_cycles   [NUM_PC];

  always @(posedge clk) begin : phy_counts
    for (int p = 0; p < NUM_PC; p++) begin
      for (int s = 0; s < NUM_SLOTS; s++) if (phy_cmd[p][s].valid) cmd_count[p][phy_cmd[p][s].cmd]++;
      if (window_on && phy_cmd[p][SLOT_COL].valid &&
          (phy_cmd[p][SLOT_COL].cmd == CMD_RD || phy_cmd[p][SLOT_COL].cmd == CMD_WR))
        col_cycles[p]++;
    end
    if (window_on) window_cycles++;
  end

  // +TRACE_PHY prints every command on the PHY
  bit trace_phy = 0;

  initial trace_phy = $test$plusargs("TRACE_PHY");

  always @(posedge clk) begin : phy_trace
    if (trace_phy) begin
      for (int p = 0; p < NUM_PC; p++) begin
        for (int s = 0; s < NUM_SLOTS; s++) begin
          if (phy_cmd[p][s].valid)
            $display("PHY @%0d PC%0d %-5s sid %0d bg %0d ba %0d row 0x%04h col %0d", cycle, p,
                     phy_cmd[p][s].cmd.name(), phy_cmd[p][s].bank.sid, phy_cmd[p][s].bank.bg,
                     phy_cmd[p][s].bank.ba, phy_cmd[p][s].row, phy_cmd[p][s].col);
        end
      end
    end
  end

  function automatic int unsigned commands(int unsigned pc, cmd_e kind);
    return cmd_count[pc].exists(kind) ? cmd_count[pc][kind] : 0;
  endfunction

  // Progress watchdog: fail when responses stop while work is open, and at the
  // overall cycle limit
  longint unsigned last_progress = 0;
  longint unsigned cycle_limit = 400000;
  int unsigned     stall_limit = 20000;
  bit              watchdog_armed = 0;

  always @(posedge clk) begin : watchdog
    if ((|(b_valid & b_ready)) || (|(r_valid & r_ready)) || !rst_n) last_progress = cycle;
    if (watchdog_armed && open_work() == 0) last_progress = cycle;
    if (watchdog_armed && (cycle - last_progress > stall_limit || cycle > cycle_limit)) begin
      $display("ERROR tb @%0d: %s", cycle, cycle > cycle_limit ? "cycle limit reached" :
               "no AXI response for too long with work open");
      report_open();
      test_end(1);
    end
  end

  `include "ilo_tests.sv"
  `include "ilo_tests_recovery.sv"
  `include "ilo_tests_data_err.sv"
  `include "ilo_tests_maint.sv"
  `include "ilo_tests_cover.sv"
  `include "ilo_tests_feature.sv"
  `include "ilo_tests_release.sv"
  `include "ilo_tests_fatal.sv"
  `include "ilo_tests_refresh.sv"
  `include "ilo_tests_sched.sv"
  `include "ilo_tests_bus.sv"
  `include "ilo_tests_flow.sv"

  // Caught link errors on top of any test (+LINK_RATE=<rate per read>), and
  // the error-log counts of alerts and link retries once the test body ends
  real link_rate = 0.0;

  initial begin : link_errors
    if ($value$plusargs("LINK_RATE=%f", link_rate)) begin
      wait (test_go);
      u_stack0.set_link_error_rate(link_rate, 1, -1, 1'b1);
      u_stack1.set_link_error_rate(link_rate, 1, -1, 1'b1);
      wait (test_body_done);
      for (int p = 0; p < NUM_PC; p++) begin
        int unsigned alerts;
        ilo_errlog_t log;
        log_count(p, LOG_ALERT, alerts);
        errlog_read(p, log);
        $display("LINK PC%0d: %0d link errors injected, CNT_ALERT %0d, CNT_LINK_RETRY %0d", p,
                 p == 0 ? u_stack0.injected("link") : u_stack1.injected("link"), alerts, log.link_retry);
      end
    end
  end

endmodule
