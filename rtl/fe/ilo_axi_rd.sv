// AXI read channels. The AR register is also the burst splitter: it sends
// one line request per visit straight from its own state and steps to the
// next visit when the request is taken, each visit with a reorder slot of
// its own. An AR that finds the splitter busy waits in a one-entry holding
// register, so ARREADY comes from flops. The reorder buffer returns the lines
// as R beats in per-ID order.
`include "ilo_assert.svh"

module ilo_axi_rd
  import ilo_pkg::*;
#(
    parameter int unsigned ADDR_W    = 31,
    parameter int unsigned ROB_SLOTS = 128
) (
    input logic clk_i,
    input logic rst_ni,
    input logic accept_i,
    input logic fatal_i,

    // AXI read channels
    input  logic    ar_valid_i,
    output logic    ar_ready_o,
    input  axi_ax_t ar_i,
    output logic    r_valid_o,
    input  logic    r_ready_i,
    output axi_r_t  r_o,

    // Read lines to the enqueue arbiter
    output logic       rd_line_valid_o,
    input  logic       rd_line_ready_i,
    output line_addr_t rd_line_addr_o,
    output rob_tag_t   rd_line_rob_o,

    // Line data from the read data path
    input rob_wr_t rob_wr_i,

    output logic idle_o
);

  localparam int unsigned WrapLineW = 4;
  localparam int unsigned WrapMaskW = LINE_OFFSET_W + WrapLineW;

  typedef logic [LINE_OFFSET_W-1:0] offset_t;
  typedef logic [AXI_LEN_W-1:0] beats_t;

  // Remaining part of a burst. The offset is aligned to the beat size, beats
  // is the number of beats left minus one, and wrap_lines masks the line bits
  // that a WRAP window spans.
  typedef struct packed {
    axi_id_t               id;
    line_addr_t            line;
    offset_t               offset;
    logic [AXI_SIZE_W-1:0] size;
    beats_t                beats;
    logic                  single;
    logic                  wrap;
    logic [WrapLineW-1:0]  wrap_lines;
  } rd_burst_t;

  // LOCK, CACHE, PROT and QOS are ignored
  // verilator lint_off UNUSEDSIGNAL
  function automatic rd_burst_t describe(axi_ax_t ax);
    // verilator lint_on UNUSEDSIGNAL
    rd_burst_t b;
    offset_t   size_mask;
    size_mask = offset_t'((32'd1 << ax.size) - 32'd1);
    b.id = ax.id;
    b.line = line_addr_t'(ax.addr[ADDR_W-1:LINE_OFFSET_W]);
    b.offset = ax.addr[LINE_OFFSET_W-1:0] & ~size_mask;
    b.size = ax.size;
    b.beats = ax.len;
    b.wrap = (ax.burst == BURST_WRAP);
    // (len + 1) << size is a power of two for a legal WRAP
    b.wrap_lines = WrapLineW'((WrapMaskW'(ax.len) << ax.size) >> LINE_OFFSET_W);
    b.single = (ax.burst == BURST_FIXED) || (b.wrap && b.wrap_lines == '0);
    return b;
  endfunction

  // AXI rules the master must keep on a 512-bit port
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic ax_legal(axi_ax_t ax);
    // verilator lint_on UNUSEDSIGNAL
    logic [LINE_OFFSET_W-1:0] mask;
    logic                     wrap_len;
    mask = LINE_OFFSET_W'((32'd1 << ax.size) - 32'd1);
    wrap_len = (ax.len == 8'd1) || (ax.len == 8'd3) || (ax.len == 8'd7) || (ax.len == 8'd15);
    if (32'(ax.size) > LINE_OFFSET_W || 2'(ax.burst) == 2'b11) return 1'b0;
    if (ax.burst == BURST_WRAP) return wrap_len && (ax.addr[LINE_OFFSET_W-1:0] & mask) == '0;
    return 1'b1;
  endfunction

  logic        busy_d;
  logic        busy_q;
  rd_burst_t   cur_d;
  rd_burst_t   cur_q;
  logic        held_d;
  logic        held_q;
  rd_burst_t   held_burst_q;
  logic        ar_fire;
  logic        split_free;
  logic        alloc_ready;
  rob_tag_t    alloc_slot;
  logic        advance;
  offset_t     to_line_end;
  logic        visit_last;
  beats_t      visit_beats;
  line_addr_t  line_step;
  line_addr_t  next_line;
  logic        rob_idle;
  int unsigned visit_bytes;

  // Beats of this visit: the rest of the line, or the rest of the burst
  assign to_line_end = (~cur_q.offset) >> cur_q.size;
  assign visit_last  = cur_q.single || (cur_q.beats <= beats_t'(to_line_end));
  assign visit_beats = visit_last ? cur_q.beats : beats_t'(to_line_end);
  assign visit_bytes = 32'(cur_q.offset) + ((32'(visit_beats) + 1) << cur_q.size);

  // Next line, wrapping inside the WRAP window
  assign line_step   = cur_q.line + 1'b1;

  always_comb begin
    next_line = line_step;
    if (cur_q.wrap) begin
      next_line = cur_q.line;
      next_line[WrapLineW-1:0] = (cur_q.line[WrapLineW-1:0] & ~cur_q.wrap_lines) |
          (line_step[WrapLineW-1:0] & cur_q.wrap_lines);
    end
  end

  // After a fatal error the visits still get slots, which are answered at
  // once with SLVERR, but are not sent to the scheduler.
  assign rd_line_valid_o = busy_q && alloc_ready && !fatal_i;
  assign rd_line_addr_o = cur_q.line;
  assign rd_line_rob_o = alloc_slot;
  assign advance = busy_q && alloc_ready && (rd_line_ready_i || fatal_i);

  // AR is taken while the holding register is empty. The AR goes straight
  // into the splitter when the splitter is free by the end of the cycle, and
  // into the holding register otherwise.
  assign ar_ready_o = accept_i && !held_q;
  assign ar_fire = ar_valid_i && ar_ready_o;
  assign split_free = !busy_q || (advance && visit_last);

  always_comb begin
    busy_d = busy_q;
    cur_d  = cur_q;
    held_d = held_q;
    if (advance) begin
      if (visit_last) begin
        busy_d = 1'b0;
      end else begin
        cur_d.line   = next_line;
        cur_d.offset = '0;
        cur_d.beats  = cur_q.beats - beats_t'(to_line_end) - 1'b1;
      end
    end
    if (split_free && held_q) begin
      busy_d = 1'b1;
      cur_d  = held_burst_q;
      held_d = 1'b0;
    end else if (split_free && ar_fire) begin
      busy_d = 1'b1;
      cur_d  = describe(ar_i);
    end else if (ar_fire) begin
      held_d = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q       <= 1'b0;
      cur_q        <= '0;
      held_q       <= 1'b0;
      held_burst_q <= '0;
    end else begin
      busy_q <= busy_d;
      cur_q  <= cur_d;
      held_q <= held_d;
      if (ar_fire) held_burst_q <= describe(ar_i);
    end
  end

  ilo_rob #(
      .ROB_SLOTS(ROB_SLOTS)
  ) u_rob (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .fatal_i      (fatal_i),
      .alloc_ready_o(alloc_ready),
      .alloc_slot_o (alloc_slot),
      .alloc_valid_i(advance),
      .alloc_id_i   (cur_q.id),
      .alloc_beats_i(visit_beats),
      .alloc_last_i (visit_last),
      .rob_wr_i     (rob_wr_i),
      .r_valid_o    (r_valid_o),
      .r_ready_i    (r_ready_i),
      .r_o          (r_o),
      .idle_o       (rob_idle)
  );

  assign idle_o = !busy_q && !held_q && rob_idle;

  // Handshakes
  `ILO_ASSERT_HANDSHAKE(rd_ar_hs, ar_valid_i, ar_ready_o, ar_i)
  `ILO_ASSERT(rd_line_hold, rd_line_valid_o && !rd_line_ready_i |=> rd_line_valid_o || fatal_i)
  `ILO_ASSERT(rd_line_addr_stable, rd_line_valid_o && !rd_line_ready_i |=> $stable(rd_line_addr_o))
  `ILO_ASSERT(rd_line_rob_stable, rd_line_valid_o && !rd_line_ready_i |=> $stable(rd_line_rob_o))
  `ILO_ASSERT_KNOWN(rd_ar_ready_known, ar_ready_o)
  `ILO_ASSERT_KNOWN(rd_line_valid_known, rd_line_valid_o)
  `ILO_ASSERT(rd_no_line_when_fatal, !(fatal_i && rd_line_valid_o))
  `ILO_ASSERT(rd_closed_when_not_accepting, accept_i || !ar_ready_o)
  `ILO_ASSERT(rd_held_behind_busy, !held_q || busy_q)
  `ILO_ASSERT(rd_ar_legal, !ar_fire || ax_legal(ar_i))

  // Splitter
  `ILO_ASSERT(rd_visit_in_burst, !busy_q || visit_beats <= cur_q.beats)
  `ILO_ASSERT(rd_visit_in_line, !busy_q || cur_q.single || visit_bytes <= LINE_BYTES)

endmodule
