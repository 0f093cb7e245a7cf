// Event sequencer: detect, solve, override, handback, settle and log of each transient.
module ag_cbs_seq
  import ag_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  cfg_cbs_t                    cfg_i,
    input  mode_e                       mode_i,
    input  logic                        commit_i,
    input  logic                        run_i,
    input  logic                        kill_i,
    input  phase_mask_t                 oc_cut_i,
    input  tdet_t                       tdet_i,
    input  vcode_t                      vref_i,
    input  vinsample_t                  vin_i,
    input  phase_cnt_t                  n_active_i,
    input  ts_t                         now_i,
    input  duty_t                       duty_i,
    input  logic            [DeadW-1:0] dead_lh_i,
    input  plant_terms_t                terms_i,
    input  override_state_t             override_state_i,
    input  cbs_sol_t                    sol_i,
    input  cbs_sol_t                    early_i,
    output cbs_req_t                    req_o,
    output vincode_t                    vin_code_o,
    output override_t                   override_o,
    output logic                        freeze_o,
    output logic                        preset_o,
    output duty_t                       preset_duty_o,
    output logic                        event_open_o,
    output isum_val_t                   i_work_o,
    output evt_rec_t                    evt_o
);

  `include "ag_assert.svh"

  // CONSTANTS
  localparam int unsigned ElapsedW = 20;  // clocks since the trip, past the longest timeout
  localparam int unsigned CountW = 8;
  localparam int unsigned HeadroomW = 18;
  localparam int unsigned TakeoverW = 16;

  // A re-solve needs the running interval to last until its result is loaded,
  // which is the solver's latency plus the output register.
  localparam tick_t RequestRest = tick_t'(CbsLatency + 2);

  // A result is loaded in the clock after it and takes the gates one clock later.
  localparam tick_t LoadRest = tick_t'(2);
  localparam ts_t TakeoverLead = ts_t'(CbsLatency + OverrideLead);
  localparam logic [7:0] ResultAge = 8'(CbsLatency);

  // The provisional interval runs until a result of the first request
  // replaces it. It is long enough for the full result, in case the early one
  // is ignored.
  localparam tick_t ProvisionalLen = tick_t'(CbsLatency + 8);
  localparam int unsigned ProvisionalRun = CbsLatency;
  localparam int unsigned EarlyRun = CbsEarlyLatency;
  localparam int unsigned InvPartW = 16;  // top bits of 1 / m1, Q4.12
  localparam int unsigned InvPartFracW = InvPartW - 4;
  localparam int unsigned RiseProdW = ISumW + InvPartW + 1;
  localparam int unsigned AgeW = 8;

  // After a fault that discredits the observed load, the removal waits until
  // the distance count from the fault's own beat has come through the excess
  // pipeline.
  localparam int unsigned WaitW = 3;
  localparam logic [WaitW-1:0] RemoveWait = WaitW'(6);

  typedef logic [ElapsedW-1:0] elapsed_t;
  typedef logic [CountW-1:0] count_t;
  typedef logic signed [HeadroomW-1:0] headroom_t;
  typedef logic [AgeW-1:0] age_t;
  typedef logic signed [TickW+1:0] trim_t;

  typedef enum logic [2:0] {
    EvtIdle     = 3'd0,
    EvtSolve    = 3'd1,  // first result under way
    EvtRun      = 3'd2,  // override loaded, re-solves
    EvtHandback = 3'd3,
    EvtSettle   = 3'd4,
    EvtClose    = 3'd5,
    EvtRemove   = 3'd6   // removing the current of an override that fell back
  } evt_state_e;

  function automatic isum_val_t add_sat(input isum_val_t a, input isum_val_t b);
    logic signed [ISumW:0] sum;
    sum = {a[ISumW-1], a} + {b[ISumW-1], b};
    if (sum[ISumW] != sum[ISumW-1]) begin
      add_sat = sum[ISumW] ? {1'b1, {(ISumW - 1) {1'b0}}} : {1'b0, {(ISumW - 1) {1'b1}}};
    end else begin
      add_sat = sum[ISumW-1:0];
    end
  endfunction

  function automatic tick_t tick_bump(input tick_t value, input logic on);
    return value + tick_t'(on && value != '1);
  endfunction

  function automatic tick_t tick_add_sat(input tick_t a, input tick_t b);
    logic [TickW:0] sum;
    sum = {1'b0, a} + {1'b0, b};
    return sum[TickW] ? '1 : sum[TickW-1:0];
  endfunction

  function automatic tick_t trim_sat(input trim_t value);
    if (value <= 0) return '0;
    if (value[TickW+1:TickW] != '0) return '1;
    return value[TickW-1:0];
  endfunction

  // STATE
  evt_state_e                 state_q;
  evt_state_e                 state_d;
  fallback_e                  fallback_q;
  fallback_e                  fallback_d;
  logic                       dir_up_q;
  logic                       dir_up_d;
  ts_t                        trip_ts_q;
  ts_t                        trip_ts_d;
  isum_val_t                  i_base_q;
  isum_val_t                  i_base_d;
  isum_val_t                  i_work_q;
  isum_val_t                  i_work_d;
  isum_val_t                  di_est_q;
  isum_val_t                  di_est_d;
  logic                       second_q;
  logic                       second_d;
  logic                       interrupted_q;
  logic                       interrupted_d;
  logic                       close_after_q;  // the handback is followed by the close
  logic                       close_after_d;
  logic                       pending_q;  // a re-solve waits for the next usable sample
  logic                       pending_d;
  logic                       pending_second_q;  // the waiting re-solve follows a second step
  logic                       pending_second_d;
  logic                       solve_wait_q;  // a fresh solve waits for the next usable sample
  logic                       solve_wait_d;
  logic                       second_part_q;  // a last interval has run since the solve opened
  logic                       provisional_q;  // the first result replaces a provisional interval
  logic                       provisional_d;
  logic                       early_loaded_q;  // an early result ended the provisional
  logic                       early_loaded_d;
  cbs_seg_e                   provisional_seg;
  trim_t                      trim_q;  // clocks of the first interval that the provisional ran
  trim_t                      trim_d;
  ts_t                        origin_q;  // takeover of the event's first solve
  ts_t                        origin_d;
  duty_t                      duty_hold_q;
  duty_t                      duty_hold_d;
  elapsed_t                   elapsed_q;
  elapsed_t                   elapsed_d;
  count_t                     settle_q;
  count_t                     settle_d;
  tick_t                      t_on_q;
  tick_t                      t_off_q;
  tick_t                      t_hold_q;
  logic                       took_q;  // the override has driven the gates
  logic       [TakeoverW-1:0] takeover_q;
  override_t                  override_q;
  override_t                  override_d;
  logic                       cut_on_q;
  logic                       cut_off_q;
  logic                       cut_hold_q;
  logic                       cut_on_d;
  logic                       cut_off_d;
  logic                       cut_hold_d;
  logic       [    WaitW-1:0] wait_q;  // clocks until the removal is loaded
  logic       [    WaitW-1:0] wait_d;

  // INPUT TERMS
  logic                       tob;
  logic                       beat_ok;
  logic                       sample_ok;
  logic                       accept;
  logic                       interrupt;
  logic                       timeout;
  logic                       chk_ok;
  logic                       chk_bad;
  logic                       second_beat;
  logic                       false_beat;
  dev_t                       dev_abs;
  logic                       in_band;

  assign tob             = mode_i == ModeTob || mode_i == ModeTobAdaptive;
  assign beat_ok         = tdet_i.beat && tdet_i.ok;
  assign sample_ok       = beat_ok && tdet_i.isum_ok;
  assign accept          = state_q == EvtIdle && tdet_i.beat && tdet_i.trip && tob && run_i;
  assign interrupt       = kill_i || !run_i || commit_i;
  assign timeout         = elapsed_q >= elapsed_t'({cfg_i.settle_timeout, 3'b000});
  assign second_beat     = tdet_i.beat && tdet_i.second;
  assign chk_ok          = tdet_i.beat && tdet_i.chk && !tdet_i.plaus_fault && !second_beat;
  assign chk_bad         = tdet_i.beat && tdet_i.chk && tdet_i.plaus_fault && !second_beat;
  assign false_beat      = tdet_i.beat && tdet_i.false_trip;
  assign dev_abs         = tdet_i.dev[DevW-1] ? -tdet_i.dev : tdet_i.dev;
  assign in_band         = dev_abs <= cfg_i.settle_band;
  assign provisional_seg = dir_up_q ? CbsSegHigh : CbsSegLow;

  // TRIP ESTIMATE
  // The observer takes the capacitor's discharge between the step and the
  // first sample that sees it for load current, so di_cur overstates a step by
  // up to a sample period over ESR C_eff. We take that bound off. The factor
  // is registered from the plant terms to keep the trip path short.
  localparam int unsigned SampleTicks = 8;  // voltage sample period
  localparam int unsigned DerateW = 5;  // Q0.8, at most 31 / 256
  localparam int unsigned DerateFracW = 8;
  localparam int unsigned DerateFullW = InvTauW + 4;
  localparam int unsigned DerateLsb = InvTauFracW - DerateFracW;
  localparam int unsigned TripSumW = ISumW + DerateFracW + 2;

  typedef logic signed [TripSumW-1:0] trip_sum_t;

  logic      [DerateFullW-1:0] derate_full;
  logic      [    DerateW-1:0] derate_q;
  trip_sum_t                   trip_sum;
  logic      [        ISumW:0] pair_sum;
  isum_val_t                   i_trip;

  assign derate_full = DerateFullW'(terms_i.inv_tau) * DerateFullW'(SampleTicks);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      derate_q <= '0;
    end else if (derate_full[DerateFullW-1:DerateLsb+DerateW] != '0) begin
      derate_q <= '1;
    end else begin
      derate_q <= derate_full[DerateLsb+DerateW-1:DerateLsb];
    end
  end

  // One sum, so that the product and both terms share a single carry chain.
  // The result lies between i_base and i_base + di_cur, so it saturates only
  // where that sum does, which is known before the long carry settles.
  assign trip_sum = (trip_sum_t'(tdet_i.i_base) <<< DerateFracW)
      + (trip_sum_t'(tdet_i.di_cur) <<< DerateFracW)
      - trip_sum_t'(tdet_i.di_cur) * trip_sum_t'({1'b0, derate_q});
  assign pair_sum = {tdet_i.i_base[ISumW-1], tdet_i.i_base}
      + {tdet_i.di_cur[ISumW-1], tdet_i.di_cur};

  always_comb begin
    if (pair_sum[ISumW] == pair_sum[ISumW-1]) begin
      i_trip = trip_sum[DerateFracW+:ISumW];
    end else if (pair_sum[ISumW]) begin
      i_trip = {1'b1, {(ISumW - 1) {1'b0}}};
    end else begin
      i_trip = {1'b0, {(ISumW - 1) {1'b1}}};
    end
  end

  // INPUT VOLTAGE AND HEADROOM
  vincode_t  vin_code_q;
  logic      headroom_low_q;
  headroom_t headroom;

  assign headroom = headroom_t'({vin_code_q, 2'b00}) - headroom_t'(vref_i[VCodeW-1:VoutMvPerLsbShift]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vin_code_q     <= '0;
      headroom_low_q <= 1'b1;
    end else begin
      if (vin_i.beat && vin_i.ok) begin
        vin_code_q <= vin_i.code;
      end
      headroom_low_q <= headroom < headroom_t'(cfg_i.headroom_mv);
    end
  end

  // PRE-EVENT DUTY AND OBSERVED LOAD
  logic      low_side;
  logic      low_sample;
  logic      refresh;
  duty_t     pre_duty;
  duty_t     preset_duty;
  isum_val_t load_mean;
  logic      learn;

  vcode_t    vref_q;
  logic      vref_moved;

  assign learn      = sample_ok && state_q == EvtIdle && !accept && in_band;
  assign vref_moved = vref_i != vref_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vref_q <= '0;
    end else begin
      vref_q <= vref_i;
    end
  end

  ag_cbs_seq_load u_load (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .duty_i      (duty_i),
      .beat_ok_i   (beat_ok),
      .sample_ok_i (sample_ok),
      .i_load_i    (tdet_i.i_load),
      .run_i       (run_i),
      .learn_i     (learn),
      .vref_moved_i(vref_moved),
      .n_active_i  (n_active_i),
      .i_from_i    (i_base_d),
      .i_to_i      (i_work_d),
      .pre_hold_i  (duty_hold_d),
      .low_side_i  (low_side),
      .low_sample_i(low_sample),
      .second_i    (second_beat),
      .refresh_o   (refresh),
      .preset_o    (preset_duty),
      .pre_duty_o  (pre_duty),
      .load_mean_o (load_mean)
  );

  // DUTY BEFORE THE BAND WAS LEFT
  // A step whose ESR jump stays under the threshold trips only once the droop
  // has crept over it, and by then the compensator has answered the droop for
  // several updates. The pre-event duty therefore stops with the first valid
  // sample outside the settle band.
  logic  last_in_band_q;
  logic  band_take_q;
  duty_t band_duty_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_in_band_q <= 1'b0;
      band_take_q    <= 1'b0;
      band_duty_q    <= '0;
    end else begin
      if (beat_ok) begin
        last_in_band_q <= in_band;
      end
      band_take_q <= beat_ok && last_in_band_q;
      if (band_take_q || !run_i) begin
        band_duty_q <= pre_duty;
      end
    end
  end

  // OVERRIDE PROGRESS
  // The DPWM reports the running interval. The sequencer keeps only how long
  // its kind has run and which of the loaded intervals were cut.
  logic     track_busy;
  cbs_seg_e track_seg;
  logic     track_first;
  logic     track_last;
  tick_t    track_remain;
  age_t     track_age;
  logic     track_cut_end;
  logic     kind_fresh;
  logic     strobed_in_kind;

  assign track_busy   = override_state_i.busy;
  assign track_seg    = override_state_i.seg;
  assign track_first  = override_state_i.first;
  assign track_last   = override_state_i.last;
  assign track_remain = override_state_i.remain;

  cbs_seg_e seg_prev_q;
  age_t     age_next_q;
  ts_t      kind_start_q;  // clock in which the running kind began
  logic     first_cut_q;
  logic     hold_cut_q;
  logic     last_cut_q;
  logic     part_cut;
  logic     part_ends;
  logic     loading;

  assign kind_fresh = track_seg != seg_prev_q;
  assign track_age  = kind_fresh ? '0 : age_next_q;

  // A sample was strobed while the running kind ran when its strobe is not
  // before the kind began. Comparing strobe times keeps the clock count out
  // of this path.
  ts_t since_start;

  assign since_start = tdet_i.ts - kind_start_q;
  assign strobed_in_kind = !kind_fresh && (age_next_q == '1 || !since_start[TsW-1]);

  assign loading = override_q.load && !override_q.abort;
  assign part_ends = track_busy && track_remain == tick_t'(1) && !override_q.load
      && !override_q.abort;

  always_comb begin
    if (track_first) begin
      part_cut = first_cut_q;
    end else if (track_last) begin
      part_cut = last_cut_q;
    end else begin
      part_cut = track_busy && hold_cut_q;
    end
  end

  assign track_cut_end = part_ends && part_cut;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seg_prev_q   <= CbsSegFree;
      age_next_q   <= age_t'(1);
      kind_start_q <= '0;
      first_cut_q  <= 1'b0;
      hold_cut_q   <= 1'b0;
      last_cut_q   <= 1'b0;
    end else begin
      seg_prev_q <= track_seg;
      age_next_q <= track_age + age_t'(track_age != '1);
      if (kind_fresh) begin
        kind_start_q <= now_i;
      end
      if (loading) begin
        first_cut_q <= override_q.high_first ? cut_on_q : cut_off_q;
        hold_cut_q  <= cut_hold_q;
        last_cut_q  <= override_q.high_first ? cut_off_q : cut_on_q;
      end
    end
  end

  // ADDED CURRENT
  tick_t excess_ticks;
  logic  excess;
  logic  excess_clear;

  // Counted from each trip and from each fresh solve after a second step. The
  // override is idle when a fresh solve opens, so the clear may come a clock
  // late there, which keeps the next state out of this path.
  logic  reopen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reopen_q <= 1'b0;
    end else begin
      reopen_q <= state_q != EvtIdle && state_q != EvtSolve && state_d == EvtSolve;
    end
  end

  assign excess_clear = accept || reopen_q;

  // LOAD AFTER A FAULT
  // After a plausibility fault the fit is kept unless it lies past the load
  // before the event, beyond a margin of the detector's reset ABS. An offset of
  // the voltage moves the observer alone and leaves the fit there, while a
  // wrong ESR throws the fit past the load before the event. A fit beyond the
  // observed load lands on that load, because a removal can only undo the
  // override and would hand back with the current still short of the step.
  localparam isum_val_t FitMargin = isum_val_t'(107);

  typedef logic signed [ISumW+1:0] wide_load_t;

  localparam wide_load_t LoadMax = wide_load_t'({1'b0, {(ISumW - 1) {1'b1}}});
  localparam wide_load_t LoadMin = wide_load_t'(isum_val_t'({1'b1, {(ISumW - 1) {1'b0}}}));

  isum_val_t  fit_load;
  wide_load_t fit_sum;  // not saturated
  logic       fit_over;
  logic       fit_under;
  wide_load_t fit_base;  // fit_load - i_base
  wide_load_t fit_pre;  // fit_load - pre_mean_q, before saturation
  wide_load_t fit_mean;  // fit_load - land_mean_q
  wide_load_t base_wide;
  wide_load_t mean_wide;
  isum_val_t  pre_mean_q;  // load mean at the first sample of the trip's pair
  wide_load_t pre_wide;
  wide_load_t pre_gap_q;  // i_base - pre_mean_q
  isum_val_t  land_mean_q;  // load mean, held at pre_mean_q when it lies past it
  wide_load_t land_gap_q;  // i_base - land_mean_q
  wide_load_t land_wide;
  logic       fit_short;  // fit on the far side of the load before the event
  logic       fit_ok;
  logic       land_on_base;
  logic       land_on_mean;
  isum_val_t  land_load;
  logic       land;

  assign fit_load  = add_sat(i_base_q, tdet_i.di_cap);
  assign base_wide = wide_load_t'(i_base_q);
  assign mean_wide = wide_load_t'(load_mean);
  assign pre_wide  = wide_load_t'(pre_mean_q);
  assign land_wide = wide_load_t'(land_mean_q);

  // A landing on the load before the event takes the mean of eight samples,
  // which spreads less than the four of i_base. The trip beat itself is left
  // out, so the value stays that of the pair's first sample.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pre_mean_q <= '0;
    end else if (state_q == EvtIdle && sample_ok && !accept) begin
      pre_mean_q <= load_mean;
    end
  end

  // The observer's mean reads the end of a code offset as a load change and
  // can fall past the load before the event. The mean moves only with usable
  // beats, so it is held a clock ahead of the chk that reads it, together
  // with its distance from i_base, which keeps i_base off the chk's path.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pre_gap_q   <= '0;
      land_mean_q <= '0;
      land_gap_q  <= '0;
    end else begin
      pre_gap_q <= base_wide - pre_wide;
      if (dir_up_q ? (load_mean < pre_mean_q) : (load_mean > pre_mean_q)) begin
        land_mean_q <= pre_mean_q;
        land_gap_q  <= base_wide - pre_wide;
      end else begin
        land_mean_q <= load_mean;
        land_gap_q  <= base_wide - mean_wide;
      end
    end
  end

  // The differences come from the unsaturated sum, and the overflow picks the
  // saturated fit's own, so the fit's adder runs beside the comparisons
  // instead of ahead of them.
  assign fit_sum   = base_wide + wide_load_t'(tdet_i.di_cap);
  assign fit_over  = fit_sum > LoadMax;
  assign fit_under = fit_sum < LoadMin;

  always_comb begin
    if (fit_over) begin
      fit_base = LoadMax - base_wide;
      fit_mean = LoadMax - land_wide;
    end else if (fit_under) begin
      fit_base = LoadMin - base_wide;
      fit_mean = LoadMin - land_wide;
    end else begin
      fit_base = wide_load_t'(tdet_i.di_cap);
      fit_mean = wide_load_t'(tdet_i.di_cap) + land_gap_q;
    end
  end

  // Only the sign of fit_pre is used. Where saturation would change it, the
  // pre-trip mean sits at the limit and equals the saturated fit, so the
  // landing's load is the same and fit_pre stays off the overflow's select.
  assign fit_pre = wide_load_t'(tdet_i.di_cap) + pre_gap_q;

  always_comb begin
    if (dir_up_q) begin
      fit_short    = fit_base < -wide_load_t'(FitMargin);
      land_on_base = fit_pre < 0;
      land_on_mean = fit_mean > 0;
    end else begin
      fit_short    = fit_base > wide_load_t'(FitMargin);
      land_on_base = fit_pre > 0;
      land_on_mean = fit_mean < 0;
    end
  end

  assign land_load = land_on_mean ? land_mean_q : land_on_base ? pre_mean_q : fit_load;

  assign fit_ok = !fit_short;
  assign land   = chk_bad && fit_ok;

  // REMOVAL REFERENCE
  // A plausibility fault whose fit is kept, or a false trip, discredits the
  // observed load, so from that beat on the surplus is taken against the
  // fit's load or, after a false trip, against the load before the event.
  logic      rebase;
  isum_val_t ref_now;
  logic      ref_hold_q;
  isum_val_t ref_q;
  isum_val_t excess_load;
  logic      mean_behind;
  isum_val_t observed_load;

  // The observer reads a jump of the voltage code as capacitor current, for
  // instance where a code offset ends, and its mean can then fall behind the
  // load before the event. The removal never goes past that load.
  assign mean_behind   = dir_up_q ? (mean_wide < base_wide) : (mean_wide > base_wide);
  assign observed_load = mean_behind ? i_base_q : load_mean;

  assign rebase = (state_q == EvtSolve || state_q == EvtRun) && !interrupt && !timeout
      && oc_cut_i == '0 && (land || false_beat);
  assign ref_now = land ? land_load : i_base_q;
  assign excess_load = rebase ? ref_now : ref_hold_q ? ref_q : observed_load;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_hold_q <= 1'b0;
      ref_q      <= '0;
    end else if (excess_clear) begin
      ref_hold_q <= 1'b0;
    end else if (rebase) begin
      ref_hold_q <= 1'b1;
      ref_q      <= ref_now;
    end
  end

  // SECOND PART
  // A result loaded while the last interval runs starts a new sequence, whose
  // first interval still belongs to the second part of the event. Its requests
  // keep the solver's rounding of high-side pulses below the minimum on-time,
  // which the gate guards would otherwise stretch on every phase.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      second_part_q <= 1'b0;
    end else if (accept || reopen_q || rebase) begin
      second_part_q <= 1'b0;
    end else if (state_q == EvtRun && track_last) begin
      second_part_q <= 1'b1;
    end
  end

  ag_cbs_seq_excess u_excess (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .terms_i         (terms_i),
      .n_active_i      (n_active_i),
      .clear_i         (excess_clear),
      .rebase_i        (rebase),
      .dir_up_i        (dir_up_q),
      .override_state_i(override_state_i),
      .sample_i        (sample_ok),
      .isum_i          (tdet_i.isum),
      .age_i           (now_i - tdet_i.ts),
      .load_i          (excess_load),
      .ticks_o         (excess_ticks)
  );

  assign excess = excess_ticks != '0;

  // SOLVER PIPE
  // Marks which requests are under way, so that a result can be told apart
  // from one of an earlier event and a re-solve that was asked for can be
  // asked again when its result comes back stale.
  logic     [CbsLatency-1:0] pipe_valid_q;
  logic     [CbsLatency-1:0] pipe_trigger_q;
  logic     [CbsLatency-1:0] pipe_fresh_q;  // a solve from a free or provisional state
  logic                      req_valid;
  logic                      req_trigger;
  logic                      req_fresh;
  cbs_seg_e                  req_seg;
  ts_t                       req_takeover;
  ts_t                       req_origin;
  logic                      load_result;
  logic                      result;
  logic                      result_trigger;
  logic                      result_fresh;
  logic                      early_result;

  assign result = pipe_valid_q[CbsLatency-1] && sol_i.valid;
  assign early_result   = pipe_valid_q[CbsEarlyLatency-1] && pipe_fresh_q[CbsEarlyLatency-1]
      && early_i.valid;
  assign result_trigger = pipe_trigger_q[CbsLatency-1];
  assign result_fresh = pipe_fresh_q[CbsLatency-1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pipe_valid_q   <= '0;
      pipe_trigger_q <= '0;
      pipe_fresh_q   <= '0;
    end else if (state_q == EvtClose) begin
      pipe_valid_q   <= '0;
      pipe_trigger_q <= '0;
      pipe_fresh_q   <= '0;
    end else begin
      pipe_valid_q   <= {pipe_valid_q[CbsLatency-2:0], req_valid};
      pipe_trigger_q <= {pipe_trigger_q[CbsLatency-2:0], req_valid && req_trigger};
      pipe_fresh_q   <= {pipe_fresh_q[CbsLatency-2:0], req_valid && req_fresh};
    end
  end

  // RESULT CHECKS
  // A re-solve projected the state through the interval that ran at its
  // request. It is stale when that interval has ended or is about to.
  logic result_stale;
  logic result_cuts_high;
  logic result_cut_on;
  logic result_cut_off;
  logic result_cut_hold;

  assign result_stale = !track_busy || track_age < ResultAge || track_remain < LoadRest;
  assign result_cuts_high = track_last && track_seg == CbsSegHigh
      && (!sol_i.high_first || {1'b0, sol_i.t_on} + {1'b0, LoadRest} < {1'b0, track_remain});
  assign result_cut_on = sol_i.cut && sol_i.t_on == cfg_i.t_on_max;
  assign result_cut_off = sol_i.cut && sol_i.t_off == cfg_i.t_off_max;
  assign result_cut_hold = sol_i.cut && sol_i.t_hold == cfg_i.t_hold_max;

  // LOW-SIDE LOAD REFRESH
  assign low_side = state_q == EvtRun && track_busy && track_seg == CbsSegLow;
  assign low_sample = low_side && sample_ok && strobed_in_kind;

  // RE-SOLVE REQUEST
  logic                  resolve_due;
  logic                  resolve_fits;
  logic                  reenter_ok;
  isum_val_t             i_work_next;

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

  assign load_move = {load_mean[ISumW-1], load_mean} - {solved_load_q[ISumW-1], solved_load_q};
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

  assign in_second_part = track_last || second_part_q;
  assign load_trigger = (chk_ok || refresh) && !ref_hold_q && (!in_second_part || load_moved_q);
  assign resolve_due = (track_first && !in_second_part) || pending_q || load_trigger || second_beat;

  // A second step opens a new solve only in an event that has not fallen back
  assign reenter_ok = fallback_q == FallbackNone || fallback_q == FallbackSaturated;
  assign resolve_fits = track_busy && !override_q.load && track_remain >= RequestRest
      && strobed_in_kind;

  // ESTIMATE FROM THE NEXT WORKING LOAD
  // Every candidate of i_work_next is taken against i_base ahead of the
  // select, to keep the fit's comparisons out of the subtraction. The fit's
  // own difference is exact except at the most negative base, where the
  // negated base wraps and the sum saturates.
  isum_val_t fit_est;
  isum_val_t base_est;
  isum_val_t mean_est;
  isum_val_t work_est;
  isum_val_t held_est;
  isum_val_t land_est;
  isum_val_t est_next;  // i_work_next - i_base, saturated, without a second step

  assign fit_est  = (base_wide == LoadMin) ? isum_val_t'(LoadMin) : isum_val_t'(fit_base);
  assign base_est = add_sat(pre_mean_q, -i_base_q);
  assign mean_est = add_sat(load_mean, -i_base_q);
  assign work_est = add_sat(i_work_q, -i_base_q);
  assign held_est = add_sat(land_mean_q, -i_base_q);
  assign land_est = land_on_mean ? held_est : land_on_base ? base_est : fit_est;

  always_comb begin
    if (land) begin
      est_next = land_est;
    end else if ((chk_ok || refresh) && !ref_hold_q) begin
      est_next = mean_est;
    end else begin
      est_next = work_est;
    end
  end

  always_comb begin
    if (second_beat) begin
      i_work_next = add_sat(tdet_i.i_base, tdet_i.di_second);
    end else if ((chk_ok || refresh) && !ref_hold_q) begin
      i_work_next = load_mean;
    end else begin
      i_work_next = i_work_q;
    end
  end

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
      inv_m1_q    <= terms_i.inv_m1[InvMW-1-:InvPartW];
      rise_prod_q <= RiseProdW'(i_work_q) * $signed({1'b0, inv_m1_q});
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
  assign on_after_dead = tick_add_sat(sol_i.t_on, tick_t'(dead_lh_i));
  assign early_rise = !early_i.high_first && early_i.t_on != '0 && early_i.t_on < rise_ticks_q;
  assign early_on_after_dead = tick_add_sat(early_i.t_on, tick_t'(dead_lh_i));

  // FIRST RESULT AFTER A PROVISIONAL
  // The first solve plans from the provisional's own takeover, so the first
  // interval it returns already began with the provisional. The DPWM is given
  // only what is left of it, and nothing when the provisional has run longer.
  tick_t sol_first;
  trim_t first_rest;
  tick_t first_len;
  logic  first_short;
  tick_t load_on;
  tick_t load_off;

  assign sol_first   = sol_i.high_first ? sol_i.t_on : sol_i.t_off;
  assign first_rest  = trim_t'({2'b00, sol_first}) - trim_q;
  assign first_short = first_rest <= 0;

  // When an early result has already ended the first interval, the DPWM runs
  // the second one, which is shortened so that the full result's end holds.
  logic  second_running;
  tick_t sol_second;
  tick_t load_on_rise;
  trim_t end_rest;
  tick_t second_len;

  assign second_running = early_loaded_q && track_busy && track_seg != provisional_seg;
  assign sol_second = sol_i.high_first ? sol_i.t_off : sol_i.t_on;
  assign end_rest = trim_t'({2'b00, sol_first}) + trim_t'({2'b00, sol_second}) - trim_q;
  assign load_on_rise = rise_after_low ? on_after_dead : sol_i.t_on;

  always_comb begin
    if (first_short) begin
      first_len = '0;
    end else if (first_rest[TickW+1:TickW] != '0) begin
      first_len = '1;
    end else begin
      first_len = first_rest[TickW-1:0];
    end

    second_len = sol_i.high_first ? sol_i.t_off : load_on_rise;
    if (first_short && second_running) second_len = trim_sat(end_rest);

    load_on  = load_on_rise;
    load_off = sol_i.t_off;
    if (provisional_q && sol_i.high_first) begin
      load_on  = first_len;
      load_off = second_len;
    end
    if (provisional_q && !sol_i.high_first) begin
      load_off = first_len;
      load_on  = second_len;
    end
  end

  // EARLY RESULT
  // The unlimited instants of the first request come before the full result
  // and only end the provisional's first interval. The full result replaces
  // them, and an early result of the other order is left to it.
  trim_t early_trim;
  trim_t early_rest;
  tick_t early_first;
  tick_t early_second;
  trim_t early_end_rest;
  logic  early_load;

  assign early_trim = trim_q - trim_t'(ProvisionalRun - EarlyRun);
  assign early_first = early_i.high_first ? early_i.t_on : early_i.t_off;
  assign early_rest = trim_t'({2'b00, early_first}) - early_trim;
  assign early_end_rest = trim_t'({2'b00, early_i.t_on}) + trim_t'({2'b00, early_i.t_off})
      - early_trim;
  assign early_load = early_result && provisional_q && state_q == EvtSolve
      && early_i.high_first == dir_up_q && !early_i.radicand_neg;

  always_comb begin
    early_second = early_i.high_first ? early_i.t_off : early_rise ? early_on_after_dead : early_i.t_on;
    if (early_rest <= 0) early_second = trim_sat(early_end_rest);
  end

  // REMOVAL COMMAND
  // After a fallback the override runs the other side for the ticks that take
  // the added current away, or is aborted when it added none.
  override_t removal;

  always_comb begin
    removal            = '0;
    removal.load       = excess;
    removal.abort      = !excess;
    removal.high_first = !dir_up_q;
    removal.t_on       = dir_up_q ? '0 : excess_ticks;
    removal.t_off      = dir_up_q ? excess_ticks : '0;
  end

  // NEXT STATE
  always_comb begin
    state_d          = state_q;
    fallback_d       = fallback_q;
    dir_up_d         = dir_up_q;
    trip_ts_d        = trip_ts_q;
    i_base_d         = i_base_q;
    i_work_d         = i_work_q;
    di_est_d         = di_est_q;
    second_d         = second_q;
    interrupted_d    = interrupted_q;
    close_after_d    = close_after_q;
    pending_d        = pending_q;
    pending_second_d = pending_second_q;
    solve_wait_d     = solve_wait_q;
    provisional_d    = provisional_q;
    early_loaded_d   = early_loaded_q;
    trim_d           = trim_q;
    origin_d         = origin_q;
    duty_hold_d      = duty_hold_q;
    elapsed_d        = elapsed_q + elapsed_t'(elapsed_q != '1);
    settle_d         = settle_q;
    wait_d           = '0;
    override_d       = '0;
    load_result      = 1'b0;
    cut_on_d         = 1'b0;
    cut_off_d        = 1'b0;
    cut_hold_d       = 1'b0;
    req_valid        = 1'b0;
    req_trigger      = 1'b0;
    req_fresh        = 1'b0;
    req_seg          = (state_q == EvtRun) ? track_seg : CbsSegFree;
    req_takeover     = now_i + TakeoverLead;
    req_origin       = origin_q;

    case (state_q)
      EvtIdle: begin
        elapsed_d = elapsed_t'(accept);
        if (accept) begin
          fallback_d       = FallbackNone;
          dir_up_d         = tdet_i.dir_up;
          trip_ts_d        = tdet_i.trip_ts;
          i_base_d         = tdet_i.i_base;
          i_work_d         = i_trip;
          di_est_d         = '0;
          second_d         = 1'b0;
          interrupted_d    = 1'b0;
          close_after_d    = 1'b0;
          pending_d        = 1'b0;
          pending_second_d = 1'b0;
          solve_wait_d     = 1'b0;
          provisional_d    = 1'b0;
          early_loaded_d   = 1'b0;
          duty_hold_d      = band_duty_q;
          settle_d         = '0;
          state_d          = EvtHandback;
          if (kill_i) begin
            fallback_d    = FallbackProtection;
            interrupted_d = 1'b1;
            state_d       = EvtClose;
          end else if (oc_cut_i != '0) begin
            fallback_d = FallbackProtection;
          end else if (!tdet_i.win_ok) begin
            fallback_d = FallbackVoltInvalid;
          end else if (!tdet_i.isum_ok) begin
            fallback_d = FallbackSumInvalid;
          end else if (headroom_low_q) begin
            fallback_d = FallbackHeadroom;
          end else begin
            di_est_d              = tdet_i.di_cur;
            req_valid             = 1'b1;
            req_fresh             = 1'b1;
            state_d               = EvtSolve;

            // The trip starts the first interval of its side at once: the
            // high sides for a step up, the low sides for a release. The
            // high sides wait for the dead time, so the solve plans from
            // there.
            provisional_d         = 1'b1;
            override_d.load       = 1'b1;
            override_d.high_first = tdet_i.dir_up;
            override_d.t_on       = tdet_i.dir_up ? ProvisionalLen : '0;
            override_d.t_off      = tdet_i.dir_up ? '0 : ProvisionalLen;
            if (tdet_i.dir_up) begin
              req_takeover = now_i + ts_t'(OverrideLead) + ts_t'(dead_lh_i);
              trim_d       = trim_t'(ProvisionalRun) - trim_t'(dead_lh_i);
            end else begin
              req_takeover = now_i + ts_t'(OverrideLead);
              trim_d       = trim_t'(ProvisionalRun);
            end
            req_origin = req_takeover;
            origin_d   = req_takeover;
          end
        end
      end

      EvtSolve, EvtRun: begin
        if (interrupt) begin
          if (fallback_q == FallbackNone) fallback_d = FallbackProtection;
          interrupted_d    = 1'b1;
          override_d.abort = 1'b1;
          state_d          = EvtClose;
        end else if (timeout) begin
          if (fallback_q == FallbackNone) fallback_d = FallbackNotSettled;
          override_d.abort = 1'b1;
          close_after_d    = 1'b1;
          state_d          = EvtHandback;
        end else if (oc_cut_i != '0 || (chk_bad && !fit_ok)) begin
          if (fallback_q == FallbackNone) begin
            fallback_d = (oc_cut_i != '0) ? FallbackProtection : FallbackPlausibility;
          end
          override_d = removal;
          state_d    = excess ? EvtRemove : EvtHandback;
        end else if (false_beat) begin
          // A false trip saw no load change, so the working load goes back to
          // the load before the event and the event closes after the handback.
          if (fallback_q == FallbackNone) fallback_d = FallbackFalseTrip;
          i_work_d         = i_base_q;
          close_after_d    = 1'b1;
          override_d.abort = 1'b1;
          wait_d           = RemoveWait;
          state_d          = EvtRemove;
        end else begin
          // A plausibility fault with a fit to keep lands the override on the
          // fit's load, because a removal alone would hand back with the
          // charge the override added still on the output.
          if (land && fallback_q == FallbackNone) fallback_d = FallbackPlausibility;

          // new estimates
          i_work_d = land ? land_load : i_work_next;
          if (second_beat) begin
            di_est_d         = tdet_i.di_second;
            second_d         = 1'b1;
            pending_d        = 1'b1;
            pending_second_d = 1'b1;
          end else if (chk_ok || refresh || land) begin
            di_est_d = est_next;
            if (load_trigger || land) pending_d = 1'b1;
          end

          // an interval cut at its maximum ended
          if (track_cut_end) begin
            pending_d = 1'b1;
          end

          // results
          if (state_q == EvtSolve) begin
            if (result && result_fresh) begin
              if (sol_i.radicand_neg) begin
                if (fallback_q == FallbackNone) fallback_d = FallbackRadicand;
                override_d = removal;
                state_d    = excess ? EvtRemove : EvtHandback;
              end else begin
                load_result = 1'b1;
                state_d     = EvtRun;

                // A first interval that the provisional has already covered,
                // or one of the other side, is re-solved from the next sample.
                if (provisional_q && (first_short || sol_i.high_first != dir_up_q)) begin
                  pending_d = 1'b1;
                end
              end
              provisional_d = 1'b0;
            end else if (early_load) begin
              override_d.load       = 1'b1;
              override_d.high_first = dir_up_q;
              override_d.hold_duty  = early_i.hold_duty;
              if (dir_up_q) begin
                override_d.t_on  = trim_sat(early_rest);
                override_d.t_off = early_second;
              end else begin
                override_d.t_off = trim_sat(early_rest);
                override_d.t_on  = early_second;
              end
              early_loaded_d = 1'b1;
            end
          end else if (result && result_stale) begin
            if (result_trigger) pending_d = 1'b1;
          end else if (result && sol_i.radicand_neg) begin
            if (fallback_q == FallbackNone) fallback_d = FallbackRadicand;
            override_d = removal;
            state_d    = excess ? EvtRemove : EvtHandback;
          end else if (result && !result_cuts_high) begin
            load_result = 1'b1;
          end

          if (load_result) begin
            override_d.load       = 1'b1;
            override_d.high_first = sol_i.high_first;
            override_d.t_on       = load_on;
            override_d.t_hold     = sol_i.t_hold;
            override_d.hold_duty  = sol_i.hold_duty;
            override_d.t_off      = load_off;
            cut_on_d              = result_cut_on;
            cut_off_d             = result_cut_off;
            cut_hold_d            = result_cut_hold;
            if (sol_i.cut && fallback_d == FallbackNone) fallback_d = FallbackSaturated;
          end

          // End of the override. A second step that is still waiting for its
          // re-solve opens a fresh solve, any other waiting trigger is dropped.
          if (state_q == EvtRun && state_d == EvtRun && !track_busy && !override_q.load) begin
            if (pending_second_d && reenter_ok) begin
              duty_hold_d  = pre_duty;
              solve_wait_d = 1'b1;
              state_d      = EvtSolve;
            end else begin
              state_d = EvtHandback;
            end
            pending_d        = 1'b0;
            pending_second_d = 1'b0;
          end

          // re-solve from this sample
          if (state_q == EvtRun && state_d == EvtRun && sample_ok && resolve_due && resolve_fits)
          begin
            req_valid        = 1'b1;
            req_trigger      = !track_first || pending_q || load_trigger || second_beat;
            pending_d        = 1'b0;
            pending_second_d = 1'b0;
          end

          // fresh solve after a second step
          if (solve_wait_d && state_d == EvtSolve && sample_ok) begin
            req_valid    = 1'b1;
            req_fresh    = 1'b1;
            req_seg      = CbsSegFree;
            req_origin   = req_takeover;
            origin_d     = req_takeover;
            solve_wait_d = 1'b0;
          end
        end
      end

      EvtRemove: begin
        if (interrupt) begin
          if (fallback_q == FallbackNone) fallback_d = FallbackProtection;
          interrupted_d    = 1'b1;
          override_d.abort = 1'b1;
          state_d          = EvtClose;
        end else if (wait_q != '0) begin
          wait_d           = wait_q - 1'b1;
          override_d.abort = 1'b1;
          if (timeout) begin
            close_after_d = 1'b1;
            wait_d        = '0;
            state_d       = EvtHandback;
          end else if (wait_q == WaitW'(1)) begin
            override_d = removal;
            if (!excess) state_d = EvtHandback;
          end
        end else begin
          if (second_beat) begin
            i_work_d = i_work_next;
            second_d = 1'b1;
          end
          if (!track_busy && !override_q.load) begin
            state_d = EvtHandback;
          end
        end
      end

      EvtHandback: begin
        if (interrupt) begin
          if (fallback_q == FallbackNone) fallback_d = FallbackProtection;
          interrupted_d = 1'b1;
          state_d       = EvtClose;
        end else begin
          state_d = close_after_q ? EvtClose : EvtSettle;
        end
      end

      EvtSettle: begin
        if (beat_ok) begin
          settle_d = in_band ? settle_q + count_t'(settle_q != '1) : '0;
        end
        if (interrupt) begin
          if (fallback_q == FallbackNone) fallback_d = FallbackProtection;
          interrupted_d = 1'b1;
          state_d       = EvtClose;
        end else if (second_beat) begin
          i_work_d = i_work_next;
          second_d = 1'b1;
          if (reenter_ok) begin
            di_est_d     = tdet_i.di_second;
            duty_hold_d  = pre_duty;
            settle_d     = '0;
            solve_wait_d = !sample_ok;
            req_valid    = sample_ok;
            req_fresh    = 1'b1;
            req_origin   = req_takeover;
            origin_d     = req_takeover;
            state_d      = EvtSolve;
          end
        end
        if (state_d == EvtSettle && !interrupt) begin
          if (settle_d >= cfg_i.settle_count) begin
            state_d = EvtClose;
          end else if (timeout) begin
            if (fallback_q == FallbackNone) fallback_d = FallbackNotSettled;
            state_d = EvtClose;
          end
        end
      end

      default: begin
        state_d = EvtIdle;
      end
    endcase

    if (state_d != EvtSolve) begin
      provisional_d  = 1'b0;
      early_loaded_d = 1'b0;
    end
  end

  // RECORD COUNTERS
  // The record counts what the DPWM reports, so the figures hold whatever the
  // sequencer asked for.
  logic record_open;
  logic override_low;

  assign record_open  = state_q != EvtIdle;
  assign override_low = override_state_i.busy && !override_state_i.high && !override_state_i.hold;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      t_on_q     <= '0;
      t_off_q    <= '0;
      t_hold_q   <= '0;
      took_q     <= 1'b0;
      takeover_q <= '0;
    end else if (accept) begin
      t_on_q     <= '0;
      t_off_q    <= '0;
      t_hold_q   <= '0;
      took_q     <= 1'b0;
      takeover_q <= '0;
    end else if (record_open) begin
      t_on_q   <= tick_bump(t_on_q, override_state_i.busy && override_state_i.high);
      t_off_q  <= tick_bump(t_off_q, override_low);
      t_hold_q <= tick_bump(t_hold_q, override_state_i.busy && override_state_i.hold);
      if (override_state_i.busy && !took_q) begin
        took_q     <= 1'b1;
        takeover_q <= TakeoverW'(now_i + ts_t'(1) - trip_ts_q);
      end
    end
  end

  // REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q          <= EvtIdle;
      fallback_q       <= FallbackNone;
      dir_up_q         <= 1'b0;
      trip_ts_q        <= '0;
      i_base_q         <= '0;
      i_work_q         <= '0;
      di_est_q         <= '0;
      second_q         <= 1'b0;
      interrupted_q    <= 1'b0;
      close_after_q    <= 1'b0;
      pending_q        <= 1'b0;
      pending_second_q <= 1'b0;
      solve_wait_q     <= 1'b0;
      provisional_q    <= 1'b0;
      early_loaded_q   <= 1'b0;
      trim_q           <= '0;
      origin_q         <= '0;
      duty_hold_q      <= '0;
      elapsed_q        <= '0;
      settle_q         <= '0;
      wait_q           <= '0;
      override_q       <= '0;
      cut_on_q         <= 1'b0;
      cut_off_q        <= 1'b0;
      cut_hold_q       <= 1'b0;
    end else begin
      state_q          <= state_d;
      fallback_q       <= fallback_d;
      dir_up_q         <= dir_up_d;
      trip_ts_q        <= trip_ts_d;
      i_base_q         <= i_base_d;
      i_work_q         <= i_work_d;
      di_est_q         <= di_est_d;
      second_q         <= second_d;
      interrupted_q    <= interrupted_d;
      close_after_q    <= close_after_d;
      pending_q        <= pending_d;
      pending_second_q <= pending_second_d;
      solve_wait_q     <= solve_wait_d;
      provisional_q    <= provisional_d;
      early_loaded_q   <= early_loaded_d;
      trim_q           <= trim_d;
      origin_q         <= origin_d;
      duty_hold_q      <= duty_hold_d;
      elapsed_q        <= elapsed_d;
      settle_q         <= settle_d;
      wait_q           <= wait_d;
      override_q       <= override_d;
      cut_on_q         <= cut_on_d;
      cut_off_q        <= cut_off_d;
      cut_hold_q       <= cut_hold_d;
    end
  end

  // SOLVER REQUEST
  always_comb begin
    req_o             = '0;
    req_o.valid       = req_valid;
    req_o.second_half = state_q == EvtRun && in_second_part;
    req_o.seg         = req_seg;
    req_o.ts          = tdet_i.ts;
    req_o.takeover    = req_takeover;
    req_o.origin      = req_origin;
    req_o.code        = tdet_i.code;
    req_o.vref        = vref_i;
    req_o.isum        = tdet_i.isum;
    req_o.i_load      = (state_q == EvtIdle) ? i_trip : i_work_next;
    req_o.n_active    = n_active_i;
  end

  // OUTPUTS
  assign vin_code_o    = vin_code_q;
  assign override_o    = override_q;
  assign freeze_o      = accept || state_q == EvtSolve || state_q == EvtRun || state_q == EvtRemove;
  assign preset_o      = state_q == EvtHandback;
  assign preset_duty_o = preset_duty;
  assign event_open_o  = state_q != EvtIdle;
  assign i_work_o      = i_work_q;

  always_comb begin
    evt_o             = '0;
    evt_o.valid       = state_q == EvtClose;
    evt_o.dir_up      = dir_up_q;
    evt_o.fallback    = fallback_q;
    evt_o.di_est      = di_est_q;
    evt_o.t_on        = t_on_q;
    evt_o.t_off       = t_off_q;
    evt_o.t_hold      = t_hold_q;
    evt_o.trip_ts     = trip_ts_q;
    evt_o.takeover    = takeover_q;
    evt_o.second      = second_q;
    evt_o.interrupted = interrupted_q;
  end

  // Detector fields the sequencer does not read, and the dropped bits of the trip estimate
  logic unused_inputs;
  assign unused_inputs = ^{tdet_i.slope, vin_i.why, vin_i.ts, cfg_i.i_max,
                           cfg_i.i_min, sol_i.limited, sol_i.headroom_low,
                           override_state_i.release_edge, override_state_i.high,
                           override_state_i.hold, early_i.t_hold, early_i.limited, early_i.cut,
                           early_i.headroom_low, early_i.takeover,
                           derate_full[DerateLsb-1:0], trip_sum[DerateFracW-1:0],
                           trip_sum[TripSumW-1:DerateFracW+ISumW]};

  // CHECKS
  `AG_ASSERT(OpenMatchesState, event_open_o == (state_q != EvtIdle))
  `AG_ASSERT(RecordInsideEvent, evt_o.valid |-> event_open_o)
  `AG_ASSERT(RecordClosesEvent, evt_o.valid |=> !event_open_o)
  `AG_ASSERT(CloseHasRecord, $fell(event_open_o) |-> $past(evt_o.valid))
  `AG_ASSERT(OpenFromTrip, $rose(event_open_o) |-> $past(accept))
  `AG_ASSERT(LoadInsideEvent,
             override_o.load |-> state_q == EvtSolve || state_q == EvtRun || state_q == EvtRemove)
  `AG_ASSERT_NEVER(LoadAndAbort, override_o.load && override_o.abort)
  `AG_ASSERT(PresetAtHandback, preset_o |-> state_q == EvtHandback && !freeze_o)
  `AG_ASSERT(RequestFromValidSample, req_o.valid |-> tdet_i.beat && tdet_i.ok && tdet_i.isum_ok)
  `AG_ASSERT(RequestInsideEvent, req_o.valid |-> accept || state_q != EvtIdle)
  `AG_ASSERT(SolverAnswers, pipe_valid_q[CbsLatency-1] |-> sol_i.valid)
  `AG_ASSERT(TakeoverAsPlanned,
             load_result && !provisional_q |-> sol_i.takeover == now_i + ts_t'(OverrideLead))
  `AG_ASSERT(
      ProvisionalTakeover,
      load_result && provisional_q |-> sol_i.takeover - (now_i - ts_t'(CbsLatency)) == ts_t'(OverrideLead + ProvisionalRun) - ts_t'(trim_q))
  `AG_ASSERT(ProvisionalFollowsTrip,
             override_d.load && accept |-> override_d.high_first == tdet_i.dir_up)
  `AG_ASSERT(
      RemovalAfterFallback,
      state_q != EvtRemove && state_d == EvtRemove |-> (override_d.load || override_d.abort) && fallback_d != FallbackNone)
  `AG_ASSERT(
      FalseTripWorksNoLoad,
      state_q != EvtRemove && state_d == EvtRemove && fallback_q == FallbackNone
      && fallback_d == FallbackFalseTrip |-> i_work_d == i_base_q)
  `AG_ASSERT_NEVER(LoadWhileWaiting, state_q == EvtRemove && wait_q > WaitW'(1) && override_d.load)
  `AG_ASSERT(
      RemovalOneSide,
      override_d.load && state_d == EvtRemove |-> (override_d.t_on == '0) == dir_up_q && override_d.t_hold == '0 && override_d.high_first != dir_up_q)
  `AG_ASSERT(
      ProgressKinds,
      track_busy |-> track_seg != CbsSegFree && (track_seg == CbsSegHigh) == override_state_i.high && (track_seg == CbsSegHold) == override_state_i.hold)
  `AG_ASSERT(NoOverrideOutsideEvent, override_state_i.busy |-> event_open_o)
  `AG_ASSERT(FallbackStays, event_open_o && $past(event_open_o) && $past(fallback_q)
                            != FallbackNone |-> fallback_q == $past(fallback_q))
  `AG_ASSERT_KNOWN(StateKnown, state_q)
  `AG_ASSERT_KNOWN(OutputsKnown, {override_o, freeze_o, preset_o, event_open_o, evt_o.valid})
  `AG_COVER(CoverResolve, req_o.valid && state_q == EvtRun)
  `AG_COVER(CoverSecondHalf, req_o.valid && req_o.second_half)
  `AG_COVER(CoverStale, result && state_q == EvtRun && result_stale)
  `AG_COVER(CoverKeepHigh, result && state_q == EvtRun && !result_stale && result_cuts_high)
  `AG_COVER(CoverTimeout, state_q == EvtSettle && timeout)
  `AG_COVER(CoverProvisionalUp, override_d.load && accept && tdet_i.dir_up)
  `AG_COVER(CoverProvisionalDown, override_d.load && accept && !tdet_i.dir_up)
  `AG_COVER(CoverProvisionalCovered, load_result && provisional_q && first_short)
  `AG_COVER(CoverRemoval, state_q != EvtRemove && state_d == EvtRemove)
  `AG_COVER(CoverFalseTrip, state_q != EvtRemove && state_d == EvtRemove && false_beat)
  `AG_COVER(CoverWaitedRemoval, state_q == EvtRemove && wait_q == WaitW'(1) && override_d.load)
  `AG_COVER(CoverCutEnds, track_cut_end)
  `AG_COVER(CoverReenterFromSettle, state_q == EvtSettle && state_d == EvtSolve)
  `AG_COVER(CoverReenterFromRun, state_q == EvtRun && state_d == EvtSolve)

endmodule
