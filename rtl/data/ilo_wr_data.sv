// Write data path of one pseudo-channel: the write buffer, the merge of
// partial lines, and the drain that puts encoded write data on the PHY WL
// cycles after its write command. Drain and merge reads share the buffer's
// one read port. Both go through one delay line of buffer indexes, fed from
// the registered column command, and a merge enters it only in a cycle after
// wr_pick_hold kept the picker from granting a write, so the two never meet
// at the port. Write parity leaves the marked dead pin out, or keeps it in
// once write-parity errors show that the stack checks the pin as driven.
`include "ilo_assert.svh"

module ilo_wr_data
  import ilo_pkg::*;
  import ilo_gf_pkg::*;
#(
    parameter int unsigned MERGE_DEPTH = 32
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        fill_valid_i,
    output logic        fill_ready_o,
    input  wr_tag_t     fill_entry_i,
    input  line_data_t  fill_data_i,
    input  line_strb_t  fill_strb_i,
    input  col_issue_t  col_issue_i,
    input  timing_cfg_t timing_i,
    input  merge_data_t merge_data_i,
    input  dead_pin_t   dead_pin_i,
    input  logic        phy_wpe_i,
    output phy_data_t   phy_wdata_o,
    output merge_done_t merge_done_o,
    output logic        wr_pick_hold_o
);

  // The RAM and the output register take two cycles, so a write on the PHY
  // in cycle T is read from the buffer in cycle T + WL - 2
  localparam int unsigned MinWl = 2;
  localparam int unsigned LineDepth = (1 << LAT_W) - 1 - MinWl;
  localparam int unsigned LineIdxW = $clog2(LineDepth + 1);
  localparam int unsigned MergePtrW = $clog2(MERGE_DEPTH);
  localparam int unsigned MergeCountW = $clog2(MERGE_DEPTH + 1);
  localparam int unsigned WbufAddrW = $clog2(WBUF_DEPTH);

  typedef struct packed {
    logic    valid;
    logic    merge;
    wr_tag_t entry;
    logic    poison;
  } buf_read_t;

  typedef struct packed {
    line_strb_t strb;
    line_data_t data;
  } wbuf_word_t;

  typedef struct packed {
    wr_tag_t entry;
    logic    poison;
    logic    scrub;
    logic    cancel;
  } merge_info_t;

  // Staging pointers wrap by overflow
  if (MERGE_DEPTH != (1 << MergePtrW)) begin : g_depth_check
    $error("MERGE_DEPTH must be a power of two");
  end

  // Read delay, WL - 2
  logic [LineIdxW-1:0] read_delay_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) read_delay_q <= '0;
    else if (timing_i.wl < LAT_W'(MinWl)) read_delay_q <= '0;
    else read_delay_q <= LineIdxW'(timing_i.wl - LAT_W'(MinWl));
  end

  // Merge staging, in arrival order
  logic [MergePtrW-1:0] merge_wr_ptr_q;
  logic [MergePtrW-1:0] merge_ins_ptr_q;
  logic [MergePtrW-1:0] merge_rd_ptr_q;
  logic [MergeCountW-1:0] merge_count_q;
  logic [MergeCountW-1:0] merge_pending_q;
  merge_info_t [MERGE_DEPTH-1:0] merge_info_q;

  logic col_write;
  logic merge_arrive;
  logic merge_insert;
  logic merge_read;
  logic hold_q;

  // Pending count of one or more than one, registered so that the hold
  // reaches the picker a few gates after col_issue
  logic [MergeCountW-1:0] merge_pending_d;
  logic pending_one_q;
  logic pending_many_q;

  // A merge takes the slot of a cycle whose grant was held. A replayed write
  // does not go through the picker and may still take that slot, and the
  // merge then waits for the next held cycle.
  assign col_write = col_issue_i.valid && col_issue_i.write;
  assign merge_arrive = merge_data_i.valid;
  assign merge_insert = hold_q && !col_write;
  assign wr_pick_hold_o = pending_many_q || (pending_one_q && !merge_insert);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) hold_q <= 1'b0;
    else hold_q <= wr_pick_hold_o;
  end

  // Index delay line
  buf_read_t new_read;
  buf_read_t now_read;
  buf_read_t [LineDepth-1:0] line_q;

  always_comb begin
    new_read = '0;
    if (col_write) begin
      new_read.valid  = 1'b1;
      new_read.entry  = col_issue_i.wr;
      new_read.poison = col_issue_i.poison;
    end else if (merge_insert) begin
      new_read.valid = 1'b1;
      new_read.merge = 1'b1;
      new_read.entry = merge_info_q[merge_ins_ptr_q].entry;
    end
    now_read = (read_delay_q == '0) ? new_read : line_q[0];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_q <= '0;
    end else begin
      for (int unsigned s = 0; s < LineDepth; s++) begin
        if (new_read.valid && LineIdxW'(s + 1) == read_delay_q) line_q[s] <= new_read;
        else if (s + 1 < LineDepth) line_q[s] <= line_q[s+1];
        else line_q[s] <= '0;
      end
    end
  end

  assign merge_read = now_read.valid && now_read.merge;
  assign merge_pending_d = merge_pending_q + MergeCountW'(merge_arrive) - MergeCountW'(merge_insert);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      merge_wr_ptr_q  <= '0;
      merge_ins_ptr_q <= '0;
      merge_rd_ptr_q  <= '0;
      merge_count_q   <= '0;
      merge_pending_q <= '0;
      pending_one_q   <= 1'b0;
      pending_many_q  <= 1'b0;
    end else begin
      if (merge_arrive) merge_wr_ptr_q <= merge_wr_ptr_q + 1'b1;
      if (merge_insert) merge_ins_ptr_q <= merge_ins_ptr_q + 1'b1;
      if (merge_read) merge_rd_ptr_q <= merge_rd_ptr_q + 1'b1;
      merge_count_q   <= merge_count_q + MergeCountW'(merge_arrive) - MergeCountW'(merge_read);
      merge_pending_q <= merge_pending_d;
      pending_one_q   <= (merge_pending_d == MergeCountW'(1'b1));
      pending_many_q  <= (merge_pending_d > MergeCountW'(1'b1));
    end
  end

  // A scrub is written back only when its read was corrected
  logic merge_cancel;

  assign merge_cancel = merge_data_i.scrub && (merge_data_i.poison || !merge_data_i.corrected);

  always_ff @(posedge clk_i) begin
    if (merge_arrive) begin
      merge_info_q[merge_wr_ptr_q] <= '{
          entry: merge_data_i.entry,
          poison: merge_data_i.poison,
          scrub: merge_data_i.scrub,
          cancel: merge_cancel
      };
    end
  end

  line_data_t merge_old;

  ilo_ram_1r1w #(
      .DEPTH(MERGE_DEPTH),
      .WIDTH($bits(line_data_t))
  ) u_merge_ram (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  (merge_arrive),
      .wr_addr_i(merge_wr_ptr_q),
      .wr_data_i(merge_data_i.data),
      .rd_en_i  (merge_read),
      .rd_addr_i(merge_rd_ptr_q),
      .rd_data_o(merge_old)
  );

  // Buffer read, one cycle
  buf_read_t read_q;
  logic      read_poison_q;
  logic      read_scrub_q;
  logic      read_cancel_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) read_q <= '0;
    else read_q <= now_read;
  end

  always_ff @(posedge clk_i) begin
    if (merge_read) begin
      read_poison_q <= merge_info_q[merge_rd_ptr_q].poison;
      read_scrub_q  <= merge_info_q[merge_rd_ptr_q].scrub;
      read_cancel_q <= merge_info_q[merge_rd_ptr_q].cancel;
    end
  end

  // Write port: fill, or the merged line the cycle after its read
  wbuf_word_t buf_rdata;
  wbuf_word_t buf_wdata;
  wr_tag_t    buf_waddr;
  logic       buf_wen;
  logic       fill_fire;
  logic       merge_back;
  logic       write_back;

  assign merge_back = read_q.valid && read_q.merge;
  assign write_back = merge_back && !read_cancel_q;
  assign fill_fire  = fill_valid_i && fill_ready_o;

  always_comb begin
    buf_wen   = fill_fire || write_back;
    buf_waddr = fill_entry_i;
    buf_wdata = '{strb: fill_strb_i, data: fill_data_i};
    if (write_back) begin
      buf_waddr = read_q.entry;
      buf_wdata.strb = '1;
      for (int unsigned b = 0; b < LINE_BYTES; b++) begin
        buf_wdata.data[8*b+:8] = (buf_rdata.strb[b] && !read_scrub_q) ?
            buf_rdata.data[8*b+:8] : merge_old[8*b+:8];
      end
    end
  end

  // Fill is refused exactly in the write-back cycle
  logic fill_ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) fill_ready_q <= 1'b0;
    else fill_ready_q <= !(merge_read && !merge_info_q[merge_rd_ptr_q].cancel);
  end

  assign fill_ready_o = fill_ready_q;

  ilo_ram_1r1w #(
      .DEPTH(WBUF_DEPTH),
      .WIDTH($bits(wbuf_word_t))
  ) u_wbuf (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  (buf_wen),
      .wr_addr_i(WbufAddrW'(buf_waddr)),
      .wr_data_i(buf_wdata),
      .rd_en_i  (now_read.valid),
      .rd_addr_i(WbufAddrW'(now_read.entry)),
      .rd_data_o(buf_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      merge_done_o <= '0;
    end else begin
      merge_done_o.valid  <= merge_back;
      merge_done_o.entry  <= read_q.entry;
      merge_done_o.poison <= write_back && read_poison_q;
      merge_done_o.cancel <= merge_back && read_cancel_q;
    end
  end

  // Parity leaves out the marked pin, whose four bits per beat group reach
  // the stack at one level and so add nothing to its parity. A pin stuck
  // inside the stack is marked the same way, but there the stack checks the
  // bits we drive, so parity must keep the pin. The two choices differ only
  // for a word whose marked pin has odd parity in some beat group, and such
  // a word failing write parity under the current choice tells us to switch.
  // The pin masks are registered here to keep their fan-out off the parity
  // path.
  localparam int unsigned WpeHist = 1 << LAT_W;
  localparam int unsigned WpeTapW = LAT_W;

  // A word is judged only under the mark it was sent with, which the
  // generation bit tells apart
  typedef struct packed {
    logic odd;
    logic full;
    logic generation;
  } sent_t;

  dead_pin_t           mark_seen_q;
  logic                full_parity_q;
  logic                full_parity_d;
  logic [NUM_PINS-1:0] pin_keep_q;
  logic [NUM_PINS-1:0] pin_hot_q;
  logic                full_used_q;
  logic                generation_q;
  logic                generation_d;
  logic                generation_used_q;
  logic                wpe_tap_ok_q;
  logic [ WpeTapW-1:0] wpe_tap_q;
  sent_t [WpeHist-1:0] sent_q;
  sent_t               blamed;
  logic                mark_changed;
  logic                switch_parity;

  // The word blamed by a write-parity error went out WPE_LAT - WL cycles ago
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wpe_tap_ok_q <= 1'b0;
      wpe_tap_q    <= '0;
    end else begin
      wpe_tap_ok_q <= timing_i.wpe_lat > timing_i.wl;
      wpe_tap_q    <= WpeTapW'(timing_i.wpe_lat - timing_i.wl - 1'b1);
    end
  end

  assign blamed        = sent_q[wpe_tap_q];
  assign mark_changed  = dead_pin_i != mark_seen_q;
  assign switch_parity = phy_wpe_i && wpe_tap_ok_q && blamed.odd &&
      (blamed.full == full_parity_q) && (blamed.generation == generation_q);

  always_comb begin
    full_parity_d = full_parity_q;
    generation_d  = generation_q;
    if (mark_changed) begin
      full_parity_d = 1'b0;
      generation_d  = !generation_q;
    end else if (switch_parity) begin
      full_parity_d = !full_parity_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mark_seen_q       <= '0;
      full_parity_q     <= 1'b0;
      generation_q      <= 1'b0;
      pin_keep_q        <= '1;
      pin_hot_q         <= '0;
      full_used_q       <= 1'b0;
      generation_used_q <= 1'b0;
    end else begin
      mark_seen_q       <= dead_pin_i;
      full_parity_q     <= full_parity_d;
      generation_q      <= generation_d;
      full_used_q       <= full_parity_d;
      generation_used_q <= generation_d;
      for (int unsigned p = 0; p < NUM_PINS; p++) begin
        pin_hot_q[p]  <= dead_pin_i.valid && dead_pin_i.pin == pin_t'(p);
        pin_keep_q[p] <= !(dead_pin_i.valid && dead_pin_i.pin == pin_t'(p) && !full_parity_d);
      end
    end
  end

  // Encode, poison and parity in the RAM output cycle
  check_t     enc_check;
  check_t     out_check;
  line_data_t keep_data;
  check_t     keep_check;

  ilo_rs_enc u_enc (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .data_i (buf_rdata.data),
      .check_o(enc_check)
  );

  assign out_check = read_q.poison ? (enc_check ^ POISON_CHECK) : enc_check;

  // Beat groups in which the marked pin carries odd parity
  logic [BEAT_GROUPS-1:0] hot_odd;

  always_comb begin
    hot_odd = '0;
    for (int unsigned g = 0; g < BEAT_GROUPS; g++) begin
      for (int unsigned p = 0; p < NUM_PINS; p++) begin
        symbol_t sym;
        sym = rs_symbol(buf_rdata.data, out_check, g / 2, p);
        hot_odd[g] = hot_odd[g] ^ (pin_hot_q[p] && (^sym[4*(g%2)+:4]));
      end
    end
  end

  always_comb begin
    for (int unsigned b = 0; b < LINE_BYTES; b++) begin
      keep_data[8*b+:8] = pin_keep_q[b%RS_K] ? buf_rdata.data[8*b+:8] : '0;
    end
    for (int unsigned cw = 0; cw < NUM_CW; cw++) begin
      for (int unsigned j = 0; j < RS_CHECK; j++) begin
        keep_check[8*(RS_CHECK*cw+j)+:8] =
            pin_keep_q[RS_K+j] ? out_check[8*(RS_CHECK*cw+j)+:8] : '0;
      end
    end
  end

  logic       out_valid;
  logic       out_valid_q;
  logic       out_odd_q;
  logic       out_full_q;
  logic       out_generation_q;
  line_data_t out_data_q;
  check_t     out_check_q;
  beat_par_t  out_par_q;

  assign out_valid = read_q.valid && !read_q.merge;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_odd_q   <= 1'b0;
      out_full_q  <= 1'b0;
      out_generation_q <= 1'b0;
      sent_q      <= '0;
    end else begin
      out_valid_q <= out_valid;
      out_odd_q   <= out_valid && (hot_odd != '0);
      out_full_q  <= full_used_q;
      out_generation_q <= generation_used_q;
      for (int unsigned i = WpeHist - 1; i > 0; i--) sent_q[i] <= sent_q[i-1];
      sent_q[0] <= '{odd: out_odd_q, full: out_full_q, generation: out_generation_q};
    end
  end

  // Data bits are held at zero between writes to keep the pins quiet
  always_ff @(posedge clk_i) begin
    out_data_q  <= out_valid ? buf_rdata.data : '0;
    out_check_q <= out_valid ? out_check : '0;
    out_par_q   <= out_valid ? beat_parity(keep_data, keep_check) : '0;
  end

  assign phy_wdata_o = '{
          valid: out_valid_q,
          data: out_data_q,
          check: out_check_q,
          par: out_par_q
      };

  // The read tag and most timing fields are not needed, and the stuck level
  // drops out of the parity
  // verilator lint_off UNUSEDSIGNAL
  logic unused_inputs;
  assign unused_inputs = ^{col_issue_i.rd, timing_i, dead_pin_i.level};
  // verilator lint_on UNUSEDSIGNAL

  `ILO_ASSERT(wr_merge_no_overflow, merge_count_q <= MergeCountW'(MERGE_DEPTH))
  `ILO_ASSERT(wr_merge_room, !merge_arrive || merge_count_q != MergeCountW'(MERGE_DEPTH))
  `ILO_ASSERT(wr_merge_pending_range, merge_pending_q <= merge_count_q)
  `ILO_ASSERT(wr_wl_legal, !col_write || timing_i.wl >= LAT_W'(MinWl))
  `ILO_ASSERT(
      wr_line_no_overlap,
      !new_read.valid || read_delay_q == '0 || 32'(read_delay_q) == LineDepth || !line_q[read_delay_q].valid)
  `ILO_ASSERT(wr_no_fill_on_write_back, !(fill_fire && write_back))
  `ILO_ASSERT(wr_insert_has_pending, !hold_q || merge_pending_q != '0)
  `ILO_ASSERT(
      wr_pending_flags,
      pending_one_q == (merge_pending_q == MergeCountW'(1'b1)) && pending_many_q == (merge_pending_q > MergeCountW'(1'b1)))
  `ILO_ASSERT(wr_cancel_only_scrub, !merge_done_o.cancel || merge_done_o.valid)
  `ILO_ASSERT(wr_cancel_not_poison, !(merge_done_o.cancel && merge_done_o.poison))
  `ILO_ASSERT(wr_dead_pin_range, !dead_pin_i.valid || 32'(dead_pin_i.pin) < NUM_PINS)
  `ILO_ASSERT(wr_full_parity_needs_mark, !full_parity_q || mark_seen_q.valid)
  `ILO_ASSERT(wr_odd_needs_mark, !out_odd_q || out_valid_q)
  `ILO_COVER(wr_parity_switched_on, switch_parity && !full_parity_q)
  `ILO_COVER(wr_parity_switched_back, switch_parity && full_parity_q)
  `ILO_ASSERT_KNOWN(wr_hold_known, wr_pick_hold_o)
  `ILO_ASSERT_KNOWN(wr_fill_ready_known, fill_ready_o)
  `ILO_ASSERT_KNOWN(wr_phy_valid_known, phy_wdata_o.valid)
  `ILO_ASSERT(wr_merge_done_known, !merge_done_o.valid || !$isunknown(merge_done_o))
  `ILO_ASSERT(wr_fill_known, !fill_valid_i || !$isunknown({fill_entry_i, fill_strb_i}))
  `ILO_COVER(wr_merge_behind_write, merge_pending_q != '0 && col_write)

`ifndef SYNTHESIS
  // Write data goes out exactly WL cycles after its command is on the PHY
  int unsigned cycle_q;
  int unsigned due_q       [$];
  logic        due_present;
  int unsigned due_cycle;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle_q <= 0;
      due_q.delete();
    end else begin
      cycle_q <= cycle_q + 1;
      if (phy_wdata_o.valid && due_q.size() != 0) void'(due_q.pop_front());
      if (col_issue_i.valid && col_issue_i.write) due_q.push_back(cycle_q + 32'(timing_i.wl));
    end
  end

  always_comb begin
    due_present = (due_q.size() != 0);
    due_cycle   = due_present ? due_q[0] : 0;
  end

  `ILO_ASSERT(wr_data_on_time, !phy_wdata_o.valid || (due_present && due_cycle == cycle_q))
  `ILO_ASSERT(wr_data_not_late, !due_present || due_cycle >= cycle_q)
`endif

endmodule
