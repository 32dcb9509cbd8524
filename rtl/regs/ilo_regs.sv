// APB register block. It holds the control, timing and mode-register state
// that the channels and the sequencer run from, reports their status, and
// hosts the error log of each pseudo-channel. Timing, latency and
// mode-register state only changes while the block is quiesced, so read
// latency never moves under a read. A locked write that comes while the
// channels are disabled but not yet quiesced is held with pready low, and
// non-urgent refreshes are held off meanwhile so that the command windows
// drain.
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
    input rd_event_t    [NUM_PC-1:0] rd_event_i,
    input cmd_event_t   [NUM_PC-1:0] cmd_event_i,
    input logic         [NUM_PC-1:0] dead_pin_mark_i,
    input dead_pin_t    [NUM_PC-1:0] dead_pin_i,
    input logic         [NUM_PC-1:0] scrub_pos_valid_i,
    input line_addr_t   [NUM_PC-1:0] scrub_pos_i,

    // Dead-pin control and refresh hold to the channels
    output dead_pin_cfg_t [NUM_PC-1:0] dead_pin_cfg_o,
    output logic                       ref_hold_o,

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
  localparam int unsigned INT_W = 6;
  localparam int unsigned LOCK_WAIT_MAX = 256;
  localparam int unsigned LOCK_WAIT_W = $clog2(LOCK_WAIT_MAX + 1);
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

  // Pseudo-channel blocks at 0x100 + 0x80 * pc
  typedef logic [PC_REG_W-1:0] pc_reg_t;
  localparam word_addr_t PC_BLOCK_BASE = 'h40;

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

  logic [LOCK_WAIT_W-1:0] lock_wait_q;
  logic ref_hold_q;

  // Error-log blocks
  logic [NUM_PC-1:0][APB_DATA_W-1:0] log_rdata;
  logic [NUM_PC-1:0] log_mapped;
  logic [NUM_PC-1:0] log_writable;
  logic [NUM_PC-1:0] log_pending;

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
      pc_pending[pc] = log_pending[pc];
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
          rd_word  = log_rdata[pc];
          mapped   = log_mapped[pc];
          writable = log_writable[pc];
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
  logic [APB_DATA_W-1:0] wr_ones;

  always_comb begin
    for (int unsigned b = 0; b < APB_DATA_W / 8; b++) begin
      byte_mask[8*b+:8] = {8{apb_i.pstrb[b]}};
    end
  end

  assign wr_word = (rd_word & ~byte_mask) | (apb_i.pwdata & byte_mask);
  assign wr_ones = apb_i.pwdata & byte_mask;

  // Locked writes. With the channels enabled, or the sequencer busy or asked
  // for work, a locked write is refused at once. Otherwise it waits for the
  // channels to quiesce, for at most LOCK_WAIT_MAX cycles.
  logic ctrl_locked_change;
  logic cmd_request;
  logic lock_write;
  logic lock_busy;
  logic lock_expired;
  logic lock_wait;
  logic refused;
  logic wr_fire;
  logic done;

  assign ctrl_locked_change = !pc_block && word == ADDR_CTRL &&
      (wr_word[3] != sched_q.bank_hash || ref_mode_e'(wr_word[2]) != sched_q.ref_mode);
  assign cmd_request = !pc_block && word == ADDR_CMD && (|wr_ones[1:0]);
  assign lock_write = apb_i.pwrite && mapped && writable && (locked || ctrl_locked_change ||
      cmd_request);
  assign lock_busy = sched_q.enable || cmd_mrw_q || cmd_train_q || seq_busy_i;
  assign lock_expired = lock_wait_q == LOCK_WAIT_W'(LOCK_WAIT_MAX);

  // The address decode and the read word are taken in the setup phase, so no
  // path runs from paddr to the response in the access phase. An access phase
  // without a setup phase before it (one carried across a reset) waits one
  // cycle while they are taken.
  logic                  decode_take;
  logic                  decode_wait;
  logic                  decode_valid_q;
  logic                  mapped_q;
  logic                  writable_q;
  logic                  lock_write_q;
  logic [APB_DATA_W-1:0] rd_word_q;

  assign decode_take = apb_i.psel && (!apb_i.penable || !decode_valid_q);
  assign decode_wait = access && !decode_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decode_valid_q <= 1'b0;
      mapped_q       <= 1'b0;
      writable_q     <= 1'b0;
      lock_write_q   <= 1'b0;
      rd_word_q      <= '0;
    end else if (decode_take) begin
      decode_valid_q <= 1'b1;
      mapped_q       <= mapped;
      writable_q     <= writable;
      lock_write_q   <= lock_write;
      rd_word_q      <= rd_word;
    end else if (done) begin
      decode_valid_q <= 1'b0;
    end
  end

  assign lock_wait = access && decode_valid_q && lock_write_q && !lock_busy && !quiesced &&
      !lock_expired;

  assign refused = !mapped_q || (apb_i.pwrite && (!writable_q ||
      (lock_write_q && (lock_busy || !quiesced))));
  assign wr_fire = done && apb_i.pwrite && !refused;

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

  assign done = access && decode_valid_q && !lock_wait;
  assign apb_o.pready = ready_q && !lock_wait && !decode_wait;
  assign apb_o.prdata = (done && !apb_i.pwrite && !refused) ? rd_word_q : '0;
  assign apb_o.pslverr = done && refused;

  // Wait count of a held write, and the refresh hold that lets the windows drain
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lock_wait_q <= '0;
      ref_hold_q  <= 1'b0;
    end else begin
      lock_wait_q <= lock_wait ? lock_wait_q + 1'b1 : '0;
      ref_hold_q  <= lock_wait;
    end
  end

  assign ref_hold_o = ref_hold_q;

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

      // An alignment also ends initialization, without a train_done
      if (train_done_i) begin
        cmd_train_q <= 1'b0;
        train_timeout_q <= train_timeout_i;
        align_fail_q <= align_fail_i;
      end else if (align_fail_i) begin
        align_fail_q <= 1'b1;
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
    align_fail_i,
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
    ilo_errlog u_errlog (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .rd_event_i       (rd_event_i[pc]),
        .cmd_event_i      (cmd_event_i[pc]),
        .dead_pin_mark_i  (dead_pin_mark_i[pc]),
        .dead_pin_i       (dead_pin_i[pc]),
        .error_unhandled_i(error_unhandled_i[pc]),
        .scrub_pos_valid_i(scrub_pos_valid_i[pc]),
        .scrub_pos_i      (scrub_pos_i[pc]),
        .reg_addr_i       (pc_reg),
        .reg_wr_i         (pc_wr[pc]),
        .reg_wdata_i      (wr_word),
        .reg_wones_i      (wr_ones),
        .reg_rdata_o      (log_rdata[pc]),
        .reg_mapped_o     (log_mapped[pc]),
        .reg_writable_o   (log_writable[pc]),
        .dead_pin_cfg_o   (dead_pin_cfg_o[pc]),
        .int_pending_o    (log_pending[pc])
    );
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
  `ILO_ASSERT(apb_decode_in_setup, apb_i.psel && !apb_i.penable |=> decode_valid_q)
  `ILO_ASSERT_KNOWN(irq_known, irq_o)

  // Locked state moves only while quiesced, or by alignment under the sequencer
  `ILO_ASSERT(timing_locked, !$stable(timing_q) |-> $past(quiesced || rd_delay_valid_i))
  `ILO_ASSERT(mr_table_locked, !$stable(mr_table_q) |-> $past(quiesced))
  `ILO_ASSERT(mrw_arg_locked, !$stable({mrw_addr_q, mrw_data_q, mrw_pc_mask_q}) |-> $past(quiesced))
  `ILO_ASSERT(alignment_under_sequencer, rd_delay_valid_i |-> seq_busy_i)

  // A held write ends within the wait limit, and refreshes are held only for it
  `ILO_ASSERT(lock_wait_bounded, lock_wait_q <= LOCK_WAIT_W'(LOCK_WAIT_MAX))
  `ILO_ASSERT(lock_wait_not_enabled, lock_wait |-> !sched_q.enable && !seq_busy_i)
  `ILO_ASSERT(ref_hold_follows_wait, ref_hold_o == $past(lock_wait))

  `ILO_COVER(refused_locked_write, access && apb_i.pwrite && locked && sched_q.enable)
  `ILO_COVER(held_locked_write, lock_wait)
  `ILO_COVER(held_write_expired, access && lock_expired)

endmodule
