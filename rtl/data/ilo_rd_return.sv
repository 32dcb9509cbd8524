// Read return path of one pseudo-channel. Every read on the PHY leaves its
// tag in a delay line that brings it to the read's decision point, the later
// of its data cycle and its alert horizon, and the captured data is delayed
// to the same cycle, so data is matched to tags by time. A missing beat is
// then either a read the stack dropped (the retry engine replays it) or a
// link failure. The line is checked against its beat-group parity, decoded,
// and the result goes to the reorder buffer, the merge path, the scheduler,
// the error log and the dead-pin detector.
`include "ilo_assert.svh"

module ilo_rd_return
  import ilo_pkg::*;
  import ilo_gf_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    input  col_issue_t  col_issue_i,
    input  timing_cfg_t timing_i,
    input  phy_data_t   phy_rdata_i,
    input  dead_pin_t   dead_pin_i,
    // Was this read dropped by the stack: asked one cycle ahead, answer registered
    output rd_tag_t     owed_query_o,
    input  logic        owed_hit_i,
    output rob_wr_t     rob_wr_o,
    output merge_data_t merge_data_o,
    output rd_done_t    rd_done_o,
    // Line of the read in rd_done, from the scheduler
    input  line_addr_t  rd_done_line_i,
    output rd_event_t   rd_event_o,
    output pin_obs_t    pin_obs_o
);

  localparam int unsigned RdDelayW = $bits(timing_i.phy_rd_delay);
  localparam int unsigned MaxLat = (1 << LAT_W) - 1;
  localparam int unsigned MaxDataDue = MaxLat + (1 << RdDelayW) - 1;
  localparam int unsigned MaxAlertDue = MaxLat + 1;
  localparam int unsigned MaxDecision = (MaxDataDue > MaxAlertDue) ? MaxDataDue : MaxAlertDue;
  localparam int unsigned TagStages = MaxDecision + 1;
  localparam int unsigned DelayW = $clog2(TagStages);
  localparam int unsigned HoldDepth = 32;
  localparam int unsigned HoldW = $clog2(HoldDepth);
  localparam int unsigned WordW = $bits(line_data_t) + $bits(check_t) + $bits(beat_par_t);

  typedef struct packed {
    logic        valid;
    logic        superseded;
    rd_cmd_tag_t tag;
  } tag_slot_t;

  typedef struct packed {
    line_data_t data;
    check_t     check;
    beat_par_t  par;
  } word_t;

  // Decision point and hold time. The tag of a read on the PHY in cycle C
  // is decided in C + decision + 1, where decision is the later of the data
  // cycle (rl + phy_rd_delay) and the cycle after the alert (alert_lat + 1).
  // The data is held back by the difference.
  logic [DelayW-1:0] data_due;
  logic [DelayW-1:0] alert_due;
  logic [DelayW-1:0] decision_q;
  logic [ HoldW-1:0] hold_q;

  assign data_due  = DelayW'(timing_i.rl) + DelayW'(timing_i.phy_rd_delay);
  assign alert_due = DelayW'(timing_i.alert_lat) + 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decision_q <= '0;
      hold_q     <= '0;
    end else begin
      decision_q <= (alert_due > data_due) ? alert_due : data_due;
      hold_q     <= (alert_due > data_due) ? HoldW'(alert_due - data_due) : '0;
    end
  end

  // Tag line
  tag_slot_t [TagStages-1:0] tag_q;
  logic                      insert;

  assign insert = col_issue_i.valid && !col_issue_i.write;

  // A tag enters at the stage of its decision point and moves one stage per
  // cycle. A read entry issued again while its old tag is in the line can
  // only be the replay of a dropped read, so the old tag is marked.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_q <= '0;
    end else begin
      for (int unsigned s = 0; s < TagStages; s++) begin
        if (insert && DelayW'(s) == decision_q) begin
          tag_q[s].valid      <= 1'b1;
          tag_q[s].superseded <= 1'b0;
          tag_q[s].tag        <= col_issue_i.rd;
        end else if (s + 1 < TagStages) begin
          tag_q[s] <= tag_q[s+1];
          if (insert && tag_q[s+1].valid && (tag_q[s+1].tag.entry == col_issue_i.rd.entry)) begin
            tag_q[s].superseded <= 1'b1;
          end
        end else begin
          tag_q[s] <= '0;
        end
      end
    end
  end

  // Read capture, zeroed when no beat came so that a missing line decodes clean
  word_t arrived;
  logic  cap_valid_q;
  word_t cap_word_q;

  assign arrived.data  = phy_rdata_i.valid ? phy_rdata_i.data : '0;
  assign arrived.check = phy_rdata_i.valid ? phy_rdata_i.check : '0;
  assign arrived.par   = phy_rdata_i.valid ? phy_rdata_i.par : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) cap_valid_q <= 1'b0;
    else cap_valid_q <= phy_rdata_i.valid;
  end

  always_ff @(posedge clk_i) begin
    cap_word_q <= arrived;
  end

  // Hold RAM, used when the alert horizon is later than the data. Every
  // cycle is written and read back hold cycles later, and the RAM's read
  // register stands in for the capture register.
  logic  [    HoldW-1:0] hold_wr_ptr_q;
  logic  [    HoldW-1:0] hold_rd_ptr;
  logic                  hold_on;
  logic  [HoldDepth-1:0] hold_valid_q;
  logic                  held_valid_q;
  word_t                 held_word;

  assign hold_on     = (hold_q != '0);
  assign hold_rd_ptr = hold_wr_ptr_q - hold_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_wr_ptr_q <= '0;
      hold_valid_q  <= '0;
      held_valid_q  <= 1'b0;
    end else begin
      hold_wr_ptr_q               <= hold_wr_ptr_q + 1'b1;
      hold_valid_q[hold_wr_ptr_q] <= phy_rdata_i.valid;
      held_valid_q                <= hold_on && hold_valid_q[hold_rd_ptr];
    end
  end

  ilo_ram_1r1w #(
      .DEPTH(HoldDepth),
      .WIDTH(WordW)
  ) u_hold (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  (hold_on),
      .wr_addr_i(hold_wr_ptr_q),
      .wr_data_i(arrived),
      .rd_en_i  (hold_on),
      .rd_addr_i(hold_rd_ptr),
      .rd_data_o(held_word)
  );

  logic  in_valid;
  word_t in_word;

  assign in_valid = hold_on ? held_valid_q : cap_valid_q;
  assign in_word  = hold_on ? held_word : cap_word_q;

  // Decision. A missing read the stack dropped leaves no result, because the
  // retry engine replays it; any other missing read is a link failure.
  typedef struct packed {
    rd_cmd_tag_t         tag;
    logic                missing;
    logic                par_fail;
    logic [NUM_PINS-1:0] pin_low;
    logic [NUM_PINS-1:0] pin_high;
  } side_t;

  logic  dropped;
  logic  expected;
  side_t in_side;

  assign owed_query_o = tag_q[1].tag.entry;
  assign dropped      = tag_q[0].valid && !in_valid && (owed_hit_i || tag_q[0].superseded);
  assign expected     = tag_q[0].valid && !dropped;

  always_comb begin
    in_side.tag      = tag_q[0].tag;
    in_side.missing  = !in_valid;
    in_side.par_fail = in_valid && (beat_parity(in_word.data, in_word.check) != in_word.par);

    // Pins read as one level on all 16 beats
    for (int unsigned p = 0; p < NUM_PINS; p++) begin
      symbol_t low_sym;
      symbol_t high_sym;
      low_sym             = rs_symbol(in_word.data, in_word.check, 0, p);
      high_sym            = rs_symbol(in_word.data, in_word.check, 1, p);
      in_side.pin_low[p]  = (low_sym == 8'h00) && (high_sym == 8'h00);
      in_side.pin_high[p] = (low_sym == 8'hFF) && (high_sym == 8'hFF);
    end
  end

  // Decode
  logic         dec_valid;
  line_data_t   dec_data;
  check_t       dec_check;
  line_status_t dec_status;
  sym_mask_t    dec_mask;
  side_t        dec_side;

  ilo_rs_dec #(
      .SIDE_W($bits(side_t))
  ) u_dec (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .valid_i   (expected),
      .data_i    (in_word.data),
      .check_i   (in_word.check),
      .side_i    (in_side),
      .valid_o   (dec_valid),
      .data_o    (dec_data),
      .check_o   (dec_check),
      .status_o  (dec_status),
      .sym_mask_o(dec_mask),
      .side_o    (dec_side)
  );

  // Corrected symbols by pin, and the marked pin. The mark arrives late in
  // the cycle from the dead-pin detector, so we compare its pin number with
  // the one corrected pin rather than decoding it into a pin mask.
  logic [NUM_PINS-1:0] pins_fixed;
  logic                any_fixed;
  logic                any_bad;
  logic                no_pin;
  logic                single_pin;
  logic                only_dead;
  logic                one_pin;
  pin_t                fixed_pin;

  always_comb begin
    pins_fixed = dec_mask[NUM_PINS-1:0] | dec_mask[2*NUM_PINS-1:NUM_PINS];
    any_fixed  = 1'b0;
    any_bad    = 1'b0;
    for (int unsigned cw = 0; cw < NUM_CW; cw++) begin
      if (dec_status[cw] == ECC_UNCORRECTABLE) any_bad = 1'b1;
      if (dec_status[cw] == ECC_CORRECTED) any_fixed = 1'b1;
    end
    no_pin     = (pins_fixed == '0);
    single_pin = ((pins_fixed & (pins_fixed - 1'b1)) == '0);
    one_pin    = any_fixed && !any_bad && single_pin;
    fixed_pin  = '0;
    for (int unsigned p = 0; p < NUM_PINS; p++) begin
      if (pins_fixed[p]) fixed_pin = pin_t'(p);
    end
    only_dead = any_fixed && !any_bad &&
                (no_pin || (single_pin && dead_pin_i.valid && (dead_pin_i.pin == fixed_pin)));
  end

  // Outcome
  logic       accepted;
  logic       link_bad;
  logic       retry;
  logic       poison;
  rd_status_e status;
  logic       to_axi;
  logic       to_merge;
  logic       to_scrub;

  always_comb begin
    // A parity failure that only the marked pin explains is taken as is
    accepted = dec_side.par_fail && !dec_side.missing && only_dead;
    link_bad = dec_side.missing || (dec_side.par_fail && !accepted);
    retry    = link_bad && !dec_side.tag.last_try;
    poison   = dec_side.missing || any_bad;

    // The last try is never a link failure: missing data there is poison
    if (retry) status = RD_LINK_FAIL;
    else if (poison) status = RD_POISON;
    else if (any_fixed) status = RD_CORRECTED;
    else status = RD_CLEAN;

    to_axi   = dec_valid && !retry && (dec_side.tag.dest == DEST_AXI);
    to_merge = dec_valid && !retry && (dec_side.tag.dest == DEST_MERGE);
    to_scrub = dec_valid && !retry && (dec_side.tag.dest == DEST_SCRUB);
  end

  assign rd_done_o.valid        = dec_valid;
  assign rd_done_o.entry        = dec_side.tag.entry;
  assign rd_done_o.status       = status;

  assign rob_wr_o.valid         = to_axi;
  assign rob_wr_o.slot          = dec_side.tag.rob;
  assign rob_wr_o.data          = dec_data;
  assign rob_wr_o.poison        = (status == RD_POISON);

  assign merge_data_o.valid     = to_merge || to_scrub;
  assign merge_data_o.entry     = dec_side.tag.wr_entry;
  assign merge_data_o.data      = dec_data;
  assign merge_data_o.poison    = (status == RD_POISON);
  assign merge_data_o.scrub     = to_scrub;
  assign merge_data_o.corrected = (status == RD_CORRECTED);

  // Events and pin observations, one cycle after the result
  rd_event_t event_d;
  logic      event_any;
  rd_event_t event_q;
  pin_obs_t  obs_q;

  always_comb begin
    event_d = '0;
    event_d.corrected = (to_axi || to_merge) && (status == RD_CORRECTED);
    event_d.scrub_corrected = to_scrub && (status == RD_CORRECTED);
    event_d.uncorrectable = (to_axi || to_scrub) && (status == RD_POISON);
    event_d.merge_uncorrectable = to_merge && (status == RD_POISON);
    event_d.link_retry = dec_valid && retry;
    event_d.link_exhausted = dec_valid && link_bad && dec_side.tag.last_try;
    event_any = event_d.corrected || event_d.scrub_corrected || event_d.uncorrectable ||
                event_d.merge_uncorrectable || event_d.link_retry || event_d.link_exhausted;
    if (event_any) event_d.line = rd_done_line_i;
    if (event_d.corrected || event_d.scrub_corrected) event_d.symbols = dec_mask;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_q <= '0;
      obs_q   <= '0;
    end else begin
      event_q     <= event_d;

      obs_q       <= '0;
      obs_q.valid <= dec_valid && !dec_side.missing;
      if (dec_valid && !dec_side.missing && one_pin) begin
        obs_q.single_pin  <= 1'b1;
        obs_q.pin         <= fixed_pin;
        obs_q.level_valid <= dec_side.pin_low[fixed_pin] || dec_side.pin_high[fixed_pin];
        obs_q.level       <= dec_side.pin_high[fixed_pin];
      end
    end
  end

  assign rd_event_o = event_q;
  assign pin_obs_o  = obs_q;

  // Corrected check bits and the write fields of col_issue are not needed
  // verilator lint_off UNUSEDSIGNAL
  logic unused_inputs;
  assign unused_inputs = ^{dec_check, col_issue_i.wr, col_issue_i.poison, timing_i, dead_pin_i.level};
  // verilator lint_on UNUSEDSIGNAL

  // Tags never overtake, and every result goes to exactly one consumer
  `ILO_ASSERT(rd_tag_no_overlap,
              !insert || decision_q == DelayW'(MaxDecision) || !tag_q[decision_q+1].valid)
  `ILO_ASSERT(rd_decision_in_range, 32'(decision_q) <= MaxDecision && (!insert || decision_q >= 2))
  `ILO_ASSERT(rd_hold_in_range, 32'(hold_q) < HoldDepth)
  `ILO_ASSERT(rd_dest_known,
              !dec_valid || dec_side.tag.dest inside {DEST_AXI, DEST_MERGE, DEST_SCRUB})
  `ILO_ASSERT_ONEHOT0(rd_one_consumer, {to_axi, to_merge, to_scrub})
  `ILO_ASSERT(rd_consumer_or_retry, !dec_valid || retry || to_axi || to_merge || to_scrub)
  `ILO_ASSERT(rd_accept_needs_mark, !(dec_valid && accepted) || dead_pin_i.valid)
  `ILO_ASSERT(rd_superseded_missing, !(tag_q[0].valid && tag_q[0].superseded && in_valid))
  `ILO_ASSERT_KNOWN(rd_done_valid_known, rd_done_o.valid)
  `ILO_ASSERT(rd_status_known, !dec_valid || !$isunknown(rd_done_o))
  `ILO_COVER(rd_link_retry, dec_valid && retry)
  `ILO_COVER(rd_last_try_poison, dec_valid && link_bad && dec_side.tag.last_try)
  `ILO_COVER(rd_data_without_tag, in_valid && !tag_q[0].valid)
  `ILO_COVER(rd_dropped_read, dropped)
  `ILO_COVER(rd_dropped_after_replay, dropped && tag_q[0].superseded && !owed_hit_i)
  `ILO_COVER(rd_held, hold_on && expected)
  `ILO_COVER(rd_dead_pin_accept, dec_valid && accepted)

endmodule
