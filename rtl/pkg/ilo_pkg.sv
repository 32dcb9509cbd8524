// Types, widths and build parameters shared by every unit
package ilo_pkg;

  // AXI4 port
  localparam int unsigned AXI_ID_W = 6;
  localparam int unsigned AXI_ADDR_W = 31;
  localparam int unsigned AXI_DATA_W = 512;
  localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8;
  localparam int unsigned AXI_LEN_W = 8;
  localparam int unsigned AXI_SIZE_W = 3;

  typedef enum logic [1:0] {
    BURST_FIXED = 2'b00,
    BURST_INCR  = 2'b01,
    BURST_WRAP  = 2'b10
  } axi_burst_e;

  typedef enum logic [1:0] {
    RESP_OKAY   = 2'b00,
    RESP_EXOKAY = 2'b01,
    RESP_SLVERR = 2'b10,
    RESP_DECERR = 2'b11
  } axi_resp_e;

  typedef logic [AXI_ID_W-1:0] axi_id_t;
  typedef logic [AXI_ADDR_W-1:0] axi_addr_t;
  typedef logic [AXI_DATA_W-1:0] axi_data_t;
  typedef logic [AXI_STRB_W-1:0] axi_strb_t;

  // AW and AR payload
  typedef struct packed {
    axi_id_t                id;
    axi_addr_t              addr;
    logic [AXI_LEN_W-1:0]   len;
    logic [AXI_SIZE_W-1:0]  size;
    axi_burst_e             burst;
    logic                   lock;
    logic [3:0]             cache;
    logic [2:0]             prot;
    logic [3:0]             qos;
  } axi_ax_t;

  typedef struct packed {
    axi_data_t data;
    axi_strb_t strb;
    logic      last;
  } axi_w_t;

  typedef struct packed {
    axi_id_t   id;
    axi_resp_e resp;
  } axi_b_t;

  typedef struct packed {
    axi_id_t   id;
    axi_data_t data;
    axi_resp_e resp;
    logic      last;
  } axi_r_t;

  // APB4 port
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;

  typedef struct packed {
    logic                  psel;
    logic                  penable;
    logic                  pwrite;
    logic [APB_ADDR_W-1:0] paddr;
    logic [APB_DATA_W-1:0] pwdata;
    logic [3:0]            pstrb;
    logic [2:0]            pprot;
  } apb_req_t;

  typedef struct packed {
    logic                  pready;
    logic [APB_DATA_W-1:0] prdata;
    logic                  pslverr;
  } apb_rsp_t;

  // Lines
  localparam int unsigned LINE_BYTES = 64;
  localparam int unsigned LINE_OFFSET_W = $clog2(LINE_BYTES);
  localparam int unsigned LINE_ADDR_W = AXI_ADDR_W - LINE_OFFSET_W;

  typedef logic [LINE_ADDR_W-1:0] line_addr_t;
  typedef logic [AXI_DATA_W-1:0] line_data_t;
  typedef logic [AXI_STRB_W-1:0] line_strb_t;

  // Stack geometry, sized for the large build
  localparam int unsigned SID_W = 2;
  localparam int unsigned BG_W = 2;
  localparam int unsigned BA_W = 2;
  localparam int unsigned ROW_W = 15;
  localparam int unsigned COL_W = 4;
  localparam int unsigned BANK_W = SID_W + BG_W + BA_W;
  localparam int unsigned BANKS_PER_SID = 1 << (BG_W + BA_W);

  typedef logic [SID_W-1:0] sid_t;
  typedef logic [BG_W-1:0] bg_t;
  typedef logic [BA_W-1:0] ba_t;
  typedef logic [ROW_W-1:0] row_t;
  typedef logic [COL_W-1:0] col_t;

  // Bank index is {sid, bg, ba}
  typedef struct packed {
    sid_t sid;
    bg_t  bg;
    ba_t  ba;
  } bank_addr_t;

  typedef struct packed {
    bank_addr_t bank;
    row_t       row;
    col_t       col;
  } dram_addr_t;

  // Queue sizes, widths fit the large build
  localparam int unsigned RD_RESERVED = 3;
  localparam int unsigned WR_RESERVED = 1;
  localparam int unsigned RD_TAG_W = 7;
  localparam int unsigned WR_TAG_W = 6;
  localparam int unsigned ROB_TAG_W = 7;
  localparam int unsigned WBUF_DEPTH = 64;

  typedef logic [RD_TAG_W-1:0] rd_tag_t;
  typedef logic [WR_TAG_W-1:0] wr_tag_t;
  typedef logic [ROB_TAG_W-1:0] rob_tag_t;

  // Mode registers
  localparam int unsigned MR_ADDR_W = 4;
  localparam int unsigned MR_DATA_W = 8;
  localparam int unsigned NUM_MR = 1 << MR_ADDR_W;
  // Writing this value to this mode register clears the stack's error state
  localparam logic [MR_ADDR_W-1:0] MR_CLEAR_ADDR = 4'hF;
  localparam logic [MR_DATA_W-1:0] MR_CLEAR_DATA = 8'h01;

  typedef logic [MR_ADDR_W-1:0] mr_addr_t;
  typedef logic [MR_DATA_W-1:0] mr_data_t;

  // PHY command slots
  localparam int unsigned NUM_SLOTS = 4;
  localparam int unsigned SLOT_PRE = 0;
  localparam int unsigned SLOT_ACT = 1;
  localparam int unsigned SLOT_COL = 2;
  localparam int unsigned SLOT_MNT = 3;

  typedef enum logic [3:0] {
    CMD_NOP   = 4'h0,
    CMD_PRE   = 4'h1,
    CMD_PREA  = 4'h2,
    CMD_ACT   = 4'h3,
    CMD_RD    = 4'h4,
    CMD_WR    = 4'h5,
    CMD_REFPB = 4'h6,
    CMD_REFAB = 4'h7,
    CMD_MRW   = 4'h8
  } cmd_e;

  typedef struct packed {
    logic       valid;
    cmd_e       cmd;
    bank_addr_t bank;
    row_t       row;
    col_t       col;
    mr_addr_t   mr_addr;
    mr_data_t   mr_data;
    logic       par;
  } phy_cmd_t;

  typedef phy_cmd_t [NUM_SLOTS-1:0] phy_cmd_slots_t;

  // Even parity over every field but valid and par
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic cmd_parity(phy_cmd_t c);
    return ^{c.cmd, c.bank, c.row, c.col, c.mr_addr, c.mr_data};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // PHY data word: 16 beats x 36 pins, two RS(36,32) codewords
  localparam int unsigned NUM_PINS = 36;
  localparam int unsigned NUM_BEATS = 16;
  localparam int unsigned RS_N = NUM_PINS;
  localparam int unsigned RS_K = 32;
  localparam int unsigned RS_CHECK = RS_N - RS_K;
  localparam int unsigned NUM_CW = 2;
  localparam int unsigned BEATS_PER_GROUP = 4;
  localparam int unsigned BEAT_GROUPS = NUM_BEATS / BEATS_PER_GROUP;
  localparam int unsigned CHECK_W = NUM_CW * RS_CHECK * 8;

  typedef logic [7:0] symbol_t;
  typedef logic [CHECK_W-1:0] check_t;
  typedef logic [BEAT_GROUPS-1:0] beat_par_t;

  typedef struct packed {
    logic       valid;
    line_data_t data;
    check_t     check;
    beat_par_t  par;
  } phy_data_t;

  typedef struct packed {
    logic                         valid;
    logic [$clog2(NUM_SLOTS)-1:0] slot;
  } phy_alert_t;

  // Symbol positions of both codewords, for the error log
  typedef logic [NUM_CW*RS_N-1:0] sym_mask_t;

  // Registers to the channels
  localparam int unsigned TIMER_W = 8;
  localparam int unsigned LAT_W = 5;
  localparam int unsigned REFI_W = 16;

  typedef logic [TIMER_W-1:0] timer_t;
  typedef logic [LAT_W-1:0] lat_t;

  // Every DRAM timing parameter, in controller cycles
  typedef struct packed {
    timer_t t_rcd;
    timer_t t_rp;
    timer_t t_ras;
    timer_t t_rc;
    timer_t t_rtp;
    timer_t t_wr;
    timer_t t_ccd_s;
    timer_t t_ccd_l;
    timer_t t_rrd_s;
    timer_t t_rrd_l;
    timer_t t_faw;
    timer_t t_wtr_s;
    timer_t t_wtr_l;
    timer_t t_rtw;
    timer_t t_rfc_pb;
    logic [9:0] t_rfc_ab;
    timer_t t_rrefd;
    timer_t t_mrd;
    logic [REFI_W-1:0] t_refi;
    lat_t rl;
    lat_t wl;
    lat_t alert_lat;
    lat_t wpe_lat;
    logic [2:0] phy_rd_delay;
  } timing_cfg_t;

  typedef enum logic {
    REF_PER_BANK = 1'b0,
    REF_ALL_BANK = 1'b1
  } ref_mode_e;

  // Scheduler, refresh and address-map controls
  typedef struct packed {
    logic       enable;
    ref_mode_e  ref_mode;
    logic       ref_enable;
    logic [3:0] ref_postpone;
    logic       bank_hash;
    logic [6:0] wr_hi_mark;
    logic [6:0] wr_lo_mark;
    logic [9:0] rd_age_limit;
    logic [9:0] wr_age_limit;
    logic [7:0] idle_close;
    logic [9:0] drain_limit;
    logic [3:0] alert_fatal;
  } sched_cfg_t;

  typedef logic [NUM_MR-1:0][MR_DATA_W-1:0] mr_table_t;

  // Channel status to the registers
  typedef struct packed {
    logic idle;
    logic fatal;
    logic [7:0] rd_pending;
    logic [6:0] wr_pending;
  } chan_status_t;

  // Front end to scheduler enqueue port
  typedef enum logic [1:0] {
    ENQ_READ  = 2'd0,
    ENQ_WRITE = 2'd1,
    ENQ_SCRUB = 2'd2
  } enq_kind_e;

  typedef struct packed {
    enq_kind_e  kind;
    line_addr_t line;
    dram_addr_t addr;
    rob_tag_t   rob;
    logic       full;
  } enq_req_t;

  // Enqueue grant. partial comes with wr for a write whose strobes are not
  // all set, which brings a merge read along.
  typedef struct packed {
    logic rd;
    logic wr;
    logic partial;
    logic scrub;
  } enq_grant_t;

  // Where a read's data goes
  typedef enum logic [1:0] {
    DEST_AXI   = 2'd0,
    DEST_MERGE = 2'd1,
    DEST_SCRUB = 2'd2
  } rd_dest_e;

  // Read command tag, carried by the tag line to the read data path
  typedef struct packed {
    rd_tag_t  entry;
    rd_dest_e dest;
    rob_tag_t rob;
    wr_tag_t  wr_entry;
    logic     last_try;
  } rd_cmd_tag_t;

  // Scheduler picks, one per picker
  typedef struct packed {
    logic        valid;
    logic        write;
    bank_addr_t  bank;
    row_t        row;
    col_t        col;
    rd_cmd_tag_t rd;
    wr_tag_t     wr;
    logic        poison;
  } col_pick_t;

  typedef struct packed {
    logic       valid;
    bank_addr_t bank;
    row_t       row;
  } act_pick_t;

  typedef struct packed {
    logic       valid;
    bank_addr_t bank;
  } pre_pick_t;

  // What the commands in the slot registers hold back for one cycle beyond
  // their own banks, from ilo_timing. Each flag names the rule's scope: the
  // whole channel, the bank group or stack ID of a slot's bank, or the bank
  // of the column slot.
  typedef struct packed {
    logic rd_all;
    logic wr_all;
    logic act_all;
    logic pre_all;
    logic rd_group;
    logic wr_group;
    logic act_group;
    logic act_sid;
    logic ref_sid;
    logic pre_col_bank;
  } slot_hold_t;

  // What the issue stage keeps from the pickers this cycle, from ilo_cmd_issue.
  // Every field is a register, set by the requests of the cycle before.
  localparam int unsigned MAX_SID = 1 << SID_W;

  typedef struct packed {
    logic               col;
    logic               act;
    logic               pre;
    logic [MAX_SID-1:0] act_sid;
  } pick_block_t;

  // Stage-two check of one queue, compared with each entry's own bank. A busy
  // bank takes no pick at all, and the other fields hold back one kind.
  localparam int unsigned NUM_BUSY = 3;

  typedef struct packed {
    logic                      busy_all;
    logic [NUM_BUSY-1:0]       busy_valid;
    bank_addr_t [NUM_BUSY-1:0] busy_bank;
    logic                      col_group;
    logic                      pre_col;
    bank_addr_t                col_bank;
    logic                      act_group;
    logic                      act_sid;
    bank_addr_t                act_bank;
    logic                      ref_sid;
    sid_t                      ref_bank_sid;
    logic [MAX_SID-1:0]        sid_block;
  } stage2_t;

  // Kinds of a stage-two check
  typedef struct packed {
    logic col;
    logic act;
    logic pre;
  } stage2_ok_t;

  function automatic stage2_ok_t stage2_check(bank_addr_t bank, stage2_t check);
    stage2_ok_t ok;
    logic busy;
    logic sid_held;
    busy = check.busy_all;
    for (int unsigned k = 0; k < NUM_BUSY; k++) begin
      busy = busy | (check.busy_valid[k] && (check.busy_bank[k] == bank));
    end
    sid_held = (check.act_sid && (check.act_bank.sid == bank.sid)) ||
               (check.ref_sid && (check.ref_bank_sid == bank.sid)) || check.sid_block[bank.sid];
    ok.col = !busy && !(check.col_group && ({check.col_bank.sid, check.col_bank.bg} ==
                                             {bank.sid, bank.bg}));
    ok.act = !busy && !sid_held && !(check.act_group && ({check.act_bank.sid, check.act_bank.bg} ==
                                                         {bank.sid, bank.bg}));
    ok.pre = !busy && !(check.pre_col && (check.col_bank == bank));
    return ok;
  endfunction

  // Issued column command, from the issue stage to the data paths and window
  typedef struct packed {
    logic        valid;
    logic        write;
    rd_cmd_tag_t rd;
    wr_tag_t     wr;
    logic        poison;
  } col_issue_t;

  // Read data path results
  typedef enum logic [1:0] {
    RD_CLEAN     = 2'd0,
    RD_CORRECTED = 2'd1,
    RD_POISON    = 2'd2,
    RD_LINK_FAIL = 2'd3
  } rd_status_e;

  typedef struct packed {
    logic       valid;
    rd_tag_t    entry;
    rd_status_e status;
  } rd_done_t;

  typedef struct packed {
    logic       valid;
    rob_tag_t   slot;
    line_data_t data;
    logic       poison;
  } rob_wr_t;

  typedef struct packed {
    logic       valid;
    wr_tag_t    entry;
    line_data_t data;
    logic       poison;
    logic       scrub;
    logic       corrected;
  } merge_data_t;

  // A merge that ends in cancel retires its write entry without a write
  // (a scrub whose read was clean or uncorrectable)
  typedef struct packed {
    logic    valid;
    wr_tag_t entry;
    logic    poison;
    logic    cancel;
  } merge_done_t;

  typedef struct packed {
    logic    valid;
    wr_tag_t entry;
  } wr_confirm_t;

  // Read data path events, at most one decoded line per cycle
  typedef struct packed {
    logic       corrected;
    logic       uncorrectable;
    logic       link_retry;
    logic       link_exhausted;
    logic       scrub_corrected;
    logic       merge_uncorrectable;
    line_addr_t line;
    sym_mask_t  symbols;
  } rd_event_t;

  // Retry engine events. The line is the write's for a write-parity event;
  // an alert carries the command address and slot of the failing command.
  typedef struct packed {
    logic       alert;
    logic       wpe_replay;
    logic       wpe_exhausted;
    logic       fatal;
    line_addr_t line;
    dram_addr_t alert_addr;
    logic [$clog2(NUM_SLOTS)-1:0] alert_slot;
  } cmd_event_t;

  // Dead pin of a pseudo-channel
  localparam int unsigned PIN_W = $clog2(NUM_PINS);
  typedef logic [PIN_W-1:0] pin_t;

  typedef struct packed {
    logic valid;
    pin_t pin;
    logic level;
  } dead_pin_t;

  // What one decoded read tells the dead-pin detector: every corrected
  // symbol sits on one pin, and the level read on it where it is constant
  typedef struct packed {
    logic valid;
    logic single_pin;
    pin_t pin;
    logic level_valid;
    logic level;
  } pin_obs_t;

  // Software control of the dead-pin mark
  typedef struct packed {
    logic       set;
    logic       clear;
    pin_t       pin;
    logic       level;
    logic [7:0] threshold;
  } dead_pin_cfg_t;

  // Banks of a build
  function automatic int unsigned num_banks(int unsigned num_sid);
    return num_sid * BANKS_PER_SID;
  endfunction

endpackage
