// AXI4 master bus-functional model with random valid gaps and ready stalls

import ilo_pkg::*;

typedef class ilo_scoreboard;
typedef class ilo_visit;

// Seeded generator (xorshift64*), so a run depends only on +SEED
class ilo_rand;
  longint unsigned state;

  function new(longint unsigned seed);
    state = seed ^ 64'h9E37_79B9_7F4A_7C15;
    if (state == 0) state = 64'h2545_F491_4F6C_DD1D;
    void'(next64());
  endfunction

  function longint unsigned next64();
    state ^= state >> 12;
    state ^= state << 25;
    state ^= state >> 27;
    return state * 64'h2545_F491_4F6C_DD1D;
  endfunction

  function int unsigned next32();
    longint unsigned value = next64();
    return value[63:32];
  endfunction

  // Uniform in [low, high]
  function int unsigned range(int unsigned low, int unsigned high);
    if (high <= low) return low;
    return low + (next32() % (high - low + 1));
  endfunction

  // True with the given percentage
  function bit chance(int unsigned percent);
    return (next32() % 100) < percent;
  endfunction

  function ilo_pkg::line_data_t line();
    ilo_pkg::line_data_t value;
    for (int i = 0; i < ilo_pkg::AXI_DATA_W / 64; i++) value[64*i+:64] = next64();
    return value;
  endfunction
endclass

// Pin-level AXI port of one PC, sampled and driven through the clocking block
interface ilo_axi_if (
    input logic clk_i
);
  import ilo_pkg::*;

typedef class ilo_scoreboard;
typedef class ilo_visit;

  logic            rst_n;
  longint unsigned cycle;

  logic            aw_valid;
  logic            aw_ready;
  axi_ax_t         aw;
  logic            w_valid;
  logic            w_ready;
  axi_w_t          w;
  logic            b_valid;
  logic            b_ready;
  axi_b_t          b;
  logic            ar_valid;
  logic            ar_ready;
  axi_ax_t         ar;
  logic            r_valid;
  logic            r_ready;
  axi_r_t          r;

  clocking cb @(posedge clk_i);
    default input #1step output #0.2;
    input rst_n, cycle, aw_ready, w_ready, b_valid, b, ar_ready, r_valid, r;
    output aw_valid, aw, w_valid, w, b_ready, ar_valid, ar, r_ready;
  endclocking
endinterface

// One AXI burst as issued by the master, with what the scoreboard learns about it
class ilo_axi_txn;
  bit                        write;
  ilo_pkg::axi_ax_t          ax;
  ilo_pkg::line_data_t       data[$];
  ilo_pkg::line_strb_t       strb[$];

  longint unsigned           addr_cycle;
  longint unsigned           first_resp_cycle;
  longint unsigned           done_cycle;
  bit                        accepted;
  bit                        done;
  int unsigned               beats_seen;
  int unsigned               slverr_beats;
  int unsigned               w_beats;
  longint unsigned           w_end;
  ilo_visit                  visits[$];

  function int unsigned beats();
    return int'(ax.len) + 1;
  endfunction

  function string describe();
    return $sformatf("%s id=%0d addr=0x%08h len=%0d size=%0d burst=%s", write ? "WR" : "RD", ax.id,
                     ax.addr, ax.len, ax.size, ax.burst.name());
  endfunction
endclass

class ilo_axi_master;
  virtual ilo_axi_if   vif;
  ilo_scoreboard       sb;
  ilo_rand             rng;
  int unsigned         pc;

  // Traffic shape, in percent per cycle
  int unsigned         aw_gap = 20;
  int unsigned         w_gap = 20;
  int unsigned         ar_gap = 20;
  int unsigned         b_stall = 30;
  int unsigned         r_stall = 30;
  int unsigned         max_reads = 64;
  int unsigned         max_writes = 48;

  ilo_axi_txn          aw_queue[$];
  ilo_axi_txn          w_queue[$];
  ilo_axi_txn          ar_queue[$];
  int unsigned         w_beat = 0;
  int unsigned         reads_open = 0;
  int unsigned         writes_open = 0;
  int unsigned         w_sent = 0;

  bit                  aw_drive = 0;
  bit                  w_drive = 0;
  bit                  ar_drive = 0;
  bit                  b_take = 0;
  bit                  r_take = 0;
  bit                  in_reset = 0;

  function new(virtual ilo_axi_if vif, ilo_scoreboard sb, int unsigned pc, longint unsigned seed);
    this.vif = vif;
    this.sb  = sb;
    this.pc  = pc;
    rng      = new(seed);
  endfunction

  function void set_shape(int unsigned gap, int unsigned stall);
    aw_gap  = gap;
    w_gap   = gap;
    ar_gap  = gap;
    b_stall = stall;
    r_stall = stall;
  endfunction

  // Queue a burst; it is driven in queue order per direction
  function void push(ilo_axi_txn txn);
    if (txn.write) begin
      aw_queue.push_back(txn);
      w_queue.push_back(txn);
    end else begin
      ar_queue.push_back(txn);
    end
  endfunction

  function int unsigned pending();
    return aw_queue.size() + w_queue.size() + ar_queue.size() + reads_open + writes_open;
  endfunction

  function bit idle();
    return pending() == 0;
  endfunction

  // Drop everything (the controller was reset under it)
  function void flush();
    aw_queue.delete();
    w_queue.delete();
    ar_queue.delete();
    w_beat      = 0;
    w_sent      = 0;
    reads_open  = 0;
    writes_open = 0;
    aw_drive    = 0;
    w_drive     = 0;
    ar_drive    = 0;
  endfunction

  task automatic run();
    vif.cb.aw_valid <= 1'b0;
    vif.cb.w_valid  <= 1'b0;
    vif.cb.ar_valid <= 1'b0;
    vif.cb.b_ready  <= 1'b0;
    vif.cb.r_ready  <= 1'b0;
    vif.cb.aw       <= '0;
    vif.cb.w        <= '0;
    vif.cb.ar       <= '0;
    forever begin
      @(vif.cb);
      step();
    end
  endtask

  function automatic void step();
    longint unsigned now = vif.cb.cycle;
    ilo_axi_txn      txn;

    // Everything open is dropped when reset starts. Bursts queued while reset
    // is low are kept and presented from the first cycle after it.
    if (vif.cb.rst_n !== 1'b1) begin
      if (!in_reset) drive_idle();
      in_reset = 1;
      return;
    end
    in_reset = 0;

    // Handshakes of the cycle that just ended. AR is taken before B so that a B
    // in the AR cycle does not count as returned before the AR.
    if (ar_drive && vif.cb.ar_ready) begin
      txn = ar_queue.pop_front();
      reads_open++;
      ar_drive = 0;
      sb.ar_accepted(txn, now);
    end
    if (aw_drive && vif.cb.aw_ready) begin
      txn = aw_queue.pop_front();
      writes_open++;
      aw_drive = 0;
      sb.aw_accepted(txn, now);
    end
    if (w_drive && vif.cb.w_ready) begin
      txn = w_queue[0];
      w_drive = 0;
      sb.w_accepted(txn, w_beat, vif.cb.cycle);
      w_beat++;
      if (w_beat == txn.beats()) begin
        void'(w_queue.pop_front());
        w_beat = 0;
      end
    end
    if (b_take && vif.cb.b_valid) begin
      sb.b_received(vif.cb.b, now);
      if (writes_open > 0) writes_open--;
    end
    if (r_take && vif.cb.r_valid) begin
      sb.r_received(vif.cb.r, now);
      if (vif.cb.r.last && reads_open > 0) reads_open--;
    end

    // Next cycle
    if (!aw_drive && aw_queue.size() > 0 && writes_open < max_writes && !rng.chance(aw_gap)) begin
      aw_drive = 1;
      vif.cb.aw <= aw_queue[0].ax;
    end
    if (!w_drive && w_queue.size() > 0 && !rng.chance(w_gap)) begin
      axi_w_t beat;
      txn        = w_queue[0];
      beat.data  = txn.data[w_beat];
      beat.strb  = txn.strb[w_beat];
      beat.last  = (w_beat == txn.beats() - 1);
      w_drive    = 1;
      vif.cb.w <= beat;
    end
    if (!ar_drive && ar_queue.size() > 0 && reads_open < max_reads && !rng.chance(ar_gap)) begin
      ar_drive = 1;
      vif.cb.ar <= ar_queue[0].ax;
    end
    b_take = !rng.chance(b_stall);
    r_take = !rng.chance(r_stall);

    vif.cb.aw_valid <= aw_drive;
    vif.cb.w_valid  <= w_drive;
    vif.cb.ar_valid <= ar_drive;
    vif.cb.b_ready  <= b_take;
    vif.cb.r_ready  <= r_take;
  endfunction

  function automatic void drive_idle();
    flush();
    b_take = 0;
    r_take = 0;
    vif.cb.aw_valid <= 1'b0;
    vif.cb.w_valid  <= 1'b0;
    vif.cb.ar_valid <= 1'b0;
    vif.cb.b_ready  <= 1'b0;
    vif.cb.r_ready  <= 1'b0;
  endfunction
endclass
