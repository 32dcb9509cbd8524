// Front-end unit testbench: AXI bursts through ilo_axi_wr, ilo_axi_rd and ilo_enq

module ilo_fe_tb
  import ilo_pkg::*;
#(
    parameter int unsigned NUM_SID   = 4,
    parameter int unsigned ROB_SLOTS = 128,
    parameter int unsigned ADDR_W    = 31
);

  localparam int unsigned NumIds = 1 << AXI_ID_W;
  localparam longint unsigned LineMask = (64'(1) << (ADDR_W - LINE_OFFSET_W)) - 1;

  // Clock, reset, cycle count
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cycle = 0;
  int errors = 0;

  always #5 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // Configuration driven by the test
  logic       accept = 1'b0;
  logic       fatal = 1'b0;
  logic       bank_hash = 1'b0;
  int         gap_pct = 0;  // chance of an idle cycle on AW, W and AR
  int         stall_pct = 0;  // chance of a low ready on enqueue, fill, R and B
  int         resp_min = 2;  // read data returns this many cycles after enqueue or more
  int         resp_span = 10;
  bit         responder_on = 1'b1;
  bit         scrub_on = 1'b0;
  bit         drop_waiting = 1'b0;  // offer nothing new but the W beats of accepted bursts

  // DUT signals
  logic       aw_valid;
  logic       aw_ready;
  axi_ax_t    aw;
  logic       w_valid;
  logic       w_ready;
  axi_w_t     w;
  logic       b_valid;
  logic       b_ready;
  axi_b_t     b;
  logic       ar_valid;
  logic       ar_ready;
  axi_ax_t    ar;
  logic       r_valid;
  logic       r_ready;
  axi_r_t     r;
  logic       wr_line_valid;
  logic       wr_line_ready;
  line_addr_t wr_line_addr;
  line_data_t wr_line_data;
  line_strb_t wr_line_strb;
  logic       rd_line_valid;
  logic       rd_line_ready;
  line_addr_t rd_line_addr;
  rob_tag_t   rd_line_rob;
  rob_wr_t    rob_wr;
  logic       scrub_valid;
  logic       scrub_ready;
  line_addr_t scrub_line;
  enq_grant_t enq_grant;
  logic       enq_valid;
  enq_req_t   enq;
  logic       enq_rd_ready;
  logic       enq_wr_ready;
  logic       enq_scrub_ready;
  wr_tag_t    wr_free_entry;
  logic       fill_valid;
  logic       fill_ready;
  wr_tag_t    fill_entry;
  line_data_t fill_data;
  line_strb_t fill_strb;
  logic       wr_idle;
  logic       rd_idle;

  ilo_axi_wr #(
      .ADDR_W(ADDR_W)
  ) u_axi_wr (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .accept_i       (accept),
      .fatal_i        (fatal),
      .aw_valid_i     (aw_valid),
      .aw_ready_o     (aw_ready),
      .aw_i           (aw),
      .w_valid_i      (w_valid),
      .w_ready_o      (w_ready),
      .w_i            (w),
      .b_valid_o      (b_valid),
      .b_ready_i      (b_ready),
      .b_o            (b),
      .wr_line_valid_o(wr_line_valid),
      .wr_line_ready_i(wr_line_ready),
      .wr_line_addr_o (wr_line_addr),
      .wr_line_data_o (wr_line_data),
      .wr_line_strb_o (wr_line_strb),
      .idle_o         (wr_idle)
  );

  ilo_axi_rd #(
      .ADDR_W   (ADDR_W),
      .ROB_SLOTS(ROB_SLOTS)
  ) u_axi_rd (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .accept_i       (accept),
      .fatal_i        (fatal),
      .ar_valid_i     (ar_valid),
      .ar_ready_o     (ar_ready),
      .ar_i           (ar),
      .r_valid_o      (r_valid),
      .r_ready_i      (r_ready),
      .r_o            (r),
      .rd_line_valid_o(rd_line_valid),
      .rd_line_ready_i(rd_line_ready),
      .rd_line_addr_o (rd_line_addr),
      .rd_line_rob_o  (rd_line_rob),
      .rob_wr_i       (rob_wr),
      .idle_o         (rd_idle)
  );

  ilo_enq #(
      .NUM_SID(NUM_SID)
  ) u_enq (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .bank_hash_i      (bank_hash),
      .fatal_i          (fatal),
      .scrub_valid_i    (scrub_valid),
      .scrub_ready_o    (scrub_ready),
      .scrub_line_i     (scrub_line),
      .rd_line_valid_i  (rd_line_valid),
      .rd_line_ready_o  (rd_line_ready),
      .rd_line_addr_i   (rd_line_addr),
      .rd_line_rob_i    (rd_line_rob),
      .wr_line_valid_i  (wr_line_valid),
      .wr_line_ready_o  (wr_line_ready),
      .wr_line_addr_i   (wr_line_addr),
      .wr_line_data_i   (wr_line_data),
      .wr_line_strb_i   (wr_line_strb),
      .enq_grant_o      (enq_grant),
      .enq_o            (enq),
      .enq_rd_ready_i   (enq_rd_ready),
      .enq_wr_ready_i   (enq_wr_ready),
      .enq_scrub_ready_i(enq_scrub_ready),
      .wr_free_entry_i  (wr_free_entry),
      .fill_valid_o     (fill_valid),
      .fill_ready_i     (fill_ready),
      .fill_entry_o     (fill_entry),
      .fill_data_o      (fill_data),
      .fill_strb_o      (fill_strb)
  );

  assign enq_valid = enq_grant.rd || enq_grant.wr || enq_grant.scrub;

  // Reference: AXI beat addresses and byte lanes, written from the AXI rules

  function automatic longint unsigned beat_address(axi_ax_t ax, int n);
    longint unsigned start = ax.addr;
    longint unsigned bytes = 64'(1) << ax.size;
    longint unsigned length = 64'(ax.len) + 1;
    longint unsigned aligned = (start / bytes) * bytes;
    longint unsigned boundary;
    longint unsigned address;
    if (ax.burst == BURST_FIXED || n == 0) return start;
    address = aligned + 64'(n) * bytes;
    if (ax.burst == BURST_WRAP) begin
      boundary = (start / (bytes * length)) * (bytes * length);
      if (address >= boundary + bytes * length) address -= bytes * length;
    end
    return address;
  endfunction

  function automatic longint unsigned line_of(longint unsigned address);
    return (address >> LINE_OFFSET_W) & LineMask;
  endfunction

  // Lanes of beat n: [lower, upper]
  function automatic void beat_lanes(axi_ax_t ax, int n, output int lower, output int upper);
    longint unsigned address = beat_address(ax, n);
    longint unsigned bytes = 64'(1) << ax.size;
    longint unsigned aligned = (address / bytes) * bytes;
    lower = int'(address % LINE_BYTES);
    upper = int'(aligned % LINE_BYTES + bytes - 1);
  endfunction

  // Content that the responder returns for a line, and which lines are poisoned
  function automatic line_data_t line_content(longint unsigned line);
    line_data_t data;
    for (int i = 0; i < 16; i++) data[32*i+:32] = 32'(line) * 32'h9e3779b1 + 32'(i * 7919);
    return data;
  endfunction

  function automatic bit line_poisoned(longint unsigned line);
    return (line % 11) == 5;
  endfunction

  // Address map
  function automatic dram_addr_t map_line(longint unsigned line, bit hash);
    dram_addr_t  a;
    int unsigned bg = int'(line % 4);
    int unsigned col = int'((line / 4) % 16);
    int unsigned ba = int'((line / 64) % 4);
    int unsigned sid = int'((line / 256) % NUM_SID);
    int unsigned row = int'((line / (256 * NUM_SID)) % 32768);
    if (hash) begin
      ba = ba ^ (row % 4);
      bg = bg ^ ((row / 4) % 4);
    end
    a.bank.sid = sid_t'(sid);
    a.bank.bg = bg_t'(bg);
    a.bank.ba = ba_t'(ba);
    a.row = row_t'(row);
    a.col = col_t'(col);
    return a;
  endfunction

  // Stimulus queues and expectations

  typedef struct {
    longint unsigned line;
    line_data_t data;
    line_strb_t strb;
  } wline_t;

  typedef struct {
    longint unsigned line;
    bit last;
  } rbeat_t;

  typedef struct {
    axi_w_t beat;
    int burst;
  } wbeat_t;

  typedef struct {
    rob_tag_t slot;
    longint unsigned line;
    longint unsigned due;
  } pending_t;

  axi_ax_t aw_todo[$];
  wbeat_t w_todo[$];
  axi_ax_t ar_todo[$];

  wline_t exp_wr_lines[$];
  axi_id_t exp_b[$];
  int unsigned burst_line_end[$];  // write lines enqueued when burst k is complete
  longint unsigned exp_rd_visits[$];
  rbeat_t exp_r[NumIds][$];
  pending_t pending[$];
  line_addr_t scrub_todo[$];
  line_addr_t exp_scrub[$];

  int unsigned wr_bursts_queued = 0;
  int unsigned wr_lines_queued = 0;
  int unsigned aw_done = 0;
  int unsigned wr_enq_count = 0;
  int unsigned rd_enq_count = 0;
  int unsigned b_count = 0;
  int unsigned r_count = 0;
  int unsigned r_bursts = 0;
  int unsigned interleaves = 0;
  int unsigned slverr_beats = 0;
  int unsigned b_slverr = 0;
  int unsigned b_okay_after_fatal = 0;
  int unsigned wr_lines_total = 0;
  int unsigned rob_full_cycles = 0;
  bit r_hold = 1'b0;
  bit enq_closed = 1'b0;
  int unsigned ar_taken = 0;
  int unsigned w_taken = 0;
  bit [ROB_SLOTS-1:0] slot_open = '0;
  int w_burst_presented = 0;
  int due[$];

  // Queue a write burst with its W beats and its expected line requests
  task automatic queue_write(axi_ax_t ax, bit full_strobes);
    wline_t cur;
    bit open = 1'b0;
    longint unsigned prev_line = 0;
    for (int n = 0; n <= int'(ax.len); n++) begin
      wbeat_t wb;
      int lower;
      int upper;
      longint unsigned line = line_of(beat_address(ax, n));
      for (int i = 0; i < 16; i++) wb.beat.data[32*i+:32] = $urandom;
      wb.beat.strb = full_strobes ? '1 : {$urandom, $urandom};
      wb.beat.last = (n == int'(ax.len));
      wb.burst = int'(wr_bursts_queued);
      w_todo.push_back(wb);
      if (open && line != prev_line) begin
        exp_wr_lines.push_back(cur);
        wr_lines_queued++;
        open = 1'b0;
      end
      if (!open) begin
        cur.line = line;
        cur.data = '0;
        cur.strb = '0;
        open = 1'b1;
      end
      beat_lanes(ax, n, lower, upper);
      for (int lane = lower; lane <= upper; lane++) begin
        if (wb.beat.strb[lane]) begin
          cur.strb[lane] = 1'b1;
          cur.data[8*lane+:8] = wb.beat.data[8*lane+:8];
        end
      end
      prev_line = line;
    end
    exp_wr_lines.push_back(cur);
    wr_lines_queued++;
    aw_todo.push_back(ax);
    exp_b.push_back(ax.id);
    wr_bursts_queued++;
    burst_line_end.push_back(wr_lines_queued);
  endtask

  task automatic queue_read(axi_ax_t ax);
    bit open = 1'b0;
    longint unsigned prev_line = 0;
    for (int n = 0; n <= int'(ax.len); n++) begin
      rbeat_t rb;
      longint unsigned line = line_of(beat_address(ax, n));
      if (!open || line != prev_line) exp_rd_visits.push_back(line);
      open = 1'b1;
      prev_line = line;
      rb.line = line;
      rb.last = (n == int'(ax.len));
      exp_r[ax.id].push_back(rb);
    end
    ar_todo.push_back(ax);
  endtask

  function automatic axi_ax_t make_ax(axi_id_t id, longint unsigned addr, int len, int size,
                                      axi_burst_e burst);
    axi_ax_t ax;
    ax = '0;
    ax.id = id;
    ax.addr = axi_addr_t'(addr);
    ax.len = 8'(len);
    ax.size = 3'(size);
    ax.burst = burst;
    ax.lock = 1'($urandom_range(0, 1));
    return ax;
  endfunction

  // Random legal burst of any type, INCR kept inside its 4 KB page
  function automatic axi_ax_t random_ax(axi_id_t id);
    int size = $urandom_range(0, 6);
    int kind = $urandom_range(0, 9);
    int len;
    longint unsigned addr = {$urandom, $urandom} & ((64'(1) << AXI_ADDR_W) - 1);
    axi_burst_e burst;
    if (kind < 5) begin
      burst = BURST_INCR;
      len   = (size == 6) ? $urandom_range(0, 7) : $urandom_range(0, 40);
      addr  = addr & ~64'hfff;
      addr  = addr + $urandom_range(0, 4095 - ((len + 1) << size));
    end else if (kind < 8) begin
      burst = BURST_WRAP;
      len   = (1 << $urandom_range(1, 4)) - 1;
      addr  = addr & ~((64'(1) << size) - 1);
    end else begin
      burst = BURST_FIXED;
      len   = $urandom_range(0, 15);
    end
    return make_ax(id, addr, len, size, burst);
  endfunction

  // Drivers

  function automatic bit pass(int pct);
    return $urandom_range(0, 99) >= pct;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_valid <= 1'b0;
      w_valid <= 1'b0;
      ar_valid <= 1'b0;
      scrub_valid <= 1'b0;
    end else if (drop_waiting) begin
      // AW, AR and a W beat of a burst not accepted stay on the port
      if (!(w_valid && !w_ready)) begin
        w_valid <= 1'b0;
        if (w_todo.size() > 0 && pass(gap_pct)) begin
          w_valid <= 1'b1;
          w <= w_todo[0].beat;
          w_burst_presented <= w_todo[0].burst;
          void'(w_todo.pop_front());
        end
      end
    end else begin
      if (!(aw_valid && !aw_ready)) begin
        aw_valid <= 1'b0;
        if (aw_todo.size() > 0 && pass(gap_pct)) begin
          aw_valid <= 1'b1;
          aw <= aw_todo.pop_front();
        end
      end
      // W runs ahead of AW on purpose
      if (!(w_valid && !w_ready)) begin
        w_valid <= 1'b0;
        if (w_todo.size() > 0 && pass(gap_pct)) begin
          w_valid <= 1'b1;
          w <= w_todo[0].beat;
          w_burst_presented <= w_todo[0].burst;
          void'(w_todo.pop_front());
        end
      end
      if (!(ar_valid && !ar_ready)) begin
        ar_valid <= 1'b0;
        if (ar_todo.size() > 0 && pass(gap_pct)) begin
          ar_valid <= 1'b1;
          ar <= ar_todo.pop_front();
        end
      end
      if (!(scrub_valid && !scrub_ready)) begin
        scrub_valid <= 1'b0;
        if (scrub_on && scrub_todo.size() > 0 && $urandom_range(0, 99) < 5) begin
          scrub_valid <= 1'b1;
          scrub_line  <= scrub_todo.pop_front();
        end
      end
    end
  end

  // Scheduler readies, buffer fill ready, R and B readies
  always @(posedge clk) begin
    enq_rd_ready <= pass(stall_pct) && !enq_closed;
    enq_wr_ready <= pass(stall_pct) && !enq_closed;
    enq_scrub_ready <= pass(stall_pct);
    fill_ready <= pass(stall_pct);
    r_ready <= pass(stall_pct) && !r_hold;
    b_ready <= pass(stall_pct);
  end

  // Trivial read data path: answer every read enqueue after a random delay,
  // one line per cycle, in any order
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rob_wr <= '0;
      pending.delete();
    end else begin
      rob_wr.valid <= 1'b0;
      if (enq_valid_q && enq.kind == ENQ_READ) begin
        automatic pending_t p;
        p.slot = enq.rob;
        p.line = enq.line;
        p.due  = cycle + 64'(resp_min) + 64'($urandom_range(0, resp_span));
        pending.push_back(p);
      end
      if (responder_on) begin
        due.delete();
        foreach (pending[i]) if (pending[i].due <= cycle) due.push_back(i);
        if (due.size() > 0) begin
          automatic int pick = due[$urandom_range(0, due.size()-1)];
          rob_wr.valid  <= 1'b1;
          rob_wr.slot   <= pending[pick].slot;
          rob_wr.data   <= line_content(pending[pick].line);
          rob_wr.poison <= line_poisoned(pending[pick].line);
          pending.delete(pick);
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) wr_free_entry <= '0;
    else if (enq_grant.wr) wr_free_entry <= wr_free_entry + 1'b1;
  end

  // The enqueue arbiter registers the payload, so the checks of an enqueue
  // run a cycle after its grant, on copies of what the grant saw
  enq_grant_t grant_q;
  logic       enq_valid_q;
  logic       fill_valid_q;
  logic       fill_ready_q;
  wr_tag_t    fill_entry_q;
  line_data_t fill_data_q;
  line_strb_t fill_strb_q;
  logic       enq_rd_ready_q;
  logic       enq_wr_ready_q;
  logic       enq_scrub_ready_q;
  wr_tag_t    wr_free_entry_q;
  logic       fatal_q;

  always @(posedge clk) begin
    grant_q           <= enq_grant;
    enq_valid_q       <= rst_n && enq_valid;
    fill_valid_q      <= fill_valid;
    fill_ready_q      <= fill_ready;
    fill_entry_q      <= fill_entry;
    fill_data_q       <= fill_data;
    fill_strb_q       <= fill_strb;
    enq_rd_ready_q    <= enq_rd_ready;
    enq_wr_ready_q    <= enq_wr_ready;
    enq_scrub_ready_q <= enq_scrub_ready;
    wr_free_entry_q   <= wr_free_entry;
    fatal_q           <= fatal;
  end

  // Monitors and checks

  task automatic fail(string msg);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, msg);
  endtask

  axi_id_t last_r_id;
  bit last_r_open = 1'b0;
  bit [NumIds-1:0] id_open = '0;
  longint unsigned first_wr_enq;
  longint unsigned last_wr_enq;
  longint unsigned first_rd_enq;
  longint unsigned last_rd_enq;
  longint unsigned first_r;
  longint unsigned last_r;
  longint unsigned last_ar_fire;
  longint unsigned last_rd_enq_cycle;
  longint unsigned last_rob_wr;
  longint unsigned first_r_valid;
  bit watch_r_valid = 1'b0;

  always @(posedge clk) begin
    if (rst_n) begin
      // AW and W order
      // W strictly after its AW
      if (w_valid && w_ready && w_burst_presented >= int'(aw_done))
        fail($sformatf("W beat of burst %0d taken before its AW", w_burst_presented));
      if (aw_valid && aw_ready) aw_done++;
      if (ar_valid && ar_ready) last_ar_fire = cycle;
      if (ar_valid && ar_ready) ar_taken++;
      if (w_valid && w_ready) w_taken++;
      if (!accept && (aw_ready || ar_ready)) fail("ready while not accepting");

      // Enqueue port
      if (fatal_q && enq_valid_q && enq.kind != ENQ_SCRUB) fail("AXI line enqueued after the fatal error");
      if ((32'(grant_q.rd) + 32'(grant_q.wr) + 32'(grant_q.scrub)) > 1)
        fail("more than one grant bit");
      if (grant_q.partial && !grant_q.wr) fail("partial grant without a write");
      if (enq_valid_q) begin
        automatic dram_addr_t expect_addr = map_line(64'(enq.line), bank_hash);
        if (enq.addr !== expect_addr)
          fail($sformatf("line %h mapped to %h, expected %h", enq.line, enq.addr, expect_addr));
        case (enq.kind)
          ENQ_WRITE: begin
            automatic wline_t e;
            if (!enq_wr_ready_q || !fill_valid_q || !fill_ready_q) fail("write enqueued without ready");
            if (!grant_q.wr) fail("write enqueued without its grant bit");
            if (fill_entry_q != wr_free_entry_q) fail("fill entry is not the free entry");
            if (exp_wr_lines.size() == 0) begin
              fail("unexpected write line");
            end else begin
              e = exp_wr_lines.pop_front();
              if (64'(enq.line) != e.line)
                fail($sformatf("write line %h, expected %h", enq.line, e.line));
              if (fill_strb_q != e.strb)
                fail($sformatf("write %h strobes %h, expected %h", enq.line, fill_strb_q, e.strb));
              for (int lane = 0; lane < LINE_BYTES; lane++) begin
                if (e.strb[lane] && fill_data_q[8*lane+:8] != e.data[8*lane+:8])
                  fail($sformatf("write %h byte %0d differs", enq.line, lane));
              end
              if (enq.full != (&e.strb)) fail("full flag wrong");
              if (grant_q.partial == (&e.strb)) fail("partial grant wrong");
            end
            if (first_wr_enq == 0) first_wr_enq = cycle;
            last_wr_enq = cycle;
            wr_enq_count++;
            wr_lines_total++;
          end
          ENQ_READ: begin
            if (!enq_rd_ready_q) fail("read enqueued without ready");
            if (!grant_q.rd) fail("read enqueued without its grant bit");
            if (fill_valid_q) fail("fill on a read enqueue");
            if (exp_rd_visits.size() == 0) begin
              fail("unexpected read line");
            end else begin
              automatic longint unsigned e = exp_rd_visits.pop_front();
              if (64'(enq.line) != e) fail($sformatf("read line %h, expected %h", enq.line, e));
            end
            // A slot may not be handed out again before its line has come back
            if (32'(enq.rob) >= ROB_SLOTS) fail("reorder slot out of range");
            else if (slot_open[enq.rob]) fail($sformatf("slot %0d allocated twice", enq.rob));
            else slot_open[enq.rob] = 1'b1;
            if (first_rd_enq == 0) first_rd_enq = cycle;
            last_rd_enq = cycle;
            last_rd_enq_cycle = cycle - 1;
            rd_enq_count++;
          end
          ENQ_SCRUB: begin
            if (!enq_scrub_ready_q) fail("scrub enqueued without ready");
            if (!grant_q.scrub) fail("scrub enqueued without its grant bit");
            if (exp_scrub.size() == 0 || exp_scrub[0] != enq.line) fail("unexpected scrub line");
            else void'(exp_scrub.pop_front());
          end
          default: fail("bad enqueue kind");
        endcase
      end
      if (scrub_valid && enq_scrub_ready && !enq_grant.scrub)
        fail("scrub passed over");
      // Coverage only: a burst waits in the splitter because no slot is free
      if (u_axi_rd.busy_q && !u_axi_rd.alloc_ready) rob_full_cycles++;
      if (rob_wr.valid) begin
        last_rob_wr = cycle;
        if (!slot_open[rob_wr.slot[$clog2(ROB_SLOTS)-1:0]])
          fail("data for a slot that is not open");
        slot_open[rob_wr.slot[$clog2(ROB_SLOTS)-1:0]] = 1'b0;
      end

      // B: AW order, and only after every line of the burst is enqueued
      if (b_valid && b_ready) begin
        if (exp_b.size() == 0) begin
          fail("unexpected B");
        end else begin
          automatic axi_id_t e = exp_b.pop_front();
          automatic int unsigned need = burst_line_end.pop_front();
          if (b.id != e) fail($sformatf("B id %0d, expected %0d", b.id, e));
          // SLVERR exactly for the bursts not enqueued in full when the PC turned fatal
          if (b.resp == RESP_OKAY) begin
            if (wr_enq_count < need) fail("B before the last line of its burst");
            if (fatal) b_okay_after_fatal++;
          end else if (b.resp == RESP_SLVERR) begin
            if (!fatal) fail("SLVERR B without a fatal error");
            else if (wr_enq_count >= need) fail("SLVERR B for a burst enqueued in full");
            b_slverr++;
          end else begin
            fail($sformatf("BRESP %0d", b.resp));
          end
        end
        b_count++;
      end

      // R: per-ID order, data, RLAST and RRESP
      if (r_valid && watch_r_valid) begin
        first_r_valid = cycle;
        watch_r_valid = 1'b0;
      end
      if (r_valid && r_ready) begin
        if (exp_r[r.id].size() == 0) begin
          fail($sformatf("unexpected R beat on id %0d", r.id));
        end else begin
          automatic rbeat_t e = exp_r[r.id].pop_front();
          if (r.last != e.last)
            fail($sformatf("id %0d RLAST %0d, expected %0d", r.id, r.last, e.last));
          if (fatal) begin
            if (r.resp != RESP_SLVERR) fail("beat after fatal is not SLVERR");
          end else begin
            if (r.resp != (line_poisoned(e.line) ? RESP_SLVERR : RESP_OKAY))
              fail($sformatf("id %0d line %h RRESP %0d", r.id, e.line, r.resp));
            if (!line_poisoned(e.line) && r.data != line_content(e.line))
              fail($sformatf("id %0d R data is not line %h", r.id, e.line));
          end
          if (r.resp == RESP_SLVERR && r.data != '0) fail($sformatf("id %0d SLVERR beat with data", r.id));
          if (r.resp == RESP_SLVERR) slverr_beats++;
        end
        if (last_r_open && r.id != last_r_id && id_open[last_r_id]) interleaves++;
        id_open[r.id] = !r.last;
        last_r_id = r.id;
        last_r_open = 1'b1;
        if (r.last) r_bursts++;
        if (first_r == 0) first_r = cycle;
        last_r = cycle;
        r_count++;
      end
    end
  end

  // Test sequence

  task automatic wait_drained(int limit);
    int waited = 0;
    while (!(aw_todo.size() == 0 && w_todo.size() == 0 && ar_todo.size() == 0 &&
             exp_b.size() == 0 && exp_wr_lines.size() == 0 && exp_rd_visits.size() == 0 &&
             r_outstanding() == 0 && wr_idle && rd_idle && !aw_valid && !w_valid && !ar_valid &&
             exp_scrub.size() == 0)) begin
      @(posedge clk);
      waited++;
      if (waited > limit) begin
        fail($sformatf(
             "not drained after %0d cycles: aw %0d w %0d ar %0d b %0d wl %0d rv %0d r %0d",
             limit,
             aw_todo.size(),
             w_todo.size(),
             ar_todo.size(),
             exp_b.size(),
             exp_wr_lines.size(),
             exp_rd_visits.size(),
             r_outstanding()
             ));
        return;
      end
    end
  endtask

  function automatic int r_outstanding();
    int n = 0;
    for (int i = 0; i < NumIds; i++) n += exp_r[i].size();
    return n;
  endfunction

  task automatic do_reset();
    rst_n  = 1'b0;
    accept = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk) rst_n = 1'b1;
    @(negedge clk) accept = 1'b1;
  endtask

  task automatic check(bit cond, string msg);
    if (!cond) fail(msg);
  endtask

  // A 64-bit master reads and writes 16 beats WRAP from address 72, which
  // comes back to its first line
  task automatic test_wrap_revisit();
    int unsigned visits_before = rd_enq_count;
    int unsigned lines_before = wr_enq_count;
    longint unsigned base = 64'h1234_0000;
    $display("[%0d] wrap revisit", cycle);
    queue_read(make_ax(6'd3, base + 72, 15, 3, BURST_WRAP));
    queue_write(make_ax(6'd3, base + 72, 15, 3, BURST_WRAP), 1'b1);
    wait_drained(2000);
    check(rd_enq_count - visits_before == 3, "WRAP revisit read did not make three visits");
    check(wr_enq_count - lines_before == 3, "WRAP revisit write did not make three lines");
  endtask

  // Every burst type once, full and narrow, reads and writes
  task automatic test_burst_types();
    longint unsigned base = 64'h0040_0000;
    $display("[%0d] burst types", cycle);
    // INCR full size, narrow aligned, narrow unaligned crossing lines
    queue_write(make_ax(6'd1, base + 0, 7, 6, BURST_INCR), 1'b1);
    queue_write(make_ax(6'd2, base + 4096 + 8, 20, 3, BURST_INCR), 1'b0);
    queue_write(make_ax(6'd1, base + 8192 + 61, 9, 2, BURST_INCR), 1'b0);
    queue_read(make_ax(6'd1, base + 0, 7, 6, BURST_INCR));
    queue_read(make_ax(6'd2, base + 4096 + 8, 20, 3, BURST_INCR));
    queue_read(make_ax(6'd1, base + 8192 + 61, 9, 2, BURST_INCR));
    // WRAP full size over four lines, narrow inside one line, narrow over two
    queue_write(make_ax(6'd4, base + 12288 + 128, 3, 6, BURST_WRAP), 1'b1);
    queue_write(make_ax(6'd4, base + 12288 + 48, 7, 2, BURST_WRAP), 1'b0);
    queue_write(make_ax(6'd5, base + 12288 + 96, 15, 3, BURST_WRAP), 1'b0);
    queue_read(make_ax(6'd4, base + 12288 + 128, 3, 6, BURST_WRAP));
    queue_read(make_ax(6'd4, base + 12288 + 48, 7, 2, BURST_WRAP));
    queue_read(make_ax(6'd5, base + 12288 + 96, 15, 3, BURST_WRAP));
    // FIXED full size (one visit of four beats) and narrow unaligned
    queue_write(make_ax(6'd6, base + 16384, 3, 6, BURST_FIXED), 1'b0);
    queue_write(make_ax(6'd6, base + 16384 + 70, 5, 1, BURST_FIXED), 1'b0);
    queue_read(make_ax(6'd6, base + 16384, 3, 6, BURST_FIXED));
    queue_read(make_ax(6'd6, base + 16384 + 70, 255, 0, BURST_FIXED));
    wait_drained(5000);
  endtask

  // One line request per cycle for full-size beats, no bubbles between bursts
  task automatic test_throughput();
    int unsigned wr_before;
    int unsigned rd_before;
    int unsigned r_before;
    longint unsigned base = 64'h0100_0000;
    $display("[%0d] throughput", cycle);
    gap_pct = 0;
    stall_pct = 0;
    // Writes alone
    first_wr_enq = 0;
    wr_before = wr_enq_count;
    for (int k = 0; k < 32; k++)
      queue_write(make_ax(6'(k % 8), base + 64'(k) * 256, 3, 6, BURST_INCR), 1'b1);
    for (int k = 0; k < 16; k++)
      queue_write(make_ax(6'(k % 8), base + 16384 + 64'(k) * 64, 0, 6, BURST_INCR), 1'b1);
    wait_drained(2000);
    check(wr_enq_count - wr_before == 144, "write throughput: wrong line count");
    check(last_wr_enq - first_wr_enq == 143, $sformatf(
          "write lines took %0d cycles for 144 lines", last_wr_enq - first_wr_enq + 1));
    // Reads alone, data returned after a fixed delay
    resp_min = 4;
    resp_span = 0;
    first_rd_enq = 0;
    first_r = 0;
    rd_before = rd_enq_count;
    r_before = r_count;
    for (int k = 0; k < 16; k++)
      queue_read(make_ax(6'(k % 8), base + 64'(k) * 256, 3, 6, BURST_INCR));
    for (int k = 0; k < 32; k++)
      queue_read(make_ax(6'(k % 8), base + 8192 + 64'(k) * 64, 0, 6, BURST_INCR));
    wait_drained(2000);
    check(rd_enq_count - rd_before == 96, "read throughput: wrong visit count");
    check(last_rd_enq - first_rd_enq == 95, $sformatf(
          "read visits took %0d cycles for 96 visits", last_rd_enq - first_rd_enq + 1));
    check(r_count - r_before == 96, "read throughput: wrong beat count");
    check(last_r - first_r == 95, $sformatf("R took %0d cycles for 96 beats", last_r - first_r + 1
          ));
    resp_min  = 2;
    resp_span = 10;
  endtask

  // Register count of an idle read: AR to enqueue 1, reorder write to R valid 3
  task automatic test_latency();
    $display("[%0d] idle read latency", cycle);
    gap_pct = 0;
    stall_pct = 0;
    resp_min = 5;
    resp_span = 0;
    watch_r_valid = 1'b1;
    queue_read(make_ax(6'd9, 64'h0200_0000, 0, 6, BURST_INCR));
    wait_drained(200);
    check(last_rd_enq_cycle == last_ar_fire + 1, $sformatf(
          "AR to enqueue took %0d cycles", last_rd_enq_cycle - last_ar_fire));
    check(first_r_valid == last_rob_wr + 3, $sformatf(
          "reorder write to R valid took %0d cycles", first_r_valid - last_rob_wr));
    resp_min  = 2;
    resp_span = 10;
  endtask

  // With the scheduler closed, AR fills the splitter and the holding register
  // and W fills the output register and the skid entry, then both ports stop
  // until lines leave
  task automatic test_held_requests();
    longint unsigned base = 64'h0300_0000;
    $display("[%0d] held requests", cycle);
    gap_pct = 0;
    stall_pct = 0;
    enq_closed = 1'b1;
    ar_taken = 0;
    w_taken = 0;
    for (int k = 0; k < 4; k++) begin
      queue_read(make_ax(6'(k), base + 64'(k) * 64, 0, 6, BURST_INCR));
      queue_write(make_ax(6'(k), base + 4096 + 64'(k) * 64, 0, 6, BURST_INCR), 1'b1);
    end
    repeat (20) @(posedge clk);
    check(ar_taken == 2, $sformatf("%0d ARs taken with the scheduler closed, expected 2", ar_taken));
    check(w_taken == 2, $sformatf("%0d W beats taken with the scheduler closed, expected 2", w_taken));
    enq_closed = 1'b0;
    wait_drained(200);
    check(ar_taken == 4 && w_taken == 4, "held requests did not all go");
  endtask

  // One ID reading with every spacing, so that a new visit is allocated in
  // the cycle its predecessor sends the last beat
  task automatic test_same_id_spacing();
    $display("[%0d] same-ID spacing", cycle);
    gap_pct   = 0;
    stall_pct = 0;
    resp_min  = 3;
    resp_span = 0;
    for (int gap = 0; gap < 16; gap++) begin
      for (int k = 0; k < 3; k++) begin
        queue_read(make_ax(6'd7, 64'h0400_0000 + 64'(gap * 3 + k) * 64, 0, 6, BURST_INCR));
        repeat (gap + 1) @(posedge clk);
      end
    end
    wait_drained(2000);
    resp_min  = 2;
    resp_span = 10;
  endtask

  // R held off until every reorder slot is taken, then released
  task automatic test_rob_full();
    $display("[%0d] full reorder buffer", cycle);
    gap_pct = 0;
    stall_pct = 0;
    r_hold = 1'b1;
    for (int k = 0; k < 2 * ROB_SLOTS; k++)
      queue_read(make_ax(6'(k % 5), 64'h0500_0000 + 64'(k) * 64, 0, 6, BURST_INCR));
    repeat (4 * ROB_SLOTS) @(posedge clk);
    check(rob_full_cycles > 0, "the reorder buffer never ran full");
    r_hold = 1'b0;
    wait_drained(20 * ROB_SLOTS);
  endtask

  // Random bursts of every kind on a few IDs, with backpressure and scrubs
  task automatic test_random(int bursts);
    $display("[%0d] random, %0d bursts each way", cycle, bursts);
    gap_pct   = 20;
    stall_pct = 25;
    scrub_on  = 1'b1;
    for (int k = 0; k < bursts; k++) begin
      queue_write(random_ax(6'($urandom_range(0, 3))), $urandom_range(0, 1));
      queue_read(random_ax(6'($urandom_range(0, 3))));
      if (k % 8 == 0) begin
        line_addr_t s = line_addr_t'({$urandom} & LineMask);
        scrub_todo.push_back(s);
        exp_scrub.push_back(s);
      end
    end
    wait_drained(200000);
    scrub_on = 1'b0;
  endtask

  // After a fatal error every open read is answered with SLVERR. Every
  // accepted write burst still takes its W beats and gets one B, which is
  // SLVERR unless its last line was enqueued before the error.
  task automatic test_fatal(int unsigned wait_cycles);
    axi_ax_t unaccepted[$];
    $display("[%0d] fatal after %0d cycles", cycle, wait_cycles);
    gap_pct = 0;
    stall_pct = 0;
    responder_on = 1'b0;
    for (int k = 0; k < 12; k++)
      queue_read(make_ax(6'(k % 3), 64'h0300_0000 + 64'(k) * 128, 1, 6, BURST_INCR));
    repeat (20) @(posedge clk);
    gap_pct   = 70;
    stall_pct = 50;
    for (int k = 0; k < 12; k++) begin
      queue_write(make_ax(6'(k % 4), 64'h0310_0000 + 64'(k) * 1024, (k % 3 == 1) ? 1 : 15, 6,
                          BURST_INCR), 1'b1);
      queue_read(make_ax(6'(k % 3), 64'h0320_0000 + 64'(k) * 128, 1, 6, BURST_INCR));
    end
    repeat (wait_cycles) @(posedge clk);
    @(negedge clk) fatal = 1'b1;
    accept = 1'b0;
    drop_waiting = 1'b1;

    // Requests not accepted by now never will be
    if (ar_valid) unaccepted.push_back(ar);
    foreach (ar_todo[i]) unaccepted.push_back(ar_todo[i]);
    for (int i = unaccepted.size() - 1; i >= 0; i--) begin
      repeat (int'(unaccepted[i].len) + 1) void'(exp_r[unaccepted[i].id].pop_back());
    end
    ar_todo.delete();
    aw_todo.delete();
    while (w_todo.size() > 0 && w_todo[$].burst >= int'(aw_done)) void'(w_todo.pop_back());
    for (int unsigned k = aw_done; k < wr_bursts_queued; k++) begin
      void'(exp_b.pop_back());
      void'(burst_line_end.pop_back());
    end
    // A line granted in the cycle before is still checked at the next edge
    @(negedge clk);
    exp_rd_visits.delete();
    exp_wr_lines.delete();
    pending.delete();
    for (int waited = 0; !(w_todo.size() == 0 && exp_b.size() == 0 && r_outstanding() == 0 &&
                           wr_idle && rd_idle); waited++) begin
      @(posedge clk);
      if (waited > 20000) begin
        fail($sformatf("not answered after fatal: w %0d b %0d r %0d", w_todo.size(),
                       exp_b.size(), r_outstanding()));
        break;
      end
    end
    check(slverr_beats > 0, "no SLVERR R after fatal");
    check(b_slverr > 0, "no SLVERR B after fatal");
    $display("[%0d] %0d bursts accepted, %0d SLVERR B, %0d OKAY B after fatal", cycle, aw_done,
             b_slverr, b_okay_after_fatal);
    slot_open = '0;
    fatal = 1'b0;
    drop_waiting = 1'b0;
    responder_on = 1'b1;
    gap_pct = 0;
    stall_pct = 0;
  endtask

  initial begin
    automatic int seed = 1;
    automatic int bursts = 300;
    void'($value$plusargs("SEED=%d", seed));
    void'($value$plusargs("BURSTS=%d", bursts));
    void'($urandom(seed));
    $display("front-end unit test, seed %0d, NUM_SID %0d ROB_SLOTS %0d ADDR_W %0d", seed, NUM_SID,
             ROB_SLOTS, ADDR_W);

    do_reset();
    check(wr_idle && rd_idle, "not idle after reset");
    test_latency();
    test_wrap_revisit();
    test_burst_types();
    test_throughput();
    test_held_requests();
    test_same_id_spacing();
    test_rob_full();
    bank_hash = 1'b1;
    test_random(bursts);
    check(interleaves > 0, "no interleaving of R beats between IDs was seen");
    bank_hash = 1'b0;
    test_fatal(60 + $urandom_range(0, 60));

    // Reset under traffic, then the ports work again
    $display("[%0d] reset under traffic", cycle);
    for (int k = 0; k < 20; k++) begin
      queue_write(random_ax(6'(k % 4)), 1'b1);
      queue_read(random_ax(6'(k % 4)));
    end
    repeat (30) @(posedge clk);
    aw_todo.delete();
    w_todo.delete();
    ar_todo.delete();
    exp_wr_lines.delete();
    exp_b.delete();
    burst_line_end.delete();
    exp_rd_visits.delete();
    for (int i = 0; i < NumIds; i++) exp_r[i].delete();
    pending.delete();
    slot_open = '0;
    wr_enq_count = 0;
    wr_lines_queued = 0;
    wr_bursts_queued = 0;
    aw_done = 0;
    do_reset();
    check(wr_idle && rd_idle, "not idle after reset under traffic");
    test_wrap_revisit();

    $display(
        "writes: %0d lines, %0d B; reads: %0d visits, %0d beats, %0d bursts, %0d interleaves, %0d SLVERR beats",
        wr_lines_total, b_count, rd_enq_count, r_count, r_bursts, interleaves, slverr_beats);
    if (errors == 0) begin
      $display("PASS");
      $finish;
    end else begin
      $display("FAIL: %0d errors", errors);
      $fatal(1);
    end
  end

  // Watchdog
  initial begin
    #20000000;
    $display("FAIL: watchdog");
    $fatal(1);
  end

endmodule
