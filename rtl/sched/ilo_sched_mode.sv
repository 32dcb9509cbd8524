// Read and write modes of one pseudo-channel. Writes drain above the high
// watermark until the low watermark, when no read is ready, or while an
// urgent write (aged, or waited on by a read) is queued. A drain that has run
// drain_limit cycles while a read waits hands the bus to reads for a turn of
// the same length, and a drain or turn that has issued nothing by the start
// limit ends as if it had used its length. While every ready entry of the
// drain or turn waits for a refresh of its bank, the bus is lent to the other
// class, and the drain or turn keeps its place and takes the bus back as soon
// as one of its entries can go. A drain limit of zero turns both limits off.
`include "ilo_assert.svh"

module ilo_sched_mode
  import ilo_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic [6:0] wr_hi_mark_i,
    input logic [6:0] wr_lo_mark_i,
    input logic [9:0] drain_limit_i,
    // Only the turnaround, write recovery and row timings are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input timing_cfg_t timing_i,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic [6:0] wr_queued_i,
    input logic       rd_ready_i,
    input logic       wr_ready_i,
    // Some ready entry of the class does not wait for a refresh
    input logic       rd_able_i,
    input logic       wr_able_i,
    input logic       wr_urgent_i,
    input logic       wr_issued_i,
    input logic       rd_issued_i,
    input logic       act_none_i,

    // Class on the bus, and class of the drain or turn, whose age claims banks
    output logic write_mode_o,
    output logic write_own_o
);

  // Pick pipeline from a mode change to the command on the PHY, with room
  localparam int unsigned StartSlack = 8;

  typedef enum logic {
    MODE_READ  = 1'b0,
    MODE_WRITE = 1'b1
  } mode_e;

  mode_e       mode_q;
  mode_e       mode_d;
  logic        mark_q;
  logic        mark_d;
  logic        turn_q;
  logic        turn_d;
  logic  [9:0] timer_q;
  logic  [9:0] timer_d;
  logic        started_q;
  logic        started_d;
  logic  [9:0] start_limit_q;
  logic        act_none_q;
  logic        start_count;
  logic        lend_q;
  logic        lend_d;
  logic        rd_held;
  logic        wr_held;

  logic        want_write;
  logic        limit_on;
  logic        limit_hit;
  logic        start_hit;
  logic [10:0] start_sum;

  // Watermark hysteresis
  always_comb begin
    mark_d = mark_q;
    if (wr_queued_i >= wr_hi_mark_i) mark_d = 1'b1;
    else if (wr_queued_i <= wr_lo_mark_i) mark_d = 1'b0;
  end

  assign want_write = wr_ready_i && (mark_q || !rd_ready_i || wr_urgent_i);

  // Start limit: a turnaround, the write recovery and a whole row change.
  // The timing registers only change while the channel is quiesced.
  always_comb begin
    start_sum = 11'(StartSlack) + 11'(timing_i.wl) + 11'(timing_i.t_wr) + 11'(timing_i.t_rc) +
                11'(timing_i.t_rcd);
    start_sum = start_sum + 11'(timing_i.t_rtw > timing_i.t_wtr_l ? timing_i.t_rtw : timing_i.t_wtr_l);
  end

  // A limit of zero turns both limits off
  assign limit_on  = (drain_limit_i != '0);
  assign limit_hit = limit_on && started_q && (timer_q >= drain_limit_i);
  assign start_hit = limit_on && !started_q && (timer_q >= start_limit_q);

  // No bank may take an activate during an all-bank refresh, so neither
  // class could start then, and the start limit waits for it to pass
  assign start_count = limit_on && !act_none_q;

  // A refresh of its bank is a wait with a bound of its own, so a class whose
  // ready entries all wait for one neither counts against the start limit
  // nor holds the bus while the other class has work
  assign rd_held = rd_ready_i && !rd_able_i;
  assign wr_held = wr_ready_i && !wr_able_i;

  // The timer waits for the first column command of the drain or turn and
  // then restarts, because a limit shorter than the bus turnaround (t_rtw or
  // t_wtr) would otherwise end every drain and every turn before it could
  // issue anything. Until then it counts against the start limit, so a
  // first command that cannot come (behind a pending all-bank refresh, say)
  // does not hold the bus. A drain that stops for want of ready writes keeps
  // its count while reads wait, so drains broken by merge reads still reach
  // the limit.
  always_comb begin
    mode_d    = mode_q;
    turn_d    = turn_q;
    timer_d   = timer_q;
    started_d = started_q;
    lend_d    = 1'b0;
    if (mode_q == MODE_WRITE) begin
      if (!started_q && wr_issued_i) begin
        started_d = 1'b1;
        timer_d   = '0;
      end else if (rd_ready_i && (started_q || (start_count && !wr_held)) && (timer_q != '1)) begin
        timer_d = timer_q + 1'b1;
      end
      lend_d = wr_held && rd_able_i;
      if (!want_write) begin
        mode_d = MODE_READ;
        lend_d = 1'b0;
        if (!(rd_ready_i && started_d)) begin
          timer_d   = '0;
          started_d = 1'b0;
        end
      end else if (rd_ready_i && (limit_hit || start_hit)) begin
        mode_d    = MODE_READ;
        turn_d    = 1'b1;
        lend_d    = 1'b0;
        timer_d   = '0;
        started_d = 1'b0;
      end
    end else if (turn_q) begin
      // Reads keep the bus until they run dry or their turn is used up
      if (!started_q && rd_issued_i) begin
        started_d = 1'b1;
        timer_d   = '0;
      end else if (want_write && (started_q || (start_count && !rd_held)) && (timer_q != '1)) begin
        timer_d = timer_q + 1'b1;
      end
      lend_d = rd_held && wr_able_i && want_write;
      if (!rd_ready_i || limit_hit || start_hit) begin
        turn_d    = 1'b0;
        lend_d    = 1'b0;
        timer_d   = '0;
        started_d = 1'b0;
      end
    end else begin
      // A read ends the count a paused drain carries
      if (rd_issued_i || !rd_ready_i) begin
        timer_d   = '0;
        started_d = 1'b0;
      end
      if (want_write) mode_d = MODE_WRITE;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mode_q        <= MODE_READ;
      mark_q        <= 1'b0;
      turn_q        <= 1'b0;
      timer_q       <= '0;
      started_q     <= 1'b0;
      start_limit_q <= '1;
      act_none_q    <= 1'b0;
      lend_q        <= 1'b0;
    end else begin
      mode_q        <= mode_d;
      mark_q        <= mark_d;
      turn_q        <= turn_d;
      timer_q       <= timer_d;
      started_q     <= started_d;
      start_limit_q <= start_sum[10] ? '1 : start_sum[9:0];
      act_none_q    <= act_none_i;
      lend_q        <= lend_d;
    end
  end

  assign write_own_o  = (mode_q == MODE_WRITE);
  assign write_mode_o = write_own_o ^ lend_q;

  `ILO_ASSERT(mode_enter_with_write, (mode_d == MODE_WRITE) && (mode_q == MODE_READ) |-> wr_ready_i)
  `ILO_ASSERT(mode_no_turn_in_write, (mode_q == MODE_WRITE) |-> !turn_q)
  `ILO_ASSERT(mode_read_idle_count,
              (mode_q == MODE_READ) && !turn_q && !started_q |-> (timer_q == '0))
  `ILO_ASSERT(mode_start_bounded, !started_q && (mode_q == MODE_WRITE || turn_q) |-> (timer_q <= start_limit_q))
  `ILO_ASSERT(mode_lend_owner, lend_q |-> (mode_q == MODE_WRITE) || turn_q)
  `ILO_COVER(mode_mark_drain,
             (mode_d == MODE_WRITE) && (mode_q == MODE_READ) && mark_q && rd_ready_i)
  `ILO_COVER(mode_urgent_drain,
             (mode_d == MODE_WRITE) && (mode_q == MODE_READ) && !mark_q && rd_ready_i)
  `ILO_COVER(mode_limit_turn, turn_d && !turn_q && limit_hit)
  `ILO_COVER(mode_start_turn, turn_d && !turn_q && start_hit)
  `ILO_COVER(mode_start_turn_end, turn_q && !turn_d && start_hit)
  `ILO_COVER(mode_lend_drain, lend_q && (mode_q == MODE_WRITE))
  `ILO_COVER(mode_lend_turn, lend_q && turn_q)
  `ILO_COVER(mode_lend_back, lend_q && !lend_d && (mode_d == mode_q) && (turn_d == turn_q))
  `ILO_COVER(mode_drain_carry, (mode_q == MODE_WRITE) && (mode_d == MODE_READ) && started_d && !turn_d)

endmodule
