// Read and write mode of one pseudo-channel. Writes drain above the high
// watermark until the low watermark, when no read is ready, or while an
// urgent write (aged, or waited on by a read) is queued. A drain that has run
// drain_limit cycles while a read waits hands the bus to reads for a turn of
// the same length, so neither side can starve the other. Both lengths count
// from the first column command of their own class.
`include "ilo_assert.svh"

module ilo_sched_mode (
    input logic clk_i,
    input logic rst_ni,

    input logic [6:0] wr_hi_mark_i,
    input logic [6:0] wr_lo_mark_i,
    input logic [9:0] drain_limit_i,

    input logic [6:0] wr_queued_i,
    input logic       rd_ready_i,
    input logic       wr_ready_i,
    input logic       wr_urgent_i,
    input logic       wr_issued_i,
    input logic       rd_issued_i,

    output logic write_mode_o
);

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

  logic        want_write;
  logic        limit_hit;

  // Watermark hysteresis
  always_comb begin
    mark_d = mark_q;
    if (wr_queued_i >= wr_hi_mark_i) mark_d = 1'b1;
    else if (wr_queued_i <= wr_lo_mark_i) mark_d = 1'b0;
  end

  assign want_write = wr_ready_i && (mark_q || !rd_ready_i || wr_urgent_i);

  // A limit of zero turns the limit off
  assign limit_hit  = (drain_limit_i != '0) && (timer_q >= drain_limit_i);

  // The timer of a drain or a read turn waits for the first column command of
  // that class. A limit shorter than the bus turnaround (t_rtw or t_wtr) would
  // otherwise end every drain and every turn before it could issue anything.
  always_comb begin
    mode_d    = mode_q;
    turn_d    = turn_q;
    timer_d   = timer_q;
    started_d = started_q;
    if (mode_q == MODE_WRITE) begin
      started_d = started_q || wr_issued_i;
      if (!want_write) begin
        mode_d    = MODE_READ;
        timer_d   = '0;
        started_d = 1'b0;
      end else if (rd_ready_i && limit_hit) begin
        mode_d    = MODE_READ;
        turn_d    = 1'b1;
        timer_d   = '0;
        started_d = 1'b0;
      end else if (rd_ready_i && started_q && (timer_q != '1)) begin
        timer_d = timer_q + 1'b1;
      end
    end else if (turn_q) begin
      // Reads keep the bus until they run dry or their turn is used up
      started_d = started_q || rd_issued_i;
      if (!rd_ready_i || limit_hit) begin
        turn_d    = 1'b0;
        timer_d   = '0;
        started_d = 1'b0;
      end else if (want_write && started_q && (timer_q != '1)) begin
        timer_d = timer_q + 1'b1;
      end
    end else if (want_write) begin
      mode_d    = MODE_WRITE;
      timer_d   = '0;
      started_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mode_q  <= MODE_READ;
      mark_q  <= 1'b0;
      turn_q  <= 1'b0;
      timer_q <= '0;
      started_q <= 1'b0;
    end else begin
      mode_q  <= mode_d;
      mark_q  <= mark_d;
      turn_q  <= turn_d;
      timer_q <= timer_d;
      started_q <= started_d;
    end
  end

  assign write_mode_o = (mode_q == MODE_WRITE);

  `ILO_ASSERT(mode_enter_with_write, (mode_d == MODE_WRITE) && (mode_q == MODE_READ) |-> wr_ready_i)
  `ILO_ASSERT(mode_no_turn_in_write, (mode_q == MODE_WRITE) |-> !turn_q)
  `ILO_ASSERT(mode_timer_after_start, (timer_q != '0) |-> started_q)
  `ILO_COVER(mode_mark_drain,
             (mode_d == MODE_WRITE) && (mode_q == MODE_READ) && mark_q && rd_ready_i)
  `ILO_COVER(mode_urgent_drain,
             (mode_d == MODE_WRITE) && (mode_q == MODE_READ) && !mark_q && rd_ready_i)
  `ILO_COVER(mode_limit_turn, turn_d && !turn_q)

endmodule
