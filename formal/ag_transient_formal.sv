// Event sequencer with the DPWM's override sequencer and the commit bank, wired as in the top.
module ag_transient_formal
  import ag_pkg::*;
  import ag_regs_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // REGISTER FILE SIDE
    input logic        shadow_write_i,
    input shadow_idx_e shadow_index_i,
    input reg_word_t   shadow_wdata_i,
    input reg_word_t   shadow_wmask_i,
    input logic        commit_req_i,
    input logic        enable_i,
    input logic        wrap_i,

    // CONVERTER SIDE
    input logic                     run_i,
    input logic                     kill_i,
    input phase_mask_t              oc_cut_i,
    input tdet_t                    tdet_i,
    input vcode_t                   vref_i,
    input vinsample_t               vin_i,
    input phase_cnt_t               n_active_i,
    input ts_t                      now_i,
    input duty_t                    duty_i,
    input logic         [DeadW-1:0] dead_lh_i,
    input plant_terms_t             terms_i,
    input cbs_sol_t                 sol_i,
    input cbs_sol_t                 early_i,
    input period_t                  period_i,

    output cbs_req_t req_o,
    output logic     event_open_o,
    output evt_rec_t evt_o
);

  // COMMIT BANK
  shadow_words_t shadow;
  logic          pending;
  logic          apply;
  logic          commit;
  logic          config_hold;
  cfg_core_t     cfg_core;
  cfg_plant_t    cfg_plant;
  cfg_dpwm_t     cfg_dpwm;
  cfg_comp_t     cfg_comp;
  cfg_pm_t       cfg_pm;
  cfg_seq_t      cfg_seq;
  cfg_prot_t     cfg_prot;
  cfg_sense_t    cfg_sense;
  cfg_tdet_t     cfg_tdet;
  cfg_cbs_t      cfg_cbs;
  cfg_pest_t     cfg_pest;

  ag_regs_shadow u_shadow (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .write_i     (shadow_write_i),
      .index_i     (shadow_index_i),
      .wdata_i     (shadow_wdata_i),
      .wmask_i     (shadow_wmask_i),
      .shadow_o    (shadow),
      .commit_req_i(commit_req_i),
      .enable_i    (enable_i),
      .wrap_i      (wrap_i),
      .event_open_i(config_hold),
      .pending_o   (pending),
      .apply_o     (apply),
      .commit_o    (commit),
      .cfg_core_o  (cfg_core),
      .cfg_plant_o (cfg_plant),
      .cfg_dpwm_o  (cfg_dpwm),
      .cfg_comp_o  (cfg_comp),
      .cfg_pm_o    (cfg_pm),
      .cfg_seq_o   (cfg_seq),
      .cfg_prot_o  (cfg_prot),
      .cfg_sense_o (cfg_sense),
      .cfg_tdet_o  (cfg_tdet),
      .cfg_cbs_o   (cfg_cbs),
      .cfg_pest_o  (cfg_pest)
  );

  // CONFIG HOLD
  logic trip_taken;

  assign trip_taken = tdet_i.beat && tdet_i.trip && run_i
      && (cfg_core.mode == ModeTob || cfg_core.mode == ModeTobAdaptive);
  assign config_hold = event_open_o || trip_taken;

  // EVENT SEQUENCER
  override_t       override_cmd;
  override_state_t override_state;
  vincode_t        vin_code;
  logic            freeze;
  logic            preset;
  duty_t           preset_duty;
  isum_val_t       i_work;
  plant_terms_t    solve_terms;

  ag_cbs_seq u_seq (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cfg_i           (cfg_cbs),
      .mode_i          (cfg_core.mode),
      .commit_i        (commit),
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
      .override_state_i(override_state),
      .sol_i           (sol_i),
      .early_i         (early_i),
      .req_o           (req_o),
      .solve_terms_o   (solve_terms),
      .vin_code_o      (vin_code),
      .override_o      (override_cmd),
      .freeze_o        (freeze),
      .preset_o        (preset),
      .preset_duty_o   (preset_duty),
      .event_open_o    (event_open_o),
      .i_work_o        (i_work),
      .evt_o           (evt_o)
  );

  // OVERRIDE SEQUENCER
  logic    override_busy;
  logic    override_high;
  logic    override_hold;
  logic    override_release;
  ontime_t hold_time;
  cbs_seg_e override_seg;
  logic    override_first;
  logic    override_last;
  tick_t   override_remain;

  ag_dpwm_override u_override (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .override_i  (override_cmd),
      .period_i    (period_i),
      .busy_o      (override_busy),
      .high_o      (override_high),
      .hold_o      (override_hold),
      .release_o   (override_release),
      .hold_time_o (hold_time),
      .seg_o       (override_seg),
      .first_o     (override_first),
      .last_o      (override_last),
      .remain_o    (override_remain)
  );

  assign override_state = '{
          busy: override_busy,
          high: override_high,
          hold: override_hold,
          release_edge: override_release,
          seg: override_seg,
          first: override_first,
          last: override_last,
          remain: override_remain
      };

  logic unused_outputs;

  assign unused_outputs = ^{shadow, pending, apply, cfg_plant, cfg_dpwm, cfg_comp, cfg_pm, cfg_seq,
                            cfg_prot, cfg_sense, cfg_tdet, cfg_pest, vin_code, freeze, preset,
                            preset_duty, i_work, hold_time, solve_terms};

endmodule
