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
    output plant_terms_t                solve_terms_o,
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

  // EVENT STATE
  evt_state_e              state;
  evt_state_e              state_d;
  logic                    timeout;
  logic                    dir_up;
  isum_val_t               i_base;
  isum_val_t               i_base_d;
  isum_val_t               i_work;
  isum_val_t               i_work_d;
  duty_t                   duty_hold_d;
  logic                    pending;
  logic                    provisional;
  logic                    early_loaded;
  logic signed [TickW+1:0] trim;
  override_t               override_cmd;
  logic                    cut_on;
  logic                    cut_off;
  logic                    cut_hold;
  logic                    req_valid;
  logic                    req_trigger;
  logic                    req_fresh;
  cbs_seg_e                req_seg;
  ts_t                     req_takeover;
  ts_t                     req_origin;

  // INPUT TERMS
  logic                    tob;
  logic                    beat_ok;
  logic                    sample_ok;
  logic                    accept;
  logic                    interrupt;
  logic                    chk_ok;
  logic                    chk_bad;
  logic                    second_beat;
  logic                    false_beat;
  dev_t                    dev_abs;
  logic                    in_band;
  logic                    false_seen_q;  // a false trip came since the last accepted trip
  logic                    take_over;
  logic                    taking;  // a trip beat now would open an event

  assign tob         = mode_i == ModeTob || mode_i == ModeTobAdaptive;
  assign beat_ok     = tdet_i.beat && tdet_i.ok;
  assign sample_ok   = beat_ok && tdet_i.isum_ok;
  assign accept      = taking && tdet_i.beat && tdet_i.trip && tob && run_i;
  assign interrupt   = kill_i || !run_i || commit_i;
  assign second_beat = tdet_i.beat && tdet_i.second;
  assign chk_ok      = tdet_i.beat && tdet_i.chk && !tdet_i.plaus_fault && !second_beat;
  assign chk_bad     = tdet_i.beat && tdet_i.chk && tdet_i.plaus_fault && !second_beat;
  assign false_beat  = tdet_i.beat && tdet_i.false_trip;
  assign dev_abs     = tdet_i.dev[DevW-1] ? -tdet_i.dev : tdet_i.dev;
  assign in_band     = dev_abs <= cfg_i.settle_band;

  // A trip of either direction after a false trip is taken at once, even while
  // the false trip's event still removes what its provisional added. Against
  // the false trip's direction the detector trips only on a load change.
  assign take_over   = false_seen_q;
  assign taking      = state == EvtIdle || take_over;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      false_seen_q <= 1'b0;
    end else if (accept) begin
      false_seen_q <= 1'b0;
    end else if (false_beat) begin
      false_seen_q <= 1'b1;
    end
  end

  // TRIP ESTIMATE AND HEADROOM
  isum_val_t i_trip;
  logic      headroom_low;
  duty_t     band_duty;
  duty_t     pre_duty;

  ag_cbs_seq_trip u_trip (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .run_i         (run_i),
      .i_base_i      (tdet_i.i_base),
      .di_cur_i      (tdet_i.di_cur),
      .inv_tau_i     (terms_i.inv_tau),
      .vin_valid_i   (vin_i.beat && vin_i.ok),
      .vin_code_i    (vin_i.code),
      .vref_i        (vref_i),
      .headroom_mv_i (cfg_i.headroom_mv),
      .beat_ok_i     (beat_ok),
      .in_band_i     (in_band),
      .pre_duty_i    (pre_duty),
      .i_trip_o      (i_trip),
      .vin_code_o    (vin_code_o),
      .headroom_low_o(headroom_low),
      .band_duty_o   (band_duty)
  );

  // PRE-EVENT DUTY AND OBSERVED LOAD
  logic      low_side;
  logic      low_sample;
  logic      refresh;
  isum_val_t load_mean;
  logic      learn;
  logic      strobed_in_kind;

  vcode_t    vref_q;
  logic      vref_moved;

  assign learn      = sample_ok && state == EvtIdle && !accept && in_band;
  assign vref_moved = vref_i != vref_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vref_q <= '0;
    end else begin
      vref_q <= vref_i;
    end
  end

  // HOLD DUTY
  // The hold runs at the preset duty rather than Vo / Vin, because the held
  // duty already carries the low-to-high dead time that every pulse loses and
  // the conduction drop, and the slope moves the latter to the working load.
  // It is registered to keep the slope's multiply off the override's load path.
  duty_t preset_duty;
  duty_t hold_duty_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_duty_q <= '0;
    end else begin
      hold_duty_q <= preset_duty;
    end
  end

  // LOW-SIDE LOAD REFRESH
  assign low_side   = state == EvtRun && override_state_i.busy && override_state_i.seg == CbsSegLow;
  assign low_sample = low_side && sample_ok && strobed_in_kind;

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

  // OVERRIDE PROGRESS
  logic [7:0] track_age;
  logic       track_cut_end;

  ag_cbs_seq_progress u_progress (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .now_i            (now_i),
      .sample_ts_i      (tdet_i.ts),
      .override_state_i (override_state_i),
      .load_i           (override_cmd.load),
      .abort_i          (override_cmd.abort),
      .high_first_i     (override_cmd.high_first),
      .cut_on_i         (cut_on),
      .cut_off_i        (cut_off),
      .cut_hold_i       (cut_hold),
      .age_o            (track_age),
      .strobed_in_kind_o(strobed_in_kind),
      .cut_end_o        (track_cut_end)
  );

  // WORKING LOAD AND LANDING
  // The working load follows the load mean on a chk or refresh, unless a
  // fault or a false trip has discredited the observed load. A landed
  // working load follows the held mean where the summed current meets it.
  logic         take_mean;
  logic         ref_hold;
  logic         landed;
  logic         fit_ok;
  logic         land_follow;
  isum_val_t    land_follow_load;
  logic         land;
  isum_val_t    land_load;
  excess_pick_e land_pick;
  isum_val_t    land_mean;
  isum_val_t    pre_mean;
  isum_val_t    est_next;
  isum_val_t    i_work_next;
  logic         pre_take;
  logic         c_scale_valid;
  c_scale_t     c_scale;

  assign take_mean = ((chk_ok || refresh) && !ref_hold) || land_follow;
  assign pre_take  = state == EvtIdle && sample_ok && !accept;

  ag_cbs_seq_land u_land (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .pre_take_i   (pre_take),
      .dir_up_i     (dir_up),
      .i_base_i     (i_base),
      .i_base_d_i   (i_base_d),
      .i_work_i     (i_work),
      .load_mean_i  (load_mean),
      .di_cap_i     (tdet_i.di_cap),
      .chk_bad_i    (chk_bad),
      .take_mean_i  (take_mean),
      .landed_i     (landed),
      .sample_i     (sample_ok),
      .isum_i       (tdet_i.isum),
      .second_beat_i(second_beat),
      .trip_base_i  (tdet_i.i_base),
      .di_second_i  (tdet_i.di_second),
      .inv_tau_i    (terms_i.inv_tau),
      .accept_i     (accept),
      .ts_i         (tdet_i.ts),
      .i_load_i     (tdet_i.i_load),
      .fit_ok_o     (fit_ok),
      .follow_o     (land_follow),
      .follow_load_o(land_follow_load),
      .land_o       (land),
      .land_load_o  (land_load),
      .land_pick_o  (land_pick),
      .land_mean_o  (land_mean),
      .pre_mean_o   (pre_mean),
      .est_next_o   (est_next),
      .i_work_next_o(i_work_next),
      .scaled_o     (c_scale_valid),
      .scale_o      (c_scale)
  );

  // ADDED CURRENT AND REMOVAL
  tick_t        excess_ticks;
  logic         excess_fresh;
  tick_t        added_ticks;
  logic         excess;
  logic         excess_clear;
  logic         rebase;
  excess_pick_e excess_pick;
  isum_val_t    excess_ref;
  override_t    removal;

  // Counted from each trip and from each fresh solve after a second step. The
  // override is idle when a fresh solve opens, so the clear may come a clock
  // late there, which keeps the next state out of this path.
  logic         reopen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reopen_q <= 1'b0;
    end else begin
      reopen_q <= state != EvtIdle && state != EvtSolve && state_d == EvtSolve && !accept;
    end
  end

  assign excess_clear = accept || reopen_q;

  ag_cbs_seq_removal u_removal (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .state_i       (state),
      .clear_i       (excess_clear),
      .interrupt_i   (interrupt),
      .timeout_i     (timeout),
      .oc_cut_i      (oc_cut_i),
      .land_i        (land),
      .land_load_i   (land_load),
      .land_pick_i   (land_pick),
      .false_beat_i  (false_beat),
      .dir_up_i      (dir_up),
      .i_base_i      (i_base),
      .load_mean_i   (load_mean),
      .follow_i      (take_mean),
      .land_mean_i   (land_follow_load),
      .excess_ticks_i(excess_ticks),
      .rebase_o      (rebase),
      .ref_hold_o    (ref_hold),
      .landed_o      (landed),
      .excess_pick_o (excess_pick),
      .ref_o         (excess_ref),
      .excess_o      (excess),
      .removal_o     (removal)
  );

  ag_cbs_seq_excess u_excess (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .terms_i         (terms_i),
      .n_active_i      (n_active_i),
      .clear_i         (excess_clear),
      .rebase_i        (rebase),
      .dir_up_i        (dir_up),
      .override_state_i(override_state_i),
      .sample_i        (sample_ok),
      .isum_i          (tdet_i.isum),
      .age_i           (now_i - tdet_i.ts),
      .pick_i          (excess_pick),
      .mean_i          (load_mean),
      .base_i          (i_base),
      .ref_i           (excess_ref),
      .land_mean_i     (land_mean),
      .pre_mean_i      (pre_mean),
      .fit_step_i      (tdet_i.di_cap),
      .ticks_o         (excess_ticks),
      .fresh_o         (excess_fresh),
      .added_ticks_o   (added_ticks)
  );

  // SOLVER REQUESTS AND RESULTS
  logic  result;
  logic  result_fresh;
  logic  result_trigger;
  logic  result_stale;
  logic  result_cuts_high;
  logic  result_cut_on;
  logic  result_cut_off;
  logic  result_cut_hold;
  tick_t load_on;
  tick_t load_off;
  tick_t load_hold;
  logic  first_short;
  logic  early_load;
  tick_t early_first;
  tick_t early_second;
  tick_t early_hold;
  logic  load_trigger;
  logic  resolve_due;
  logic  resolve_fits;

  ag_cbs_seq_solve u_solve (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .state_i           (state),
      .accept_i          (accept),
      .reopen_i          (reopen_q),
      .rebase_i          (rebase),
      .t_on_max_i        (cfg_i.t_on_max),
      .t_off_max_i       (cfg_i.t_off_max),
      .t_hold_max_i      (cfg_i.t_hold_max),
      .sol_i             (sol_i),
      .early_i           (early_i),
      .dead_lh_i         (dead_lh_i),
      .inv_m1_i          (terms_i.inv_m1),
      .override_state_i  (override_state_i),
      .track_age_i       (track_age),
      .strobed_in_kind_i (strobed_in_kind),
      .override_load_i   (override_cmd.load),
      .dir_up_i          (dir_up),
      .provisional_i     (provisional),
      .early_loaded_i    (early_loaded),
      .trim_i            (trim),
      .added_ticks_i     (added_ticks),
      .i_work_i          (i_work),
      .pending_i         (pending),
      .take_mean_i       (take_mean),
      .second_beat_i     (second_beat),
      .load_mean_i       (load_mean),
      .req_valid_i       (req_valid),
      .req_trigger_i     (req_trigger),
      .req_fresh_i       (req_fresh),
      .req_seg_i         (req_seg),
      .req_takeover_i    (req_takeover),
      .req_origin_i      (req_origin),
      .i_trip_i          (i_trip),
      .i_work_next_i     (i_work_next),
      .sample_ts_i       (tdet_i.ts),
      .code_i            (tdet_i.code),
      .isum_i            (tdet_i.isum),
      .vref_i            (vref_i),
      .n_active_i        (n_active_i),
      .terms_i           (terms_i),
      .c_scale_valid_i   (c_scale_valid),
      .c_scale_i         (c_scale),
      .req_o             (req_o),
      .solve_terms_o     (solve_terms_o),
      .result_o          (result),
      .result_fresh_o    (result_fresh),
      .result_trigger_o  (result_trigger),
      .result_stale_o    (result_stale),
      .result_cuts_high_o(result_cuts_high),
      .result_cut_on_o   (result_cut_on),
      .result_cut_off_o  (result_cut_off),
      .result_cut_hold_o (result_cut_hold),
      .load_on_o         (load_on),
      .load_off_o        (load_off),
      .load_hold_o       (load_hold),
      .first_short_o     (first_short),
      .early_load_o      (early_load),
      .early_first_o     (early_first),
      .early_second_o    (early_second),
      .early_hold_o      (early_hold),
      .load_trigger_o    (load_trigger),
      .resolve_due_o     (resolve_due),
      .resolve_fits_o    (resolve_fits)
  );

  // EVENT STATE MACHINE
  ag_cbs_seq_fsm u_fsm (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .settle_timeout_i  (cfg_i.settle_timeout),
      .settle_count_i    (cfg_i.settle_count),
      .kill_i            (kill_i),
      .oc_cut_i          (oc_cut_i),
      .tdet_i            (tdet_i),
      .now_i             (now_i),
      .dead_lh_i         (dead_lh_i),
      .override_state_i  (override_state_i),
      .sol_i             (sol_i),
      .accept_i          (accept),
      .interrupt_i       (interrupt),
      .beat_ok_i         (beat_ok),
      .sample_ok_i       (sample_ok),
      .in_band_i         (in_band),
      .chk_ok_i          (chk_ok),
      .chk_bad_i         (chk_bad),
      .second_beat_i     (second_beat),
      .false_beat_i      (false_beat),
      .refresh_i         (refresh || land_follow),
      .i_trip_i          (i_trip),
      .headroom_low_i    (headroom_low),
      .band_duty_i       (band_duty),
      .pre_duty_i        (pre_duty),
      .fit_ok_i          (fit_ok),
      .land_i            (land),
      .land_load_i       (land_load),
      .est_next_i        (est_next),
      .i_work_next_i     (i_work_next),
      .excess_i          (excess),
      .removal_i         (removal),
      .removal_fresh_i   (excess_fresh),
      .track_cut_end_i   (track_cut_end),
      .load_trigger_i    (load_trigger),
      .resolve_due_i     (resolve_due),
      .resolve_fits_i    (resolve_fits),
      .result_i          (result),
      .result_fresh_i    (result_fresh),
      .result_trigger_i  (result_trigger),
      .result_stale_i    (result_stale),
      .result_cuts_high_i(result_cuts_high),
      .result_cut_on_i   (result_cut_on),
      .result_cut_off_i  (result_cut_off),
      .result_cut_hold_i (result_cut_hold),
      .load_on_i         (load_on),
      .load_off_i        (load_off),
      .load_hold_i       (load_hold),
      .first_short_i     (first_short),
      .early_load_i      (early_load),
      .early_first_i     (early_first),
      .early_second_i    (early_second),
      .early_hold_i      (early_hold),
      .hold_duty_i       (hold_duty_q),
      .state_o           (state),
      .state_d_o         (state_d),
      .timeout_o         (timeout),
      .dir_up_o          (dir_up),
      .i_base_o          (i_base),
      .i_base_d_o        (i_base_d),
      .i_work_d_o        (i_work_d),
      .duty_hold_d_o     (duty_hold_d),
      .pending_o         (pending),
      .provisional_o     (provisional),
      .early_loaded_o    (early_loaded),
      .trim_o            (trim),
      .cut_on_o          (cut_on),
      .cut_off_o         (cut_off),
      .cut_hold_o        (cut_hold),
      .req_valid_o       (req_valid),
      .req_trigger_o     (req_trigger),
      .req_fresh_o       (req_fresh),
      .req_seg_o         (req_seg),
      .req_takeover_o    (req_takeover),
      .req_origin_o      (req_origin),
      .override_o        (override_cmd),
      .freeze_o          (freeze_o),
      .preset_o          (preset_o),
      .event_open_o      (event_open_o),
      .i_work_o          (i_work),
      .evt_o             (evt_o)
  );

  // OUTPUTS
  assign override_o    = override_cmd;
  assign preset_duty_o = preset_duty;
  assign i_work_o      = i_work;

  // Detector fields the sequencer does not read
  logic unused_inputs;
  assign unused_inputs = ^{tdet_i.slope, vin_i.why, vin_i.ts, cfg_i.i_max, cfg_i.i_min};

  // CHECKS
  `AG_ASSERT(RequestFromValidSample, req_o.valid |-> tdet_i.beat && tdet_i.ok && tdet_i.isum_ok)
  `AG_ASSERT(RequestInsideEvent, req_o.valid |-> accept || state != EvtIdle)
  `AG_ASSERT(TakeOverFalseTrip, accept && state != EvtIdle |-> false_seen_q)
  `AG_COVER(CoverTakeOverRemoval, accept && state == EvtRemove)
  `AG_COVER(CoverTakeOverOpposite, accept && state != EvtIdle && tdet_i.dir_up != dir_up)
  `AG_COVER(CoverResolve, req_o.valid && state == EvtRun)
  `AG_COVER(CoverSecondHalf, req_o.valid && req_o.second_half)

endmodule
