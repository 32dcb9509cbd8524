// Top-level tests: reset of the register state, recovery with full queues

localparam logic [31:0] TIMING0_RESET = 32'h140E_0606;
localparam logic [31:0] DEAD_PIN_RESET = 32'h0800_0000;

// AXI requests held back by the controller, counted while full_watch is set
bit          full_watch = 0;
int unsigned ar_held[NUM_PC];
int unsigned aw_held[NUM_PC];

always @(posedge clk) begin : held_requests
  if (full_watch && rst_n) begin
    for (int p = 0; p < NUM_PC; p++) begin
      if (ar_valid[p] && !ar_ready[p]) ar_held[p]++;
      if (aw_valid[p] && !aw_ready[p]) aw_held[p]++;
    end
  end
end

// irq_o seen high while irq_watch is set
bit          irq_watch = 0;
int unsigned irq_high = 0;

always @(posedge clk) begin : irq_during_reset
  if (irq_watch && irq !== 1'b0) irq_high++;
end

// A controller reset with every kind of register state changed under
// traffic: a dead-pin mark set by software with its pin stuck on the link,
// the scrubber on, interrupts enabled and pending, and a locked write to
// TIMING0 held with PREADY low when the reset comes. Round 0 drops the held
// access at the reset like a master that is reset too, round 1 keeps it on
// the bus across the reset. Afterwards every register of the header reads its
// reset value from the first cycles on, the held write is not performed and
// accesses presented in the first cycle after the reset complete.
task automatic test_reset_regs();
  ilo_reg_entry_t regs[$];
  ilo_traffic_t   shape = default_shape();
  int unsigned    reached = 0;
  int unsigned    checked = 0;

  load_reg_table(regs);
  wait_init();
  shape.hot_pct   = 60;
  shape.hot_lines = 64;
  for (int p = 0; p < NUM_PC; p++) sb[p].model.track_reset = 1;

  for (int round = 0; round < 2; round++) begin
    int unsigned pin = rng.range(0, RS_N - 1);
    bit          level = rng.chance(50);
    int unsigned hold = rng.range(2, 24);
    int unsigned low = 0;
    bit          answered = 0;
    bit          slverr = 0;
    apb_req_t    req = '0;
    ilo_axi_txn  first[$];
    logic [31:0] value;

    // State that the reset must clear
    for (int p = 0; p < NUM_PC; p++) begin
      apb.write_ok(errlog_reg(p, REG_DEAD_PIN), {8'd5, 7'd0, 1'b1, 7'd0, level, 2'd0, 6'(pin)});
      if (p == 0) u_stack0.stuck_pin(int'(pin), level, -1, 1'b1);
      else u_stack1.stuck_pin(int'(pin), level, -1, 1'b1);
      apb.write_ok(errlog_reg(p, REG_PC_INT_ENABLE), 32'hFFF);
    end
    apb.write_ok(REG_INT_ENABLE, 32'h3F);
    scrub_setup(1'b1, SCRUB_MIN_INTERVAL);
    for (int p = 0; p < NUM_PC; p++) begin
      feed_shape[p] = shape;
      feed_on[p]    = 1;
    end
    wait_cycles(rng.range(300, 1500));
    require(irq === 1'b1, "irq_o high before the reset");

    // Locked write while the queues still hold work, so it is held
    ctrl_enable(1'b0);
    for (int p = 0; p < NUM_PC; p++) feed_on[p] = 0;
    req.psel   = 1'b1;
    req.pwrite = 1'b1;
    req.paddr  = REG_TIMING0;
    req.pwdata = TIMING0_RESET + 32'h1;
    req.pstrb  = 4'hF;
    @(u_apb_if.cb);
    u_apb_if.cb.req <= req;
    @(u_apb_if.cb);
    req.penable = 1'b1;
    u_apb_if.cb.req <= req;
    while (low < hold) begin
      @(u_apb_if.cb);
      if (u_apb_if.cb.rsp.pready === 1'b1) begin
        answered = 1;
        break;
      end
      low++;
    end
    if (answered) begin
      u_apb_if.cb.req <= '0;
      $display("NOTE round %0d: the locked write was performed after %0d cycles, before the reset", round, low);
    end else begin
      string fate = round == 0 ? "dropped at" : "kept across";
      reached++;
      $display("round %0d: reset after %0d cycles of PREADY low, access %s it", round, low, fate);
    end

    // Reset, with new accesses queued for the first cycle after it
    set_reset(1'b0);
    stack_listen(1'b0);
    if (round == 0) u_apb_if.cb.req <= '0;
    for (int p = 0; p < NUM_PC; p++) begin
      sb[p].controller_reset();
      if (p == 0) u_stack0.release_pin(int'(pin));
      else u_stack1.release_pin(int'(pin));
    end
    wait_cycles(1);
    irq_watch = 1;
    wait_cycles(7);
    for (int p = 0; p < NUM_PC; p++) begin
      longint unsigned hot = shape.hot_base + 64'h40 * rng.range(0, shape.hot_lines - 1);
      ilo_axi_txn      burst[3];
      burst[0] = line_read(40, hot);
      burst[1] = line_write(41, hot + 64'h40);
      burst[2] = line_read(42, hot + 64'h40);
      foreach (burst[i]) begin
        axi[p].push(burst[i]);
        first.push_back(burst[i]);
      end
    end
    stack_listen(1'b1);
    set_reset(1'b1);

    // The access carried across the reset ends without being performed
    if (round == 1 && !answered) begin
      low = 0;
      do begin
        @(u_apb_if.cb);
        low++;
      end while (u_apb_if.cb.rsp.pready !== 1'b1 && low < 64);
      slverr = u_apb_if.cb.rsp.pslverr;
      u_apb_if.cb.req <= '0;
      require(low < 64, "an access carried across the reset is answered");
      require(slverr === 1'b1, "the locked write carried across the reset answers PSLVERR");
      $display("round 1: carried access answered %0d cycles after the reset, PSLVERR %0d", low, slverr);
    end

    // Every register from the first cycles after the reset
    foreach (regs[i]) begin
      apb.read(regs[i].offset, value, slverr);
      if (regs[i].name == "STATUS") begin
        for (int n = 0; n < 32 && value !== regs[i].reset && !value[STATUS_INIT_DONE]; n++)
          apb.read(regs[i].offset, value, slverr);
      end
      require(!slverr, $sformatf("%s readable after the reset", regs[i].name));
      if (value !== regs[i].reset)
        tb_error($sformatf("round %0d: %s at 0x%03h reads 0x%08h after the reset, reset value 0x%08h", round,
                           regs[i].name, regs[i].offset, value, regs[i].reset));
      checked++;
    end

    wait_init();
    irq_watch = 0;
    require(irq_high == 0, "irq_o low from the reset until software enables an interrupt");
    wait_idle();
    foreach (first[i]) require(first[i].done, "access from the first cycle after reset performed");
    require(init_on_phy, "initialization after the reset");
    apb.read_ok(REG_TIMING0, value);
    require(value == TIMING0_RESET, "the locked write cut by the reset is not performed");
    for (int p = 0; p < NUM_PC; p++) begin
      apb.read_ok(errlog_reg(p, REG_DEAD_PIN), value);
      require(value == DEAD_PIN_RESET, "the dead-pin mark dropped by the reset");
    end
    apb.read_ok(REG_SCRUB_CTRL, value);
    require(value == 0, "scrubber off after the reset");
  end

  $display("%0d of 2 resets came while the locked write was held, %0d register reads checked", reached, checked);
  require(reached == 2, "every reset came while the locked write was held");
  check_traffic(100);
  cov_reset_regs: cover (reached == 2 && tb_errors == 0);
endtask

// Command-parity and write-parity faults while the AXI masters keep the
// queues full and the scrubber runs: every recovery still replays within its
// bound, every resend is counted, and the scrubber keeps half its idle rate
// and corrects a line ahead of it
task automatic test_recovery_full();
  localparam real CMD_RATE = 0.0015;
  localparam real WPE_RATE = 0.01;
  localparam int unsigned INTERVAL = 64;
  localparam int unsigned WINDOW = 12000;
  ilo_traffic_t    shape = default_shape();
  longint unsigned fixed = WINDOW / INTERVAL / 2;
  longint unsigned pos0[NUM_PC];
  longint unsigned pos1[NUM_PC];
  bit              valid0[NUM_PC];
  bit              valid1[NUM_PC];
  int unsigned     wpe0[NUM_PC];
  line_data_t      good_data[NUM_PC];
  check_t          good_check[NUM_PC];

  recovery_start();
  for (int p = 0; p < NUM_PC; p++) begin
    void'(stack_peek(p, fixed, good_data[p], good_check[p]));
    stack_cell_error(p, fixed, 0, 5, 8'h3C);
    counters_clear(p);
  end

  shape.hot_base    = 64'h0100_0000;
  shape.hot_lines   = 128;
  shape.partial_pct = 40;
  shape.max_len     = 31;
  feed_depth        = 64;
  for (int p = 0; p < NUM_PC; p++) begin
    axi[p].set_shape(0, 0);
    axi[p].max_reads  = 128;
    axi[p].max_writes = 128;
    wpe0[p]           = stk_wpe(p);
    ar_held[p]        = 0;
    aw_held[p]        = 0;
    feed_shape[p]     = shape;
    feed_on[p]        = 1;
    stk_rates(p, CMD_RATE, WPE_RATE);
  end
  wait_cycles(1000);
  scrub_setup(1'b1, INTERVAL);
  for (int p = 0; p < NUM_PC; p++) scrub_position(p, pos0[p], valid0[p]);
  full_watch = 1;
  wait_cycles(WINDOW);
  full_watch = 0;
  for (int p = 0; p < NUM_PC; p++) scrub_position(p, pos1[p], valid1[p]);
  scrub_setup(1'b0, INTERVAL);
  for (int p = 0; p < NUM_PC; p++) begin
    stk_rates(p, 0.0, 0.0);
    feed_on[p] = 0;
  end
  wait_idle();
  for (int p = 0; p < NUM_PC; p++) read_back(p, shape.hot_base, shape.hot_lines, shape.hot_stride);
  wait_idle();

  for (int p = 0; p < NUM_PC; p++) begin
    longint unsigned taken = !valid1[p] ? 0 : valid0[p] ? pos1[p] - pos0[p] : pos1[p] + 1;
    int unsigned     replays;
    int unsigned     alerts = stk_alerts(p) - alert_base[p];
    int unsigned     wpe = stk_wpe(p) - wpe0[p];
    line_data_t      data;
    check_t          check;
    logic [31:0]     value;
    collect_latency(p, rec_base[p]);
    log_count(p, LOG_WPE_REPLAY, replays);
    $display("PC%0d: %0d alerts, %0d write-parity errors, CNT_WPE_REPLAY %0d, AR held %0d and AW held %0d of %0d cycles",
             p, alerts, wpe, replays, ar_held[p], aw_held[p], WINDOW);
    $display("PC%0d: %0d scrubs taken in %0d cycles at interval %0d (%0d on an idle channel)", p, taken, WINDOW,
             INTERVAL, WINDOW / INTERVAL);
    require(ar_held[p] + aw_held[p] >= WINDOW / 4, "AXI requests held back by full queues");
    require(alerts > 0 && wpe > 0, "alerts and write-parity errors injected");
    require(replays == wpe, "CNT_WPE_REPLAY counts every write-parity error");
    require(taken >= WINDOW / INTERVAL / 2, "full queues and recoveries do not stop the scrubber");
    void'(stack_peek(p, fixed, data, check));
    require(data == good_data[p] && check == good_check[p], "cell error ahead of the scrubber corrected");
    apb.read_ok(errlog_reg(p, REG_CNT_SCRUB_CORRECTED), value);
    require(value == 1, "one scrub write-back");
    apb.read_ok(REG_STATUS, value);
    require(value[9:8] == 2'b00, "no PC fatal");
    cov_recovery_full: cover (alerts > 0 && wpe > 0 && replays == wpe && taken >= WINDOW / INTERVAL / 2);
  end
  recovery_finish("alert_replay_full");
endtask

`ILO_TEST("reset_regs", test_reset_regs())
`ILO_TEST("recovery_full", test_recovery_full())
