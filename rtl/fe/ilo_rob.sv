// Read reorder buffer. Every read visit owns one slot from allocation to its
// last R beat, and its line lands in a RAM when the data path returns it. The
// slots of one ID are chained in allocation order and a slot may send only
// once its predecessor has sent its last beat. Ready head slots are served
// round robin, one beat per cycle, through a three-entry R output queue. To
// keep the wide pick out of the grant loop, each group of slots registers
// its candidates from the next slot state, and the grant only chooses a group.
`include "ilo_assert.svh"

module ilo_rob
  import ilo_pkg::*;
#(
    parameter int unsigned ROB_SLOTS = 128
) (
    input logic clk_i,
    input logic rst_ni,
    input logic fatal_i,

    // Slot allocation, one visit per cycle
    output logic                     alloc_ready_o,
    output rob_tag_t                 alloc_slot_o,
    input  logic                     alloc_valid_i,
    input  axi_id_t                  alloc_id_i,
    input  logic     [AXI_LEN_W-1:0] alloc_beats_i,
    input  logic                     alloc_last_i,

    // Line data from the read data path
    input rob_wr_t rob_wr_i,

    // AXI read data
    output logic   r_valid_o,
    input  logic   r_ready_i,
    output axi_r_t r_o,

    output logic idle_o
);

  localparam int unsigned SlotW = $clog2(ROB_SLOTS);
  localparam int unsigned FreeW = $clog2(ROB_SLOTS + 1);
  localparam int unsigned NumIds = 1 << AXI_ID_W;
  // A beat is issued to the RAM two cycles before it can enter the output
  // queue, so three entries keep one beat per cycle without looking at
  // r_ready_i.
  localparam int unsigned OutDepth = 3;
  localparam int unsigned OutCountW = $clog2(OutDepth + 1);

  // The beat grant is split into groups of slots, 8 groups of 16 for 128
  // slots. The low bits of a slot number are its member index in the group.
  localparam int unsigned MemberW = (SlotW + 1) / 2;
  localparam int unsigned GroupSize = 1 << MemberW;
  localparam int unsigned NumGroups = (ROB_SLOTS + GroupSize - 1) / GroupSize;
  localparam int unsigned GroupW = (NumGroups > 1) ? $clog2(NumGroups) : 1;
  localparam int unsigned PadSlots = NumGroups * GroupSize;

  typedef logic [SlotW-1:0] slot_t;
  typedef logic [AXI_LEN_W-1:0] beats_t;
  typedef logic [GroupSize-1:0] members_t;
  typedef logic [NumGroups-1:0] groups_t;
  typedef logic [MemberW-1:0] member_t;

  function automatic slot_t next_slot(slot_t s);
    return (s == slot_t'(ROB_SLOTS - 1)) ? '0 : s + 1'b1;
  endfunction

  // Bits above the lowest set bit, as an OR prefix of log2 levels
  function automatic members_t members_above(members_t bits);
    members_t prefix;
    prefix = bits << 1;
    for (int unsigned step = 1; step < GroupSize; step = step * 2) begin
      prefix = prefix | (prefix << step);
    end
    return prefix;
  endfunction

  function automatic members_t lowest_member(members_t bits);
    return bits & ~members_above(bits);
  endfunction

  function automatic groups_t groups_above(groups_t bits);
    groups_t prefix;
    prefix = bits << 1;
    for (int unsigned step = 1; step < NumGroups; step = step * 2) begin
      prefix = prefix | (prefix << step);
    end
    return prefix;
  endfunction

  function automatic member_t member_index(members_t hot);
    member_t index;
    index = '0;
    for (int unsigned m = 0; m < GroupSize; m++) begin
      if (hot[m]) index |= member_t'(m);
    end
    return index;
  endfunction

  // Slot state, beats counts the beats still to send minus one
  logic       [ROB_SLOTS-1:0] busy_d;
  logic       [ROB_SLOTS-1:0] busy_q;
  logic       [ROB_SLOTS-1:0] filled_d;
  logic       [ROB_SLOTS-1:0] filled_q;
  logic       [ROB_SLOTS-1:0] poison_d;
  logic       [ROB_SLOTS-1:0] poison_q;
  logic       [ROB_SLOTS-1:0] wait_d;
  logic       [ROB_SLOTS-1:0] wait_q;
  logic       [ROB_SLOTS-1:0] last_d;
  logic       [ROB_SLOTS-1:0] last_q;
  axi_id_t    [ROB_SLOTS-1:0] id_d;
  axi_id_t    [ROB_SLOTS-1:0] id_q;
  beats_t     [ROB_SLOTS-1:0] beats_d;
  beats_t     [ROB_SLOTS-1:0] beats_q;
  slot_t      [ROB_SLOTS-1:0] prev_d;
  slot_t      [ROB_SLOTS-1:0] prev_q;

  // Youngest slot of every ID
  slot_t      [   NumIds-1:0] tail_d;
  slot_t      [   NumIds-1:0] tail_q;
  logic       [   NumIds-1:0] tail_valid_d;
  logic       [   NumIds-1:0] tail_valid_q;

  // Free list
  slot_t      [ROB_SLOTS-1:0] free_d;
  slot_t      [ROB_SLOTS-1:0] free_q;
  slot_t                      free_head_d;
  slot_t                      free_head_q;
  slot_t                      free_tail_d;
  slot_t                      free_tail_q;
  logic       [    FreeW-1:0] free_count_d;
  logic       [    FreeW-1:0] free_count_q;
  slot_t                      alloc_slot;

  // Round-robin state and the registered candidates of every group: the
  // lowest ready slot above the last winner and the lowest ready slot
  logic       [ PadSlots-1:0] mask_d;
  logic       [ PadSlots-1:0] mask_q;
  logic       [ROB_SLOTS-1:0] filled_base;
  logic       [ROB_SLOTS-1:0] data_hot;
  logic       [ PadSlots-1:0] ready_base;
  logic       [ PadSlots-1:0] ready_data;
  members_t   [NumGroups-1:0] masked_hot_d;
  members_t   [NumGroups-1:0] masked_hot_q;
  members_t   [NumGroups-1:0] plain_hot_d;
  members_t   [NumGroups-1:0] plain_hot_q;
  groups_t                    masked_any_d;
  groups_t                    masked_any_q;
  groups_t                    plain_any_d;
  groups_t                    plain_any_q;

  // Beat issue
  logic                       use_masked;
  groups_t                    group_gnt;
  members_t   [NumGroups-1:0] cand_hot;
  member_t    [NumGroups-1:0] cand_member;
  groups_t                    cand_last;
  logic       [ PadSlots-1:0] gnt_pad;
  logic       [ROB_SLOTS-1:0] gnt;
  logic       [ROB_SLOTS-1:0] on_last;
  logic       [ PadSlots-1:0] on_last_pad;
  logic       [   GroupW-1:0] gnt_group;
  member_t                    gnt_member;
  slot_t                      gnt_slot;
  logic                       any_ready;
  logic                       credit;
  logic                       issue;
  logic                       final_beat;
  logic                       slot_done;
  axi_id_t                    gnt_id;
  logic                       gnt_poison;
  logic                       gnt_last;
  logic                       data_valid;
  slot_t                      data_slot;
  line_data_t                 ram_data;

  // RAM read stage and output queue
  logic                       ram_pending_q;
  axi_id_t                    beat_id_q;
  logic                       beat_poison_q;
  logic                       beat_last_q;
  axi_r_t                     out_beat;
  logic                       out_push_ready;
  logic       [OutCountW-1:0] out_count;

  assign alloc_ready_o = (free_count_q != '0);
  assign alloc_slot = free_q[free_head_q];
  assign alloc_slot_o = rob_tag_t'(alloc_slot);

  // Data returned after a fatal error is dropped, the slots are already answered
  assign data_valid = rob_wr_i.valid && !fatal_i;
  assign data_slot = rob_wr_i.slot[SlotW-1:0];

  // Slots past ROB_SLOTS in the last group never take part
  always_comb begin
    on_last_pad = '0;
    for (int unsigned s = 0; s < ROB_SLOTS; s++) begin
      on_last[s] = (beats_q[s] == '0);
    end
    on_last_pad[ROB_SLOTS-1:0] = on_last;
  end

  // Candidate of every group
  assign use_masked = |masked_any_q;

  always_comb begin
    for (int unsigned g = 0; g < NumGroups; g++) begin
      cand_hot[g] = use_masked ? masked_hot_q[g] : plain_hot_q[g];
      cand_member[g] = member_index(cand_hot[g]);
      cand_last[g] = |(cand_hot[g] & on_last_pad[g*GroupSize+:GroupSize]);
    end
  end

  // Pick a group
  assign group_gnt = (use_masked ? masked_any_q : plain_any_q) & ~groups_above(
      use_masked ? masked_any_q : plain_any_q
  );
  assign any_ready = |plain_any_q;
  assign credit = (32'(out_count) + 32'(ram_pending_q)) < OutDepth;
  assign issue = credit && any_ready;

  always_comb begin
    gnt_group  = '0;
    gnt_member = '0;
    for (int unsigned g = 0; g < NumGroups; g++) begin
      gnt_pad[g*GroupSize+:GroupSize] = group_gnt[g] ? cand_hot[g] : '0;
      if (group_gnt[g]) begin
        gnt_group |= GroupW'(g);
        gnt_member |= cand_member[g];
      end
    end
  end

  assign gnt = gnt_pad[ROB_SLOTS-1:0];
  assign gnt_slot = slot_t'({gnt_group, gnt_member});
  assign final_beat = |(group_gnt & cand_last);
  assign slot_done = issue && final_beat;

  // Attributes of the winner, off the grant loop
  always_comb begin
    gnt_id = '0;
    gnt_poison = 1'b0;
    gnt_last = 1'b0;
    for (int unsigned s = 0; s < ROB_SLOTS; s++) begin
      if (gnt[s]) begin
        gnt_id |= id_q[s];
        gnt_poison |= poison_q[s];
        gnt_last |= last_q[s];
      end
    end
  end

  // Slot updates
  always_comb begin
    logic [ROB_SLOTS-1:0] unanswered;

    busy_d = busy_q;
    filled_d = filled_q;
    poison_d = poison_q;
    wait_d = wait_q;
    last_d = last_q;
    id_d = id_q;
    beats_d = beats_q;
    prev_d = prev_q;
    tail_d = tail_q;
    tail_valid_d = tail_valid_q;

    // Beat sent
    for (int unsigned s = 0; s < ROB_SLOTS; s++) begin
      if (issue && gnt[s]) begin
        if (on_last[s]) begin
          busy_d[s]   = 1'b0;
          filled_d[s] = 1'b0;
        end else begin
          beats_d[s] = beats_q[s] - 1'b1;
        end
      end
    end

    // Release the successor. A valid tail of an ID always holds that ID, so
    // comparing every tail with the slot is the same as looking up its ID.
    if (slot_done) begin
      for (int unsigned s = 0; s < ROB_SLOTS; s++) begin
        if (wait_q[s] && prev_q[s] == gnt_slot) wait_d[s] = 1'b0;
      end
      for (int unsigned i = 0; i < NumIds; i++) begin
        if (tail_q[i] == gnt_slot) tail_valid_d[i] = 1'b0;
      end
    end

    // New visit, chained behind the youngest slot of its ID unless that one
    // finishes in this cycle
    if (alloc_valid_i) begin
      busy_d[alloc_slot] = 1'b1;
      filled_d[alloc_slot] = 1'b0;
      poison_d[alloc_slot] = 1'b0;
      id_d[alloc_slot] = alloc_id_i;
      beats_d[alloc_slot] = alloc_beats_i;
      last_d[alloc_slot] = alloc_last_i;
      prev_d[alloc_slot] = tail_q[alloc_id_i];
      wait_d[alloc_slot] = tail_valid_q[alloc_id_i] &&
          !(slot_done && tail_q[alloc_id_i] == gnt_slot);
      tail_d[alloc_id_i] = alloc_slot;
      tail_valid_d[alloc_id_i] = 1'b1;
    end

    // After a fatal error every visit still waiting for data gets SLVERR
    unanswered = busy_d & ~filled_d;
    if (fatal_i) begin
      filled_d = filled_d | unanswered;
      poison_d = poison_d | unanswered;
    end
    filled_base = filled_d;

    // Line data, never together with a fatal error
    if (data_valid) begin
      filled_d[data_slot] = 1'b1;
      poison_d[data_slot] = rob_wr_i.poison;
    end
  end

  // Next round-robin mask, every slot above the winner
  always_comb begin
    groups_t later;
    later  = groups_above(group_gnt);
    mask_d = mask_q;
    if (issue) begin
      for (int unsigned g = 0; g < NumGroups; g++) begin
        mask_d[g*GroupSize+:GroupSize] = group_gnt[g] ?
            members_above(cand_hot[g]) : {GroupSize{later[g]}};
      end
    end
  end

  // Candidates for the next cycle, picked from the next slot state so that
  // the grant itself is only a choice among registered candidates. Both
  // picks, with and without the returning line, are made and rob_wr_i only
  // selects one, because its valid comes late from the decoder.
  always_comb begin
    for (int unsigned s = 0; s < ROB_SLOTS; s++) begin
      data_hot[s] = (data_slot == slot_t'(s));
    end
  end

  always_comb begin
    ready_base = '0;
    ready_data = '0;
    ready_base[ROB_SLOTS-1:0] = busy_d & filled_base & ~wait_d;
    ready_data[ROB_SLOTS-1:0] = busy_d & (filled_base | data_hot) & ~wait_d;
  end

  always_comb begin
    members_t base_group;
    members_t data_group;
    members_t mask_group;
    for (int unsigned g = 0; g < NumGroups; g++) begin
      base_group = ready_base[g*GroupSize+:GroupSize];
      data_group = ready_data[g*GroupSize+:GroupSize];
      mask_group = mask_d[g*GroupSize+:GroupSize];
      if (data_valid) begin
        plain_hot_d[g]  = lowest_member(data_group);
        masked_hot_d[g] = lowest_member(data_group & mask_group);
        plain_any_d[g]  = |data_group;
        masked_any_d[g] = |(data_group & mask_group);
      end else begin
        plain_hot_d[g]  = lowest_member(base_group);
        masked_hot_d[g] = lowest_member(base_group & mask_group);
        plain_any_d[g]  = |base_group;
        masked_any_d[g] = |(base_group & mask_group);
      end
    end
  end

  // Free list
  always_comb begin
    free_d = free_q;
    free_head_d = free_head_q;
    free_tail_d = free_tail_q;
    free_count_d = free_count_q;
    if (alloc_valid_i) begin
      free_head_d = next_slot(free_head_q);
    end
    if (slot_done) begin
      free_d[free_tail_q] = gnt_slot;
      free_tail_d = next_slot(free_tail_q);
    end
    if (alloc_valid_i && !slot_done) free_count_d = free_count_q - 1'b1;
    else if (slot_done && !alloc_valid_i) free_count_d = free_count_q + 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
      filled_q <= '0;
      poison_q <= '0;
      wait_q <= '0;
      last_q <= '0;
      id_q <= '0;
      beats_q <= '0;
      prev_q <= '0;
      tail_q <= '0;
      tail_valid_q <= '0;
      for (int unsigned s = 0; s < ROB_SLOTS; s++) begin
        free_q[s] <= slot_t'(s);
      end
      free_head_q <= '0;
      free_tail_q <= '0;
      free_count_q <= FreeW'(ROB_SLOTS);
      mask_q <= '1;
      masked_hot_q <= '0;
      plain_hot_q <= '0;
      masked_any_q <= '0;
      plain_any_q <= '0;
    end else begin
      busy_q <= busy_d;
      filled_q <= filled_d;
      poison_q <= poison_d;
      wait_q <= wait_d;
      last_q <= last_d;
      id_q <= id_d;
      beats_q <= beats_d;
      prev_q <= prev_d;
      tail_q <= tail_d;
      tail_valid_q <= tail_valid_d;
      free_q <= free_d;
      free_head_q <= free_head_d;
      free_tail_q <= free_tail_d;
      free_count_q <= free_count_d;
      mask_q <= mask_d;
      masked_hot_q <= masked_hot_d;
      plain_hot_q <= plain_hot_d;
      masked_any_q <= masked_any_d;
      plain_any_q <= plain_any_d;
    end
  end

  // Line storage
  ilo_ram_1r1w #(
      .DEPTH(ROB_SLOTS),
      .WIDTH(AXI_DATA_W)
  ) u_ram (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  (data_valid),
      .wr_addr_i(data_slot),
      .wr_data_i(rob_wr_i.data),
      .rd_en_i  (issue),
      .rd_addr_i(gnt_slot),
      .rd_data_o(ram_data)
  );

  // Beat attributes follow the RAM read by one cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ram_pending_q <= 1'b0;
      beat_id_q <= '0;
      beat_poison_q <= 1'b0;
      beat_last_q <= 1'b0;
    end else begin
      ram_pending_q <= issue;
      if (issue) begin
        beat_id_q <= gnt_id;
        beat_poison_q <= gnt_poison;
        beat_last_q <= final_beat && gnt_last;
      end
    end
  end

  // A poisoned line may never have been written, so its beats carry zeros
  always_comb begin
    out_beat.id   = beat_id_q;
    out_beat.data = beat_poison_q ? '0 : ram_data;
    out_beat.resp = beat_poison_q ? RESP_SLVERR : RESP_OKAY;
    out_beat.last = beat_last_q;
  end

  ilo_fifo #(
      .WIDTH($bits(axi_r_t)),
      .DEPTH(OutDepth)
  ) u_r_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (ram_pending_q),
      .in_ready_o (out_push_ready),
      .in_data_i  (out_beat),
      .out_valid_o(r_valid_o),
      .out_ready_i(r_ready_i),
      .out_data_o (r_o),
      .count_o    (out_count)
  );

  assign idle_o = (free_count_q == FreeW'(ROB_SLOTS)) && !ram_pending_q && (out_count == '0);

  // Every ID has at most one slot that may send
  function automatic logic one_head_per_id(logic [ROB_SLOTS-1:0] heads,
                                           axi_id_t [ROB_SLOTS-1:0] ids);
    logic [NumIds-1:0] seen;
    seen = '0;
    for (int unsigned s = 0; s < ROB_SLOTS; s++) begin
      if (heads[s]) begin
        if (seen[ids[s]]) return 1'b0;
        seen[ids[s]] = 1'b1;
      end
    end
    return 1'b1;
  endfunction

  `ILO_ASSERT_HANDSHAKE(rob_r_hs, r_valid_o, r_ready_i, r_o)
  `ILO_ASSERT_KNOWN(rob_r_valid_known, r_valid_o)
  `ILO_ASSERT_KNOWN(rob_alloc_known, alloc_valid_i)
  `ILO_ASSERT_KNOWN(rob_wr_known, rob_wr_i.valid)
  `ILO_ASSERT(rob_alloc_free, !alloc_valid_i || (alloc_ready_o && !busy_q[alloc_slot]))
  `ILO_ASSERT(rob_wr_range, !rob_wr_i.valid || 32'(rob_wr_i.slot) < ROB_SLOTS)
  `ILO_ASSERT(rob_wr_open, !data_valid || (busy_q[data_slot] && !filled_q[data_slot]))
  `ILO_ASSERT(rob_gnt_slot, !issue || gnt[gnt_slot])
  `ILO_ASSERT(rob_final_beat, !issue || final_beat == (beats_q[gnt_slot] == '0))
  `ILO_ASSERT(rob_beat_open,
              !issue || (busy_q[gnt_slot] && filled_q[gnt_slot] && !wait_q[gnt_slot]))
  `ILO_ASSERT(rob_slot_count, $countones(busy_q) + int'(free_count_q) == int'(ROB_SLOTS))
  `ILO_ASSERT(rob_out_room, !ram_pending_q || out_push_ready)
  `ILO_ASSERT(rob_one_head, one_head_per_id(busy_q & ~wait_q, id_q))
  `ILO_ASSERT_ONEHOT0(rob_gnt_onehot, gnt_pad)

  // The registered candidates must be what a flat round robin over the
  // present slot state would pick
  logic [PadSlots-1:0] ready_now;
  always_comb begin
    ready_now = '0;
    ready_now[ROB_SLOTS-1:0] = busy_q & filled_q & ~wait_q;
  end

  for (genvar g = 0; g < NumGroups; g++) begin : g_group_checks
    `ILO_ASSERT(rob_plain_cand, plain_hot_q[g] == lowest_member(ready_now[g*GroupSize+:GroupSize]
                ) && plain_any_q[g] == |ready_now[g*GroupSize+:GroupSize])
    `ILO_ASSERT(rob_masked_cand, masked_hot_q[g] == lowest_member(
                ready_now[g*GroupSize+:GroupSize] & mask_q[g*GroupSize+:GroupSize]
                ) && masked_any_q[g] ==
                    |(ready_now[g*GroupSize+:GroupSize] & mask_q[g*GroupSize+:GroupSize]))
  end

  for (genvar s = 0; s < ROB_SLOTS; s++) begin : g_slot_checks
    `ILO_ASSERT(rob_wait_chain,
                !(busy_q[s] && wait_q[s]) ||
                (prev_q[s] != slot_t'(s) && busy_q[prev_q[s]] && id_q[prev_q[s]] == id_q[s]))
  end

  for (genvar i = 0; i < NumIds; i++) begin : g_id_checks
    `ILO_ASSERT(rob_tail_open,
                !tail_valid_q[i] || (busy_q[tail_q[i]] && id_q[tail_q[i]] == axi_id_t'(i)))
  end

endmodule
