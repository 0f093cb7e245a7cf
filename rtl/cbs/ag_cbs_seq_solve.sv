// Solver requests of the event sequencer, and the checks and trims of their results.
module ag_cbs_seq_solve
  import ag_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  evt_state_e                  state_i,
    input  logic                        accept_i,
    input  logic                        reopen_i,            // fresh solve opened a clock ago
    input  logic                        rebase_i,
    input  tick_t                       t_on_max_i,
    input  tick_t                       t_off_max_i,
    input  tick_t                       t_hold_max_i,
    input  cbs_sol_t                    sol_i,
    input  cbs_sol_t                    early_i,
    input  logic            [DeadW-1:0] dead_lh_i,
    input  logic            [InvMW-1:0] inv_m1_i,
    input  override_state_t             override_state_i,
    input  logic            [      7:0] track_age_i,
    input  logic                        strobed_in_kind_i,
    input  logic                        override_load_i,     // a command waits in the register
    input  logic                        dir_up_i,
    input  logic                        provisional_i,
    input  logic                        early_loaded_i,
    input  logic signed     [TickW+1:0] trim_i,
    input  tick_t                       added_ticks_i,       // added count, in ticks
    input  isum_val_t                   i_work_i,
    input  logic                        pending_i,
    input  logic                        take_mean_i,
    input  logic                        second_beat_i,
    input  isum_val_t                   load_mean_i,
    input  logic                        req_valid_i,
    input  logic                        req_trigger_i,
    input  logic                        req_fresh_i,
    input  cbs_seg_e                    req_seg_i,
    input  ts_t                         req_takeover_i,
    input  ts_t                         req_origin_i,
    input  isum_val_t                   i_trip_i,
    input  isum_val_t                   i_work_next_i,
    input  ts_t                         sample_ts_i,
    input  vcode_t                      code_i,
    input  isum_val_t                   isum_i,
    input  vcode_t                      vref_i,
    input  phase_cnt_t                  n_active_i,
    input  plant_terms_t                terms_i,
    input  logic                        c_scale_valid_i,
    input  c_scale_t                    c_scale_i,           // stage's C over the programmed C_eff
    output cbs_req_t                    req_o,
    output plant_terms_t                solve_terms_o,
    output logic                        result_o,
    output logic                        result_fresh_o,
    output logic                        result_trigger_o,
    output logic                        result_stale_o,
    output logic                        result_cuts_high_o,
    output logic                        result_cut_on_o,
    output logic                        result_cut_off_o,
    output logic                        result_cut_hold_o,
    output tick_t                       load_on_o,
    output tick_t                       load_off_o,
    output tick_t                       load_hold_o,
    output logic                        first_short_o,
    output logic                        early_load_o,
    output tick_t                       early_first_o,
    output tick_t                       early_second_o,
    output tick_t                       early_hold_o,
    output logic                        load_trigger_o,
    output logic                        resolve_due_o,
    output logic                        resolve_fits_o
);

  `include "ag_assert.svh"

  // CONSTANTS
  // A re-solve needs the running interval to last until its result is loaded,
  // which is the solver's latency plus the output register.
  localparam tick_t RequestRest = tick_t'(CbsLatency + 2);

  // A result is loaded in the clock after it and takes the gates one clock later.
  localparam tick_t LoadRest = tick_t'(2);
  localparam logic [7:0] ResultAge = 8'(CbsLatency);
  localparam int unsigned ProvisionalRun = CbsLatency;
  localparam int unsigned EarlyRun = CbsEarlyLatency;
  localparam int unsigned InvPartW = 16;  // top bits of 1 / m1, Q4.12
  localparam int unsigned InvPartFracW = InvPartW - 4;
  localparam int unsigned RiseProdW = ISumW + InvPartW + 1;

  typedef logic signed [TickW+1:0] trim_t;

  function automatic tick_t trim_sat(input trim_t value);
    if (value <= 0) return '0;
    if (value[TickW+1:TickW] != '0) return '1;
    return value[TickW-1:0];
  endfunction

  logic     track_busy;
  cbs_seg_e track_seg;
  logic     track_first;
  logic     track_last;
  tick_t    track_remain;

  assign track_busy   = override_state_i.busy;
  assign track_seg    = override_state_i.seg;
  assign track_first  = override_state_i.first;
  assign track_last   = override_state_i.last;
  assign track_remain = override_state_i.remain;

  // SOLVER PIPE
  // Marks which requests are under way, so that a result can be told apart
  // from one of an earlier event and a re-solve that was asked for can be
  // asked again when its result comes back stale.
  logic [CbsLatency-1:0] pipe_valid_q;
  logic [CbsLatency-1:0] pipe_trigger_q;
  logic [CbsLatency-1:0] pipe_fresh_q;  // a solve from a free or provisional state
  logic                  result;
  logic                  early_result;

  assign result = pipe_valid_q[CbsLatency-1] && sol_i.valid;
  assign early_result   = pipe_valid_q[CbsEarlyLatency-1] && pipe_fresh_q[CbsEarlyLatency-1]
      && early_i.valid;
  assign result_trigger_o = pipe_trigger_q[CbsLatency-1];
  assign result_fresh_o = pipe_fresh_q[CbsLatency-1];
  assign result_o = result;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pipe_valid_q   <= '0;
      pipe_trigger_q <= '0;
      pipe_fresh_q   <= '0;
    end else if (state_i == EvtClose || accept_i) begin
      // A trip taken over a false trip's event drops the results under way
      pipe_valid_q   <= CbsLatency'(req_valid_i);
      pipe_trigger_q <= CbsLatency'(req_valid_i && req_trigger_i);
      pipe_fresh_q   <= CbsLatency'(req_valid_i && req_fresh_i);
    end else begin
      pipe_valid_q   <= {pipe_valid_q[CbsLatency-2:0], req_valid_i};
      pipe_trigger_q <= {pipe_trigger_q[CbsLatency-2:0], req_valid_i && req_trigger_i};
      pipe_fresh_q   <= {pipe_fresh_q[CbsLatency-2:0], req_valid_i && req_fresh_i};
    end
  end

  // RESULT CHECKS
  // A re-solve projected the state through the interval that ran at its
  // request. It is stale when that interval has ended or is about to.
  logic result_stale;
  logic result_cuts_high;

  assign result_stale = !track_busy || track_age_i < ResultAge || track_remain < LoadRest;
  assign result_cuts_high = track_last && track_seg == CbsSegHigh
      && (!sol_i.high_first || {1'b0, sol_i.t_on} + {1'b0, LoadRest} < {1'b0, track_remain});
  assign result_cut_on_o = sol_i.cut && sol_i.t_on == t_on_max_i;
  assign result_cut_off_o = sol_i.cut && sol_i.t_off == t_off_max_i;
  assign result_cut_hold_o = sol_i.cut && sol_i.t_hold == t_hold_max_i;
  assign result_stale_o = result_stale;
  assign result_cuts_high_o = result_cuts_high;

  // SECOND PART
  // A result loaded while the last interval runs starts a new sequence, whose
  // first interval still belongs to the second part of the event. Its requests
  // keep the solver's rounding of high-side pulses below the minimum on-time,
  // which the gate guards would otherwise stretch on every phase.
  logic second_part_q;  // a last interval has run since the solve opened

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      second_part_q <= 1'b0;
    end else if (accept_i || reopen_i || rebase_i) begin
      second_part_q <= 1'b0;
    end else if (state_i == EvtRun && track_last) begin
      second_part_q <= 1'b1;
    end
  end

  // SECOND-PART RE-SOLVES
  // Near the end of a sequence the solution flips between ending on the
  // running side and a minimum on-time pulse on a few LSB of noise. In the
  // second part we therefore re-solve on triggers only, and on a chk or refresh
  // only when the load mean moved by more than 1/8 of the working load of the
  // last request. The bound sits above the few percent by which the trip
  // estimate and the observed means disagree on an unchanged load. The mean
  // settles a beat ahead, so the comparison is registered.
  logic                  in_second_part;
  logic                  load_trigger;
  logic                  load_moved_q;
  isum_val_t             solved_load_q;  // working load of the last request
  logic signed [ISumW:0] load_move;
  logic        [ISumW:0] load_move_abs;
  logic        [ISumW:0] solved_abs;

  assign load_move = {load_mean_i[ISumW-1], load_mean_i} - {solved_load_q[ISumW-1], solved_load_q};
  assign load_move_abs = load_move[ISumW] ? -load_move : load_move;
  assign solved_abs = solved_load_q[ISumW-1] ? -{1'b1, solved_load_q} : {1'b0, solved_load_q};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_moved_q  <= 1'b0;
      solved_load_q <= '0;
    end else begin
      load_moved_q <= load_move_abs > (solved_abs >> 3);
      if (req_o.valid) begin
        solved_load_q <= req_o.i_load;
      end
    end
  end

  // RE-SOLVE REQUEST
  assign in_second_part = track_last || second_part_q;
  assign load_trigger = take_mean_i && (!in_second_part || load_moved_q);
  assign resolve_due_o = (track_first && !in_second_part) || pending_i || load_trigger
      || second_beat_i;
  assign resolve_fits_o = track_busy && !override_load_i && track_remain >= RequestRest
      && strobed_in_kind_i;
  assign load_trigger_o = load_trigger;

  // DEAD TIME BEFORE A HIGH SIDE
  // The high interval of a low-first result loses the low-to-high dead time at
  // its start, while the low sides' body diodes still carry a positive phase
  // current. We add the dead time when the trough is above zero, which holds
  // when t_on is shorter than the ramp from zero to i_work.
  logic        [ InvPartW-1:0] inv_m1_q;
  logic signed [RiseProdW-1:0] rise_prod_q;
  tick_t                       rise_ticks_q;  // high-side clocks from zero to i_work
  logic                        rise_after_low;
  tick_t                       on_after_dead;
  logic                        early_rise;
  tick_t                       early_on_after_dead;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inv_m1_q     <= '0;
      rise_prod_q  <= '0;
      rise_ticks_q <= '0;
    end else begin
      inv_m1_q    <= inv_m1_i[InvMW-1-:InvPartW];
      rise_prod_q <= RiseProdW'(i_work_i) * $signed({1'b0, inv_m1_q});
      if (rise_prod_q < 0) begin
        rise_ticks_q <= '0;
      end else if (rise_prod_q[RiseProdW-2:TickW+InvPartFracW] != '0) begin
        rise_ticks_q <= '1;
      end else begin
        rise_ticks_q <= rise_prod_q[TickW+InvPartFracW-1:InvPartFracW];
      end
    end
  end

  assign rise_after_low = !sol_i.high_first && sol_i.t_on != '0 && sol_i.t_on < rise_ticks_q;
  assign on_after_dead = sat_math#(TickW)::add_unsigned(sol_i.t_on, tick_t'(dead_lh_i));
  assign early_rise = !early_i.high_first && early_i.t_on != '0 && early_i.t_on < rise_ticks_q;
  assign early_on_after_dead = sat_math#(TickW)::add_unsigned(early_i.t_on, tick_t'(dead_lh_i));

  // FIRST RESULT AFTER A PROVISIONAL
  // The first solve plans from the provisional's own takeover, so a first
  // interval of the provisional's side already began with the provisional.
  // The DPWM is given only what is left of it, and nothing when the
  // provisional has run longer. A first interval of the other side is given
  // in full after the clocks that take off the current the provisional added.
  tick_t sol_first;
  logic  same_order;
  trim_t first_rest;
  tick_t first_len;
  logic  first_short;
  tick_t load_on;
  tick_t load_off;

  assign sol_first = sol_i.high_first ? sol_i.t_on : sol_i.t_off;
  assign same_order = sol_i.high_first == dir_up_i;
  assign first_rest  = same_order ? trim_t'({2'b00, sol_first}) - trim_i
      : trim_t'({2'b00, sol_first}) + trim_t'({2'b00, added_ticks_i});
  assign first_short = first_rest <= 0;

  // When an early result has already ended the first interval, the DPWM runs
  // the second one, or the hold of a limited result, which is shortened so
  // that the full result's end holds.
  cbs_seg_e provisional_seg;
  logic     second_running;
  tick_t    sol_second;
  tick_t    load_on_rise;
  trim_t    end_rest;
  trim_t    hold_rest;
  tick_t    second_len;
  tick_t    hold_len;

  assign provisional_seg = dir_up_i ? CbsSegHigh : CbsSegLow;
  assign second_running  = early_loaded_i && track_busy && track_seg != provisional_seg;
  assign sol_second      = sol_i.high_first ? sol_i.t_off : sol_i.t_on;
  assign end_rest        = trim_t'({2'b00, sol_first}) + trim_t'({2'b00, sol_second}) - trim_i;
  assign hold_rest       = trim_t'({2'b00, sol_first}) + trim_t'({2'b00, sol_i.t_hold}) - trim_i;
  assign load_on_rise    = rise_after_low ? on_after_dead : sol_i.t_on;

  always_comb begin
    if (first_short) begin
      first_len = '0;
    end else if (first_rest[TickW+1:TickW] != '0) begin
      first_len = '1;
    end else begin
      first_len = first_rest[TickW-1:0];
    end

    second_len = sol_i.high_first ? sol_i.t_off : load_on_rise;
    hold_len   = sol_i.t_hold;
    if (first_short && same_order && second_running) begin
      if (sol_i.t_hold != '0) hold_len = trim_sat(hold_rest);
      else second_len = trim_sat(end_rest);
    end

    load_on  = load_on_rise;
    load_off = sol_i.t_off;
    if (provisional_i && sol_i.high_first) begin
      load_on  = first_len;
      load_off = second_len;
    end
    if (provisional_i && !sol_i.high_first) begin
      load_off = first_len;
      load_on  = second_len;
    end
  end

  assign load_on_o     = load_on;
  assign load_off_o    = load_off;
  assign load_hold_o   = provisional_i ? hold_len : sol_i.t_hold;
  assign first_short_o = first_short;

  // EARLY RESULT
  // The early instants of the first request come before the full result and
  // only end the provisional's first interval, at the window's ramp bound
  // when the solution is limited. The full result replaces them, and an early
  // result of the other order is left to it.
  trim_t early_trim;
  trim_t early_rest;
  tick_t early_first;
  tick_t early_second;
  trim_t early_end_rest;

  assign early_trim = trim_i - trim_t'(ProvisionalRun - EarlyRun);
  assign early_first = early_i.high_first ? early_i.t_on : early_i.t_off;
  assign early_rest = trim_t'({2'b00, early_first}) - early_trim;
  assign early_end_rest = trim_t'({2'b00, early_i.t_on}) + trim_t'({2'b00, early_i.t_off})
      - early_trim;
  assign early_load_o = early_result && provisional_i && state_i == EvtSolve
      && early_i.high_first == dir_up_i && !early_i.radicand_neg;

  always_comb begin
    early_second = early_i.high_first ? early_i.t_off : early_rise ? early_on_after_dead : early_i.t_on;
    if (early_rest <= 0 && !early_i.limited) early_second = trim_sat(early_end_rest);
  end

  assign early_first_o  = trim_sat(early_rest);
  assign early_second_o = early_second;
  assign early_hold_o   = early_i.t_hold;

  // SOLVER REQUEST
  always_comb begin
    req_o             = '0;
    req_o.valid       = req_valid_i;
    req_o.second_half = state_i == EvtRun && in_second_part;
    req_o.seg         = req_seg_i;
    req_o.ts          = sample_ts_i;
    req_o.takeover    = req_takeover_i;
    req_o.origin      = req_origin_i;
    req_o.code        = code_i;
    req_o.vref        = vref_i;
    req_o.isum        = isum_i;
    req_o.i_load      = accept_i ? i_trip_i : i_work_next_i;
    req_o.n_active    = n_active_i;
  end

  // PLANT TERMS OF THE REQUEST
  // A landed event's requests take the stage's C from the fit's ratio, so
  // that the landing brings the output to the reference together with the
  // current to the load. The product is taken in two slices of C_eff,
  // joined and limited a clock later with its flag beside it, so a new ratio
  // applies from the second clock after it. The landing stays marked after
  // the close, so the flag ends with the event and never reaches the first
  // request of the next one.
  localparam int unsigned CProdW = CGainW + CScaleW;
  localparam int unsigned CLowW = CGainW / 2;
  localparam int unsigned CHighW = CGainW - CLowW;

  logic [CLowW+CScaleW-1:0]  c_low_q;
  logic [CHighW+CScaleW-1:0] c_high_q;
  logic [CProdW-1:0]         c_prod;
  logic              c_prod_valid_q;
  logic [CGainW-1:0] c_landed_q;
  logic              c_scaled_q;

  assign c_prod = CProdW'(c_low_q) + (CProdW'(c_high_q) << CLowW);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c_low_q        <= '0;
      c_high_q       <= '0;
      c_prod_valid_q <= 1'b0;
      c_landed_q     <= '0;
      c_scaled_q     <= 1'b0;
    end else begin
      c_low_q        <= (CLowW + CScaleW)'(terms_i.c_gain[CLowW-1:0]) *
          (CLowW + CScaleW)'(c_scale_i);
      c_high_q       <= (CHighW + CScaleW)'(terms_i.c_gain[CGainW-1:CLowW]) *
          (CHighW + CScaleW)'(c_scale_i);
      c_prod_valid_q <= c_scale_valid_i && state_i != EvtIdle && !accept_i;
      c_scaled_q     <= c_prod_valid_q && state_i != EvtIdle && !accept_i;
      if (c_prod[CProdW-1:CGainW+CScaleFracW] != '0) begin
        c_landed_q <= '1;
      end else begin
        c_landed_q <= c_prod[CGainW+CScaleFracW-1:CScaleFracW];
      end
    end
  end

  logic unused_c_prod;
  assign unused_c_prod = ^c_prod[CScaleFracW-1:0];

  always_comb begin
    solve_terms_o = terms_i;
    if (c_scaled_q && !accept_i) solve_terms_o.c_gain = c_landed_q;
  end

  // Result fields that only the solver's own checks and the event log read
  logic unused_fields;
  assign unused_fields = ^{sol_i.hold_duty, sol_i.limited, sol_i.radicand_neg, sol_i.headroom_low,
                           sol_i.takeover,
                           early_i.hold_duty, early_i.cut,
                           early_i.headroom_low, early_i.takeover,
                           override_state_i.release_edge, override_state_i.high,
                           override_state_i.hold, inv_m1_i[InvMW-InvPartW-1:0]};

  // CHECKS
  `AG_ASSERT(SolverAnswers, pipe_valid_q[CbsLatency-1] |-> sol_i.valid)
  `AG_ASSERT_NEVER(ScaledAtTrip, req_o.valid && accept_i && solve_terms_o.c_gain != terms_i.c_gain)
  `AG_COVER(CoverScaled, req_o.valid && solve_terms_o.c_gain != terms_i.c_gain)
  `AG_COVER(CoverStale, result && state_i == EvtRun && result_stale)
  `AG_COVER(CoverKeepHigh, result && state_i == EvtRun && !result_stale && result_cuts_high)

endmodule
