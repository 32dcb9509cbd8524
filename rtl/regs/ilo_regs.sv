// APB register block. It holds the control, timing and mode-register state
// that the channels and the sequencer run from, reports their status, and
// counts and captures the error events of each pseudo-channel. Every access
// completes in its access phase. Timing, latency and mode-register state only
// changes while the block is quiesced, so read latency never moves under a read.
`include "ilo_assert.svh"

module ilo_regs
  import ilo_pkg::*;
#(
    parameter  int unsigned NUM_PC           = 2,
    parameter  int unsigned NUM_SID          = 4,
    parameter  int unsigned WR_ENTRIES       = 48,
    localparam int unsigned SETTLE_W         = 16,
    localparam int unsigned SCRUB_INTERVAL_W = 24,
    localparam int unsigned RD_DELAY_W       = 3
) (
    input logic clk_i,
    input logic rst_ni,

    // APB4 slave, pprot is not checked
    /* verilator lint_off UNUSEDSIGNAL */
    input  apb_req_t apb_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output apb_rsp_t apb_o,

    // Configuration to the channels
    output timing_cfg_t                        timing_o,
    output sched_cfg_t                         sched_cfg_o,
    output mr_table_t                          mr_table_o,
    output logic                               scrub_enable_o,
    output logic        [SCRUB_INTERVAL_W-1:0] scrub_interval_o,

    // Channel status and error events
    input chan_status_t [NUM_PC-1:0] chan_status_i,
    input logic         [NUM_PC-1:0] error_unhandled_i,
    input err_event_t   [NUM_PC-1:0] err_event_i,
    input line_addr_t   [NUM_PC-1:0] scrub_line_i,

    // Sequencer requests and status
    output logic                      mrw_req_o,
    output mr_addr_t                  mrw_addr_o,
    output mr_data_t                  mrw_data_o,
    output logic     [    NUM_PC-1:0] mrw_pc_mask_o,
    output logic                      train_req_o,
    output logic     [  SETTLE_W-1:0] settle_cycles_o,
    input  logic                      init_done_i,
    input  logic                      seq_busy_i,
    input  logic                      train_busy_i,
    input  logic                      mrw_done_i,
    input  logic                      train_done_i,
    input  logic                      train_timeout_i,
    input  logic                      align_fail_i,
    input  logic                      seq_timeout_i,
    input  logic                      rd_delay_valid_i,
    input  logic     [RD_DELAY_W-1:0] rd_delay_i,

    output logic irq_o
);

  localparam int unsigned MAX_PC = 2;
  localparam int unsigned WORD_W = APB_ADDR_W - 2;
  localparam int unsigned NUM_EVENTS = 9;
  localparam int unsigned EVENT_W = $clog2(NUM_EVENTS);
  localparam int unsigned COUNT_W = 16;
  localparam int unsigned PC_INT_W = NUM_EVENTS + 1;
  localparam int unsigned INT_W = 6;
  localparam int unsigned MR_WORDS = NUM_MR / 4;
  localparam int unsigned MR_WORD_W = $clog2(MR_WORDS);
  localparam int unsigned PC_REG_W = 5;

  // Word offsets of the common registers
  typedef logic [WORD_W-1:0] word_addr_t;
  localparam word_addr_t ADDR_ID = 'h00;
  localparam word_addr_t ADDR_VERSION = 'h01;
  localparam word_addr_t ADDR_CTRL = 'h02;
  localparam word_addr_t ADDR_STATUS = 'h03;
  localparam word_addr_t ADDR_CMD = 'h04;
  localparam word_addr_t ADDR_MRW_ARG = 'h05;
  localparam word_addr_t ADDR_INIT_SETTLE = 'h06;
  localparam word_addr_t ADDR_TIMING0 = 'h08;
  localparam word_addr_t ADDR_TIMING1 = 'h09;
  localparam word_addr_t ADDR_TIMING2 = 'h0A;
  localparam word_addr_t ADDR_TIMING3 = 'h0B;
  localparam word_addr_t ADDR_TIMING4 = 'h0C;
  localparam word_addr_t ADDR_TIMING5 = 'h0D;
  localparam word_addr_t ADDR_LATENCY = 'h0E;
  localparam word_addr_t ADDR_PHY_RD_DELAY = 'h0F;
  localparam word_addr_t ADDR_SCHED0 = 'h10;
  localparam word_addr_t ADDR_SCHED1 = 'h11;
  localparam word_addr_t ADDR_SCHED2 = 'h12;
  localparam word_addr_t ADDR_MR_TABLE0 = 'h14;
  localparam word_addr_t ADDR_SCRUB_CTRL = 'h18;
  localparam word_addr_t ADDR_SCRUB_RATE = 'h19;
  localparam word_addr_t ADDR_INT_STATUS = 'h1C;
  localparam word_addr_t ADDR_INT_ENABLE = 'h1D;

  // Word offsets inside a pseudo-channel block (0x100 + 0x80 * pc)
  typedef logic [PC_REG_W-1:0] pc_reg_t;
  localparam word_addr_t PC_BLOCK_BASE = 'h40;
  localparam pc_reg_t PC_SCRUB_POS = 'h09;
  localparam pc_reg_t PC_FIRST_CE_ADDR = 'h0C;
  localparam pc_reg_t PC_FIRST_CE_SYM0 = 'h0D;
  localparam pc_reg_t PC_FIRST_CE_SYM1 = 'h0E;
  localparam pc_reg_t PC_FIRST_CE_SYMC = 'h0F;
  localparam pc_reg_t PC_FIRST_UE_ADDR = 'h10;
  localparam pc_reg_t PC_FIRST_UE_SYM0 = 'h11;
  localparam pc_reg_t PC_FIRST_UE_SYM1 = 'h12;
  localparam pc_reg_t PC_FIRST_UE_SYMC = 'h13;
  localparam pc_reg_t PC_INT_STATUS = 'h14;
  localparam pc_reg_t PC_INT_ENABLE = 'h15;

  localparam logic [APB_DATA_W-1:0] ID_VALUE = 32'h494C_4F48;
  localparam logic [7:0] VERSION_MAJOR = 8'd1;
  localparam logic [7:0] VERSION_MINOR = 8'd0;
  localparam logic [MAX_PC-1:0] PC_ALL = MAX_PC'((1 << NUM_PC) - 1);

  // Watermark reset values: 32 and 16 of 48 entries, 12 and 6 of 16
  localparam int unsigned WR_HI_RESET = (WR_ENTRIES >= 32) ? WR_ENTRIES - 16 : WR_ENTRIES * 3 / 4;
  localparam int unsigned WR_LO_RESET = WR_HI_RESET / 2;

  // Test timing set
  localparam timing_cfg_t TIMING_RESET = '{
      t_rcd: 8'd6,
      t_rp: 8'd6,
      t_ras: 8'd14,
      t_rc: 8'd20,
      t_rtp: 8'd2,
      t_wr: 8'd10,
      t_ccd_s: 8'd1,
      t_ccd_l: 8'd2,
      t_rrd_s: 8'd2,
      t_rrd_l: 8'd3,
      t_faw: 8'd8,
      t_wtr_s: 8'd5,
      t_wtr_l: 8'd7,
      t_rtw: 8'd6,
      t_rfc_pb: 8'd64,
      t_rfc_ab: 10'd140,
      t_rrefd: 8'd4,
      t_mrd: 8'd6,
      t_refi: 16'd1560,
      rl: 5'd8,
      wl: 5'd3,
      alert_lat: 5'd6,
      wpe_lat: 5'd6,
      phy_rd_delay: 3'd0
  };

  localparam sched_cfg_t SCHED_RESET = '{
      enable: 1'b1,
      ref_mode: REF_PER_BANK,
      ref_enable: 1'b1,
      ref_postpone: 4'd8,
      bank_hash: 1'b0,
      wr_hi_mark: 7'(WR_HI_RESET),
      wr_lo_mark: 7'(WR_LO_RESET),
      rd_age_limit: 10'd256,
      wr_age_limit: 10'd512,
      idle_close: 8'd32,
      drain_limit: 10'd256,
      alert_fatal: 4'd8
  };

  localparam logic [SETTLE_W-1:0] SETTLE_RESET = 16'd256;
  localparam logic [SCRUB_INTERVAL_W-1:0] SCRUB_INTERVAL_RESET = 24'd4096;

  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [NUM_EVENTS-1:0] event_vec_t;
  typedef logic [PC_INT_W-1:0] pc_int_t;

  // Symbol registers: codeword 0 data, codeword 1 data, both check groups
  function automatic logic [APB_DATA_W-1:0] sym_word(sym_mask_t mask, int unsigned part);
    logic [APB_DATA_W-1:0] value;
    value = '0;
    case (part)
      0: value = mask[RS_K-1:0];
      1: value = mask[RS_N+RS_K-1:RS_N];
      default: begin
        value[RS_CHECK-1:0]   = mask[RS_N-1:RS_K];
        value[8+RS_CHECK-1:8] = mask[2*RS_N-1:RS_N+RS_K];
      end
    endcase
    return value;
  endfunction

  // Register state
  logic ready_q;
  timing_cfg_t timing_q;
  sched_cfg_t sched_q;
  mr_table_t mr_table_q;
  mr_addr_t mrw_addr_q;
  mr_data_t mrw_data_q;
  logic [MAX_PC-1:0] mrw_pc_mask_q;
  logic [SETTLE_W-1:0] settle_q;
  logic scrub_enable_q;
  logic [SCRUB_INTERVAL_W-1:0] scrub_interval_q;
  logic cmd_mrw_q;
  logic cmd_train_q;
  logic train_timeout_q;
  logic align_fail_q;
  logic seq_timeout_q;
  logic init_done_q;
  logic [INT_W-1:0] int_status_q;
  logic [INT_W-1:0] int_enable_q;
  logic irq_q;

  count_t count_q[NUM_PC][NUM_EVENTS];
  logic ce_valid_q[NUM_PC];
  line_addr_t ce_line_q[NUM_PC];
  sym_mask_t ce_sym_q[NUM_PC];
  logic ue_valid_q[NUM_PC];
  line_addr_t ue_line_q[NUM_PC];
  sym_mask_t ue_sym_q[NUM_PC];
  pc_int_t pc_int_q[NUM_PC];
  pc_int_t pc_int_en_q[NUM_PC];
  logic unhandled_q[NUM_PC];

  // Status
  logic quiesced;
  logic [MAX_PC-1:0] idle_bits;
  logic [MAX_PC-1:0] fatal_bits;
  logic [MAX_PC-1:0] unhandled_bits;
  logic [MAX_PC-1:0] pc_pending;

  always_comb begin
    idle_bits = '0;
    fatal_bits = '0;
    unhandled_bits = '0;
    pc_pending = '0;
    for (int unsigned pc = 0; pc < NUM_PC; pc++) begin
      idle_bits[pc] = chan_status_i[pc].idle;
      fatal_bits[pc] = chan_status_i[pc].fatal;
      unhandled_bits[pc] = error_unhandled_i[pc];
      pc_pending[pc] = |(pc_int_q[pc] & pc_int_en_q[pc]);
    end
  end

  assign quiesced = !sched_q.enable && (&idle_bits[NUM_PC-1:0]) && !cmd_mrw_q && !cmd_train_q &&
      !seq_busy_i;

  // Address decode
  logic access;
  word_addr_t word;
  logic pc_block;
  logic pc_sel;
  pc_reg_t pc_reg;

  assign access = apb_i.psel && apb_i.penable && ready_q;
  assign word = apb_i.paddr[APB_ADDR_W-1:2];
  assign pc_block = word[WORD_W-1:PC_REG_W+1] == PC_BLOCK_BASE[WORD_W-1:PC_REG_W+1];
  assign pc_sel = word[PC_REG_W];
  assign pc_reg = word[PC_REG_W-1:0];

  // Read mux and access rules
  logic [APB_DATA_W-1:0] rd_word;
  logic mapped;
  logic writable;
  logic locked;

  always_comb begin
    rd_word  = '0;
    mapped   = 1'b1;
    writable = 1'b1;
    locked   = 1'b0;

    if (pc_block) begin
      mapped = 1'b0;
      for (int unsigned pc = 0; pc < NUM_PC; pc++) begin
        if (pc_sel == 1'(pc)) begin
          mapped = 1'b1;
          if (pc_reg < PC_REG_W'(NUM_EVENTS)) begin
            rd_word = APB_DATA_W'(count_q[pc][pc_reg[EVENT_W-1:0]]);
          end else begin
            case (pc_reg)
              PC_SCRUB_POS: begin
                rd_word  = APB_DATA_W'(scrub_line_i[pc]);
                writable = 1'b0;
              end
              PC_FIRST_CE_ADDR:
              rd_word = {ce_valid_q[pc], (APB_DATA_W - 1 - LINE_ADDR_W)'(0), ce_line_q[pc]};
              PC_FIRST_CE_SYM0, PC_FIRST_CE_SYM1, PC_FIRST_CE_SYMC: begin
                rd_word  = sym_word(ce_sym_q[pc], 32'(pc_reg - PC_FIRST_CE_SYM0));
                writable = 1'b0;
              end
              PC_FIRST_UE_ADDR:
              rd_word = {ue_valid_q[pc], (APB_DATA_W - 1 - LINE_ADDR_W)'(0), ue_line_q[pc]};
              PC_FIRST_UE_SYM0, PC_FIRST_UE_SYM1, PC_FIRST_UE_SYMC: begin
                rd_word  = sym_word(ue_sym_q[pc], 32'(pc_reg - PC_FIRST_UE_SYM0));
                writable = 1'b0;
              end
              PC_INT_STATUS: rd_word = APB_DATA_W'(pc_int_q[pc]);
              PC_INT_ENABLE: rd_word = APB_DATA_W'(pc_int_en_q[pc]);
              default: mapped = 1'b0;
            endcase
          end
        end
      end
    end else begin
      case (word)
        ADDR_ID: begin
          rd_word  = ID_VALUE;
          writable = 1'b0;
        end
        ADDR_VERSION: begin
          rd_word  = {8'd0, 4'(NUM_SID), 4'(NUM_PC), VERSION_MAJOR, VERSION_MINOR};
          writable = 1'b0;
        end
        ADDR_CTRL:
        rd_word = {
          20'd0,
          sched_q.alert_fatal,
          sched_q.ref_postpone,
          sched_q.bank_hash,
          sched_q.ref_mode,
          sched_q.ref_enable,
          sched_q.enable
        };
        ADDR_STATUS: begin
          rd_word = {
            14'd0,
            idle_bits,
            2'd0,
            unhandled_bits,
            2'd0,
            fatal_bits,
            1'd0,
            seq_timeout_q,
            align_fail_q,
            train_timeout_q,
            train_busy_i,
            seq_busy_i,
            quiesced,
            init_done_i
          };
          writable = 1'b0;
        end
        ADDR_CMD: rd_word = {30'd0, cmd_train_q, cmd_mrw_q};
        ADDR_MRW_ARG: begin
          rd_word = {14'd0, mrw_pc_mask_q, mrw_data_q, 4'd0, mrw_addr_q};
          locked  = 1'b1;
        end
        ADDR_INIT_SETTLE: rd_word = APB_DATA_W'(settle_q);
        ADDR_TIMING0: begin
          rd_word = {timing_q.t_rc, timing_q.t_ras, timing_q.t_rp, timing_q.t_rcd};
          locked  = 1'b1;
        end
        ADDR_TIMING1: begin
          rd_word = {timing_q.t_ccd_l, timing_q.t_ccd_s, timing_q.t_wr, timing_q.t_rtp};
          locked  = 1'b1;
        end
        ADDR_TIMING2: begin
          rd_word = {timing_q.t_wtr_s, timing_q.t_faw, timing_q.t_rrd_l, timing_q.t_rrd_s};
          locked  = 1'b1;
        end
        ADDR_TIMING3: begin
          rd_word = {timing_q.t_rrefd, timing_q.t_rfc_pb, timing_q.t_rtw, timing_q.t_wtr_l};
          locked  = 1'b1;
        end
        ADDR_TIMING4: begin
          rd_word = {8'd0, timing_q.t_mrd, 6'd0, timing_q.t_rfc_ab};
          locked  = 1'b1;
        end
        ADDR_TIMING5: begin
          rd_word = {16'd0, timing_q.t_refi};
          locked  = 1'b1;
        end
        ADDR_LATENCY: begin
          rd_word = {
            3'd0, timing_q.wpe_lat, 3'd0, timing_q.alert_lat, 3'd0, timing_q.wl, 3'd0, timing_q.rl
          };
          locked = 1'b1;
        end
        ADDR_PHY_RD_DELAY: begin
          rd_word = APB_DATA_W'(timing_q.phy_rd_delay);
          locked  = 1'b1;
        end
        ADDR_SCHED0:
        rd_word = {8'd0, sched_q.idle_close, 1'b0, sched_q.wr_lo_mark, 1'b0, sched_q.wr_hi_mark};
        ADDR_SCHED1: rd_word = {6'd0, sched_q.wr_age_limit, 6'd0, sched_q.rd_age_limit};
        ADDR_SCHED2: rd_word = APB_DATA_W'(sched_q.drain_limit);
        ADDR_MR_TABLE0, ADDR_MR_TABLE0 + 1, ADDR_MR_TABLE0 + 2, ADDR_MR_TABLE0 + 3: begin
          for (int unsigned b = 0; b < 4; b++) begin
            rd_word[8*b+:8] = mr_table_q[{word[MR_WORD_W-1:0], 2'(b)}];
          end
          locked = 1'b1;
        end
        ADDR_SCRUB_CTRL: rd_word = APB_DATA_W'(scrub_enable_q);
        ADDR_SCRUB_RATE: rd_word = APB_DATA_W'(scrub_interval_q);
        ADDR_INT_STATUS: rd_word = {14'd0, pc_pending, 10'd0, int_status_q};
        ADDR_INT_ENABLE: rd_word = APB_DATA_W'(int_enable_q);
        default: mapped = 1'b0;
      endcase
    end
  end

  // Write data with byte strobes
  logic [APB_DATA_W-1:0] byte_mask;
  logic [APB_DATA_W-1:0] wr_word;
  logic [  PC_INT_W-1:0] wr_ones;

  always_comb begin
    for (int unsigned b = 0; b < APB_DATA_W / 8; b++) begin
      byte_mask[8*b+:8] = {8{apb_i.pstrb[b]}};
    end
  end

  assign wr_word = (rd_word & ~byte_mask) | (apb_i.pwdata & byte_mask);
  assign wr_ones = apb_i.pwdata[PC_INT_W-1:0] & byte_mask[PC_INT_W-1:0];

  // Refused accesses
  logic ctrl_locked_change;
  logic cmd_refused;
  logic refused;
  logic wr_fire;

  assign ctrl_locked_change = !pc_block && word == ADDR_CTRL &&
      (wr_word[3] != sched_q.bank_hash || ref_mode_e'(wr_word[2]) != sched_q.ref_mode);
  assign cmd_refused = !pc_block && word == ADDR_CMD && (|wr_ones[1:0]) && !quiesced;
  assign refused = !mapped || (apb_i.pwrite && (!writable || cmd_refused ||
      ((locked || ctrl_locked_change) && !quiesced)));
  assign wr_fire = access && apb_i.pwrite && !refused;

  logic common_wr;
  logic [NUM_PC-1:0] pc_wr;

  assign common_wr = wr_fire && !pc_block;
  always_comb begin
    for (int unsigned pc = 0; pc < NUM_PC; pc++) begin
      pc_wr[pc] = wr_fire && pc_block && pc_sel == 1'(pc);
    end
  end

  // APB response
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  assign apb_o.pready  = ready_q;
  assign apb_o.prdata  = (access && !apb_i.pwrite && !refused) ? rd_word : '0;
  assign apb_o.pslverr = access && refused;

  // Control, timing and scheduler registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      timing_q <= TIMING_RESET;
      sched_q <= SCHED_RESET;
      mrw_addr_q <= '0;
      mrw_data_q <= '0;
      mrw_pc_mask_q <= PC_ALL;
      settle_q <= SETTLE_RESET;
      scrub_enable_q <= 1'b0;
      scrub_interval_q <= SCRUB_INTERVAL_RESET;
      int_enable_q <= '0;
    end else begin
      if (common_wr) begin
        case (word)
          ADDR_CTRL: begin
            sched_q.enable <= wr_word[0];
            sched_q.ref_enable <= wr_word[1];
            sched_q.ref_mode <= ref_mode_e'(wr_word[2]);
            sched_q.bank_hash <= wr_word[3];
            // A limit of 0 leaves no room for the rotation's phase, so 1 is the floor
            if (wr_word[7:4] == 4'd0) sched_q.ref_postpone <= 4'd1;
            else if (wr_word[7:4] > 4'd8) sched_q.ref_postpone <= 4'd8;
            else sched_q.ref_postpone <= wr_word[7:4];
            sched_q.alert_fatal <= wr_word[11:8];
          end
          ADDR_MRW_ARG: begin
            mrw_addr_q <= wr_word[3:0];
            mrw_data_q <= wr_word[15:8];
            mrw_pc_mask_q <= wr_word[16+:MAX_PC] & PC_ALL;
          end
          ADDR_INIT_SETTLE: settle_q <= wr_word[SETTLE_W-1:0];
          ADDR_TIMING0: begin
            timing_q.t_rcd <= wr_word[7:0];
            timing_q.t_rp  <= wr_word[15:8];
            timing_q.t_ras <= wr_word[23:16];
            timing_q.t_rc  <= wr_word[31:24];
          end
          ADDR_TIMING1: begin
            timing_q.t_rtp   <= wr_word[7:0];
            timing_q.t_wr    <= wr_word[15:8];
            timing_q.t_ccd_s <= wr_word[23:16];
            timing_q.t_ccd_l <= wr_word[31:24];
          end
          ADDR_TIMING2: begin
            timing_q.t_rrd_s <= wr_word[7:0];
            timing_q.t_rrd_l <= wr_word[15:8];
            timing_q.t_faw   <= wr_word[23:16];
            timing_q.t_wtr_s <= wr_word[31:24];
          end
          ADDR_TIMING3: begin
            timing_q.t_wtr_l  <= wr_word[7:0];
            timing_q.t_rtw    <= wr_word[15:8];
            timing_q.t_rfc_pb <= wr_word[23:16];
            timing_q.t_rrefd  <= wr_word[31:24];
          end
          ADDR_TIMING4: begin
            timing_q.t_rfc_ab <= wr_word[9:0];
            timing_q.t_mrd <= wr_word[23:16];
          end
          ADDR_TIMING5: timing_q.t_refi <= wr_word[15:0];
          ADDR_LATENCY: begin
            timing_q.rl <= wr_word[4:0];
            timing_q.wl <= wr_word[12:8];
            timing_q.alert_lat <= wr_word[20:16];
            timing_q.wpe_lat <= wr_word[28:24];
          end
          ADDR_PHY_RD_DELAY: timing_q.phy_rd_delay <= wr_word[RD_DELAY_W-1:0];
          ADDR_SCHED0: begin
            sched_q.wr_hi_mark <= wr_word[6:0];
            sched_q.wr_lo_mark <= wr_word[14:8];
            sched_q.idle_close <= wr_word[23:16];
          end
          ADDR_SCHED1: begin
            sched_q.rd_age_limit <= wr_word[9:0];
            sched_q.wr_age_limit <= wr_word[25:16];
          end
          ADDR_SCHED2: sched_q.drain_limit <= wr_word[9:0];
          ADDR_SCRUB_CTRL: scrub_enable_q <= wr_word[0];
          ADDR_SCRUB_RATE: scrub_interval_q <= wr_word[SCRUB_INTERVAL_W-1:0];
          ADDR_INT_ENABLE: int_enable_q <= wr_word[INT_W-1:0];
          default: ;
        endcase
      end

      // Alignment result, taken only while the sequencer holds the lock
      if (rd_delay_valid_i) begin
        timing_q.phy_rd_delay <= rd_delay_i;
      end
    end
  end

  // Mode-register table, MR_CLEAR_ADDR resets to the clearing value
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mr_table_q <= '0;
      mr_table_q[MR_CLEAR_ADDR] <= MR_CLEAR_DATA;
    end else if (common_wr && word[WORD_W-1:MR_WORD_W] == ADDR_MR_TABLE0[WORD_W-1:MR_WORD_W]) begin
      for (int unsigned b = 0; b < 4; b++) begin
        mr_table_q[{word[MR_WORD_W-1:0], 2'(b)}] <= wr_word[8*b+:8];
      end
    end
  end

  // Sequencer requests and training results
  logic cmd_wr;

  assign cmd_wr = common_wr && word == ADDR_CMD;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_mrw_q <= 1'b0;
      cmd_train_q <= 1'b0;
      train_timeout_q <= 1'b0;
      align_fail_q <= 1'b0;
      seq_timeout_q <= 1'b0;
    end else begin
      if (seq_timeout_i) begin
        seq_timeout_q <= 1'b1;
      end else if (cmd_wr && (|wr_ones[1:0])) begin
        seq_timeout_q <= 1'b0;
      end

      if (mrw_done_i) begin
        cmd_mrw_q <= 1'b0;
      end else if (cmd_wr && wr_ones[0]) begin
        cmd_mrw_q <= 1'b1;
      end

      if (train_done_i) begin
        cmd_train_q <= 1'b0;
        train_timeout_q <= train_timeout_i;
        align_fail_q <= align_fail_i;
      end else if (cmd_wr && wr_ones[1]) begin
        cmd_train_q <= 1'b1;
        train_timeout_q <= 1'b0;
        align_fail_q <= 1'b0;
      end
    end
  end

  // Common interrupts
  logic [INT_W-1:0] int_events;
  logic int_clear;

  assign int_events = {
    seq_timeout_i,
    train_done_i && align_fail_i,
    train_done_i && train_timeout_i,
    train_done_i,
    mrw_done_i,
    init_done_i && !init_done_q
  };
  assign int_clear = common_wr && word == ADDR_INT_STATUS;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_done_q <= 1'b0;
      int_status_q <= '0;
      irq_q <= 1'b0;
    end else begin
      init_done_q <= init_done_i;
      int_status_q <= (int_status_q & ~(int_clear ? wr_ones[INT_W-1:0] : '0)) | int_events;
      irq_q <= (|(int_status_q & int_enable_q)) || (|pc_pending);
    end
  end

  assign irq_o = irq_q;

  // Error log of each pseudo-channel
  for (genvar pc = 0; pc < NUM_PC; pc++) begin : gen_log
    event_vec_t events;
    logic ce_event;
    logic ue_event;
    logic ce_clear;
    logic ue_clear;
    logic int_wr;
    logic enable_wr;

    // Counter and interrupt bit order
    assign events = {
      err_event_i[pc].fatal,
      err_event_i[pc].merge_uncorrectable,
      err_event_i[pc].scrub_corrected,
      err_event_i[pc].link_exhausted,
      err_event_i[pc].alert,
      err_event_i[pc].wpe_replay,
      err_event_i[pc].link_retry,
      err_event_i[pc].uncorrectable,
      err_event_i[pc].corrected
    };
    assign ce_event = err_event_i[pc].corrected || err_event_i[pc].scrub_corrected;
    assign ue_event = err_event_i[pc].uncorrectable || err_event_i[pc].merge_uncorrectable;
    assign ce_clear = pc_wr[pc] && pc_reg == PC_FIRST_CE_ADDR;
    assign ue_clear = pc_wr[pc] && pc_reg == PC_FIRST_UE_ADDR;
    assign int_wr = pc_wr[pc] && pc_reg == PC_INT_STATUS;
    assign enable_wr = pc_wr[pc] && pc_reg == PC_INT_ENABLE;

    // Saturating counters, an event in the clearing cycle counts
    for (genvar e = 0; e < NUM_EVENTS; e++) begin : gen_count
      logic clear;

      assign clear = pc_wr[pc] && pc_reg == PC_REG_W'(unsigned'(e));

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          count_q[pc][e] <= '0;
        end else if (clear) begin
          count_q[pc][e] <= COUNT_W'(events[e]);
        end else if (events[e] && count_q[pc][e] != '1) begin
          count_q[pc][e] <= count_q[pc][e] + 1'b1;
        end
      end
    end

    // First correctable and first uncorrectable line
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ce_valid_q[pc] <= 1'b0;
        ce_line_q[pc]  <= '0;
        ce_sym_q[pc]   <= '0;
      end else if (ce_event && (!ce_valid_q[pc] || ce_clear)) begin
        ce_valid_q[pc] <= 1'b1;
        ce_line_q[pc]  <= err_event_i[pc].line;
        ce_sym_q[pc]   <= err_event_i[pc].symbols;
      end else if (ce_clear) begin
        ce_valid_q[pc] <= 1'b0;
        ce_line_q[pc]  <= '0;
        ce_sym_q[pc]   <= '0;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ue_valid_q[pc] <= 1'b0;
        ue_line_q[pc]  <= '0;
        ue_sym_q[pc]   <= '0;
      end else if (ue_event && (!ue_valid_q[pc] || ue_clear)) begin
        ue_valid_q[pc] <= 1'b1;
        ue_line_q[pc]  <= err_event_i[pc].line;
        ue_sym_q[pc]   <= err_event_i[pc].symbols;
      end else if (ue_clear) begin
        ue_valid_q[pc] <= 1'b0;
        ue_line_q[pc]  <= '0;
        ue_sym_q[pc]   <= '0;
      end
    end

    // Interrupt status and enables
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        unhandled_q[pc] <= 1'b0;
        pc_int_q[pc] <= '0;
        pc_int_en_q[pc] <= '0;
      end else begin
        unhandled_q[pc] <= error_unhandled_i[pc];
        pc_int_q[pc] <= (pc_int_q[pc] & ~(int_wr ? wr_ones[PC_INT_W-1:0] : '0)) |
            {error_unhandled_i[pc] && !unhandled_q[pc], events};
        if (enable_wr) begin
          pc_int_en_q[pc] <= wr_word[PC_INT_W-1:0];
        end
      end
    end
  end

  // Outputs
  assign timing_o = timing_q;
  assign sched_cfg_o = sched_q;
  assign mr_table_o = mr_table_q;
  assign scrub_enable_o = scrub_enable_q;
  assign scrub_interval_o = scrub_interval_q;
  assign mrw_req_o = cmd_mrw_q;
  assign mrw_addr_o = mrw_addr_q;
  assign mrw_data_o = mrw_data_q;
  assign mrw_pc_mask_o = mrw_pc_mask_q[NUM_PC-1:0];
  assign train_req_o = cmd_train_q;
  assign settle_cycles_o = settle_q;

  // Build limits
  if (NUM_PC < 1 || NUM_PC > MAX_PC) begin : gen_num_pc_check
    $error("ilo_regs supports one or two pseudo-channels");
  end

  // APB protocol
  `ILO_ASSERT(apb_enable_needs_select, !apb_i.penable || apb_i.psel)
  `ILO_ASSERT(apb_setup_then_access, apb_i.psel && !apb_i.penable |=> apb_i.psel && apb_i.penable)
  `ILO_ASSERT(apb_setup_stable, apb_i.psel && !apb_i.penable |=> $stable(apb_i.paddr) && $stable
                                (apb_i.pwrite) && $stable(apb_i.pwdata) && $stable(apb_i.pstrb))
  `ILO_ASSERT_HANDSHAKE(apb_access_held, apb_i.psel && apb_i.penable, apb_o.pready, {
                        apb_i.paddr, apb_i.pwrite, apb_i.pwdata, apb_i.pstrb})
  `ILO_ASSERT_KNOWN(apb_rsp_known, apb_o)
  `ILO_ASSERT_KNOWN(irq_known, irq_o)

  // Locked state moves only while quiesced, or by alignment under the sequencer
  `ILO_ASSERT(timing_locked, !$stable(timing_q) |-> $past(quiesced || rd_delay_valid_i))
  `ILO_ASSERT(mr_table_locked, !$stable(mr_table_q) |-> $past(quiesced))
  `ILO_ASSERT(mrw_arg_locked, !$stable({mrw_addr_q, mrw_data_q, mrw_pc_mask_q}) |-> $past(quiesced))
  `ILO_ASSERT(alignment_under_sequencer, rd_delay_valid_i |-> seq_busy_i)

  `ILO_COVER(refused_locked_write, access && apb_i.pwrite && locked && !quiesced)
  `ILO_COVER(counter_saturated, count_q[0][0] == '1)

endmodule
