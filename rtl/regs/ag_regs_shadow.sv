// Shadow register bank and its commit into the configuration in use.
module ag_regs_shadow
  import ag_pkg::*;
  import ag_regs_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // SHADOW WRITE
    input  logic          write_i,
    input  shadow_idx_e   index_i,
    input  reg_word_t     wdata_i,
    input  reg_word_t     wmask_i,  // byte strobes expanded to bits
    output shadow_words_t shadow_o,

    // COMMIT
    input  logic commit_req_i,
    input  logic enable_i,
    input  logic wrap_i,
    input  logic event_open_i,
    output logic pending_o,
    output logic apply_o,
    output logic commit_o,

    // CONFIGURATION IN USE
    output cfg_core_t  cfg_core_o,
    output cfg_plant_t cfg_plant_o,
    output cfg_dpwm_t  cfg_dpwm_o,
    output cfg_comp_t  cfg_comp_o,
    output cfg_pm_t    cfg_pm_o,
    output cfg_seq_t   cfg_seq_o,
    output cfg_prot_t  cfg_prot_o,
    output cfg_sense_t cfg_sense_o,
    output cfg_tdet_t  cfg_tdet_o,
    output cfg_cbs_t   cfg_cbs_o,
    output cfg_pest_t  cfg_pest_o
);

  `include "ag_assert.svh"

  shadow_words_t shadow_q;
  shadow_words_t active_q;
  logic          pending_q;
  logic          commit_q;
  logic          apply;

  // APPLY CONDITION
  assign apply = pending_q && (!enable_i || (wrap_i && !event_open_i));

  // SHADOW WORDS
  // An apply copies the shadow as it stood before the clock edge, so a
  // write that completes at the same edge stays in the shadow only.
  for (genvar i = 0; i < NumShadow; i++) begin : g_shadow
    reg_word_t bits;

    assign bits = wmask_i & ShadowMask[i];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        shadow_q[i] <= ShadowReset[i];
      end else if (write_i && (index_i == shadow_idx_e'(i))) begin
        shadow_q[i] <= (shadow_q[i] & ~bits) | (wdata_i & bits);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= ShadowReset;
    end else if (apply) begin
      active_q <= shadow_q;
    end
  end

  // PENDING AND COMMIT PULSE
  // A request that lands on the apply edge is served by that apply, since
  // every shadow write before the request is already in the copy.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= 1'b0;
      commit_q  <= 1'b0;
    end else begin
      pending_q <= (pending_q || commit_req_i) && !apply;
      commit_q  <= apply;
    end
  end

  assign shadow_o  = shadow_q;
  assign pending_o = pending_q;
  assign apply_o   = apply;
  assign commit_o  = commit_q;

  // CORE AND PLANT
  mode_reg_t    mode_reg;
  phases_reg_t  phases_reg;
  value16_reg_t plant_l_reg;
  value16_reg_t plant_c_reg;
  value16_reg_t plant_esr_reg;
  value16_reg_t plant_vin_reg;

  assign mode_reg              = mode_reg_t'(active_q[ShMode]);
  assign phases_reg            = phases_reg_t'(active_q[ShPhases]);
  assign plant_l_reg           = value16_reg_t'(active_q[ShPlantL]);
  assign plant_c_reg           = value16_reg_t'(active_q[ShPlantC]);
  assign plant_esr_reg         = value16_reg_t'(active_q[ShPlantEsr]);
  assign plant_vin_reg         = value16_reg_t'(active_q[ShPlantVin]);

  assign cfg_core_o.mode       = mode_reg.mode;
  assign cfg_core_o.phases     = phases_reg.count;
  assign cfg_core_o.phases_min = phases_reg.min;

  assign cfg_plant_o.l_nh      = plant_l_reg.value;
  assign cfg_plant_o.c_uf      = plant_c_reg.value;
  assign cfg_plant_o.esr_uohm  = plant_esr_reg.value;
  assign cfg_plant_o.vin_mv    = plant_vin_reg.value;

  // MODULATOR
  period_reg_t   period_reg;
  dead_reg_t     dead_reg;
  min_time_reg_t min_time_reg;

  assign period_reg           = period_reg_t'(active_q[ShDpwmPeriod]);
  assign dead_reg             = dead_reg_t'(active_q[ShDpwmDead]);
  assign min_time_reg         = min_time_reg_t'(active_q[ShDpwmMinTime]);

  assign cfg_dpwm_o.period    = period_reg.period;
  assign cfg_dpwm_o.dead_hl   = dead_reg.hl;
  assign cfg_dpwm_o.dead_lh   = dead_reg.lh;
  assign cfg_dpwm_o.min_on    = min_time_reg.min_on;
  assign cfg_dpwm_o.min_off   = min_time_reg.min_off;
  assign cfg_dpwm_o.dither_en  = min_time_reg.dither;
  assign cfg_dpwm_o.dt_comp_en = ~dead_reg.comp_off;

  // COMPENSATOR
  comp_cfg_reg_t  comp_cfg_reg;
  duty_lim_reg_t  duty_lim_reg;
  comp_step_reg_t comp_step_reg;

  assign comp_cfg_reg         = comp_cfg_reg_t'(active_q[ShCompCfg]);
  assign duty_lim_reg         = duty_lim_reg_t'(active_q[ShCompDutyLim]);
  assign comp_step_reg        = comp_step_reg_t'(active_q[ShCompStep]);

  assign cfg_comp_o.rate_log2 = comp_cfg_reg.rate;
  assign cfg_comp_o.duty_min  = duty_lim_reg.duty_min;
  assign cfg_comp_o.duty_max  = duty_lim_reg.duty_max;
  assign cfg_comp_o.bank      = comp_cfg_reg.bank;
  assign cfg_comp_o.err_step  = comp_step_reg.step;

  // PHASE MANAGER
  value16_reg_t  rotate_reg;
  balance_reg_t  balance_reg;
  thresh_reg_t   thresh_reg;
  pair12_reg_t   dwell_reg;
  handover_reg_t handover_reg;

  assign rotate_reg               = value16_reg_t'(active_q[ShPmRotate]);
  assign balance_reg              = balance_reg_t'(active_q[ShPmBalance]);
  assign thresh_reg               = thresh_reg_t'(active_q[ShPmShedThresh]);
  assign dwell_reg                = pair12_reg_t'(active_q[ShPmDwell]);
  assign handover_reg             = handover_reg_t'(active_q[ShPmHandover]);

  assign cfg_pm_o.rotate_cycles   = rotate_reg.value;
  assign cfg_pm_o.bal_shift       = balance_reg.shift;
  assign cfg_pm_o.bal_trim_max    = balance_reg.trim_max;
  assign cfg_pm_o.add_thresh      = thresh_reg.add;
  assign cfg_pm_o.shed_thresh     = thresh_reg.shed;
  assign cfg_pm_o.add_dwell       = dwell_reg.low;
  assign cfg_pm_o.shed_dwell      = dwell_reg.high;
  assign cfg_pm_o.handover_cycles = handover_reg.cycles;
  assign cfg_pm_o.handover_zero   = handover_reg.zero_band;

  // SEQUENCER
  value16_reg_t ss_slew_reg;

  assign ss_slew_reg       = value16_reg_t'(active_q[ShSeqSsSlew]);
  assign cfg_seq_o.ss_slew = ss_slew_reg.value;

  // PROTECTION
  prot_oc_reg_t   prot_oc_reg;
  pair12_reg_t    prot_ovuv_reg;
  prot_resp_reg_t prot_resp_reg;
  value16_reg_t   prot_hiccup_reg;

  assign prot_oc_reg            = prot_oc_reg_t'(active_q[ShProtOc]);
  assign prot_ovuv_reg          = pair12_reg_t'(active_q[ShProtOvUv]);
  assign prot_resp_reg          = prot_resp_reg_t'(active_q[ShProtResp]);
  assign prot_hiccup_reg        = value16_reg_t'(active_q[ShProtHiccup]);

  assign cfg_prot_o.oc_limit    = prot_oc_reg.limit;
  assign cfg_prot_o.oc_escalate = prot_oc_reg.escalate;
  assign cfg_prot_o.ov_thresh   = prot_ovuv_reg.low;
  assign cfg_prot_o.uv_thresh   = prot_ovuv_reg.high;
  assign cfg_prot_o.latch       = prot_resp_reg.latch;
  assign cfg_prot_o.retries     = prot_resp_reg.retries;
  assign cfg_prot_o.hiccup_time = prot_hiccup_reg.value;

  // SENSE FRONT END
  pair12_reg_t  v_range_reg;
  pair10_reg_t  i_range_reg;
  pair12_reg_t  vin_range_reg;
  pair16_reg_t  stuck_reg;
  value16_reg_t stuck_vin_reg;
  timeout_reg_t timeout_reg;
  bytes_reg_t   hampel_v_reg;
  bytes_reg_t   hampel_i_reg;
  bytes_reg_t   hampel_vin_reg;
  bytes_reg_t   persist_reg;
  bytes_reg_t   isum_age_reg;

  assign v_range_reg                  = pair12_reg_t'(active_q[ShSenseVRange]);
  assign i_range_reg                  = pair10_reg_t'(active_q[ShSenseIRange]);
  assign vin_range_reg                = pair12_reg_t'(active_q[ShSenseVinRange]);
  assign stuck_reg                    = pair16_reg_t'(active_q[ShSenseStuck]);
  assign stuck_vin_reg                = value16_reg_t'(active_q[ShSenseStuckVin]);
  assign timeout_reg                  = timeout_reg_t'(active_q[ShSenseTimeout]);
  assign hampel_v_reg                 = bytes_reg_t'(active_q[ShSenseHampelV]);
  assign hampel_i_reg                 = bytes_reg_t'(active_q[ShSenseHampelI]);
  assign hampel_vin_reg               = bytes_reg_t'(active_q[ShSenseHampelVin]);
  assign persist_reg                  = bytes_reg_t'(active_q[ShSensePersist]);
  assign isum_age_reg                 = bytes_reg_t'(active_q[ShSenseIsumAge]);

  assign cfg_sense_o.v_lo             = v_range_reg.low;
  assign cfg_sense_o.v_hi             = v_range_reg.high;
  assign cfg_sense_o.i_lo             = i_range_reg.low;
  assign cfg_sense_o.i_hi             = i_range_reg.high;
  assign cfg_sense_o.vin_lo           = vin_range_reg.low;
  assign cfg_sense_o.vin_hi           = vin_range_reg.high;
  assign cfg_sense_o.stuck_v          = stuck_reg.low;
  assign cfg_sense_o.stuck_i          = stuck_reg.high;
  assign cfg_sense_o.stuck_vin        = stuck_vin_reg.value;
  assign cfg_sense_o.timeout_v        = timeout_reg.voltage;
  assign cfg_sense_o.timeout_i        = timeout_reg.current;
  assign cfg_sense_o.timeout_vin      = timeout_reg.vin;
  assign cfg_sense_o.hampel_k_v       = hampel_v_reg.byte0;
  assign cfg_sense_o.hampel_floor_v   = hampel_v_reg.byte1;
  assign cfg_sense_o.hampel_tol_v     = hampel_v_reg.byte2;
  assign cfg_sense_o.hampel_k_i       = hampel_i_reg.byte0;
  assign cfg_sense_o.hampel_floor_i   = hampel_i_reg.byte1;
  assign cfg_sense_o.hampel_tol_i     = hampel_i_reg.byte2;
  assign cfg_sense_o.hampel_k_vin     = hampel_vin_reg.byte0;
  assign cfg_sense_o.hampel_floor_vin = hampel_vin_reg.byte1;
  assign cfg_sense_o.hampel_tol_vin   = hampel_vin_reg.byte2;
  assign cfg_sense_o.persist_v        = persist_reg.byte0;
  assign cfg_sense_o.persist_i        = persist_reg.byte1;
  assign cfg_sense_o.persist_vin      = persist_reg.byte2;
  assign cfg_sense_o.isum_age         = isum_age_reg.byte0;

  // TRANSIENT DETECTOR
  // Thresholds and bands are magnitudes, so their 12-bit fields are
  // zero-extended into the signed deviation format.
  pair12_reg_t       tdet_thresh_reg;
  tdet_release_reg_t tdet_release_reg;
  value16_reg_t      tdet_slope_reg;
  tdet_plaus_reg_t   tdet_plaus_reg;
  tdet_second_reg_t  tdet_second_reg;
  tdet_false_reg_t   tdet_false_reg;

  assign tdet_thresh_reg          = pair12_reg_t'(active_q[ShTdetThresh]);
  assign tdet_release_reg         = tdet_release_reg_t'(active_q[ShTdetRelease]);
  assign tdet_slope_reg           = value16_reg_t'(active_q[ShTdetSlope]);
  assign tdet_plaus_reg           = tdet_plaus_reg_t'(active_q[ShTdetPlaus]);
  assign tdet_second_reg          = tdet_second_reg_t'(active_q[ShTdetSecond]);
  assign tdet_false_reg           = tdet_false_reg_t'(active_q[ShTdetFalse]);

  assign cfg_tdet_o.th_high       = dev_t'(tdet_thresh_reg.low);
  assign cfg_tdet_o.th_low        = dev_t'(tdet_thresh_reg.high);
  assign cfg_tdet_o.slope_min     = vslope_t'(tdet_slope_reg.value);
  assign cfg_tdet_o.release_band  = dev_t'(tdet_release_reg.band);
  assign cfg_tdet_o.release_count = tdet_release_reg.count;
  assign cfg_tdet_o.window        = tdet_release_reg.window;
  assign cfg_tdet_o.plaus_rel     = tdet_plaus_reg.rel_margin;
  assign cfg_tdet_o.plaus_abs     = tdet_plaus_reg.abs_margin;
  assign cfg_tdet_o.second_step   = tdet_second_reg.step;
  assign cfg_tdet_o.second_count  = tdet_second_reg.count;
  assign cfg_tdet_o.false_band    = dev_t'(tdet_false_reg.band);

  // SOLVER AND EVENT SEQUENCER
  cbs_window_reg_t cbs_window_reg;
  tick_pair_reg_t  cbs_tmax_reg;
  tick_reg_t       cbs_thold_reg;
  value16_reg_t    cbs_headroom_reg;
  cbs_settle_reg_t cbs_settle_reg;
  value16_reg_t    cbs_timeout_reg;

  assign cbs_window_reg           = cbs_window_reg_t'(active_q[ShCbsWindow]);
  assign cbs_tmax_reg             = tick_pair_reg_t'(active_q[ShCbsTmax]);
  assign cbs_thold_reg            = tick_reg_t'(active_q[ShCbsThold]);
  assign cbs_headroom_reg         = value16_reg_t'(active_q[ShCbsHeadroom]);
  assign cbs_settle_reg           = cbs_settle_reg_t'(active_q[ShCbsSettle]);
  assign cbs_timeout_reg          = value16_reg_t'(active_q[ShCbsTimeout]);

  assign cfg_cbs_o.i_max          = cbs_window_reg.i_max;
  assign cfg_cbs_o.i_min          = cbs_window_reg.i_min;
  assign cfg_cbs_o.t_on_max       = cbs_tmax_reg.low;
  assign cfg_cbs_o.t_off_max      = cbs_tmax_reg.high;
  assign cfg_cbs_o.t_hold_max     = cbs_thold_reg.value;
  assign cfg_cbs_o.headroom_mv    = cbs_headroom_reg.value;
  assign cfg_cbs_o.settle_band    = dev_t'(cbs_settle_reg.band);
  assign cfg_cbs_o.settle_count   = cbs_settle_reg.count;
  assign cfg_cbs_o.settle_timeout = cbs_timeout_reg.value;

  // ESTIMATOR
  pest_gain_reg_t pest_gain_reg;
  pair16_reg_t    pest_l_reg;
  pair16_reg_t    pest_c_reg;

  assign pest_gain_reg         = pest_gain_reg_t'(active_q[ShPestGain]);
  assign pest_l_reg            = pair16_reg_t'(active_q[ShPestLBounds]);
  assign pest_c_reg            = pair16_reg_t'(active_q[ShPestCBounds]);

  assign cfg_pest_o.gain_shift = pest_gain_reg.shift;
  assign cfg_pest_o.l_min_nh   = pest_l_reg.low;
  assign cfg_pest_o.l_max_nh   = pest_l_reg.high;
  assign cfg_pest_o.c_min_uf   = pest_c_reg.low;
  assign cfg_pest_o.c_max_uf   = pest_c_reg.high;

  // Reserved fields read back as zero and drive nothing
  logic unused_reserved;

  assign unused_reserved = ^{
    mode_reg.reserved_31,
    phases_reg.reserved_31,
    phases_reg.reserved_7,
    plant_l_reg.reserved_31,
    plant_c_reg.reserved_31,
    plant_esr_reg.reserved_31,
    plant_vin_reg.reserved_31,
    period_reg.reserved_31,
    dead_reg.reserved_31,
    dead_reg.reserved_15,
    dead_reg.reserved_7,
    min_time_reg.reserved_31,
    comp_cfg_reg.reserved_31,
    comp_cfg_reg.reserved_7,
    comp_step_reg.reserved_31,
    rotate_reg.reserved_31,
    balance_reg.reserved_31,
    balance_reg.reserved_15,
    thresh_reg.reserved_31,
    thresh_reg.reserved_15,
    dwell_reg.reserved_31,
    dwell_reg.reserved_15,
    handover_reg.reserved_31,
    handover_reg.reserved_15,
    ss_slew_reg.reserved_31,
    prot_oc_reg.reserved_31,
    prot_oc_reg.reserved_15,
    prot_ovuv_reg.reserved_31,
    prot_ovuv_reg.reserved_15,
    prot_resp_reg.reserved_31,
    prot_resp_reg.reserved_7,
    prot_hiccup_reg.reserved_31,
    v_range_reg.reserved_31,
    v_range_reg.reserved_15,
    i_range_reg.reserved_31,
    i_range_reg.reserved_15,
    vin_range_reg.reserved_31,
    vin_range_reg.reserved_15,
    stuck_vin_reg.reserved_31,
    timeout_reg.reserved_31,
    hampel_v_reg.reserved_31,
    hampel_i_reg.reserved_31,
    hampel_vin_reg.reserved_31,
    persist_reg.reserved_31,
    isum_age_reg.reserved_31,
    isum_age_reg.byte2,
    isum_age_reg.byte1,
    tdet_thresh_reg.reserved_31,
    tdet_thresh_reg.reserved_15,
    tdet_release_reg.reserved_31,
    tdet_release_reg.reserved_15,
    tdet_slope_reg.reserved_31,
    tdet_plaus_reg.reserved_31,
    tdet_plaus_reg.reserved_15,
    tdet_second_reg.reserved_31,
    tdet_second_reg.reserved_15,
    tdet_false_reg.reserved_31,
    cbs_window_reg.reserved_31,
    cbs_window_reg.reserved_15,
    cbs_tmax_reg.reserved_31,
    cbs_tmax_reg.reserved_15,
    cbs_thold_reg.reserved_31,
    cbs_headroom_reg.reserved_31,
    cbs_settle_reg.reserved_31,
    cbs_settle_reg.reserved_15,
    cbs_timeout_reg.reserved_31,
    pest_gain_reg.reserved_31
  };

  // ASSERTIONS
  `AG_ASSERT(CommitIsPulse, commit_q |=> !commit_q)
  `AG_ASSERT_NEVER(ApplyInsideEvent, apply && enable_i && event_open_i)
  `AG_ASSERT_KNOWN(PendingKnown, pending_q)
  `AG_ASSERT_KNOWN(CommitKnown, commit_q)

endmodule
