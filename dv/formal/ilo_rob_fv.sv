// Formal harness of ilo_rob: one visit of a watched AXI ID, picked by the
// solver, must send its beats right after every older visit of its ID
module ilo_rob_fv
  import ilo_pkg::*;
#(
    parameter  int unsigned ROB_SLOTS = 2,
    localparam int unsigned SlotW     = $clog2(ROB_SLOTS)
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 watch_id_i,
    input logic                 fatal_i,
    input logic                 alloc_valid_i,
    input logic                 alloc_id_i,
    input logic [AXI_LEN_W-1:0] alloc_beats_i,
    input logic                 alloc_last_i,
    input logic                 pick_i,
    input logic                 fill_valid_i,
    input logic [SlotW-1:0]     fill_slot_i,
    input logic                 fill_poison_i,
    input logic                 r_ready_i
);

  // Formal runs start in reset
`ifdef FORMAL
  logic started_q = 1'b0;
  always_ff @(posedge clk_i) started_q <= 1'b1;
  always_comb if (!started_q) assume (!rst_ni);
`endif

  localparam int unsigned BeatsW = 11;
  localparam int unsigned WaitW = 5;
  // Three beats in the R queue, one beat of every other slot, and the RAM
  // read and queue stages
  localparam int unsigned WaitLimit = ROB_SLOTS + 5;

  // Two AXI IDs (0 and 1) are in use, which keeps the tail registers of the
  // other IDs constant. The watched one is drawn during reset.
  axi_id_t watch_id_q;
  axi_id_t alloc_id;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) watch_id_q <= axi_id_t'(watch_id_i);
  end

  assign alloc_id = axi_id_t'(alloc_id_i);

  logic     alloc_ready;
  rob_tag_t alloc_slot;
  rob_wr_t  rob_wr;
  logic     r_valid;
  axi_r_t   r;
  logic     idle;

  ilo_rob #(
      .ROB_SLOTS(ROB_SLOTS)
  ) u_dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .fatal_i      (fatal_i),
      .alloc_ready_o(alloc_ready),
      .alloc_slot_o (alloc_slot),
      .alloc_valid_i(alloc_valid_i),
      .alloc_id_i   (alloc_id),
      .alloc_beats_i(alloc_beats_i),
      .alloc_last_i (alloc_last_i),
      .rob_wr_i     (rob_wr),
      .r_valid_o    (r_valid),
      .r_ready_i    (r_ready_i),
      .r_o          (r),
      .idle_o       (idle)
  );

  logic             alloc;
  logic             fill;
  logic [SlotW-1:0] new_slot;
  logic [SlotW-1:0] fill_slot;
  logic             watched;
  logic             beat;
  logic             watched_beat;

  assign alloc        = alloc_valid_i && alloc_ready;
  assign new_slot     = alloc_slot[SlotW-1:0];
  assign fill_slot    = fill_slot_i;
  assign fill         = fill_valid_i && !fatal_i;
  assign watched      = alloc_id == watch_id_q;
  assign beat         = r_valid && r_ready_i;
  assign watched_beat = beat && r.id == watch_id_q;

  // Each slot's line carries its visit's class against the tracked visit
  typedef enum logic [1:0] {
    CLASS_OTHER   = 2'd0,
    CLASS_OLDER   = 2'd1,
    CLASS_TRACKED = 2'd2,
    CLASS_YOUNGER = 2'd3
  } class_e;

  // Tracked visit of the watched ID: waiting for older visits, sending, done
  typedef enum logic [1:0] {
    TRACK_NONE,
    TRACK_BEFORE,
    TRACK_DURING,
    TRACK_DONE
  } track_e;

  logic [ROB_SLOTS-1:0] open_q;
  class_e [ROB_SLOTS-1:0] class_q;
  logic                 fatal_q;
  track_e               track_q;
  logic [AXI_LEN_W-1:0] left_q;
  logic                 last_q;
  logic                 filled_q;
  logic                 pick;
  class_e               new_class;
  class_e               beat_class;

  assign pick = alloc && watched && pick_i && track_q == TRACK_NONE && !fatal_i;
  assign beat_class = class_e'(r.data[1:0]);

  always_comb begin
    new_class = CLASS_OTHER;
    if (watched) begin
      if (pick) new_class = CLASS_TRACKED;
      else if (track_q == TRACK_NONE) new_class = CLASS_OLDER;
      else new_class = CLASS_YOUNGER;
    end
  end

  always_comb begin
    rob_wr        = '0;
    rob_wr.valid  = fill_valid_i;
    rob_wr.slot   = rob_tag_t'(fill_slot_i);
    rob_wr.poison = fill_poison_i;
    rob_wr.data   = line_data_t'(class_q[fill_slot]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q   <= '0;
      class_q  <= '0;
      fatal_q  <= 1'b0;
      track_q  <= TRACK_NONE;
      left_q   <= '0;
      last_q   <= 1'b0;
      filled_q <= 1'b0;
    end else begin
      for (int unsigned s = 0; s < ROB_SLOTS; s++) begin
        if (fatal_i || (fill && fill_slot == SlotW'(s))) open_q[s] <= 1'b0;
        if (alloc && new_slot == SlotW'(s)) begin
          open_q[s]  <= !fatal_i;
          class_q[s] <= new_class;
        end
      end
      if (fatal_i) fatal_q <= 1'b1;

      if (pick) begin
        track_q  <= TRACK_BEFORE;
        left_q   <= alloc_beats_i;
        last_q   <= alloc_last_i;
        filled_q <= 1'b0;
      end else begin
        if (fill && track_q != TRACK_NONE && class_q[fill_slot] == CLASS_TRACKED) filled_q <= 1'b1;
        // A fatal error poisons the tracked line, whose beats then carry no class
        if (fatal_i && track_q != TRACK_NONE && track_q != TRACK_DONE && !filled_q) track_q <= TRACK_NONE;
        else if (watched_beat && beat_class == CLASS_TRACKED && track_q != TRACK_DONE) begin
          if (left_q != '0) begin
            left_q  <= left_q - 1'b1;
            track_q <= TRACK_DURING;
          end else begin
            track_q <= TRACK_DONE;
          end
        end
      end
    end
  end

  // Environment: visits only while a slot is free, line
  // data only for a slot that waits for it (anything goes while fatal), the
  // tracked line is not poisoned, fatal holds until reset
  rob_env_alloc: assume property (@(posedge clk_i) disable iff (!rst_ni)
                                 (!alloc_valid_i || alloc_ready));
  rob_env_fill: assume property (@(posedge clk_i) disable iff (!rst_ni)
                                (!fill_valid_i || fatal_i || open_q[fill_slot]));
  rob_env_clean: assume property (@(posedge clk_i) disable iff (!rst_ni)
                                 (!fill || class_q[fill_slot] != CLASS_TRACKED || !fill_poison_i));
  rob_env_fatal: assume property (@(posedge clk_i) disable iff (!rst_ni) (!fatal_q || fatal_i));

  // Beats not yet sent, over every ID
  logic [BeatsW-1:0] beats_q;
  logic              drained_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beats_q   <= '0;
      drained_q <= 1'b0;
    end else begin
      beats_q   <= beats_q + (alloc ? BeatsW'(alloc_beats_i) + 1'b1 : '0) - BeatsW'(beat);
      drained_q <= beats_q == '0;
    end
  end

  // Cycles with RREADY high since the tracked visit could send: its older
  // visits are done once a younger beat or its own has come, so the wait is
  // counted from its first beat on
  logic [WaitW-1:0] wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else if (track_q != TRACK_DURING || (watched_beat && beat_class == CLASS_TRACKED)) begin
      wait_q <= '0;
    end else if (r_ready_i && wait_q != '1) begin
      wait_q <= wait_q + 1'b1;
    end
  end

  // While the tracked visit waits only older visits of its ID send, while it
  // sends only it does, and afterwards neither it nor an older visit does.
  // RLAST comes on its last beat exactly when it ends the burst.
  logic tracked_beat;
  assign tracked_beat = watched_beat && beat_class == CLASS_TRACKED;

  rob_order: assert property (@(posedge clk_i) disable iff (!rst_ni)
                              (!watched_beat || track_q == TRACK_NONE
                               || (track_q == TRACK_BEFORE && beat_class != CLASS_YOUNGER)
                               || (track_q == TRACK_DURING && beat_class == CLASS_TRACKED)
                               || (track_q == TRACK_DONE && beat_class == CLASS_YOUNGER)
                               || r.resp == RESP_SLVERR));
  rob_resp: assert property (@(posedge clk_i) disable iff (!rst_ni)
                             (!tracked_beat || (r.resp == RESP_OKAY && filled_q)));
  rob_last: assert property (@(posedge clk_i) disable iff (!rst_ni)
                             (!tracked_beat || track_q == TRACK_DONE
                              || r.last == (last_q && left_q == '0)));
  rob_foreign: assert property (@(posedge clk_i) disable iff (!rst_ni)
                                (!beat || watched_beat || beat_class == CLASS_OTHER));
  rob_slverr: assert property (@(posedge clk_i) disable iff (!rst_ni)
                               (!beat || r.resp != RESP_SLVERR || r.data[1:0] == '0));

  // A slot is handed out only when it waits for no line
  rob_alloc_free: assert property (@(posedge clk_i) disable iff (!rst_ni)
                                   (!alloc || (32'(alloc_slot) < ROB_SLOTS && !open_q[new_slot])));

  // With every beat sent, every slot is free again
  rob_no_leak: assert property (@(posedge clk_i) disable iff (!rst_ni)
                                (!(drained_q && beats_q == '0) || alloc_ready));

  rob_progress: assert property (@(posedge clk_i) disable iff (!rst_ni)
                                 (wait_q <= WaitW'(WaitLimit)));

endmodule
