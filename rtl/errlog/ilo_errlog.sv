// Error log of one pseudo-channel: saturating event counters, the first
// corrected, uncorrectable and alert records, the PC's interrupt status and
// the dead-pin register. Events come from the read data path, the retry engine
// and the dead-pin detector, and every event of a cycle is logged whatever the
// source. The register block decodes APB and hands us the word offset within
// our block.
`include "ilo_assert.svh"

module ilo_errlog
  import ilo_pkg::*;
#(
    localparam int unsigned REG_W = 5
) (
    input logic clk_i,
    input logic rst_ni,

    // Event sources
    input rd_event_t  rd_event_i,
    // verilator lint_off UNUSEDSIGNAL
    // The line of a write-parity event is counted, not recorded
    input cmd_event_t cmd_event_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic       dead_pin_mark_i,
    input dead_pin_t  dead_pin_i,
    input logic       error_unhandled_i,

    // Scrubber position
    input logic       scrub_pos_valid_i,
    input line_addr_t scrub_pos_i,

    // Register access from the APB block, word offset within the block
    input  logic [     REG_W-1:0] reg_addr_i,
    input  logic                  reg_wr_i,
    input  logic [APB_DATA_W-1:0] reg_wdata_i,
    // verilator lint_off UNUSEDSIGNAL
    // Only the W1C interrupt status takes write-one bits
    input  logic [APB_DATA_W-1:0] reg_wones_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic [APB_DATA_W-1:0] reg_rdata_o,
    output logic                  reg_mapped_o,
    output logic                  reg_writable_o,

    output dead_pin_cfg_t dead_pin_cfg_o,
    output logic          int_pending_o
);

  localparam int unsigned NumCounters = 10;
  localparam int unsigned CountW = 16;
  localparam int unsigned IntW = 12;
  localparam int unsigned ThresholdW = 8;
  localparam logic [ThresholdW-1:0] ThresholdReset = 8'd8;

  // Counter order, also the order of the low interrupt bits
  localparam int unsigned EvCorrected = 0;
  localparam int unsigned EvUncorrectable = 1;
  localparam int unsigned EvLinkRetry = 2;
  localparam int unsigned EvWpeReplay = 3;
  localparam int unsigned EvAlert = 4;
  localparam int unsigned EvLinkExhausted = 5;
  localparam int unsigned EvScrubCorrected = 6;
  localparam int unsigned EvMergeUncorrectable = 7;
  localparam int unsigned EvFatal = 8;
  localparam int unsigned EvWpeExhausted = 9;

  localparam int unsigned LowCounters = 9;

  localparam int unsigned IntUnhandled = 9;
  localparam int unsigned IntWpeExhausted = 10;
  localparam int unsigned IntDeadPin = 11;

  // Word offsets in the block
  typedef logic [REG_W-1:0] reg_t;
  localparam reg_t RegScrubPos = 'h09;
  localparam reg_t RegWpeExhausted = 'h0A;
  localparam reg_t RegFirstCeAddr = 'h0C;
  localparam reg_t RegFirstCeSym0 = 'h0D;
  localparam reg_t RegFirstCeSym1 = 'h0E;
  localparam reg_t RegFirstCeSymc = 'h0F;
  localparam reg_t RegFirstUeAddr = 'h10;
  localparam reg_t RegFirstUeSym0 = 'h11;
  localparam reg_t RegFirstUeSym1 = 'h12;
  localparam reg_t RegFirstUeSymc = 'h13;
  localparam reg_t RegIntStatus = 'h14;
  localparam reg_t RegIntEnable = 'h15;
  localparam reg_t RegDeadPin = 'h16;
  localparam reg_t RegFirstAlert = 'h17;

  // DEAD_PIN fields
  localparam int unsigned DeadPinValidBit = 16;
  localparam int unsigned DeadPinLevelBit = 8;
  localparam int unsigned DeadPinThresholdLsb = 24;

  typedef logic [CountW-1:0] count_t;
  typedef logic [IntW-1:0] int_vec_t;

  // Symbol registers: codeword 0 data, codeword 1 data, both check groups
  function automatic logic [APB_DATA_W-1:0] sym_word(sym_mask_t mask, logic [1:0] part);
    logic [APB_DATA_W-1:0] value;
    value = '0;
    case (part)
      2'd0: value = mask[RS_K-1:0];
      2'd1: value = mask[RS_N+RS_K-1:RS_N];
      default: begin
        value[RS_CHECK-1:0]   = mask[RS_N-1:RS_K];
        value[8+RS_CHECK-1:8] = mask[2*RS_N-1:RS_N+RS_K];
      end
    endcase
    return value;
  endfunction

  function automatic logic [APB_DATA_W-1:0] line_word(logic valid, line_addr_t line);
    return {valid, (APB_DATA_W - 1 - LINE_ADDR_W)'(0), line};
  endfunction

  // Events of this cycle
  logic [NumCounters-1:0] events;

  always_comb begin
    events                       = '0;
    events[EvCorrected]          = rd_event_i.corrected;
    events[EvUncorrectable]      = rd_event_i.uncorrectable;
    events[EvLinkRetry]          = rd_event_i.link_retry;
    events[EvWpeReplay]          = cmd_event_i.wpe_replay;
    events[EvAlert]              = cmd_event_i.alert;
    events[EvLinkExhausted]      = rd_event_i.link_exhausted;
    events[EvScrubCorrected]     = rd_event_i.scrub_corrected;
    events[EvMergeUncorrectable] = rd_event_i.merge_uncorrectable;
    events[EvFatal]              = cmd_event_i.fatal;
    events[EvWpeExhausted]       = cmd_event_i.wpe_exhausted;
  end

  // Register state
  count_t                      count_q       [NumCounters];
  logic                        ce_valid_q;
  line_addr_t                  ce_line_q;
  sym_mask_t                   ce_sym_q;
  logic                        ue_valid_q;
  line_addr_t                  ue_line_q;
  sym_mask_t                   ue_sym_q;
  logic                        alert_valid_q;
  dram_addr_t                  alert_addr_q;
  logic       [           1:0] alert_slot_q;
  int_vec_t                    int_q;
  int_vec_t                    int_en_q;
  logic                        unhandled_q;
  logic       [ThresholdW-1:0] threshold_q;

  // Read mux
  logic       [APB_DATA_W-1:0] alert_word;
  logic       [APB_DATA_W-1:0] dead_pin_word;

  always_comb begin
    alert_word                                     = '0;
    alert_word[ROW_W-1:0]                          = alert_addr_q.row;
    alert_word[16+:COL_W]                          = alert_addr_q.col;
    alert_word[20+:BA_W]                           = alert_addr_q.bank.ba;
    alert_word[22+:BG_W]                           = alert_addr_q.bank.bg;
    alert_word[24+:SID_W]                          = alert_addr_q.bank.sid;
    alert_word[28+:2]                              = alert_slot_q;
    alert_word[APB_DATA_W-1]                       = alert_valid_q;

    dead_pin_word                                  = '0;
    dead_pin_word[PIN_W-1:0]                       = dead_pin_i.pin;
    dead_pin_word[DeadPinLevelBit]                 = dead_pin_i.level;
    dead_pin_word[DeadPinValidBit]                 = dead_pin_i.valid;
    dead_pin_word[DeadPinThresholdLsb+:ThresholdW] = threshold_q;
  end

  always_comb begin
    reg_rdata_o    = '0;
    reg_mapped_o   = 1'b1;
    reg_writable_o = 1'b1;
    if (reg_addr_i < reg_t'(LowCounters)) begin
      reg_rdata_o = APB_DATA_W'(count_q[reg_addr_i[3:0]]);
    end else begin
      case (reg_addr_i)
        RegScrubPos: begin
          reg_rdata_o    = line_word(scrub_pos_valid_i, scrub_pos_i);
          reg_writable_o = 1'b0;
        end
        RegWpeExhausted: reg_rdata_o = APB_DATA_W'(count_q[EvWpeExhausted]);
        RegFirstCeAddr: reg_rdata_o = line_word(ce_valid_q, ce_line_q);
        RegFirstCeSym0, RegFirstCeSym1, RegFirstCeSymc: begin
          reg_rdata_o    = sym_word(ce_sym_q, 2'(reg_addr_i - RegFirstCeSym0));
          reg_writable_o = 1'b0;
        end
        RegFirstUeAddr: reg_rdata_o = line_word(ue_valid_q, ue_line_q);
        RegFirstUeSym0, RegFirstUeSym1, RegFirstUeSymc: begin
          reg_rdata_o    = sym_word(ue_sym_q, 2'(reg_addr_i - RegFirstUeSym0));
          reg_writable_o = 1'b0;
        end
        RegIntStatus: reg_rdata_o = APB_DATA_W'(int_q);
        RegIntEnable: reg_rdata_o = APB_DATA_W'(int_en_q);
        RegDeadPin: reg_rdata_o = dead_pin_word;
        RegFirstAlert: reg_rdata_o = alert_word;
        default: begin
          reg_mapped_o   = 1'b0;
          reg_writable_o = 1'b0;
        end
      endcase
    end
  end

  // Mark written to DEAD_PIN, where a pin that does not exist means no mark.
  // Only a write that changes the mark sets or clears it, so rewriting the
  // present mark (a write of THRESHOLD alone, say) leaves the run going.
  logic      dead_pin_write;
  logic      dead_pin_change;
  pin_t      dead_pin_pin;
  dead_pin_t dead_pin_written;

  assign dead_pin_write = reg_wr_i && reg_addr_i == RegDeadPin;
  assign dead_pin_pin   = reg_wdata_i[PIN_W-1:0];

  always_comb begin
    dead_pin_written = '0;
    if (reg_wdata_i[DeadPinValidBit] && dead_pin_pin < PIN_W'(NUM_PINS)) begin
      dead_pin_written.valid = 1'b1;
      dead_pin_written.pin   = dead_pin_pin;
      dead_pin_written.level = reg_wdata_i[DeadPinLevelBit];
    end
  end

  assign dead_pin_change = dead_pin_write && (dead_pin_written != dead_pin_i);

  // Saturating counters, an event in the clearing cycle counts
  for (genvar e = 0; e < NumCounters; e++) begin : g_count
    logic clear;

    if (e == EvWpeExhausted) begin : g_addr_high
      assign clear = reg_wr_i && reg_addr_i == RegWpeExhausted;
    end else begin : g_addr_low
      assign clear = reg_wr_i && reg_addr_i == reg_t'(e);
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        count_q[e] <= '0;
      end else if (clear) begin
        count_q[e] <= CountW'(events[e]);
      end else if (events[e] && count_q[e] != '1) begin
        count_q[e] <= count_q[e] + 1'b1;
      end
    end
  end

  // First corrected, uncorrectable and alert records, armed again by a write
  logic ce_event;
  logic ue_event;
  logic ce_clear;
  logic ue_clear;
  logic alert_clear;

  assign ce_event    = rd_event_i.corrected || rd_event_i.scrub_corrected;
  assign ue_event    = rd_event_i.uncorrectable || rd_event_i.merge_uncorrectable;
  assign ce_clear    = reg_wr_i && reg_addr_i == RegFirstCeAddr;
  assign ue_clear    = reg_wr_i && reg_addr_i == RegFirstUeAddr;
  assign alert_clear = reg_wr_i && reg_addr_i == RegFirstAlert;

  // The event names the open row of a column command, but the register
  // shows only what the command carries, so only an activate keeps a row
  // and only a column command a column
  dram_addr_t alert_record;

  always_comb begin
    alert_record = cmd_event_i.alert_addr;
    if (32'(cmd_event_i.alert_slot) != SLOT_ACT) alert_record.row = '0;
    if (32'(cmd_event_i.alert_slot) != SLOT_COL) alert_record.col = '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ce_valid_q <= 1'b0;
      ce_line_q  <= '0;
      ce_sym_q   <= '0;
    end else if (ce_event && (!ce_valid_q || ce_clear)) begin
      ce_valid_q <= 1'b1;
      ce_line_q  <= rd_event_i.line;
      ce_sym_q   <= rd_event_i.symbols;
    end else if (ce_clear) begin
      ce_valid_q <= 1'b0;
      ce_line_q  <= '0;
      ce_sym_q   <= '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ue_valid_q <= 1'b0;
      ue_line_q  <= '0;
      ue_sym_q   <= '0;
    end else if (ue_event && (!ue_valid_q || ue_clear)) begin
      ue_valid_q <= 1'b1;
      ue_line_q  <= rd_event_i.line;
      ue_sym_q   <= rd_event_i.symbols;
    end else if (ue_clear) begin
      ue_valid_q <= 1'b0;
      ue_line_q  <= '0;
      ue_sym_q   <= '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alert_valid_q <= 1'b0;
      alert_addr_q  <= '0;
      alert_slot_q  <= '0;
    end else if (cmd_event_i.alert && (!alert_valid_q || alert_clear)) begin
      alert_valid_q <= 1'b1;
      alert_addr_q  <= alert_record;
      alert_slot_q  <= cmd_event_i.alert_slot;
    end else if (alert_clear) begin
      alert_valid_q <= 1'b0;
      alert_addr_q  <= '0;
      alert_slot_q  <= '0;
    end
  end

  // Interrupt status and enables
  int_vec_t int_set;
  int_vec_t int_clear;

  always_comb begin
    int_set                  = '0;
    int_set[EvFatal:0]       = events[EvFatal:0];
    int_set[IntUnhandled]    = error_unhandled_i && !unhandled_q;
    int_set[IntWpeExhausted] = events[EvWpeExhausted];
    int_set[IntDeadPin]      = dead_pin_mark_i;
  end

  assign int_clear = (reg_wr_i && reg_addr_i == RegIntStatus) ? reg_wones_i[IntW-1:0] : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unhandled_q <= 1'b0;
      int_q       <= '0;
      int_en_q    <= '0;
    end else begin
      unhandled_q <= error_unhandled_i;
      int_q       <= (int_q & ~int_clear) | int_set;
      if (reg_wr_i && reg_addr_i == RegIntEnable) begin
        int_en_q <= reg_wdata_i[IntW-1:0];
      end
    end
  end

  assign int_pending_o = |(int_q & int_en_q);

  // Dead-pin threshold
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      threshold_q <= ThresholdReset;
    end else if (dead_pin_write) begin
      threshold_q <= reg_wdata_i[DeadPinThresholdLsb+:ThresholdW];
    end
  end

  // The set and clear go out in the access phase, so the detector sees a
  // write in the same cycle as a run that completes with it and lets the
  // write win. The detector keeps them off the data paths' early mark.
  assign dead_pin_cfg_o.set       = dead_pin_change && dead_pin_written.valid;
  assign dead_pin_cfg_o.clear     = dead_pin_change && !dead_pin_written.valid;
  assign dead_pin_cfg_o.pin       = dead_pin_written.pin;
  assign dead_pin_cfg_o.level     = dead_pin_written.level;
  assign dead_pin_cfg_o.threshold = threshold_q;

  // Writes reach us only when the block has accepted them
  `ILO_ASSERT(errlog_write_mapped, reg_wr_i |-> reg_mapped_o && reg_writable_o)
  `ILO_ASSERT_ONEHOT0(errlog_pin_one_action, {dead_pin_cfg_o.set, dead_pin_cfg_o.clear})
  `ILO_ASSERT(errlog_pin_exists, dead_pin_cfg_o.set |-> dead_pin_cfg_o.pin < PIN_W'(NUM_PINS))
  `ILO_ASSERT(errlog_pin_changes, dead_pin_cfg_o.set |-> dead_pin_written != dead_pin_i)
  `ILO_ASSERT(errlog_clear_needs_mark, dead_pin_cfg_o.clear |-> dead_pin_i.valid)
  `ILO_ASSERT(errlog_ce_kept, ce_valid_q && !ce_clear |=> ce_valid_q && $stable(ce_line_q))
  `ILO_ASSERT(errlog_alert_row_act, alert_slot_q != 2'(SLOT_ACT) |-> alert_addr_q.row == '0)
  `ILO_ASSERT(errlog_alert_col_rdwr, alert_slot_q != 2'(SLOT_COL) |-> alert_addr_q.col == '0)
  `ILO_ASSERT(errlog_ue_kept, ue_valid_q && !ue_clear |=> ue_valid_q && $stable(ue_line_q))
  `ILO_ASSERT_ONEHOT0(errlog_one_read_outcome, {rd_event_i.corrected, rd_event_i.uncorrectable,
                                                rd_event_i.scrub_corrected,
                                                rd_event_i.merge_uncorrectable})
  `ILO_ASSERT_KNOWN(errlog_pending_known, int_pending_o)
  `ILO_COVER(
      errlog_both_sources,
      (rd_event_i.corrected || rd_event_i.link_retry) && (cmd_event_i.alert || cmd_event_i.wpe_replay))
  `ILO_COVER(errlog_counter_saturated, count_q[EvCorrected] == '1)

endmodule
