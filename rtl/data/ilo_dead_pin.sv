// Dead-pin mark of one pseudo-channel. Software sets or clears the mark
// through the DEAD_PIN register. Otherwise we count a run of read results
// corrected on one pin alone, all reading that pin at one level, and mark the
// pin once the run reaches the programmed threshold. A correction on one pin
// whose bits differ ends the run. Clean reads, corrections on several pins
// and uncorrectable lines leave it alone. The data paths take the mark's next
// value, so a hardware mark applies to the read result right after the one
// that completed the run. A register write in the same cycle as a completing
// run wins, and raises no event.
`include "ilo_assert.svh"

module ilo_dead_pin
  import ilo_pkg::*;
(
    input  logic          clk_i,
    input  logic          rst_ni,
    input  dead_pin_cfg_t cfg_i,
    input  pin_obs_t      obs_i,
    output dead_pin_t     dead_pin_o,
    output dead_pin_t     mark_next_o,
    output logic          mark_event_o
);

  localparam int unsigned RunW = $bits(cfg_i.threshold);

  typedef logic [RunW-1:0] run_len_t;

  typedef struct packed {
    run_len_t length;
    pin_t     pin;
    logic     level;
  } run_t;

  dead_pin_t mark_d;
  dead_pin_t mark_q;
  run_t      run_d;
  run_t      run_q;
  logic      event_d;
  logic      event_q;

  // What the detector alone would do this cycle
  dead_pin_t found_mark;
  run_t      found_run;
  logic      found_event;

  // Observation that extends or starts a run. Whether either reaches the
  // threshold comes from the registered run alone, so the observation only
  // meets the pin compare on its way to the early mark.
  logic      obs_pin_read;
  logic      obs_same;
  run_len_t  run_grown;
  logic      grown_full;
  logic      fresh_full;
  run_len_t  run_next;
  logic      run_full;

  assign obs_pin_read = obs_i.valid && obs_i.single_pin && obs_i.level_valid &&
                        (32'(obs_i.pin) < NUM_PINS);
  assign obs_same = (run_q.length != '0) && (obs_i.pin == run_q.pin) &&
                    (obs_i.level == run_q.level);
  assign run_grown = run_q.length + 1'b1;
  assign grown_full = run_grown >= cfg_i.threshold;
  assign fresh_full = run_len_t'(1) >= cfg_i.threshold;
  assign run_next = obs_same ? run_grown : run_len_t'(1);
  assign run_full = obs_same ? grown_full : fresh_full;

  // Run and hardware mark
  always_comb begin
    found_mark  = mark_q;
    found_run   = run_q;
    found_event = 1'b0;

    if (mark_q.valid || cfg_i.threshold == '0) begin
      found_run = '0;
    end else if (obs_pin_read) begin
      if (run_full) begin
        found_mark  = '{valid: 1'b1, pin: obs_i.pin, level: obs_i.level};
        found_run   = '0;
        found_event = 1'b1;
      end else begin
        found_run = '{length: run_next, pin: obs_i.pin, level: obs_i.level};
      end
    end else if (obs_i.valid && obs_i.single_pin) begin
      found_run = '0;
    end
  end

  // Register write
  always_comb begin
    mark_d  = found_mark;
    run_d   = found_run;
    event_d = found_event;

    if (cfg_i.set && 32'(cfg_i.pin) < NUM_PINS) begin
      mark_d  = '{valid: 1'b1, pin: cfg_i.pin, level: cfg_i.level};
      run_d   = '0;
      event_d = 1'b0;
    end else if (cfg_i.set || cfg_i.clear) begin
      mark_d  = '0;
      run_d   = '0;
      event_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mark_q  <= '0;
      run_q   <= '0;
      event_q <= 1'b0;
    end else begin
      mark_q  <= mark_d;
      run_q   <= run_d;
      event_q <= event_d;
    end
  end

  // The early mark for the data paths leaves out the register write, which
  // comes from the APB port in its access phase and would otherwise run on
  // into the read path's acceptance term. The data paths take a written mark
  // one cycle later, through mark_q.
  assign dead_pin_o   = mark_q;
  assign mark_next_o  = found_mark;
  assign mark_event_o = event_q;

  `ILO_ASSERT(dp_set_or_clear, !(cfg_i.set && cfg_i.clear))
  `ILO_ASSERT(dp_obs_pin_range, !(obs_i.valid && obs_i.single_pin) || 32'(obs_i.pin) < NUM_PINS)
  `ILO_ASSERT(dp_obs_level_needs_pin, !(obs_i.valid && obs_i.level_valid) || obs_i.single_pin)
  `ILO_ASSERT(dp_mark_pin_range, !mark_q.valid || 32'(mark_q.pin) < NUM_PINS)
  `ILO_ASSERT(dp_mark_clear_is_zero, mark_q.valid || mark_q == '0)
  `ILO_ASSERT(dp_run_grows_below_threshold,
              run_d.length <= run_q.length || run_d.length < cfg_i.threshold)
  `ILO_ASSERT(dp_event_marks, !event_q || mark_q.valid)
  `ILO_ASSERT(dp_no_event_on_write, cfg_i.set || cfg_i.clear |=> !event_q)
  `ILO_ASSERT(dp_next_is_mark, !(cfg_i.set || cfg_i.clear) |-> mark_next_o == mark_d)
  `ILO_ASSERT_KNOWN(dp_mark_known, dead_pin_o)
  `ILO_ASSERT_KNOWN(dp_event_known, mark_event_o)
  `ILO_ASSERT_KNOWN(dp_cfg_known, {cfg_i.set, cfg_i.clear})
  `ILO_ASSERT_KNOWN(dp_obs_valid_known, obs_i.valid)
  `ILO_COVER(dp_hardware_mark, event_q)
  `ILO_COVER(dp_run_broken, obs_i.valid && obs_i.single_pin && !obs_pin_read && run_q.length != '0)

endmodule
