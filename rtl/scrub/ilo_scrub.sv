// Patrol scrubber of one pseudo-channel. We walk the line addresses of the PC
// upwards from 0 and wrap, raising one scrub request every interval cycles
// while the scrubber runs. The interval is timed from the handshake of the
// previous request, so a request that waits for an entry does not shorten the
// gap to the next one. The channel does the rest: read, decode, and write back
// a corrected line.
`include "ilo_assert.svh"

module ilo_scrub
  import ilo_pkg::*;
#(
    parameter  int unsigned ADDR_W     = 31,
    localparam int unsigned INTERVAL_W = 24
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                  run_i,
    input logic [INTERVAL_W-1:0] interval_i,

    // Scrub enqueue port of the channel
    output logic       scrub_valid_o,
    input  logic       scrub_ready_i,
    output line_addr_t scrub_line_o,

    // Last line taken
    output logic       pos_valid_o,
    output line_addr_t pos_o
);

  localparam int unsigned WalkW = ADDR_W - LINE_OFFSET_W;
  localparam int unsigned MinInterval = 16;

  typedef logic [INTERVAL_W-1:0] interval_t;
  typedef logic [WalkW-1:0] walk_t;

  // Short intervals would let scrubs crowd AXI lines out of the enqueue port
  interval_t interval_floor;
  interval_t due_at;

  assign interval_floor = (interval_i < INTERVAL_W'(MinInterval)) ? INTERVAL_W'(MinInterval) :
      interval_i;
  assign due_at = interval_floor - 1'b1;

  logic      taken;
  logic      pending_q;
  logic      pending_d;
  interval_t elapsed_q;
  interval_t elapsed_d;
  walk_t     next_q;
  logic      pos_valid_q;
  walk_t     pos_q;

  assign taken = pending_q && scrub_ready_i;

  // Interval timer, cleared while stopped and counted from each handshake
  always_comb begin
    pending_d = pending_q;
    elapsed_d = elapsed_q;
    if (taken) begin
      pending_d = 1'b0;
      elapsed_d = run_i ? INTERVAL_W'(1) : '0;
    end else if (!run_i) begin
      elapsed_d = '0;
    end else if (!pending_q) begin
      if (elapsed_q >= due_at) begin
        pending_d = 1'b1;
        elapsed_d = '0;
      end else begin
        elapsed_d = elapsed_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= 1'b0;
      elapsed_q <= '0;
    end else begin
      pending_q <= pending_d;
      elapsed_q <= elapsed_d;
    end
  end

  // Walk position, wrapping at the size of the PC
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_q      <= '0;
      pos_valid_q <= 1'b0;
      pos_q       <= '0;
    end else if (taken) begin
      next_q      <= next_q + 1'b1;
      pos_valid_q <= 1'b1;
      pos_q       <= next_q;
    end
  end

  assign scrub_valid_o = pending_q;
  assign scrub_line_o  = LINE_ADDR_W'(next_q);
  assign pos_valid_o   = pos_valid_q;
  assign pos_o         = LINE_ADDR_W'(pos_q);

  if (WalkW > LINE_ADDR_W || WalkW < 1) begin : g_addr_check
    $error("ilo_scrub: ADDR_W does not fit the line address");
  end

  `ILO_ASSERT_HANDSHAKE(scrub_request_held, scrub_valid_o, scrub_ready_i, scrub_line_o)
  `ILO_ASSERT(scrub_one_step, taken |=> next_q == $past(next_q) + 1'b1)
  `ILO_ASSERT(scrub_due_raises, run_i && !pending_q && elapsed_q >= due_at |=> pending_q)
  `ILO_ASSERT_KNOWN(scrub_valid_known, scrub_valid_o)
  `ILO_COVER(scrub_wrap, taken && next_q == '1)
  `ILO_COVER(scrub_waits, scrub_valid_o && !scrub_ready_i)

endmodule
