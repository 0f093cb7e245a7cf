// Argentite-PWM top level: eight-phase digital buck controller.
module ag_top
  import ag_pkg::*;
(
  input  logic                          clk_i,
  input  logic                          rst_ni,

  // APB4 SLAVE
  input  logic                          apb_psel_i,
  input  logic                          apb_penable_i,
  input  logic                          apb_pwrite_i,
  input  logic [ApbAddrW-1:0]           apb_paddr_i,
  input  logic [ApbDataW-1:0]           apb_pwdata_i,
  input  logic [3:0]                    apb_pstrb_i,
  input  logic [2:0]                    apb_pprot_i,
  output logic [ApbDataW-1:0]           apb_prdata_o,
  output logic                          apb_pready_o,
  output logic                          apb_pslverr_o,

  // SAMPLE PORTS
  input  vcode_t                        vout_code_i,
  input  logic                          vout_stb_i,
  input  icode_t      [NumPhases-1:0]   iph_code_i,
  input  phase_mask_t                   iph_stb_i,
  input  vincode_t                      vin_code_i,
  input  logic                          vin_stb_i,

  // GATE DRIVERS
  output phase_mask_t                   pwmh_o,
  output phase_mask_t                   pwml_o,
  input  phase_mask_t                   drv_fault_i,

  output logic                          irq_o
);

`include "ag_assert.svh"

  // RESET AND SYNCHRONIZERS
  logic        rst_n;  // register file
  logic        rst_fault_sync_n;
  logic        rst_sense_fe_n;
  logic        rst_plant_terms_n;
  logic        rst_ref_seq_n;
  logic        rst_comp_n;
  logic        rst_tdet_n;
  logic        rst_cbs_n;
  logic        rst_pest_n;
  logic        rst_evcap_n;
  logic        rst_phase_mgr_n;
  logic        rst_dpwm_n;
  logic        rst_prot_n;
  phase_mask_t drv_fault;

  // The last stage of the synchronizer has a copy for each unit, because a
  // single net to every register of the die missed the recovery check.
  ag_reset_sync #(
    .Copies (13)
  ) u_reset_sync (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .rst_no ({rst_prot_n,
              rst_dpwm_n,
              rst_phase_mgr_n,
              rst_evcap_n,
              rst_pest_n,
              rst_cbs_n,
              rst_tdet_n,
              rst_comp_n,
              rst_ref_seq_n,
              rst_plant_terms_n,
              rst_sense_fe_n,
              rst_n,
              rst_fault_sync_n})
  );

  ag_sync #(
    .Width (NumPhases)
  ) u_drv_fault_sync (
    .clk_i   (clk_i),
    .rst_ni  (rst_fault_sync_n),
    .async_i (drv_fault_i),
    .sync_o  (drv_fault)
  );

  // CONFIGURATION AND CONTROL
  logic          enable;
  logic          commit;
  cfg_core_t     cfg_core;
  cfg_plant_t    cfg_plant;
  cfg_dpwm_t     cfg_dpwm;
  cfg_comp_t     cfg_comp;
  coef_banks_t   coef;
  cfg_pm_t       cfg_pm;
  cfg_seq_t      cfg_seq;
  cfg_prot_t     cfg_prot;
  cfg_sense_t    cfg_sense;
  logic [10:0]   vref_target_mv;
  logic [15:0]   vref_slew;
  logic          vref_go;
  logic          fault_clear;
  cfg_tdet_t     cfg_tdet;
  cfg_cbs_t      cfg_cbs;
  cfg_pest_t     cfg_pest;
  cfg_cap_t      cfg_cap;
  logic          pest_reset;

  // SAMPLE STREAMS
  ts_t                          now;
  vsample_t                     vout;
  vinsample_t                   vin;
  isample_t   [NumPhases-1:0]   iph;
  isum_t                        isum;
  phase_mask_t                  over;
  sensor_fault_t                sensor_fault;
  plant_terms_t                 terms;

  // LOOP
  vcode_t                       vref;
  vref_fine_t                   vref_fine;
  logic                         run;
  logic                         pgood;
  logic                         ss_active;
  logic                         ramp_busy;
  logic                         ramp_done;
  logic                         low_disable;
  logic                         seq_preset;
  duty_t                        seq_preset_duty;
  duty_t                        duty;
  logic                         duty_update;
  logic                         comp_bank;
  logic                         comp_sat;

  // PHASES AND MODULATOR
  duty_t      [NumPhases-1:0]   phase_duty;
  ival_t      [NumPhases-1:0]   iph_avg;
  isum_val_t  [NumPhases-1:0]   phase_deviation;  // each phase's mean against the average
  phase_mask_t                  active;
  phase_mask_t                  carry;
  phase_idx_t [NumPhases-1:0]   slot;
  phase_cnt_t                   n_slots;
  phase_cnt_t                   n_active;
  gate_t      [NumPhases-1:0]   gate;
  logic                         wrap;
  phase_mask_t                  cstart;
  phase_mask_t                  blank;
  logic                         switching;
  override_t                    override_cmd;
  logic                         override_busy;

  override_state_t              override_state;

  // TRANSIENT PATH
  tdet_t                        tdet;
  logic                         event_open;
  logic                         trip_taken;
  logic                         config_hold;
  logic                         comp_freeze;
  logic                         cbs_preset;
  duty_t                        cbs_preset_duty;
  isum_val_t                    i_work;
  evt_rec_t                     evt_rec;
  plant_eff_t                   plant_eff;
  pest_status_t                 pest_status;
  logic                         comp_preset;
  duty_t                        comp_preset_duty;

  // EVENT LOG AND CAPTURE
  logic                         log_latch;
  logic       [LogIdxW-1:0]     log_age;
  evt_entry_t                   log_entry;
  log_status_t                  log_status;
  logic                         evt_logged;
  logic                         cap_arm;
  logic                         cap_sw_trigger;
  cap_status_t                  cap_status;
  logic                         cap_done;
  logic                         cap_rd_req;
  logic       [CapAddrW-1:0]    cap_rd_addr;
  logic                         cap_rd_valid;
  logic       [CapWidth-1:0]    cap_rd_data;

  // PROTECTION
  logic                         kill;
  phase_mask_t                  oc_cut;
  phase_mask_t                  oc_event;
  logic                         restart;
  fault_status_t                fault_status;
  logic                         fault_new;

  // REGISTER FILE
  ag_regs u_regs (
    .clk_i           (clk_i),
    .rst_ni          (rst_n),
    .psel_i          (apb_psel_i),
    .penable_i       (apb_penable_i),
    .pwrite_i        (apb_pwrite_i),
    .paddr_i         (apb_paddr_i),
    .pwdata_i        (apb_pwdata_i),
    .pstrb_i         (apb_pstrb_i),
    .pprot_i         (apb_pprot_i),
    .prdata_o        (apb_prdata_o),
    .pready_o        (apb_pready_o),
    .pslverr_o       (apb_pslverr_o),
    .wrap_i          (wrap),
    .event_open_i    (config_hold),
    .enable_o        (enable),
    .commit_o        (commit),
    .cfg_core_o      (cfg_core),
    .cfg_plant_o     (cfg_plant),
    .cfg_dpwm_o      (cfg_dpwm),
    .cfg_comp_o      (cfg_comp),
    .coef_o          (coef),
    .cfg_pm_o        (cfg_pm),
    .cfg_seq_o       (cfg_seq),
    .cfg_prot_o      (cfg_prot),
    .cfg_sense_o     (cfg_sense),
    .vref_target_o   (vref_target_mv),
    .vref_slew_o     (vref_slew),
    .vref_go_o       (vref_go),
    .fault_clear_o   (fault_clear),
    .cfg_tdet_o      (cfg_tdet),
    .cfg_cbs_o       (cfg_cbs),
    .cfg_pest_o      (cfg_pest),
    .cfg_cap_o       (cfg_cap),
    .pest_reset_o    (pest_reset),
    .log_latch_o     (log_latch),
    .log_age_o       (log_age),
    .log_entry_i     (log_entry),
    .log_status_i    (log_status),
    .evt_logged_i    (evt_logged),
    .cap_arm_o       (cap_arm),
    .cap_sw_trigger_o(cap_sw_trigger),
    .cap_status_i    (cap_status),
    .cap_done_i      (cap_done),
    .cap_rd_req_o    (cap_rd_req),
    .cap_rd_addr_o   (cap_rd_addr),
    .cap_rd_valid_i  (cap_rd_valid),
    .cap_rd_data_i   (cap_rd_data),
    .pest_status_i   (pest_status),
    .fault_status_i  (fault_status),
    .fault_new_i     (fault_new),
    .kill_i          (kill),
    .run_i           (run),
    .pgood_i         (pgood),
    .ss_active_i     (ss_active),
    .ramp_busy_i     (ramp_busy),
    .ramp_done_i     (ramp_done),
    .vref_i          (vref),
    .vout_i          (vout),
    .vin_i           (vin),
    .isum_i          (isum),
    .duty_i          (duty),
    .comp_bank_i     (comp_bank),
    .active_i        (active),
    .n_active_i      (n_active),
    .irq_o           (irq_o)
  );

  // SENSE FRONT END
  ag_sense_fe u_sense_fe (
    .clk_i           (clk_i),
    .rst_ni          (rst_sense_fe_n),
    .cfg_i           (cfg_sense),
    .oc_limit_i      (cfg_prot.oc_limit),
    .vout_code_i     (vout_code_i),
    .vout_stb_i      (vout_stb_i),
    .iph_code_i      (iph_code_i),
    .iph_stb_i       (iph_stb_i),
    .vin_code_i      (vin_code_i),
    .vin_stb_i       (vin_stb_i),
    .switching_i     (switching),
    .carry_i         (carry),
    .gate_i          (gate),
    .terms_i         (terms),
    .now_o           (now),
    .vout_o          (vout),
    .vin_o           (vin),
    .iph_o           (iph),
    .isum_o          (isum),
    .over_o          (over),
    .sensor_fault_o  (sensor_fault)
  );

  // PLANT TERMS
  ag_plant_terms u_plant_terms (
    .clk_i           (clk_i),
    .rst_ni          (rst_plant_terms_n),
    .cfg_plant_i     (cfg_plant),
    .eff_i           (plant_eff),
    .vin_i           (vin),
    .vref_i          (vref),
    .n_active_i      (n_active),
    .terms_o         (terms)
  );

  // REFERENCE SEQUENCER
  ag_ref_seq u_ref_seq (
    .clk_i           (clk_i),
    .rst_ni          (rst_ref_seq_n),
    .cfg_i           (cfg_seq),
    .enable_i        (enable),
    .kill_i          (kill),
    .restart_i       (restart),
    .target_mv_i     (vref_target_mv),
    .slew_i          (vref_slew),
    .go_i            (vref_go),
    .vout_i          (vout),
    .terms_i         (terms),
    .event_open_i    (event_open),
    .vref_o          (vref),
    .vref_fine_o     (vref_fine),
    .run_o           (run),
    .pgood_o         (pgood),
    .ss_active_o     (ss_active),
    .ramp_busy_o     (ramp_busy),
    .ramp_done_o     (ramp_done),
    .low_disable_o   (low_disable),
    .preset_o        (seq_preset),
    .preset_duty_o   (seq_preset_duty)
  );

  // COMPENSATOR
  ag_comp u_comp (
    .clk_i           (clk_i),
    .rst_ni          (rst_comp_n),
    .cfg_i           (cfg_comp),
    .coef_i          (coef),
    .run_i           (run),
    .vout_i          (vout),
    .vref_i          (vref),
    .freeze_i        (comp_freeze),
    .preset_i        (comp_preset),
    .preset_duty_i   (comp_preset_duty),
    .duty_o          (duty),
    .update_o        (duty_update),
    .bank_o          (comp_bank),
    .sat_o           (comp_sat)
  );

  // The sequencer presets only at soft start, the solver only at handback
  assign comp_preset      = seq_preset | cbs_preset;
  assign comp_preset_duty = seq_preset ? seq_preset_duty : cbs_preset_duty;

  // TRANSIENT DETECTOR
  ag_tdet u_tdet (
    .clk_i           (clk_i),
    .rst_ni          (rst_tdet_n),
    .cfg_i           (cfg_tdet),
    .run_i           (run),
    .vout_i          (vout),
    .isum_i          (isum),
    .vref_i          (vref),
    .terms_i         (terms),
    .event_open_i    (event_open),
    .i_work_i        (i_work),
    .tdet_o          (tdet)
  );

  // A commit must not land in the clock of an accepted trip beat, because the
  // first request already took the old settings and event_open rises a clock
  // later. The register file sees the trip as an open event in that clock.
  assign trip_taken  = tdet.beat && tdet.trip && run
      && (cfg_core.mode == ModeTob || cfg_core.mode == ModeTobAdaptive);
  assign config_hold = event_open || trip_taken;

  // CHARGE-BALANCE SOLVER AND EVENT SEQUENCER
  ag_cbs u_cbs (
    .clk_i           (clk_i),
    .rst_ni          (rst_cbs_n),
    .cfg_i           (cfg_cbs),
    .mode_i          (cfg_core.mode),
    .min_on_i        (cfg_dpwm.min_on),
    .dead_lh_i       (cfg_dpwm.dead_lh),
    .commit_i        (commit),
    .run_i           (run),
    .kill_i          (kill),
    .oc_cut_i        (oc_cut),
    .tdet_i          (tdet),
    .terms_i         (terms),
    .vref_i          (vref),
    .vin_i           (vin),
    .n_active_i      (n_active),
    .now_i           (now),
    .cstart_i        (cstart),
    .active_i        (active),
    .deviation_i     (phase_deviation),
    .period_i        (cfg_dpwm.period),
    .duty_i          (duty),
    .override_state_i(override_state),
    .override_o      (override_cmd),
    .freeze_o        (comp_freeze),
    .preset_o        (cbs_preset),
    .preset_duty_o   (cbs_preset_duty),
    .event_open_o    (event_open),
    .i_work_o        (i_work),
    .evt_o           (evt_rec)
  );

  // PARAMETER ESTIMATOR
  ag_pest u_pest (
    .clk_i           (clk_i),
    .rst_ni          (rst_pest_n),
    .cfg_i           (cfg_pest),
    .cfg_plant_i     (cfg_plant),
    .mode_i          (cfg_core.mode),
    .commit_i        (commit),
    .reset_i         (pest_reset),
    .tdet_i          (tdet),
    .terms_i         (terms),
    .n_active_i      (n_active),
    .event_open_i    (event_open),
    .override_state_i(override_state),
    .evt_i           (evt_rec),
    .eff_o           (plant_eff),
    .status_o        (pest_status)
  );

  // EVENT LOG AND CAPTURE
  ag_evcap u_evcap (
    .clk_i           (clk_i),
    .rst_ni          (rst_evcap_n),
    .cfg_i           (cfg_cap),
    .settle_band_i   (cfg_cbs.settle_band),
    .vout_i          (vout),
    .isum_i          (isum),
    .vref_i          (vref),
    .duty_i          (duty),
    .gate_i          (gate),
    .event_open_i    (event_open),
    .override_busy_i (override_state.busy),
    .kill_i          (kill),
    .trip_i          (tdet.trip),
    .fault_new_i     (fault_new),
    .evt_i           (evt_rec),
    .log_latch_i     (log_latch),
    .log_age_i       (log_age),
    .log_entry_o     (log_entry),
    .log_status_o    (log_status),
    .evt_logged_o    (evt_logged),
    .cap_arm_i       (cap_arm),
    .cap_sw_trigger_i(cap_sw_trigger),
    .cap_status_o    (cap_status),
    .cap_done_o      (cap_done),
    .cap_rd_req_i    (cap_rd_req),
    .cap_rd_addr_i   (cap_rd_addr),
    .cap_rd_valid_o  (cap_rd_valid),
    .cap_rd_data_o   (cap_rd_data)
  );

  // PHASE MANAGER
  ag_phase_mgr u_phase_mgr (
    .clk_i           (clk_i),
    .rst_ni          (rst_phase_mgr_n),
    .cfg_core_i      (cfg_core),
    .cfg_i           (cfg_pm),
    .commit_i        (commit),
    .run_i           (run),
    .duty_i          (duty),
    .duty_update_i   (duty_update),
    .iph_i           (iph),
    .cstart_i        (cstart),
    .wrap_i          (wrap),
    .oc_i            (oc_event),
    .trip_i          (tdet.trip),
    .event_open_i    (event_open),
    .override_busy_i (override_busy),
    .phase_duty_o    (phase_duty),
    .active_o        (active),
    .carry_o         (carry),
    .slot_o          (slot),
    .n_slots_o       (n_slots),
    .n_active_o      (n_active),
    .iph_avg_o       (iph_avg),
    .deviation_o     (phase_deviation)
  );

  // MULTIPHASE DPWM
  ag_dpwm u_dpwm (
    .clk_i           (clk_i),
    .rst_ni          (rst_dpwm_n),
    .cfg_i           (cfg_dpwm),
    .run_i           (run),
    .active_i        (active),
    .slot_i          (slot),
    .n_slots_i       (n_slots),
    .duty_i          (phase_duty),
    .override_i      (override_cmd),
    .kill_i          (kill),
    .oc_cut_i        (oc_cut),
    .low_disable_i   (low_disable),
    .iph_avg_i       (iph_avg),
    .iph_i           (iph),
    .now_i           (now),
    .isum_i          (isum),
    .duty_ff_i       (terms.duty_ff),
    .slope_up_i      (terms.slope_up),
    .slope_down_i    (terms.slope_down),
    .vout_i          (vout),
    .vref_i          (vref),
    .inv_vin_i       (terms.inv_vin),
    .pwmh_o          (pwmh_o),
    .pwml_o          (pwml_o),
    .gate_o          (gate),
    .wrap_o          (wrap),
    .cstart_o        (cstart),
    .blank_o         (blank),
    .switching_o     (switching),
    .override_busy_o (override_busy),
    .override_state_o(override_state)
  );

  // PROTECTION SUPERVISOR
  ag_prot u_prot (
    .clk_i           (clk_i),
    .rst_ni          (rst_prot_n),
    .cfg_i           (cfg_prot),
    .enable_i        (enable),
    .clear_i         (fault_clear),
    .vout_i          (vout),
    .over_i          (over),
    .blank_i         (blank),
    .sensor_fault_i  (sensor_fault),
    .carry_i         (carry),
    .drv_fault_i     (drv_fault),
    .pgood_i         (pgood),
    .cstart_i        (cstart),
    .kill_o          (kill),
    .oc_cut_o        (oc_cut),
    .oc_event_o      (oc_event),
    .restart_o       (restart),
    .status_o        (fault_status),
    .fault_new_o     (fault_new)
  );

  // INVARIANTS AT THE PINS
  `AG_ASSERT_NEVER(GateOverlap, |(pwmh_o & pwml_o))
  `AG_ASSERT(KillTurnsGatesOff, kill |-> ##[0:2] (pwml_o == '0))

  // TRANSIENT PATH
  // Commits, phase changes and handovers wait while an event is open.
  `AG_ASSERT(OverrideBusyAgrees, override_busy == override_state.busy)
  `AG_ASSERT(CommitOutsideEvent, commit |-> !$past(config_hold) || !$past(enable))
  `AG_ASSERT(PhasesHoldInEvent,
             event_open && $past(event_open) && run && $past(run) |-> $stable(active))
  `AG_ASSERT(OverrideOnlyInEvent, override_state.busy |-> event_open)

endmodule
