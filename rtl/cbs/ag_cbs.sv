// Charge-balance solver and the event sequencer that owns each transient.
module ag_cbs
  import ag_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  cfg_cbs_t                       cfg_i,
    input  mode_e                          mode_i,
    input  logic            [MinTimeW-1:0] min_on_i,
    input  logic            [   DeadW-1:0] dead_lh_i,
    input  logic                           commit_i,
    input  logic                           run_i,
    input  logic                           kill_i,
    input  phase_mask_t                    oc_cut_i,
    input  tdet_t                          tdet_i,
    input  plant_terms_t                   terms_i,
    input  vcode_t                         vref_i,
    input  vinsample_t                     vin_i,
    input  phase_cnt_t                     n_active_i,
    input  ts_t                            now_i,
    input  phase_mask_t                    cstart_i,
    input  phase_mask_t                    active_i,
    input  isum_val_t       [NumPhases-1:0] deviation_i,  // each phase's mean against the average
    input  period_t                        period_i,
    input  duty_t                          duty_i,
    input  override_state_t                override_state_i,
    output override_t                      override_o,
    output logic                           freeze_o,
    output logic                           preset_o,
    output duty_t                          preset_duty_o,
    output logic                           event_open_o,
    output isum_val_t                      i_work_o,
    output evt_rec_t                       evt_o
);

  `include "ag_assert.svh"

  cbs_req_t     req;
  plant_terms_t solve_terms;  // the request's, with C_eff from a landing's fit
  cbs_sol_t     sol;
  cbs_sol_t     early;
  vincode_t     vin_code;

  // EVENT SEQUENCER
  ag_cbs_seq u_seq (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cfg_i           (cfg_i),
      .mode_i          (mode_i),
      .commit_i        (commit_i),
      .run_i           (run_i),
      .kill_i          (kill_i),
      .oc_cut_i        (oc_cut_i),
      .tdet_i          (tdet_i),
      .vref_i          (vref_i),
      .vin_i           (vin_i),
      .n_active_i      (n_active_i),
      .now_i           (now_i),
      .duty_i          (duty_i),
      .dead_lh_i       (dead_lh_i),
      .terms_i         (terms_i),
      .override_state_i(override_state_i),
      .sol_i           (sol),
      .early_i         (early),
      .req_o           (req),
      .solve_terms_o   (solve_terms),
      .vin_code_o      (vin_code),
      .override_o      (override_o),
      .freeze_o        (freeze_o),
      .preset_o        (preset_o),
      .preset_duty_o   (preset_duty_o),
      .event_open_o    (event_open_o),
      .i_work_o        (i_work_o),
      .evt_o           (evt_o)
  );

  // SOLVER
  ag_cbs_solver u_solver (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .cfg_i     (cfg_i),
      .min_on_i  (min_on_i),
      .terms_i   (solve_terms),
      .vin_code_i(vin_code),
      .now_i     (now_i),
      .cstart_i  (cstart_i),
      .active_i  (active_i),
      .period_i  (period_i),
      .dead_lh_i (dead_lh_i),
      .deviation_i(deviation_i),
      .req_i     (req),
      .early_o   (early),
      .sol_o     (sol)
  );

  // CHECKS
  `AG_ASSERT_NEVER(PresetWhileFrozen, preset_o && freeze_o)
  `AG_ASSERT(OverrideOnlyInTob, override_o.load |-> mode_i == ModeTob || mode_i == ModeTobAdaptive)

endmodule
