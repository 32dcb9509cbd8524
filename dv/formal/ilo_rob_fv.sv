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

  // Invariants over the state of ilo_rob. They are proved with the
  // properties and make them inductive: the slot chains, the free list, the
  // registered round-robin candidates, and the beats on their way to the R
  // port (RAM read stage, then output queue) carry the class order of the
  // watched ID.
  localparam int unsigned OutDepth = 3;
  localparam int unsigned PipeLen = OutDepth + 1;
  localparam int unsigned QueuePtrW = $clog2(OutDepth);
  localparam int unsigned QueueCountW = $clog2(OutDepth + 1);
  localparam int unsigned FreeW = $clog2(ROB_SLOTS + 1);
  localparam int unsigned SlotBeatsW = AXI_LEN_W + 1;
  localparam int unsigned TrackBeatsW = AXI_LEN_W + 3;
  localparam int unsigned MemberW = (SlotW + 1) / 2;
  localparam int unsigned GroupSize = 1 << MemberW;
  localparam int unsigned NumGroups = (ROB_SLOTS + GroupSize - 1) / GroupSize;
  localparam int unsigned PadSlots = NumGroups * GroupSize;

  typedef logic [GroupSize-1:0] members_t;

  function automatic members_t lowest_set(members_t bits);
    return bits & (~bits + 1'b1);
  endfunction

  // Beats in flight, oldest first: the output queue from its head, then the
  // RAM read stage
  logic   [  PipeLen-1:0] pipe_valid;
  axi_r_t [  PipeLen-1:0] pipe_beat;
  logic [QueueCountW-1:0] queue_count;
  logic [  QueuePtrW-1:0] queue_head;
  logic [  QueuePtrW-1:0] queue_index;

  assign queue_count = u_dut.u_r_queue.count_q;
  assign queue_head  = u_dut.u_r_queue.rd_ptr_q;

  always_comb begin
    pipe_valid = '0;
    pipe_beat  = '0;
    for (int unsigned p = 0; p < PipeLen; p++) begin
      queue_index = QueuePtrW'(32'(queue_head) + p >= OutDepth ? 32'(queue_head) + p - OutDepth
                                                               : 32'(queue_head) + p);
      if (p < OutDepth && QueueCountW'(p) < queue_count) begin
        pipe_valid[p] = 1'b1;
        pipe_beat[p]  = axi_r_t'(u_dut.u_r_queue.mem_q[queue_index]);
      end else if (QueueCountW'(p) == queue_count && u_dut.ram_pending_q) begin
        pipe_valid[p]     = 1'b1;
        pipe_beat[p].id   = u_dut.beat_id_q;
        pipe_beat[p].data = u_dut.beat_poison_q ? '0 : u_dut.u_ram.rd_data_q;
        pipe_beat[p].resp = u_dut.beat_poison_q ? RESP_SLVERR : RESP_OKAY;
        pipe_beat[p].last = u_dut.beat_last_q;
      end
    end
  end

  // Classes of the beats in flight and of the busy slots. Once a fatal error
  // has ended the tracking, new visits are classed older again, so the class
  // order holds only while classed is set.
  logic                   classed;

  assign classed = track_q != TRACK_NONE || !fatal_q;

  logic   [  PipeLen-1:0] pipe_watched;
  class_e [  PipeLen-1:0] pipe_class;
  logic [ROB_SLOTS-1:0] slot_watched;
  logic [TrackBeatsW-1:0] tracked_beats;
  logic [TrackBeatsW-1:0] owed_beats;

  always_comb begin
    tracked_beats = '0;
    owed_beats    = TrackBeatsW'(queue_count) + TrackBeatsW'(u_dut.ram_pending_q);
    for (int unsigned p = 0; p < PipeLen; p++) begin
      pipe_watched[p] = pipe_valid[p] && pipe_beat[p].resp == RESP_OKAY
                        && pipe_beat[p].id == watch_id_q;
      pipe_class[p]   = class_e'(pipe_beat[p].data[1:0]);
      if (pipe_watched[p] && pipe_class[p] == CLASS_TRACKED) tracked_beats += 1'b1;
    end
    for (int unsigned s = 0; s < ROB_SLOTS; s++) begin
      slot_watched[s] = u_dut.busy_q[s] && u_dut.id_q[s] == watch_id_q;
      if (u_dut.busy_q[s]) begin
        owed_beats += TrackBeatsW'(u_dut.beats_q[s]) + 1'b1;
        if (class_q[s] == CLASS_TRACKED) tracked_beats += TrackBeatsW'(u_dut.beats_q[s]) + 1'b1;
      end
    end
  end

  // IDs stay within the two in use, responses are OKAY or SLVERR, and an
  // SLVERR beat carries zeros
  logic ids_ok;

  always_comb begin
    ids_ok = watch_id_q <= axi_id_t'(1);
    for (int unsigned s = 0; s < ROB_SLOTS; s++) begin
      if (u_dut.busy_q[s] && u_dut.id_q[s] > axi_id_t'(1)) ids_ok = 1'b0;
    end
    for (int unsigned i = 0; i < 2; i++) begin
      if (u_dut.tail_valid_q[i] && 32'(u_dut.tail_q[i]) >= ROB_SLOTS) ids_ok = 1'b0;
    end
    for (int unsigned p = 0; p < PipeLen; p++) begin
      if (pipe_valid[p] && (pipe_beat[p].id > axi_id_t'(1)
                            || !(pipe_beat[p].resp inside {RESP_OKAY, RESP_SLVERR})
                            || (pipe_beat[p].resp == RESP_SLVERR && pipe_beat[p].data[1:0] != '0)
                            || (pipe_beat[p].resp == RESP_OKAY
                                && (pipe_beat[p].id == watch_id_q) == (pipe_class[p] == CLASS_OTHER))))
        ids_ok = 1'b0;
    end
  end

  // Free list: the entries from the head are the free slots, all different
  logic free_ok;

  always_comb begin
    int unsigned slot_a;
    int unsigned slot_b;
    free_ok = 32'(u_dut.free_count_q) + 32'($countones(u_dut.busy_q)) == ROB_SLOTS
              && 32'(u_dut.free_head_q) < ROB_SLOTS && 32'(u_dut.free_tail_q) < ROB_SLOTS
              && (32'(u_dut.free_head_q) + 32'(u_dut.free_count_q)) % ROB_SLOTS
                 == 32'(u_dut.free_tail_q);
    for (int unsigned k = 0; k < ROB_SLOTS; k++) begin
      slot_a = (32'(u_dut.free_head_q) + k) % ROB_SLOTS;
      if (k < 32'(u_dut.free_count_q)) begin
        if (32'(u_dut.free_q[slot_a]) >= ROB_SLOTS || u_dut.busy_q[u_dut.free_q[slot_a]])
          free_ok = 1'b0;
        for (int unsigned j = k + 1; j < ROB_SLOTS; j++) begin
          slot_b = (32'(u_dut.free_head_q) + j) % ROB_SLOTS;
          if (j < 32'(u_dut.free_count_q) && u_dut.free_q[slot_a] == u_dut.free_q[slot_b])
            free_ok = 1'b0;
        end
      end
    end
  end

  // Slot chains: a waiting slot's predecessor is busy, of its ID and of no
  // later class, every ID with a busy slot has exactly one head, the tail of
  // an ID is its youngest busy slot and every other busy slot has exactly one
  // successor
  logic chain_ok;

  always_comb begin
    int unsigned heads;
    int unsigned successors;
    chain_ok = 1'b1;
    for (int unsigned s = 0; s < ROB_SLOTS; s++) begin
      if (u_dut.busy_q[s] && u_dut.wait_q[s]) begin
        if (32'(u_dut.prev_q[s]) == s || 32'(u_dut.prev_q[s]) >= ROB_SLOTS
            || !u_dut.busy_q[u_dut.prev_q[s]] || u_dut.id_q[u_dut.prev_q[s]] != u_dut.id_q[s]
            || (classed && class_q[u_dut.prev_q[s]] > class_q[s]))
          chain_ok = 1'b0;
      end
      if (u_dut.busy_q[s]) begin
        if (!u_dut.tail_valid_q[u_dut.id_q[s]]) chain_ok = 1'b0;
        successors = 0;
        for (int unsigned t = 0; t < ROB_SLOTS; t++) begin
          if (u_dut.busy_q[t] && u_dut.wait_q[t] && 32'(u_dut.prev_q[t]) == s) successors++;
        end
        if (32'(u_dut.tail_q[u_dut.id_q[s]]) == s ? successors != 0 : successors != 1)
          chain_ok = 1'b0;
      end
    end
    for (int unsigned i = 0; i < 2; i++) begin
      if (u_dut.tail_valid_q[i] && (!u_dut.busy_q[u_dut.tail_q[i]]
                                    || u_dut.id_q[u_dut.tail_q[i]] != axi_id_t'(i)))
        chain_ok = 1'b0;
      heads = 0;
      for (int unsigned s = 0; s < ROB_SLOTS; s++) begin
        if (u_dut.busy_q[s] && !u_dut.wait_q[s] && u_dut.id_q[s] == axi_id_t'(i)) heads++;
      end
      if (heads != (u_dut.tail_valid_q[i] ? 1 : 0)) chain_ok = 1'b0;
    end
  end

  // Registered candidates match the present slot state, and the queue has
  // room for every beat read from the RAM
  logic [PadSlots-1:0] ready_now;
  logic                candidates_ok;

  always_comb begin
    members_t group_ready;
    members_t group_masked;
    ready_now = '0;
    ready_now[ROB_SLOTS-1:0] = u_dut.busy_q & u_dut.filled_q & ~u_dut.wait_q;
    candidates_ok = 32'(queue_count) + 32'(u_dut.ram_pending_q) <= OutDepth
                    && 32'(queue_head) < OutDepth
                    && 32'(u_dut.u_r_queue.wr_ptr_q) == (32'(queue_head) + 32'(queue_count)) % OutDepth;
    for (int unsigned g = 0; g < NumGroups; g++) begin
      group_ready  = ready_now[g*GroupSize+:GroupSize];
      group_masked = group_ready & u_dut.mask_q[g*GroupSize+:GroupSize];
      if (u_dut.plain_hot_q[g] != lowest_set(group_ready) || u_dut.plain_any_q[g] != |group_ready
          || u_dut.masked_hot_q[g] != lowest_set(group_masked)
          || u_dut.masked_any_q[g] != |group_masked)
        candidates_ok = 1'b0;
    end
  end

  // Slots against the harness: open slots, classes by ID, lines in the RAM
  logic slots_ok;

  always_comb begin
    slots_ok = 1'b1;
    for (int unsigned s = 0; s < ROB_SLOTS; s++) begin
      if (open_q[s] != (u_dut.busy_q[s] && !u_dut.filled_q[s])) slots_ok = 1'b0;
      if (u_dut.busy_q[s] && slot_watched[s] == (class_q[s] == CLASS_OTHER)) slots_ok = 1'b0;
      if (u_dut.busy_q[s] && u_dut.filled_q[s] && !u_dut.poison_q[s]
          && u_dut.u_ram.mem_q[s][1:0] != class_q[s])
        slots_ok = 1'b0;
    end
  end

  // Order of the watched ID: beats in flight in class order, none of a later
  // class than a busy slot of the ID, and each class where the tracking
  // state allows it
  logic order_ok;

  always_comb begin
    order_ok = 1'b1;
    for (int unsigned p = 0; p < PipeLen; p++) begin
      for (int unsigned q = p + 1; q < PipeLen; q++) begin
        if (classed && pipe_watched[p] && pipe_watched[q] && pipe_class[p] > pipe_class[q])
          order_ok = 1'b0;
      end
      for (int unsigned s = 0; s < ROB_SLOTS; s++) begin
        if (classed && pipe_watched[p] && slot_watched[s] && pipe_class[p] > class_q[s])
          order_ok = 1'b0;
      end
      if (pipe_watched[p]) begin
        case (track_q)
          TRACK_NONE:   if (pipe_class[p] != CLASS_OLDER && (!fatal_q || pipe_class[p] == CLASS_TRACKED))
                          order_ok = 1'b0;
          TRACK_DURING: if (pipe_class[p] == CLASS_OLDER) order_ok = 1'b0;
          TRACK_DONE:   if (pipe_class[p] != CLASS_YOUNGER) order_ok = 1'b0;
          default: ;
        endcase
      end
    end
    for (int unsigned s = 0; s < ROB_SLOTS; s++) begin
      if (u_dut.busy_q[s]) begin
        case (track_q)
          TRACK_NONE: begin
            if (!fatal_q && class_q[s] inside {CLASS_TRACKED, CLASS_YOUNGER}) order_ok = 1'b0;
            if (class_q[s] == CLASS_TRACKED && !(u_dut.filled_q[s] && u_dut.poison_q[s]))
              order_ok = 1'b0;
          end
          TRACK_DURING: if (class_q[s] == CLASS_OLDER) order_ok = 1'b0;
          TRACK_DONE:   if (class_q[s] inside {CLASS_OLDER, CLASS_TRACKED}) order_ok = 1'b0;
          default: ;
        endcase
      end
    end
  end

  // The tracked visit: its beats still to come are the ones the harness
  // counts, its RLAST and line state agree with the harness, and only its
  // final beat carries RLAST
  logic tracked_ok;

  always_comb begin
    logic later;
    tracked_ok = 1'b1;
    if (track_q inside {TRACK_BEFORE, TRACK_DURING}) begin
      if (tracked_beats != TrackBeatsW'(left_q) + 1'b1) tracked_ok = 1'b0;
      if (!filled_q && (fatal_q || track_q == TRACK_DURING)) tracked_ok = 1'b0;
      for (int unsigned s = 0; s < ROB_SLOTS; s++) begin
        if (u_dut.busy_q[s] && class_q[s] == CLASS_TRACKED
            && (u_dut.last_q[s] != last_q || u_dut.filled_q[s] != filled_q
                || (u_dut.filled_q[s] && u_dut.poison_q[s])))
          tracked_ok = 1'b0;
      end
      for (int unsigned p = 0; p < PipeLen; p++) begin
        later = 1'b0;
        for (int unsigned s = 0; s < ROB_SLOTS; s++) begin
          if (u_dut.busy_q[s] && class_q[s] == CLASS_TRACKED) later = 1'b1;
        end
        for (int unsigned q = p + 1; q < PipeLen; q++) begin
          if (pipe_watched[q] && pipe_class[q] == CLASS_TRACKED) later = 1'b1;
        end
        if (pipe_watched[p] && pipe_class[p] == CLASS_TRACKED
            && (!filled_q || pipe_beat[p].last != (last_q && !later)))
          tracked_ok = 1'b0;
      end
    end
    for (int unsigned s = 0; s < ROB_SLOTS; s++) begin
      for (int unsigned t = s + 1; t < ROB_SLOTS; t++) begin
        if (u_dut.busy_q[s] && u_dut.busy_q[t] && class_q[s] == CLASS_TRACKED
            && class_q[t] == CLASS_TRACKED)
          tracked_ok = 1'b0;
      end
    end
  end

  // Progress: the r_ready cycles that can still pass before the next
  // tracked beat leaves, added to those already counted, stay within the
  // limit. A tracked beat in the queue leaves after the beats ahead of it,
  // and one in the RAM read stage may lose one more cycle to an empty queue.
  // One still in its slot may also lose a cycle to the RAM read stage, and
  // one to every slot that the round robin ranks ahead, unless the slot
  // holds a visit of the watched ID, which is younger and waits. A free slot
  // counts because a new visit of another ID may take it.
  logic [WaitW-1:0] wait_cost;
  logic             wait_found;

  always_comb begin
    logic tracked_mask;
    wait_found   = 1'b0;
    tracked_mask = 1'b0;
    wait_cost    = WaitW'(queue_count) + WaitW'(u_dut.ram_pending_q) + WaitW'(2);
    for (int unsigned s = 0; s < ROB_SLOTS; s++) begin
      if (u_dut.busy_q[s] && class_q[s] == CLASS_TRACKED) tracked_mask = u_dut.mask_q[s];
    end
    for (int unsigned s = 0; s < ROB_SLOTS; s++) begin
      for (int unsigned t = 0; t < ROB_SLOTS; t++) begin
        if (!slot_watched[s] && u_dut.busy_q[t] && class_q[t] == CLASS_TRACKED
            && (u_dut.mask_q[s] && !tracked_mask || u_dut.mask_q[s] == tracked_mask && s < t))
          wait_cost += 1'b1;
      end
    end
    for (int unsigned p = 0; p < PipeLen; p++) begin
      if (!wait_found && pipe_watched[p] && pipe_class[p] == CLASS_TRACKED) begin
        wait_found = 1'b1;
        wait_cost  = QueueCountW'(p) < queue_count ? WaitW'(p) : WaitW'(queue_count) + 1'b1;
      end
    end
  end

  rob_inv_ids: assert property (@(posedge clk_i) disable iff (!rst_ni) (ids_ok));
  rob_inv_free: assert property (@(posedge clk_i) disable iff (!rst_ni) (free_ok));
  rob_inv_chain: assert property (@(posedge clk_i) disable iff (!rst_ni) (chain_ok));
  rob_inv_candidates: assert property (@(posedge clk_i) disable iff (!rst_ni) (candidates_ok));
  rob_inv_slots: assert property (@(posedge clk_i) disable iff (!rst_ni) (slots_ok));
  rob_inv_order: assert property (@(posedge clk_i) disable iff (!rst_ni) (order_ok));
  rob_inv_tracked: assert property (@(posedge clk_i) disable iff (!rst_ni) (tracked_ok));
  rob_inv_beats: assert property (@(posedge clk_i) disable iff (!rst_ni)
                                  (beats_q == BeatsW'(owed_beats)));
  rob_inv_wait: assert property (@(posedge clk_i) disable iff (!rst_ni)
                                 (track_q == TRACK_DURING ? 32'(wait_q) + 32'(wait_cost) <= WaitLimit
                                  : track_q == TRACK_NONE || wait_q == '0));

endmodule
