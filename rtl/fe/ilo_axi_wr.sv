// AXI write channels to line requests. Each accepted AW is walked beat by
// beat, and the beats that fall in one line back to back are merged by strobe
// into one line request, which leaves from a two-entry output register so
// that WREADY sees only registered fullness. B is queued in AW order once the last line request of
// its burst has been taken. After a fatal error we still take the W beats of
// every open burst but enqueue nothing, and a burst not yet enqueued in full
// gets SLVERR.
`include "ilo_assert.svh"

module ilo_axi_wr
  import ilo_pkg::*;
#(
    parameter int unsigned ADDR_W   = 31,
    parameter int unsigned AW_DEPTH = 4,
    parameter int unsigned B_DEPTH  = 16
) (
    input logic clk_i,
    input logic rst_ni,
    input logic accept_i,
    input logic fatal_i,

    // AXI write channels
    input  logic    aw_valid_i,
    output logic    aw_ready_o,
    input  axi_ax_t aw_i,
    input  logic    w_valid_i,
    output logic    w_ready_o,
    input  axi_w_t  w_i,
    output logic    b_valid_o,
    input  logic    b_ready_i,
    output axi_b_t  b_o,

    // Write lines to the enqueue arbiter
    output logic       wr_line_valid_o,
    input  logic       wr_line_ready_i,
    output line_addr_t wr_line_addr_o,
    output line_data_t wr_line_data_o,
    output line_strb_t wr_line_strb_o,

    output logic idle_o
);

  localparam int unsigned WrapMaskW = LINE_OFFSET_W + 4;
  localparam int unsigned OutstandW = unsigned'($clog2(B_DEPTH + 1));

  typedef logic [LINE_OFFSET_W-1:0] offset_t;

  // Burst being walked; addr is the address of the next beat
  typedef struct packed {
    axi_id_t               id;
    axi_addr_t             addr;
    logic [AXI_LEN_W-1:0]  len;
    logic [AXI_SIZE_W-1:0] size;
    axi_burst_e            burst;
    logic [WrapMaskW-1:0]  wrap_mask;
    logic                  wrap_lines;
  } wr_burst_t;

  // LOCK, CACHE, PROT and QOS are ignored
  // verilator lint_off UNUSEDSIGNAL
  function automatic wr_burst_t describe(axi_ax_t ax);
    // verilator lint_on UNUSEDSIGNAL
    wr_burst_t                 b;
    logic      [WrapMaskW-1:0] mask;
    mask = WrapMaskW'((32'd1 << ax.size) - 32'd1);
    b.id = ax.id;
    b.addr = ax.addr;
    b.len = ax.len;
    b.size = ax.size;
    b.burst = (ax.burst == BURST_FIXED || ax.burst == BURST_WRAP) ? ax.burst : BURST_INCR;
    // (len + 1) << size is a power of two for a legal WRAP, so no adder
    b.wrap_mask = (WrapMaskW'(ax.len) << ax.size) | mask;
    b.wrap_lines = (b.wrap_mask[WrapMaskW-1:LINE_OFFSET_W] != '0);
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

  // AW queue
  logic                                 aw_fire;
  logic                                 aw_bypass;
  logic                                 aw_push;
  logic                                 aw_push_ready;
  logic                                 aw_head_valid;
  wr_burst_t                            aw_head;
  logic                                 aw_pop;
  logic        [$clog2(AW_DEPTH+1)-1:0] aw_count;

  // Current burst and beat
  logic                                 cur_valid_d;
  logic                                 cur_valid_q;
  wr_burst_t                            cur_d;
  wr_burst_t                            cur_q;
  logic        [         AXI_LEN_W-1:0] beat_d;
  logic        [         AXI_LEN_W-1:0] beat_q;
  logic                                 w_fire;
  logic                                 last_beat;
  logic                                 visit_end;
  logic                                 load_cur;
  offset_t                              size_mask;
  offset_t                              offset;
  offset_t                              aligned;
  logic        [       LINE_OFFSET_W:0] offset_end;
  logic                                 line_cross;
  axi_addr_t                            aligned_addr;
  axi_addr_t                            step_addr;
  axi_addr_t                            next_addr;
  line_addr_t                           beat_line;
  line_addr_t                           next_line;
  line_strb_t                           lane_mask;
  line_strb_t                           beat_strb;

  // Visit accumulator and line output
  logic                                 acc_open_d;
  logic                                 acc_open_q;
  line_data_t                           acc_data_d;
  line_data_t                           acc_data_q;
  line_strb_t                           acc_strb_d;
  line_strb_t                           acc_strb_q;
  line_data_t                           merged_data;
  line_strb_t                           merged_strb;
  logic                                 out_valid_d;
  logic                                 out_valid_q;
  line_addr_t                           out_line_d;
  line_addr_t                           out_line_q;
  line_data_t                           out_data_d;
  line_data_t                           out_data_q;
  line_strb_t                           out_strb_d;
  line_strb_t                           out_strb_q;
  logic                                 out_last_d;
  logic                                 out_last_q;
  axi_id_t                              out_id_d;
  axi_id_t                              out_id_q;
  logic                                 skid_valid_d;
  logic                                 skid_valid_q;
  line_addr_t                           skid_line_d;
  line_addr_t                           skid_line_q;
  line_data_t                           skid_data_d;
  line_data_t                           skid_data_q;
  line_strb_t                           skid_strb_d;
  line_strb_t                           skid_strb_q;
  logic                                 skid_last_d;
  logic                                 skid_last_q;
  axi_id_t                              skid_id_d;
  axi_id_t                              skid_id_q;
  logic                                 out_leave;
  logic                                 line_fire;

  // Responses
  logic                                 b_push;
  logic                                 b_push_ready;
  axi_b_t                               b_push_data;
  logic                                 b_fire;
  logic        [         OutstandW-1:0] outstanding_d;
  logic        [         OutstandW-1:0] outstanding_q;
  logic        [ $clog2(B_DEPTH+1)-1:0] b_count;
  int unsigned                          held_bursts;

  // AW side
  assign aw_ready_o = accept_i && aw_push_ready && (outstanding_q < OutstandW'(B_DEPTH));
  assign aw_fire = aw_valid_i && aw_ready_o;
  assign load_cur = !cur_valid_q || (w_fire && last_beat);
  assign aw_bypass = aw_fire && load_cur && !aw_head_valid;
  assign aw_push = aw_fire && !aw_bypass;
  assign aw_pop = load_cur && aw_head_valid;

  ilo_fifo #(
      .WIDTH($bits(wr_burst_t)),
      .DEPTH(AW_DEPTH)
  ) u_aw_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (aw_push),
      .in_ready_o (aw_push_ready),
      .in_data_i  (describe(aw_i)),
      .out_valid_o(aw_head_valid),
      .out_ready_i(aw_pop),
      .out_data_o (aw_head),
      .count_o    (aw_count)
  );

  // Beat position in the line
  assign size_mask = offset_t'((1 << cur_q.size) - 1);
  assign offset = cur_q.addr[LINE_OFFSET_W-1:0];
  assign aligned = offset & ~size_mask;
  assign offset_end = {1'b0, aligned} + ((LINE_OFFSET_W + 1)'(1'b1) << cur_q.size);
  assign line_cross = offset_end[LINE_OFFSET_W];
  assign last_beat = (beat_q == cur_q.len);

  // The next beat is in another line when this one reaches the line end,
  // unless the burst is FIXED or wraps inside one line.
  always_comb begin
    case (cur_q.burst)
      BURST_INCR: visit_end = last_beat || line_cross;
      BURST_WRAP: visit_end = last_beat || (line_cross && cur_q.wrap_lines);
      BURST_FIXED: visit_end = last_beat;
      default: visit_end = last_beat;
    endcase
  end

  // Byte lanes of this beat; strobes outside them are ignored
  always_comb begin
    for (int unsigned i = 0; i < LINE_BYTES; i++) begin
      lane_mask[i] = (i >= 32'(offset)) && (i < 32'(offset_end));
    end
  end

  assign beat_strb = w_i.strb & lane_mask;

  // Next beat address
  assign aligned_addr = {cur_q.addr[AXI_ADDR_W-1:LINE_OFFSET_W], aligned};
  assign step_addr = aligned_addr + (AXI_ADDR_W'(1'b1) << cur_q.size);

  always_comb begin
    case (cur_q.burst)
      BURST_INCR: next_addr = step_addr;
      BURST_WRAP: begin
        next_addr = cur_q.addr;
        next_addr[WrapMaskW-1:0] = (cur_q.addr[WrapMaskW-1:0] & ~cur_q.wrap_mask) |
            (step_addr[WrapMaskW-1:0] & cur_q.wrap_mask);
      end
      BURST_FIXED: next_addr = cur_q.addr;
      default: next_addr = step_addr;
    endcase
  end

  assign beat_line = line_addr_t'(cur_q.addr[ADDR_W-1:LINE_OFFSET_W]);
  assign next_line = line_addr_t'(next_addr[ADDR_W-1:LINE_OFFSET_W]);

  // W is taken only for a known burst, and a beat that closes a visit needs
  // a free skid entry. After a fatal error the output register is emptied
  // every cycle without a request.
  assign out_leave = out_valid_q && (wr_line_ready_i || fatal_i);
  // W of a burst already accepted keeps flowing when accept_i drops, so a
  // disabled channel can still complete its open bursts and quiesce
  assign w_ready_o = cur_valid_q && (!visit_end || !skid_valid_q);
  assign w_fire = w_valid_i && w_ready_o;

  always_comb begin
    cur_valid_d = cur_valid_q;
    cur_d = cur_q;
    beat_d = beat_q;
    if (load_cur) begin
      cur_valid_d = aw_head_valid || aw_fire;
      cur_d = aw_head_valid ? aw_head : describe(aw_i);
      beat_d = '0;
    end else if (w_fire) begin
      cur_d.addr = next_addr;
      beat_d = beat_q + 1'b1;
    end
  end

  // Merge by strobe, later beats win
  always_comb begin
    for (int unsigned b = 0; b < LINE_BYTES; b++) begin
      merged_data[8*b+:8] = (beat_strb[b] || !acc_open_q) ? w_i.data[8*b+:8] : acc_data_q[8*b+:8];
    end
    merged_strb = beat_strb | (acc_open_q ? acc_strb_q : '0);
  end

  always_comb begin
    acc_open_d = acc_open_q;
    acc_data_d = acc_data_q;
    acc_strb_d = acc_strb_q;
    out_valid_d = out_valid_q && !out_leave;
    out_line_d = out_line_q;
    out_data_d = out_data_q;
    out_strb_d = out_strb_q;
    out_last_d = out_last_q;
    out_id_d = out_id_q;
    skid_valid_d = skid_valid_q;
    skid_line_d = skid_line_q;
    skid_data_d = skid_data_q;
    skid_strb_d = skid_strb_q;
    skid_last_d = skid_last_q;
    skid_id_d = skid_id_q;

    // The skid entry moves up when the output register empties
    if (out_leave && skid_valid_q) begin
      out_valid_d = 1'b1;
      out_line_d = skid_line_q;
      out_data_d = skid_data_q;
      out_strb_d = skid_strb_q;
      out_last_d = skid_last_q;
      out_id_d = skid_id_q;
      skid_valid_d = 1'b0;
    end

    if (w_fire) begin
      acc_open_d = !visit_end;
      acc_data_d = merged_data;
      acc_strb_d = merged_strb;
      if (visit_end && !out_valid_d) begin
        out_valid_d = 1'b1;
        out_line_d = beat_line;
        out_data_d = merged_data;
        out_strb_d = merged_strb;
        out_last_d = last_beat;
        out_id_d = cur_q.id;
      end else if (visit_end) begin
        skid_valid_d = 1'b1;
        skid_line_d = beat_line;
        skid_data_d = merged_data;
        skid_strb_d = merged_strb;
        skid_last_d = last_beat;
        skid_id_d = cur_q.id;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_valid_q <= 1'b0;
      cur_q <= '0;
      beat_q <= '0;
      acc_open_q <= 1'b0;
      acc_strb_q <= '0;
      out_valid_q <= 1'b0;
      out_line_q <= '0;
      out_strb_q <= '0;
      out_last_q <= 1'b0;
      out_id_q <= '0;
      skid_valid_q <= 1'b0;
      skid_line_q <= '0;
      skid_strb_q <= '0;
      skid_last_q <= 1'b0;
      skid_id_q <= '0;
      outstanding_q <= '0;
    end else begin
      cur_valid_q <= cur_valid_d;
      cur_q <= cur_d;
      beat_q <= beat_d;
      acc_open_q <= acc_open_d;
      acc_strb_q <= acc_strb_d;
      out_valid_q <= out_valid_d;
      out_line_q <= out_line_d;
      out_strb_q <= out_strb_d;
      out_last_q <= out_last_d;
      out_id_q <= out_id_d;
      skid_valid_q <= skid_valid_d;
      skid_line_q <= skid_line_d;
      skid_strb_q <= skid_strb_d;
      skid_last_q <= skid_last_d;
      skid_id_q <= skid_id_d;
      outstanding_q <= outstanding_d;
    end
  end

  // Line data is qualified by the strobes and the valid flags, so it is not reset
  always_ff @(posedge clk_i) begin
    acc_data_q <= acc_data_d;
    out_data_q <= out_data_d;
    skid_data_q <= skid_data_d;
  end

  // A request still waiting when the fatal error comes is withdrawn
  assign wr_line_valid_o = out_valid_q && !fatal_i;
  assign wr_line_addr_o = out_line_q;
  assign wr_line_data_o = out_data_q;
  assign wr_line_strb_o = out_strb_q;
  assign line_fire = wr_line_valid_o && wr_line_ready_i;

  // B in AW order. AW is held back when B_DEPTH bursts are open, so the
  // B queue always has room for the push. Only a burst whose last line was
  // enqueued before the fatal error gets OKAY.
  assign b_push = out_leave && out_last_q;
  assign b_push_data.id = out_id_q;
  assign b_push_data.resp = line_fire ? RESP_OKAY : RESP_SLVERR;
  assign b_fire = b_valid_o && b_ready_i;

  always_comb begin
    outstanding_d = outstanding_q;
    if (aw_fire && !b_fire) outstanding_d = outstanding_q + 1'b1;
    else if (b_fire && !aw_fire) outstanding_d = outstanding_q - 1'b1;
  end

  ilo_fifo #(
      .WIDTH($bits(axi_b_t)),
      .DEPTH(B_DEPTH)
  ) u_b_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (b_push),
      .in_ready_o (b_push_ready),
      .in_data_i  (b_push_data),
      .out_valid_o(b_valid_o),
      .out_ready_i(b_ready_i),
      .out_data_o (b_o),
      .count_o    (b_count)
  );

  assign idle_o = (outstanding_q == '0);

  // Every open burst is queued, walked, in the output register or waiting for B
  assign held_bursts = 32'(aw_count) + 32'(cur_valid_q) + 32'(out_valid_q && out_last_q) +
      32'(skid_valid_q && skid_last_q) + 32'(b_count);

  // Handshakes
  `ILO_ASSERT_HANDSHAKE(wr_aw_hs, aw_valid_i, aw_ready_o, aw_i)
  `ILO_ASSERT_HANDSHAKE(wr_w_hs, w_valid_i, w_ready_o, w_i)
  `ILO_ASSERT_HANDSHAKE(wr_b_hs, b_valid_o, b_ready_i, b_o)
  // A line request is held until taken, or withdrawn by a fatal error
  `ILO_ASSERT(wr_line_hold,
              wr_line_valid_o && !wr_line_ready_i |=> fatal_i || (wr_line_valid_o && $stable
              ({wr_line_addr_o, wr_line_data_o, wr_line_strb_o})))
  `ILO_ASSERT(wr_no_line_when_fatal, !(fatal_i && wr_line_valid_o))
  `ILO_ASSERT_KNOWN(wr_aw_ready_known, aw_ready_o)
  `ILO_ASSERT_KNOWN(wr_w_ready_known, w_ready_o)
  `ILO_ASSERT_KNOWN(wr_b_valid_known, b_valid_o)
  `ILO_ASSERT_KNOWN(wr_line_valid_known, wr_line_valid_o)
  `ILO_ASSERT(wr_closed_when_not_accepting, accept_i || !aw_ready_o)
  `ILO_ASSERT(wr_w_only_after_aw, !w_ready_o || cur_valid_q)

  `ILO_ASSERT(wr_aw_legal, !aw_fire || ax_legal(aw_i))
  `ILO_ASSERT(wr_w_last, !w_fire || (w_i.last == last_beat))

  // Bookkeeping
  `ILO_ASSERT(wr_b_room, !b_push || b_push_ready)
  `ILO_ASSERT(wr_slverr_when_fatal, !b_push || fatal_i || b_push_data.resp == RESP_OKAY)
  // A closing beat may wait one cycle for the skid entry in the first fatal cycle
  `ILO_ASSERT(wr_w_open_when_fatal, fatal_i && $past(fatal_i) && cur_valid_q |-> w_ready_o)
  `ILO_ASSERT(wr_skid_behind_out, !skid_valid_q || out_valid_q)
  `ILO_ASSERT(wr_outstanding_range, outstanding_q <= OutstandW'(B_DEPTH))
  `ILO_ASSERT(wr_open_bursts, 32'(outstanding_q) == held_bursts)
  `ILO_ASSERT(wr_visit_one_line, !(w_fire && !visit_end) || next_line == beat_line)
  `ILO_ASSERT(wr_visit_ends_line, !(w_fire && visit_end && !last_beat) || next_line != beat_line)

endmodule
