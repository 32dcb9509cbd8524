// Command events of the retry engine, three cycles after their return on the
// pins. An alert reads the address of its slot from a history of the last 32
// cycles, because activates and precharges have no window row, and a
// write-parity error looks up its write's line one cycle after the mark.
`include "ilo_assert.svh"

module ilo_retry_events
  import ilo_pkg::*;
(
    input  logic           clk_i,
    input  logic           rst_ni,
    input  lat_t           alert_lat_i,
    input  phy_cmd_slots_t slots_i,
    // Open row of the column command's bank
    input  row_t           col_row_i,
    // Alert on the pins and registered
    input  logic           alert_now_i,
    input  phy_alert_t     alert_i,
    input  logic           fatal_now_i,
    input  logic           wpe_mark_i,
    input  logic           wpe_spent_i,
    input  wr_tag_t        wpe_write_i,
    output wr_tag_t        wpe_entry_o,
    input  line_addr_t     wpe_line_i,
    output cmd_event_t     event_o
);

  typedef dram_addr_t [NUM_SLOTS-1:0] slot_addrs_t;
  typedef logic [$clog2(NUM_SLOTS)-1:0] slot_idx_t;

  localparam int unsigned HistDepth = 32;
  localparam int unsigned HistW = $clog2(HistDepth);
  localparam int unsigned HistWordW = $bits(slot_addrs_t);

  // Slot history, written every cycle
  logic        [    HistW-1:0] hist_ptr_q;
  slot_addrs_t                 on_phy;
  slot_addrs_t                 hist_addrs;
  logic        [HistWordW-1:0] hist_word;

  always_comb begin
    on_phy = '0;
    if (slots_i[SLOT_PRE].valid && (slots_i[SLOT_PRE].cmd == CMD_PRE)) begin
      on_phy[SLOT_PRE].bank = slots_i[SLOT_PRE].bank;
    end
    if (slots_i[SLOT_ACT].valid) begin
      on_phy[SLOT_ACT].bank = slots_i[SLOT_ACT].bank;
      on_phy[SLOT_ACT].row  = slots_i[SLOT_ACT].row;
    end
    if (slots_i[SLOT_COL].valid) begin
      on_phy[SLOT_COL].bank = slots_i[SLOT_COL].bank;
      on_phy[SLOT_COL].row  = col_row_i;
      on_phy[SLOT_COL].col  = slots_i[SLOT_COL].col;
    end
    if (slots_i[SLOT_MNT].valid && (slots_i[SLOT_MNT].cmd == CMD_REFPB)) begin
      on_phy[SLOT_MNT].bank = slots_i[SLOT_MNT].bank;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) hist_ptr_q <= '0;
    else hist_ptr_q <= hist_ptr_q + 1'b1;
  end

  ilo_ram_1r1w #(
      .DEPTH(HistDepth),
      .WIDTH(HistWordW)
  ) u_history (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  (1'b1),
      .wr_addr_i(hist_ptr_q),
      .wr_data_i(HistWordW'(on_phy)),
      .rd_en_i  (alert_now_i),
      .rd_addr_i(hist_ptr_q - HistW'(alert_lat_i)),
      .rd_data_o(hist_word)
  );

  assign hist_addrs = slot_addrs_t'(hist_word);

  logic       alert_seen_q;
  slot_idx_t  alert_slot_q;
  dram_addr_t alert_addr_q;
  logic       fatal_seen_q;
  logic       wpe_replay_q;
  logic       wpe_spent_q;
  wr_tag_t    wpe_entry_q;
  cmd_event_t event_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alert_seen_q <= 1'b0;
      alert_slot_q <= '0;
      alert_addr_q <= '0;
      fatal_seen_q <= 1'b0;
      wpe_replay_q <= 1'b0;
      wpe_spent_q  <= 1'b0;
      wpe_entry_q  <= '0;
      event_q      <= '0;
    end else begin
      alert_seen_q          <= alert_i.valid;
      alert_slot_q          <= alert_i.slot;
      alert_addr_q          <= alert_i.valid ? hist_addrs[alert_i.slot] : '0;
      fatal_seen_q          <= fatal_now_i;
      wpe_replay_q          <= wpe_mark_i;
      wpe_spent_q           <= wpe_spent_i;
      wpe_entry_q           <= wpe_write_i;

      event_q               <= '0;
      event_q.alert         <= alert_seen_q;
      event_q.fatal         <= fatal_seen_q;
      event_q.wpe_replay    <= wpe_replay_q;
      event_q.wpe_exhausted <= wpe_spent_q;
      if (alert_seen_q) begin
        event_q.alert_addr <= alert_addr_q;
        event_q.alert_slot <= alert_slot_q;
      end
      if (wpe_replay_q || wpe_spent_q) event_q.line <= wpe_line_i;
    end
  end

  assign wpe_entry_o = wpe_entry_q;
  assign event_o     = event_q;

  `ILO_ASSERT(event_one_wpe, !(wpe_replay_q && wpe_spent_q))
  `ILO_ASSERT_KNOWN(event_alert_known, event_q.alert)

endmodule
