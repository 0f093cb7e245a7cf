// Gate pin properties of every DPWM phase, proved with FORMAL and asserted in simulation otherwise.
module ag_dpwm_props
  import ag_pkg::*;
(
    input logic                        clk_i,
    input logic                        rst_ni,
    input cfg_dpwm_t                   cfg_i,
    input logic                        run_i,
    input phase_mask_t                 active_i,
    input logic                        kill_i,
    input phase_mask_t                 oc_cut_i,
    input logic                        low_disable_i,
    input phase_mask_t                 pwmh_o,
    input phase_mask_t                 pwml_o,
    input gate_t       [NumPhases-1:0] gate_o,
    input phase_mask_t                 blank_o,
    input phase_mask_t                 cstart_o,
    input logic                        override_busy_o
);

  `include "ag_assert.svh"

  // ENABLE HISTORY
  logic                       valid_q;
  phase_mask_t                enabled_q;  // run_i and active_i of the previous cycle
  phase_mask_t                pwmh_q;
  logic        [MinTimeW-1:0] min_on_q;
  logic                       override_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q         <= 1'b0;
      enabled_q       <= '0;
      pwmh_q          <= '0;
      min_on_q        <= '0;
      override_seen_q <= 1'b0;
    end else begin
      valid_q         <= 1'b1;
      enabled_q       <= run_i ? active_i : '0;
      pwmh_q          <= pwmh_o;
      min_on_q        <= cfg_i.min_on;
      override_seen_q <= override_seen_q || override_busy_o;
    end
  end

  // START SINCE ENABLE
  // A low side needs a carrier start of its phase since the phase was enabled,
  // or an override that owns the requests.
  phase_mask_t began_q;  // started and enabled in the previous cycle
  phase_mask_t low_ok_q;  // the previous cycle could ask for the low side

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      began_q  <= '0;
      low_ok_q <= '0;
    end else begin
      began_q  <= (cstart_o | began_q) & (run_i ? active_i : '0);
      low_ok_q <= cstart_o | began_q | {NumPhases{override_busy_o}};
    end
  end

  // COVERS
  logic phase0_fell;
  logic phase0_rose;

  assign phase0_fell = valid_q && !pwmh_o[0] && pwmh_q[0];
  assign phase0_rose = valid_q && pwmh_o[0] && !pwmh_q[0];

`ifdef FORMAL
  ModulatorPulse :
  cover property (@(posedge clk_i) rst_ni && phase0_fell && !override_seen_q && g_phase[0].high_run >= 8'd3);
  OverridePulse :
  cover property (@(posedge clk_i) rst_ni && phase0_rose && override_busy_o);
`else
  `AG_COVER(ModulatorPulse, phase0_fell && !override_seen_q && g_phase[0].high_run >= 8'd3)
  `AG_COVER(OverridePulse, phase0_rose && override_busy_o)
`endif

  // PER PHASE
  // Every phase gets the guard's pin properties at the unit's own ports, so the
  // wiring of the configuration, kill, cut and low disable is checked as well.
  for (genvar p = 0; p < NumPhases; p++) begin : g_phase
    gate_t                pins;
    logic                 high_rose;
    logic                 high_stays;
    logic  [MinTimeW-1:0] high_run;
    logic                 armed;

    assign pins.high  = pwmh_o[p];
    assign pins.low   = pwml_o[p];
    assign high_rose  = valid_q && pwmh_o[p] && !pwmh_q[p];
    assign high_stays = valid_q && pwmh_o[p] && pwmh_q[p];
    assign high_run   = u_pins.high_run_q;
    assign armed      = ag_dpwm.g_phase[p].u_modulator.armed_q;

    ag_gate_guard_props #(
        .CheckRequest(1'b0)
    ) u_pins (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .dead_hl_i     (cfg_i.dead_hl),
        .dead_lh_i     (cfg_i.dead_lh),
        .min_on_i      (cfg_i.min_on),
        .min_off_i     (cfg_i.min_off),
        .request_i     ('0),
        .kill_i        (kill_i),
        .oc_cut_i      (oc_cut_i[p]),
        .low_disable_i (low_disable_i),
        .gate_o        (pins),
        .blank_o       (blank_o[p]),
        .timer_high_on (ag_dpwm.g_phase[p].u_guard.high_on_q),
        .timer_high_off(ag_dpwm.g_phase[p].u_guard.high_off_q),
        .timer_low_off (ag_dpwm.g_phase[p].u_guard.low_off_q)
    );

`ifdef FORMAL
    GateMatchesPins :
    assert property (@(posedge clk_i) !rst_ni || gate_o[p] == pins);
    DisabledNoHighRise :
    assert property (@(posedge clk_i) !rst_ni || !high_rose || enabled_q[p]);
    DisabledLowOff :
    assert property (@(posedge clk_i) !rst_ni || !valid_q || !pwml_o[p] || enabled_q[p]);
    DisabledHighFalls :
    assert property (@(posedge clk_i) !rst_ni || !high_stays || enabled_q[p] || high_run < min_on_q);
    NoLowBeforeStart :
    assert property (@(posedge clk_i) !rst_ni || !valid_q || !pwml_o[p] || low_ok_q[p]);
    StartedLemma :
    assert property (@(posedge clk_i) !rst_ni || ag_dpwm.started_q[p] == (cstart_o[p] || began_q[p]));
    ArmedLemma :
    assert property (@(posedge clk_i) !rst_ni || !armed || ag_dpwm.started_q[p]);
`else
    `AG_ASSERT(GateMatchesPins, gate_o[p] == pins)
    `AG_ASSERT(DisabledNoHighRise, high_rose |-> $past(run_i && active_i[p]))
    `AG_ASSERT(DisabledLowOff, valid_q && pwml_o[p] |-> $past(run_i && active_i[p]))
    `AG_ASSERT(DisabledHighFalls,
               high_stays && !$past(run_i && active_i[p]) |-> high_run < $past(cfg_i.min_on))
    `AG_ASSERT(NoLowBeforeStart, valid_q && pwml_o[p] |-> low_ok_q[p])
    `AG_ASSERT(StartedLemma, ag_dpwm.started_q[p] == (cstart_o[p] || began_q[p]))
    `AG_ASSERT(ArmedLemma, !armed || ag_dpwm.started_q[p])
`endif
  end

endmodule
