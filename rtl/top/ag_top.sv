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
  logic        rst_n;
  phase_mask_t drv_fault;

  ag_reset_sync u_reset_sync (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .rst_no (rst_n)
  );

  ag_sync #(
    .Width (NumPhases)
  ) u_drv_fault_sync (
    .clk_i   (clk_i),
    .rst_ni  (rst_n),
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

  // Transient path not yet present: no event is ever open
  logic          event_open;
  assign event_open = 1'b0;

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
  logic                         override_busy;
  override_t                    override_cmd;

  // Transient path not yet present: no override is ever requested
  assign override_cmd = '0;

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
    .event_open_i    (event_open),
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
    .rst_ni          (rst_n),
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
    .rst_ni          (rst_n),
    .cfg_plant_i     (cfg_plant),
    .vin_i           (vin),
    .vref_i          (vref),
    .n_active_i      (n_active),
    .terms_o         (terms)
  );

  // REFERENCE SEQUENCER
  ag_ref_seq u_ref_seq (
    .clk_i           (clk_i),
    .rst_ni          (rst_n),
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
    .rst_ni          (rst_n),
    .cfg_i           (cfg_comp),
    .coef_i          (coef),
    .run_i           (run),
    .vout_i          (vout),
    .vref_i          (vref),
    .freeze_i        (event_open),
    .preset_i        (seq_preset),
    .preset_duty_i   (seq_preset_duty),
    .duty_o          (duty),
    .update_o        (duty_update),
    .bank_o          (comp_bank),
    .sat_o           (comp_sat)
  );

  // PHASE MANAGER
  ag_phase_mgr u_phase_mgr (
    .clk_i           (clk_i),
    .rst_ni          (rst_n),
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
    .trip_i          (1'b0),
    .event_open_i    (event_open),
    .phase_duty_o    (phase_duty),
    .active_o        (active),
    .carry_o         (carry),
    .slot_o          (slot),
    .n_slots_o       (n_slots),
    .n_active_o      (n_active)
  );

  // MULTIPHASE DPWM
  ag_dpwm u_dpwm (
    .clk_i           (clk_i),
    .rst_ni          (rst_n),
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
    .pwmh_o          (pwmh_o),
    .pwml_o          (pwml_o),
    .gate_o          (gate),
    .wrap_o          (wrap),
    .cstart_o        (cstart),
    .blank_o         (blank),
    .switching_o     (switching),
    .override_busy_o (override_busy)
  );

  // PROTECTION SUPERVISOR
  ag_prot u_prot (
    .clk_i           (clk_i),
    .rst_ni          (rst_n),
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

endmodule
