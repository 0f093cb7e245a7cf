// Multiphase DPWM with sigma-delta dither, override sequencer and gate guards.
module ag_dpwm
  import ag_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  cfg_dpwm_t                   cfg_i,
    input  logic                        run_i,
    input  phase_mask_t                 active_i,
    input  phase_idx_t  [NumPhases-1:0] slot_i,
    input  phase_cnt_t                  n_slots_i,
    input  duty_t       [NumPhases-1:0] duty_i,
    input  override_t                   override_i,
    input  logic                        kill_i,
    input  phase_mask_t                 oc_cut_i,
    input  logic                        low_disable_i,
    input  ival_t       [NumPhases-1:0] iph_avg_i,
    input  isample_t    [NumPhases-1:0] iph_i,
    input  ts_t                         now_i,
    input  isum_t                       isum_i,
    input  duty_t                       duty_ff_i,
    input  slope_t                      slope_up_i,
    input  slope_t                      slope_down_i,
    input  vsample_t                    vout_i,
    input  vcode_t                      vref_i,
    input  logic        [InvVinW-1:0]   inv_vin_i,
    output phase_mask_t                 pwmh_o,
    output phase_mask_t                 pwml_o,
    output gate_t       [NumPhases-1:0] gate_o,
    output logic                        wrap_o,
    output phase_mask_t                 cstart_o,
    output phase_mask_t                 blank_o,
    output logic                        switching_o,
    output logic                        override_busy_o,
    output override_state_t             override_state_o
);

  `include "ag_assert.svh"

  // CARRIER
  period_t     period;
  period_t     period_ahead;
  phase_mask_t cstart;
  phase_mask_t cstart_next;

  ag_dpwm_carrier u_carrier (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .period_i      (cfg_i.period),
      .slot_i        (slot_i),
      .n_slots_i     (n_slots_i),
      .active_i      (active_i),
      .period_o      (period),
      .period_ahead_o(period_ahead),
      .wrap_o        (wrap_o),
      .cstart_o      (cstart),
      .cstart_next_o (cstart_next)
  );

  // OVERRIDE SEQUENCER
  logic     override_busy;
  logic     override_high;
  logic     override_hold;
  logic     override_release;
  ontime_t  hold_time;
  cbs_seg_e override_seg;
  logic     override_first;
  logic     override_last;
  tick_t    override_remain;
  logic     override_hold_next;

  ag_dpwm_override u_override (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .override_i (override_i),
      .period_i   (period),
      .busy_o     (override_busy),
      .high_o     (override_high),
      .hold_o     (override_hold),
      .release_o  (override_release),
      .hold_time_o(hold_time),
      .seg_o      (override_seg),
      .first_o    (override_first),
      .last_o     (override_last),
      .remain_o   (override_remain),
      .hold_next_o(override_hold_next)
  );

  // DEAD-TIME COMPENSATION
  localparam int unsigned PartialW = DeadW + 3;

  logic hold_running;

  assign hold_running = override_busy & override_hold;

  phase_mask_t                                  phase_enable;
  logic        [NumPhases-1:0][   PeriodW:0]    carrier;
  logic        [NumPhases-1:0][     DeadW:0]    dead_comp;
  logic        [NumPhases-1:0][PartialW-1:0]    partial_comp;

  ag_dpwm_dead_comp #(
      .PartialW(PartialW)
  ) u_dead_comp (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .dt_comp_en_i (cfg_i.dt_comp_en),
      .dead_hl_i    (cfg_i.dead_hl),
      .dead_lh_i    (cfg_i.dead_lh),
      .period_i     (period),
      .duty_ff_i    (duty_ff_i),
      .slope_up_i   (slope_up_i),
      .slope_down_i (slope_down_i),
      .enable_i     (phase_enable),
      .iph_avg_i    (iph_avg_i),
      .iph_i        (iph_i),
      .now_i        (now_i),
      .high_i       (pwmh_o),
      .carrier_i    (carrier),
      .hold_i       (hold_running),
      .hold_next_i  (override_hold_next),
      .remain_i     (override_remain),
      .comp_o       (dead_comp),
      .partial_o    (partial_comp)
  );

  // HOLD LOOP
  localparam int unsigned HoldTrimW = 9;  // signed ticks with 4 fraction bits
  localparam int unsigned HoldFeedW = 11;
  localparam int unsigned HoldAdjustW = 11;

  logic signed [HoldTrimW-1:0] hold_trim;
  phase_cnt_t                  enabled_count;

  // A hold that follows a low interval starts a new pulse on every phase whose
  // carrier is still inside its on-time.
  logic low_interval_q;
  logic hold_start;
  logic hold_running_q;
  logic hold_first;

  assign hold_start = hold_running & low_interval_q;
  assign hold_first = hold_running & !hold_running_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      low_interval_q <= 1'b0;
      hold_running_q <= 1'b0;
    end else begin
      low_interval_q <= override_busy & !override_high & !override_hold;
      hold_running_q <= hold_running;
    end
  end

  always_comb begin
    enabled_count = '0;
    for (int p = 0; p < NumPhases; p++) begin
      enabled_count = enabled_count + phase_cnt_t'(phase_enable[p]);
    end
  end

  ag_dpwm_hold_loop #(
      .HoldTrimW(HoldTrimW)
  ) u_hold_loop (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .hold_i      (hold_running),
      .after_low_i (hold_start),
      .period_i    (period),
      .phases_i    (enabled_count),
      .slots_i     (n_slots_i),
      .isum_i      (isum_i),
      .now_i       (now_i),
      .slope_up_i  (slope_up_i),
      .slope_down_i(slope_down_i),
      .trim_o      (hold_trim)
  );

  // HOLD VOLTAGE TERM
  // The preset duty holds the level with the output at the reference, but a
  // hold starts with the output away from it, up to 100 mV above after a
  // release, and the phases then drift by a few ticks of slope a period until
  // the loop's trim arrives. The on-time therefore takes (v - vref) P / Vin of
  // the hold's start from its first pulse on. The term is not followed through
  // the hold, because a hold whose level lies under the load lets the output
  // fall, and the on-time that the fall adds raises the level toward the load.
  logic signed [  HoldFeedW-1:0] hold_feed;
  logic signed [HoldAdjustW-1:0] hold_adjust_q;
  logic signed [HoldAdjustW:0]   adjust_sum;

  localparam logic signed [HoldAdjustW:0] AdjustMax = (HoldAdjustW + 1)'((1 << (HoldAdjustW - 1)) - 1);
  localparam logic signed [HoldAdjustW:0] AdjustMin = -AdjustMax;

  ag_dpwm_hold_ff #(
      .FeedW(HoldFeedW)
  ) u_hold_ff (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .vout_i   (vout_i),
      .vref_i   (vref_i),
      .inv_vin_i(inv_vin_i),
      .period_i (period),
      .feed_o   (hold_feed)
  );

  logic signed [HoldFeedW-1:0] feed_start_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      feed_start_q <= '0;
    end else if (!hold_running) begin
      feed_start_q <= hold_feed;
    end
  end

  assign adjust_sum = (HoldAdjustW + 1)'(hold_trim) + (HoldAdjustW + 1)'(feed_start_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_adjust_q <= '0;
    end else if (!override_busy) begin
      hold_adjust_q <= '0;
    end else if (adjust_sum > AdjustMax) begin
      hold_adjust_q <= HoldAdjustW'(AdjustMax);
    end else if (adjust_sum < AdjustMin) begin
      hold_adjust_q <= HoldAdjustW'(AdjustMin);
    end else begin
      hold_adjust_q <= HoldAdjustW'(adjust_sum);
    end
  end

  // PHASES
  phase_mask_t modulator_high;
  phase_mask_t hold_high;
  phase_mask_t ask_high;
  phase_mask_t low_allowed;
  gate_t [NumPhases-1:0] request;

  assign phase_enable = run_i ? active_i : '0;

  // START SINCE ENABLE
  // A phase enabled between carrier starts asks for neither switch until its
  // first one. Its inductor is idle, and a low side held for the wait, up to two
  // master cycles after a late add, would drive the current well below zero.
  phase_mask_t started_q;
  phase_mask_t started_d;

  assign started_d   = cstart_next | (started_q & phase_enable);
  assign low_allowed = started_q | {NumPhases{override_busy}};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q <= '0;
    end else begin
      started_q <= started_d;
    end
  end

  for (genvar p = 0; p < NumPhases; p++) begin : g_phase
    ag_dpwm_modulator #(
        .HoldTrimW(HoldAdjustW),
        .PartialW (PartialW)
    ) u_modulator (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .duty_i        (duty_i[p]),
        .period_ahead_i(period_ahead),
        .cstart_next_i (cstart_next[p]),
        .dither_en_i   (cfg_i.dither_en),
        .enable_i      (phase_enable[p]),
        .release_i     (override_release),
        .min_on_i      (cfg_i.min_on),
        .dead_lh_i     (cfg_i.dead_lh),
        .hold_time_i   (hold_time),
        .hold_i        (hold_running),
        .hold_trim_i   (hold_adjust_q),
        .hold_first_i  (hold_first),
        .dead_comp_i   (dead_comp[p]),
        .hold_start_i  (hold_start),
        .partial_comp_i(partial_comp[p]),
        .high_o        (modulator_high[p]),
        .hold_high_o   (hold_high[p]),
        .carrier_o     (carrier[p])
    );

    always_comb begin
      if (override_busy) begin
        ask_high[p] = override_high | (override_hold & hold_high[p]);
      end else begin
        ask_high[p] = modulator_high[p];
      end
      request[p].high = phase_enable[p] & ask_high[p];
      request[p].low  = phase_enable[p] & low_allowed[p] & !ask_high[p];
    end

    ag_gate_guard u_guard (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .dead_hl_i    (cfg_i.dead_hl),
        .dead_lh_i    (cfg_i.dead_lh),
        .min_on_i     (cfg_i.min_on),
        .min_off_i    (cfg_i.min_off),
        .request_i    (request[p]),
        .kill_i       (kill_i),
        .oc_cut_i     (oc_cut_i[p]),
        .low_disable_i(low_disable_i),
        .gate_o       (gate_o[p]),
        .blank_o      (blank_o[p])
    );

    assign pwmh_o[p] = gate_o[p].high;
    assign pwml_o[p] = gate_o[p].low;
  end

  // STATUS
  assign cstart_o        = cstart;
  assign switching_o     = run_i & !kill_i & (|active_i);
  assign override_busy_o = override_busy;
  assign override_state_o = '{
          busy: override_busy,
          high: override_high,
          hold: override_hold,
          release_edge: override_release,
          seg: override_seg,
          first: override_first,
          last: override_last,
          remain: override_remain
      };

  // CHECKS
  `AG_ASSERT_NEVER(PinOverlap, |(pwmh_o & pwml_o))
  `AG_ASSERT_NEVER(DisabledHighRises, |(pwmh_o & ~$past(pwmh_o) & ~$past(phase_enable)))
  `AG_ASSERT_NEVER(DisabledLowOn, |(pwml_o & ~$past(phase_enable)))
  `AG_ASSERT_NEVER(HighBeforeStart, |(modulator_high & ~started_q))
  `AG_ASSERT_NEVER(LowBeforeStart, |(pwml_o & ~$past(low_allowed)))
  `AG_ASSERT_KNOWN(PinsKnown, {pwmh_o, pwml_o})
  `AG_COVER(OverrideHold, override_busy && override_hold)
  `AG_COVER(OverrideUnderKill, override_busy && kill_i)

endmodule
