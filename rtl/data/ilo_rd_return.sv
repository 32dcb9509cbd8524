// Read return path of one pseudo-channel. Every read on the PHY leaves its
// tag in a delay line that lines it up with the captured read data RL plus
// the PHY read delay later, so data is matched to tags by time. The line is
// checked against its beat-group parity and decoded, and the result goes to
// the reorder buffer, the merge path, the scheduler and the error log.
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
    // A read with no data that the stack dropped is replayed by the retry engine
    output rd_tag_t     owed_query_o,
    input  logic        owed_hit_i,
    output rob_wr_t     rob_wr_o,
    output merge_data_t merge_data_o,
    output rd_done_t    rd_done_o,
    output err_event_t  err_event_o
);

  localparam int unsigned RdDelayW = $bits(timing_i.phy_rd_delay);
  localparam int unsigned MaxDelay = (1 << LAT_W) - 1 + (1 << RdDelayW) - 1;
  localparam int unsigned TagStages = MaxDelay + 1;
  localparam int unsigned DelayW = $clog2(TagStages);

  typedef struct packed {
    logic        valid;
    rd_cmd_tag_t tag;
  } tag_slot_t;

  // Tag line
  logic [DelayW-1:0] delay_q;
  tag_slot_t [TagStages-1:0] tag_q;
  logic insert;

  assign insert = col_issue_i.valid && !col_issue_i.write;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) delay_q <= '0;
    else delay_q <= DelayW'(timing_i.rl) + DelayW'(timing_i.phy_rd_delay);
  end

  // A tag enters at the stage of its delay and moves one stage per cycle,
  // so it reaches stage 0 in the cycle its data sits in the capture register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_q <= '0;
    end else begin
      for (int unsigned s = 0; s < TagStages; s++) begin
        if (insert && DelayW'(s) == delay_q) begin
          tag_q[s].valid <= 1'b1;
          tag_q[s].tag   <= col_issue_i.rd;
        end else if (s + 1 < TagStages) begin
          tag_q[s] <= tag_q[s+1];
        end else begin
          tag_q[s] <= '0;
        end
      end
    end
  end

  // Read capture
  logic       cap_valid_q;
  line_data_t cap_data_q;
  check_t     cap_check_q;
  beat_par_t  cap_par_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) cap_valid_q <= 1'b0;
    else cap_valid_q <= phy_rdata_i.valid;
  end

  // Data is zeroed when no beat came, so a missing line decodes as clean
  always_ff @(posedge clk_i) begin
    cap_data_q  <= phy_rdata_i.valid ? phy_rdata_i.data : '0;
    cap_check_q <= phy_rdata_i.valid ? phy_rdata_i.check : '0;
    cap_par_q   <= phy_rdata_i.valid ? phy_rdata_i.par : '0;
  end

  // Link check
  typedef struct packed {
    rd_cmd_tag_t tag;
    logic        missing;
    logic        par_fail;
  } side_t;

  tag_slot_t expected;
  side_t     in_side;
  logic      dropped;

  // A dropped read leaves no trace here, so it is never also a link failure.
  // This relies on the alert being taken by the time its data is due, that is
  // RL plus the PHY read delay at least the alert latency.
  assign owed_query_o     = tag_q[0].tag.entry;
  assign dropped          = tag_q[0].valid && !cap_valid_q && owed_hit_i;
  assign expected.valid   = tag_q[0].valid && !dropped;
  assign expected.tag     = tag_q[0].tag;
  assign in_side.tag      = expected.tag;
  assign in_side.missing  = !cap_valid_q;
  assign in_side.par_fail = cap_valid_q && (beat_parity(cap_data_q, cap_check_q) != cap_par_q);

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
      .valid_i   (expected.valid),
      .data_i    (cap_data_q),
      .check_i   (cap_check_q),
      .side_i    (in_side),
      .valid_o   (dec_valid),
      .data_o    (dec_data),
      .check_o   (dec_check),
      .status_o  (dec_status),
      .sym_mask_o(dec_mask),
      .side_o    (dec_side)
  );

  // Outcome
  logic       link_bad;
  logic       retry;
  logic       poison;
  logic       corrected;
  rd_status_e status;
  logic       to_axi;
  logic       to_merge;
  logic       to_scrub;

  always_comb begin
    link_bad  = dec_side.missing || dec_side.par_fail;
    retry     = link_bad && !dec_side.tag.last_try;
    poison    = dec_side.missing;
    corrected = 1'b0;
    for (int unsigned cw = 0; cw < NUM_CW; cw++) begin
      if (dec_status[cw] == ECC_UNCORRECTABLE) poison = 1'b1;
      if (dec_status[cw] == ECC_CORRECTED) corrected = 1'b1;
    end

    // The last try is never a link failure: missing data there is poison
    if (retry) status = RD_LINK_FAIL;
    else if (poison) status = RD_POISON;
    else if (corrected) status = RD_CORRECTED;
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

  // Error events, aligned with rd_done. The line address is not known here,
  // the channel fills it in from the read entry in rd_done.
  always_comb begin
    err_event_o                     = '0;
    err_event_o.corrected           = (to_axi || to_merge) && (status == RD_CORRECTED);
    err_event_o.scrub_corrected     = to_scrub && (status == RD_CORRECTED);
    err_event_o.uncorrectable       = (to_axi || to_scrub) && (status == RD_POISON);
    err_event_o.merge_uncorrectable = to_merge && (status == RD_POISON);
    err_event_o.link_retry          = dec_valid && retry;
    err_event_o.link_exhausted      = dec_valid && link_bad && dec_side.tag.last_try;
    err_event_o.symbols             = (dec_valid && status == RD_CORRECTED) ? dec_mask : '0;
  end

  // Corrected check bits and the write fields of col_issue are not needed
  // verilator lint_off UNUSEDSIGNAL
  logic unused_inputs;
  assign unused_inputs = ^{dec_check, col_issue_i.wr, col_issue_i.poison, timing_i};
  // verilator lint_on UNUSEDSIGNAL

  // Tags never overtake, and every result goes to exactly one consumer
  `ILO_ASSERT(rd_tag_no_overlap, !insert || delay_q == DelayW'(MaxDelay) || !tag_q[delay_q+1].valid)
  `ILO_ASSERT(rd_delay_in_range, 32'(delay_q) <= MaxDelay)
  `ILO_ASSERT(rd_dest_known,
              !dec_valid || dec_side.tag.dest inside {DEST_AXI, DEST_MERGE, DEST_SCRUB})
  `ILO_ASSERT_ONEHOT0(rd_one_consumer, {to_axi, to_merge, to_scrub})
  `ILO_ASSERT(rd_consumer_or_retry, !dec_valid || retry || to_axi || to_merge || to_scrub)
  `ILO_ASSERT_KNOWN(rd_done_valid_known, rd_done_o.valid)
  `ILO_ASSERT(rd_status_known, !dec_valid || !$isunknown(rd_done_o))
  `ILO_COVER(rd_link_retry, dec_valid && retry)
  `ILO_COVER(rd_last_try_poison, dec_valid && link_bad && dec_side.tag.last_try)
  `ILO_COVER(rd_data_without_tag, cap_valid_q && !tag_q[0].valid)
  `ILO_COVER(rd_dropped_read, dropped)

endmodule
