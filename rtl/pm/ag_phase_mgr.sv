// Phase manager: active set, interleave slots, current balance, add and shed.
module ag_phase_mgr
  import ag_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  cfg_core_t                   cfg_core_i,
    input  cfg_pm_t                     cfg_i,
    input  logic                        commit_i,
    input  logic                        run_i,
    input  duty_t                       duty_i,
    input  logic                        duty_update_i,
    input  isample_t    [NumPhases-1:0] iph_i,
    input  phase_mask_t                 cstart_i,
    input  logic                        wrap_i,
    input  phase_mask_t                 oc_i,
    input  logic                        trip_i,
    input  logic                        event_open_i,
    input  logic                        override_busy_i,
    output duty_t       [NumPhases-1:0] phase_duty_o,
    output phase_mask_t                 active_o,
    output phase_mask_t                 carry_o,
    output phase_idx_t  [NumPhases-1:0] slot_o,
    output phase_cnt_t                  n_slots_o,
    output phase_cnt_t                  n_active_o,
    output ival_t       [NumPhases-1:0] iph_avg_o,      // latest cycle average, events included
    output isum_val_t   [NumPhases-1:0] deviation_o     // each phase's mean against the average
);

  `include "ag_assert.svh"

  logic                        clear;
  phase_mask_t                 active;
  phase_mask_t                 leaving;
  phase_mask_t                 joining;
  phase_mask_t                 retime;
  phase_mask_t                 taint;
  logic                        handover_start;
  logic                        handover_done;
  ival_t                       handover_target;
  ival_t                       join_target;
  logic                        avg_valid;
  logic                        avg_clean;
  logic                        avg_valid_clean;
  phase_idx_t                  avg_phase;
  ival_t                       avg_fresh;
  ival_t       [NumPhases-1:0] avg_latest;
  phase_mask_t                 have;
  ival_t                       load_mean;
  logic                        load_ready;

  // The duty is taken every clock, so the update strobe is not needed here.
  logic                        unused_update;
  assign unused_update = duty_update_i;

  assign clear = !run_i;

  // Windows that saw an event or a carrier move are not averaged.
  assign taint = retime | (event_open_i ? active : '0);

  // SET CONTROL
  ag_pm_set u_set (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .run_i          (run_i),
      .cfg_core_i     (cfg_core_i),
      .rotate_cycles_i(cfg_i.rotate_cycles),
      .add_thresh_i   (cfg_i.add_thresh),
      .shed_thresh_i  (cfg_i.shed_thresh),
      .add_dwell_i    (cfg_i.add_dwell),
      .shed_dwell_i   (cfg_i.shed_dwell),
      .commit_i       (commit_i),
      .wrap_i         (wrap_i),
      .oc_i           (oc_i),
      .trip_i         (trip_i),
      .hold_i         (event_open_i),
      .load_mean_i    (load_mean),
      .load_ready_i   (load_ready),
      .done_i         (handover_done),
      .active_o       (active),
      .leaving_o      (leaving),
      .joining_o      (joining),
      .slot_o         (slot_o),
      .n_slots_o      (n_slots_o),
      .n_active_o     (n_active_o),
      .start_o        (handover_start),
      .retime_o       (retime)
  );

  // CYCLE AVERAGES
  ag_pm_cycle_avg u_cycle_avg (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear),
      .restart_i  (override_busy_i),
      .carry_i    (active),
      .taint_i    (taint),
      .iph_i      (iph_i),
      .cstart_i   (cstart_i),
      .avg_valid_o(avg_valid),
      .avg_phase_o(avg_phase),
      .avg_clean_o(avg_clean),
      .avg_o      (avg_fresh)
  );

  // Balance and handover take clean windows only. The DPWM takes every
  // window, because after an event it needs the new current at once.
  assign avg_valid_clean = avg_valid && avg_clean;

  // LATEST AVERAGE PER PHASE
  // An override moves the phase currents far inside one window, so while it
  // runs each phase is given its latest valid sample, and the window it ends
  // in averages only the samples after it. The hold keeps each current
  // constant, so a sample is within half the ripple of the hold's average.
  // A joined phase shows the top value until its first average or sample,
  // because its inductor starts from zero and no valley below zero hands
  // a dead time to its high side.
  localparam ival_t AvgTop = ival_t'((1 << (IValW - 1)) - 1);

  ival_t       [NumPhases-1:0] iph_avg_q;
  phase_mask_t                 iph_known_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      iph_avg_q   <= '0;
      iph_known_q <= '0;
    end else begin
      for (int p = 0; p < NumPhases; p++) begin
        if (clear || !active[p]) begin
          iph_avg_q[p]   <= '0;
          iph_known_q[p] <= 1'b0;
        end else if (override_busy_i) begin
          if (iph_i[p].beat && iph_i[p].ok) begin
            iph_avg_q[p]   <= iph_i[p].amps;
            iph_known_q[p] <= 1'b1;
          end
        end else if (avg_valid && avg_phase == phase_idx_t'(p)) begin
          iph_avg_q[p]   <= avg_fresh;
          iph_known_q[p] <= 1'b1;
        end
      end
    end
  end

  for (genvar p = 0; p < NumPhases; p++) begin : g_iph_avg
    assign iph_avg_o[p] = (!clear && active[p] && !iph_known_q[p]) ? AvgTop : iph_avg_q[p];
  end

  // BALANCE
  ag_pm_balance u_balance (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (clear),
      .bal_shift_i   (cfg_i.bal_shift),
      .bal_trim_max_i(cfg_i.bal_trim_max),
      .carry_i       (active),
      .n_carry_i     (n_active_o),
      .leaving_i     (leaving),
      .joining_i     (joining),
      .start_i       (handover_start),
      .wrap_i        (wrap_i),
      .cstart_i      (cstart_i),
      .slot_i        (slot_o),
      .n_slots_i     (n_slots_o),
      .avg_valid_i   (avg_valid_clean),
      .any_valid_i   (avg_valid),
      .avg_phase_i   (avg_phase),
      .avg_i         (avg_fresh),
      .ramp_target_i (handover_target),
      .join_target_i (join_target),
      .duty_i        (duty_i),
      .override_busy_i(override_busy_i),
      .event_open_i  (event_open_i),
      .phase_duty_o  (phase_duty_o),
      .avg_o         (avg_latest),
      .have_o        (have),
      .load_mean_o   (load_mean),
      .load_ready_o  (load_ready),
      .deviation_o   (deviation_o)
  );

  // HANDOVER RAMP
  ag_pm_handover u_handover (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (clear),
      .cycles_i     (cfg_i.handover_cycles),
      .zero_i       (cfg_i.handover_zero),
      .leaving_i    (leaving),
      .joining_i    (joining),
      .start_i      (handover_start),
      .wrap_i       (wrap_i),
      .hold_i       (event_open_i),
      .avg_i        (avg_latest),
      .have_i       (have),
      .avg_valid_i  (avg_valid_clean),
      .avg_phase_i  (avg_phase),
      .avg_fresh_i  (avg_fresh),
      .target_o     (handover_target),
      .join_target_o(join_target),
      .done_o       (handover_done)
  );

  // A leaving phase switches until it is gated off, so it is in both masks.
  assign active_o = active;
  assign carry_o  = active;

  // CHECKS
  `AG_ASSERT(ActiveInCarry, (active_o & ~carry_o) == '0)
  `AG_ASSERT(ActiveCount, $countones(active_o) == int'(n_active_o))
  `AG_ASSERT(LeavingInCarry, (leaving & ~carry_o) == '0)
  `AG_ASSERT_KNOWN(ActiveKnown, active_o)
  `AG_ASSERT_KNOWN(SlotKnown, slot_o)
  `AG_ASSERT_KNOWN(CountKnown, {n_slots_o, n_active_o})
  `AG_ASSERT_KNOWN(DutyKnown, phase_duty_o)

endmodule
