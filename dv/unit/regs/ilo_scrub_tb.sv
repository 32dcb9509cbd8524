// Unit testbench of ilo_scrub: walk order, wrap, rate and handshake, checked
// against the patrol scrubber section of the register map
module ilo_scrub_tb;
  import ilo_pkg::*;

  // A PC of 16 lines shows the wrap, a full-size one the walk from 0
  localparam int unsigned SMALL_ADDR_W = 10;
  localparam int unsigned SMALL_LINES = 1 << (SMALL_ADDR_W - 6);

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = !clk;

  int unsigned cyc = 0;
  always @(posedge clk) cyc++;

  logic run;
  logic [23:0] interval;
  logic ready_big;
  logic ready_small;
  logic valid_big;
  logic valid_small;
  line_addr_t line_big;
  line_addr_t line_small;
  logic pos_valid_big;
  logic pos_valid_small;
  line_addr_t pos_big;
  line_addr_t pos_small;

  ilo_scrub #(
      .ADDR_W(31)
  ) u_big (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .run_i        (run),
      .interval_i   (interval),
      .scrub_valid_o(valid_big),
      .scrub_ready_i(ready_big),
      .scrub_line_o (line_big),
      .pos_valid_o  (pos_valid_big),
      .pos_o        (pos_big)
  );

  ilo_scrub #(
      .ADDR_W(SMALL_ADDR_W)
  ) u_small (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .run_i        (run),
      .interval_i   (interval),
      .scrub_valid_o(valid_small),
      .scrub_ready_i(ready_small),
      .scrub_line_o (line_small),
      .pos_valid_o  (pos_valid_small),
      .pos_o        (pos_small)
  );

  int errors = 0;
  int checks = 0;

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      $display("%0t ERROR: %s", $time, what);
    end
  endfunction

  // Handshakes seen at the falling edge, with the cycle they happened in
  typedef struct {
    int unsigned cycle;
    line_addr_t  line;
  } take_t;

  take_t takes_big[$];
  take_t takes_small[$];

  always @(negedge clk) begin
    if (rst_n && valid_big && ready_big) takes_big.push_back('{cyc, line_big});
    if (rst_n && valid_small && ready_small) takes_small.push_back('{cyc, line_small});
  end

  // A request once raised stays with its line until taken
  logic held_big;
  line_addr_t held_line_big;

  always @(negedge clk) begin
    if (rst_n && held_big) begin
      check(valid_big && line_big == held_line_big, "request dropped or changed before ready");
    end
    held_big = rst_n && valid_big && !ready_big;
    held_line_big = line_big;
  end

  task automatic at_cycle_start();
    @(posedge clk);
    #1;
  endtask

  task automatic wait_cycles(int n);
    repeat (n) at_cycle_start();
  endtask

  // Starts the scrubbers and returns the cycle in which they first run
  task automatic start(output int unsigned started);
    at_cycle_start();
    run = 1'b1;
    started = cyc;
  endtask

  task automatic test_idle_after_reset();
    wait_cycles(100);
    check(!valid_big && !valid_small, "no request while stopped");
    check(!pos_valid_big && pos_big == '0, "SCRUB_POS empty after reset");
  endtask

  // First request INTERVAL cycles after the start, then one every INTERVAL cycles
  task automatic test_rate_and_walk();
    int unsigned started;
    takes_big.delete();
    takes_small.delete();
    interval = 24'd40;
    start(started);
    wait_cycles(40 * 20 + 5);
    check(takes_big.size() == 20, $sformatf("%0d requests in 20 intervals", takes_big.size()));
    foreach (takes_big[i]) begin
      check(takes_big[i].cycle == started + 40 * (i + 1), $sformatf(
            "request %0d in cycle %0d, expected %0d", i, takes_big[i].cycle, started + 40 * (i + 1)));
      check(takes_big[i].line == line_addr_t'(i), $sformatf(
            "request %0d for line %0d", i, takes_big[i].line));
    end
    check(pos_valid_big && pos_big == line_addr_t'(19), "SCRUB_POS shows the last line taken");

    // The 16-line PC wraps after line 15
    check(takes_small.size() == 20, "small walk count");
    foreach (takes_small[i]) begin
      check(takes_small[i].line == line_addr_t'(i % SMALL_LINES), $sformatf(
            "small request %0d for line %0d, expected %0d", i, takes_small[i].line, i % SMALL_LINES));
    end
  endtask

  // Intervals below 16 count as 16
  task automatic test_floor();
    takes_big.delete();
    interval = 24'd3;
    wait_cycles(16 * 10 + 20);
    for (int i = 1; i < takes_big.size(); i++) begin
      check(takes_big[i].cycle - takes_big[i-1].cycle == 16, $sformatf(
            "gap %0d with INTERVAL 3, expected 16", takes_big[i].cycle - takes_big[i-1].cycle));
    end
    check(takes_big.size() >= 10, "requests at the floor rate");
    interval = 24'd0;
    takes_big.delete();
    wait_cycles(16 * 4 + 20);
    for (int i = 1; i < takes_big.size(); i++) begin
      check(takes_big[i].cycle - takes_big[i-1].cycle == 16, "gap with INTERVAL 0");
    end
    check(takes_big.size() >= 4, "requests with INTERVAL 0");
  endtask

  // A waiting request keeps its line, and the next one is timed from its handshake
  task automatic test_backpressure();
    line_addr_t first_line;
    take_t first;
    interval = 24'd30;
    at_cycle_start();
    while (!valid_big) at_cycle_start();
    ready_big = 1'b0;
    first_line = line_big;
    takes_big.delete();
    wait_cycles(25);
    check(valid_big && line_big == first_line, "request held under backpressure");
    ready_big = 1'b1;
    wait_cycles(40);
    check(takes_big.size() == 2, $sformatf("%0d requests after backpressure", takes_big.size()));
    if (takes_big.size() == 2) begin
      first = takes_big[0];
      check(first.line == first_line, "held line taken");
      check(takes_big[1].cycle == first.cycle + 30, $sformatf(
            "next request %0d cycles after the held one, expected 30", takes_big[1].cycle - first.cycle));
      check(takes_big[1].line == first_line + 1, "next line after the held one");
    end
  endtask

  // Stopping keeps the position and clears the timer; a raised request is still taken
  task automatic test_stop_and_resume();
    int unsigned started;
    line_addr_t next_line;
    interval = 24'd50;
    at_cycle_start();
    while (!valid_big) at_cycle_start();
    ready_big = 1'b0;
    next_line = line_big;
    run = 1'b0;
    wait_cycles(10);
    check(valid_big && line_big == next_line, "raised request kept after stop");
    takes_big.delete();
    ready_big = 1'b1;
    wait_cycles(200);
    check(takes_big.size() == 1 && takes_big[0].line == next_line, "raised request taken while stopped");
    check(!valid_big, "no new request while stopped");
    takes_big.delete();
    start(started);
    wait_cycles(120);
    check(takes_big.size() == 2, $sformatf("%0d requests after resume", takes_big.size()));
    if (takes_big.size() == 2) begin
      check(takes_big[0].cycle == started + 50, $sformatf(
            "first request %0d cycles after resume, expected 50", takes_big[0].cycle - started));
      check(takes_big[0].line == next_line + 1, "walk resumes with the next line");
    end
  endtask

  // SCRUB_POS changes in the cycle after each take and keeps VALID, as in
  // the register-map example with INTERVAL 100
  task automatic test_position_timing();
    int unsigned started;
    line_addr_t  first_line;
    run = 1'b0;
    ready_big = 1'b1;
    interval = 24'd100;
    wait_cycles(5);
    first_line = line_big;
    takes_big.delete();
    start(started);
    @(negedge clk);
    while (!valid_big) @(negedge clk);
    check(cyc == started + 100, "first take 100 cycles after the start");
    check(pos_valid_big && pos_big == first_line - 1, "SCRUB_POS unchanged in the cycle of the take");
    @(negedge clk);
    check(pos_valid_big && pos_big == first_line, "SCRUB_POS shows the line from the next cycle");
    while (!valid_big) @(negedge clk);
    check(cyc == started + 200 && line_big == first_line + 1, "second take 100 cycles later, next line");
    check(pos_big == first_line, "SCRUB_POS unchanged in the cycle of the second take");
    @(negedge clk);
    check(pos_valid_big && pos_big == first_line + 1, "SCRUB_POS follows the second take");
  endtask

  // A shorter INTERVAL applies to the request being timed
  task automatic test_interval_change();
    int unsigned changed;
    interval = 24'd1000;
    at_cycle_start();
    while (!(valid_big && ready_big)) at_cycle_start();
    wait_cycles(200);
    takes_big.delete();
    check(!valid_big, "no request 200 cycles into a 1000-cycle interval");
    interval = 24'd100;
    changed = cyc;
    wait_cycles(5);
    check(takes_big.size() == 1 && takes_big[0].cycle <= changed + 2, "shorter interval applies at once");
  endtask

  initial begin
    run = 1'b0;
    interval = 24'd4096;
    ready_big = 1'b1;
    ready_small = 1'b1;
    wait_cycles(3);
    rst_n = 1'b1;

    test_idle_after_reset();
    test_rate_and_walk();
    test_floor();
    test_backpressure();
    test_stop_and_resume();
    test_position_timing();
    test_interval_change();

    // Reset restarts the walk at line 0
    run = 1'b0;
    rst_n = 1'b0;
    wait_cycles(2);
    check(!valid_big && !pos_valid_big && pos_big == '0, "reset clears the scrubber");
    rst_n = 1'b1;
    takes_big.delete();
    interval = 24'd20;
    run = 1'b1;
    wait_cycles(25);
    check(takes_big.size() == 1 && takes_big[0].line == '0, "walk restarts at line 0 after reset");

    if (errors == 0 && checks > 0) begin
      $display("PASS ilo_scrub_tb: %0d checks", checks);
      $finish;
    end else begin
      $fatal(1, "FAIL ilo_scrub_tb: %0d of %0d checks failed", errors, checks);
    end
  end

  initial begin
    #2ms;
    $fatal(1, "FAIL ilo_scrub_tb: watchdog");
  end

endmodule
