// Kill, latch, hiccup and cut properties of the protection supervisor, proved with FORMAL and asserted in simulation otherwise.
module ag_prot_props
  import ag_pkg::*;
#(
    localparam int unsigned RunW = 8,  // escalation run, as in the unit
    localparam int unsigned HiccupTimeW = 16,  // PROT_HICCUP field
    localparam int unsigned HiccupUnitShift = 10,
    localparam int unsigned HiccupW = HiccupTimeW + HiccupUnitShift
) (
    input logic clk_i,
    input logic rst_ni,
    input cfg_prot_t cfg_i,
    input logic enable_i,
    input logic clear_i,
    input vsample_t vout_i,
    input phase_mask_t over_i,
    input phase_mask_t blank_i,
    input sensor_fault_t sensor_fault_i,
    input phase_mask_t carry_i,
    input phase_mask_t drv_fault_i,
    input logic pgood_i,
    input phase_mask_t cstart_i,
    input logic kill_o,
    input phase_mask_t oc_cut_o,
    input phase_mask_t oc_event_o,
    input logic restart_o,
    input fault_status_t status_o,
    input logic fault_new_o,
    input logic [NumPhases-1:0][RunW-1:0] escalation_run,  // unit state, for the proof lemmas
    input logic [HiccupW-1:0] hiccup_timer,
    input logic ov_first,  // unit state, for the proof lemmas
    input logic uv_first
);

  `include "ag_assert.svh"

  typedef logic [RunW-1:0] run_t;
  typedef logic [HiccupW-1:0] clocks_t;
  typedef logic [NumFaultClasses-1:0] class_mask_t;

  localparam run_t RunMax = '1;

  localparam int unsigned RetryW = 4;  // FAULT_STATUS retry count

  // DETECTION
  // Each class as the specification words it, judged in the clock it arrives.
  // OV and UV need the previous voltage beat valid and past the code too.
  logic        vout_valid;
  class_mask_t seen;
  phase_mask_t cut_start;
  phase_mask_t oc_seen;
  run_t        escalate_at;
  run_t        run_model_q [NumPhases];
  run_t        run_base    [NumPhases];
  run_t        run_next    [NumPhases];

  assign vout_valid  = vout_i.beat && vout_i.ok;

  // Blanking as it stood at the sample's strobe, two clocks before its over_i pulse
  phase_mask_t blank_d1_q;
  phase_mask_t blank_at_strobe_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      blank_d1_q        <= '0;
      blank_at_strobe_q <= '0;
    end else begin
      blank_d1_q        <= blank_i;
      blank_at_strobe_q <= blank_d1_q;
    end
  end
  assign escalate_at = (cfg_i.oc_escalate == '0) ? run_t'(1) : cfg_i.oc_escalate;

  // Previous voltage beat valid and past the code, cleared by a clock without enable
  logic ov_past_q;
  logic uv_past_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ov_past_q <= 1'b0;
      uv_past_q <= 1'b0;
    end else if (!enable_i) begin
      ov_past_q <= 1'b0;
      uv_past_q <= 1'b0;
    end else if (vout_i.beat) begin
      ov_past_q <= vout_valid && vout_i.code > cfg_i.ov_thresh;
      uv_past_q <= vout_valid && pgood_i && vout_i.code < cfg_i.uv_thresh;
    end
  end

  always_comb begin
    for (int p = 0; p < NumPhases; p++) begin
      cut_start[p] = enable_i && !kill_o && carry_i[p] && over_i[p] && !blank_at_strobe_q[p]
                     && (!oc_cut_o[p] || cstart_i[p]);
      run_base[p] = (cstart_i[p] && !oc_cut_o[p]) ? '0 : run_model_q[p];
      run_next[p] = (run_base[p] == RunMax) ? RunMax : run_base[p] + run_t'(1);
      oc_seen[p] = cut_start[p] && run_next[p] >= escalate_at;
    end

    seen = '0;
    seen[FaultOc] = |oc_seen;
    seen[FaultOv] = enable_i && vout_valid && vout_i.code > cfg_i.ov_thresh && ov_past_q;
    seen[FaultUv] = enable_i && vout_valid && pgood_i && vout_i.code < cfg_i.uv_thresh
                    && uv_past_q;
    seen[FaultSensor] = enable_i && (sensor_fault_i.vout || sensor_fault_i.vin
                                     || |(sensor_fault_i.iph & carry_i));
    seen[FaultDriver] = enable_i && |drv_fault_i;
  end

  // Escalation run of each phase, the present cycle included
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int p = 0; p < NumPhases; p++) run_model_q[p] <= '0;
    end else begin
      for (int p = 0; p < NumPhases; p++) begin
        if (!enable_i || kill_o || !carry_i[p]) begin
          run_model_q[p] <= '0;
        end else if (cut_start[p]) begin
          run_model_q[p] <= run_next[p];
        end else begin
          run_model_q[p] <= run_base[p];
        end
      end
    end
  end

  // RESPONSE EXPECTED
  logic        is_new;
  logic        forgiven_never;  // power good low, so the retry count cannot be forgiven
  logic        must_latch;
  logic        must_hiccup;
  class_mask_t new_class;
  phase_mask_t cut_expected;

  assign is_new = !kill_o || (clear_i && status_o.latched);
  assign new_class = is_new ? seen : '0;
  assign forgiven_never = !pgood_i && !clear_i;
  assign must_latch     = |(new_class & cfg_i.latch)
                          || (|new_class && forgiven_never && status_o.retry_count >= cfg_i.retries);
  assign must_hiccup    = |new_class && !(|(seen & cfg_i.latch)) && forgiven_never
                          && status_o.retry_count < cfg_i.retries
                          && !(status_o.latched && !clear_i);

  always_comb begin
    for (int p = 0; p < NumPhases; p++) begin
      cut_expected[p] = cut_start[p]
                        || (oc_cut_o[p] && !cstart_i[p] && enable_i && !kill_o && carry_i[p]);
    end
  end

  // HISTORY
  logic                          valid_q;
  logic                          kill_q;
  logic                          enable_q;
  logic                          latched_q;
  logic                          hiccup_q;
  logic        [     RetryW-1:0] retry_q;
  class_mask_t                   new_class_q;
  class_mask_t                   seen_q;
  class_mask_t                   sticky_q;
  logic                          clear_q;
  logic                          latch_kept_q;  // latched and not cleared
  logic                          latch_holds_q;  // latched, enabled and not cleared
  logic                          must_latch_q;
  logic                          must_hiccup_q;
  phase_mask_t                   cut_expected_q;
  phase_mask_t                   cut_start_q;
  logic        [HiccupTimeW-1:0] hiccup_time_q;
  logic        [HiccupTimeW-1:0] hiccup_start_q;  // off time loaded by the running hiccup
  clocks_t                       hiccup_clocks_q;  // clocks of the running hiccup before this one
  logic                          hiccup_fresh;  // first clock of a hiccup
  clocks_t                       hiccup_elapsed;
  logic                          hiccup_ended;
  logic        [HiccupTimeW-1:0] hiccup_start;
  clocks_t                       hiccup_length;
  clocks_t                       timer_expected;
  class_mask_t                   sticky_expected;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q         <= 1'b0;
      kill_q          <= 1'b0;
      enable_q        <= 1'b0;
      latched_q       <= 1'b0;
      hiccup_q        <= 1'b0;
      retry_q         <= '0;
      new_class_q     <= '0;
      seen_q          <= '0;
      sticky_q        <= '0;
      clear_q         <= 1'b0;
      latch_kept_q    <= 1'b0;
      latch_holds_q   <= 1'b0;
      must_latch_q    <= 1'b0;
      must_hiccup_q   <= 1'b0;
      cut_expected_q  <= '0;
      cut_start_q     <= '0;
      hiccup_time_q   <= '0;
      hiccup_start_q  <= '0;
      hiccup_clocks_q <= '0;
    end else begin
      valid_q         <= 1'b1;
      kill_q          <= kill_o;
      enable_q        <= enable_i;
      latched_q       <= status_o.latched;
      hiccup_q        <= status_o.hiccup;
      retry_q         <= status_o.retry_count;
      new_class_q     <= new_class;
      seen_q          <= seen;
      sticky_q        <= status_o.sticky;
      clear_q         <= clear_i;
      latch_kept_q    <= status_o.latched && !clear_i;
      latch_holds_q   <= status_o.latched && enable_i && !clear_i;
      must_latch_q    <= must_latch;
      must_hiccup_q   <= must_hiccup;
      cut_expected_q  <= cut_expected;
      cut_start_q     <= cut_start;
      hiccup_time_q   <= cfg_i.hiccup_time;
      hiccup_start_q  <= hiccup_start;
      hiccup_clocks_q <= status_o.hiccup ? hiccup_elapsed + clocks_t'(1) : '0;
    end
  end

  assign sticky_expected = (clear_q ? '0 : sticky_q) | seen_q;

  // HICCUP LENGTH
  // A hiccup keeps kill_o for max(1, HICCUP x 1024) clocks with the off time of
  // the clock that started it. A new fault that comes with a clear of the latch
  // starts a fresh hiccup even while one runs.
  assign hiccup_fresh = status_o.hiccup && (fault_new_o || !hiccup_q);
  assign hiccup_elapsed = hiccup_fresh ? '0 : hiccup_clocks_q;
  assign hiccup_ended = valid_q && hiccup_q && !status_o.hiccup && enable_q && !status_o.latched;
  assign hiccup_start = hiccup_fresh ? hiccup_time_q : hiccup_start_q;
  assign hiccup_length = (hiccup_start == '0) ? clocks_t'(1) : {hiccup_start, HiccupUnitShift'(0)};
  assign timer_expected = (hiccup_start == '0) ? '0 : hiccup_length - hiccup_elapsed;

  // PROPERTIES
`ifdef FORMAL
  // Every trace starts in reset. The flag has an initial value, the one place
  // that relies on one, because the proof front end takes no initial assume.
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) first_q <= 1'b0;

  always_comb begin
    if (first_q) assume (!rst_ni);
  end

  OcKills :
  assert property (@(posedge clk_i) !rst_ni || !new_class_q[FaultOc] || (kill_o && fault_new_o));
  OvKills :
  assert property (@(posedge clk_i) !rst_ni || !new_class_q[FaultOv] || (kill_o && fault_new_o));
  UvKills :
  assert property (@(posedge clk_i) !rst_ni || !new_class_q[FaultUv] || (kill_o && fault_new_o));
  SensorKills :
  assert property (@(posedge clk_i) !rst_ni || !new_class_q[FaultSensor] || (kill_o && fault_new_o));
  DriverKills :
  assert property (@(posedge clk_i) !rst_ni || !new_class_q[FaultDriver] || (kill_o && fault_new_o));
  NewFaultHasCause :
  assert property (@(posedge clk_i) !rst_ni || !fault_new_o || new_class_q != '0);
  StickyFollowsRules :
  assert property (@(posedge clk_i) !rst_ni || !valid_q || status_o.sticky == sticky_expected);
  LatchHoldsKill :
  assert property (@(posedge clk_i) !rst_ni || !latch_holds_q || kill_o);
  LatchKept :
  assert property (@(posedge clk_i) !rst_ni || !latch_kept_q || status_o.latched);
  LatchByFault :
  assert property (@(posedge clk_i) !rst_ni || latched_q || !status_o.latched || fault_new_o);
  LatchWhenDue :
  assert property (@(posedge clk_i) !rst_ni || !must_latch_q || status_o.latched);
  HiccupWhenDue :
  assert property (@(posedge clk_i) !rst_ni || !must_hiccup_q || (status_o.hiccup && status_o.retry_count == retry_q + RetryW'(1)));
  RestartNotKilled :
  assert property (@(posedge clk_i) !rst_ni || !(restart_o && kill_o));
  RestartAfterKill :
  assert property (@(posedge clk_i) !rst_ni || !restart_o || (valid_q && kill_q && enable_q));
  KillHasCause :
  assert property (@(posedge clk_i) !rst_ni || kill_q || !kill_o || fault_new_o || latched_q);
  KillHasHolder :
  assert property (@(posedge clk_i) !rst_ni || !kill_o || status_o.hiccup || status_o.latched);
  HiccupKills :
  assert property (@(posedge clk_i) !rst_ni || !status_o.hiccup || kill_o);
  LatchedOrHiccup :
  assert property (@(posedge clk_i) !rst_ni || !(status_o.latched && status_o.hiccup));
  NewFaultKills :
  assert property (@(posedge clk_i) !rst_ni || !fault_new_o || kill_o);
  DisableDropsKill :
  assert property (@(posedge clk_i) !rst_ni || !valid_q || enable_q || (!kill_o && !restart_o && oc_cut_o == '0));
  KillClearsCuts :
  assert property (@(posedge clk_i) !rst_ni || !kill_q || oc_cut_o == '0);
  CutFollowsRules :
  assert property (@(posedge clk_i) !rst_ni || oc_cut_o == cut_expected_q);
  EventAtCutStart :
  assert property (@(posedge clk_i) !rst_ni || oc_event_o == cut_start_q);
  HiccupLength :
  assert property (@(posedge clk_i) !rst_ni || !hiccup_ended || (hiccup_clocks_q == hiccup_length && restart_o));
  HiccupNotEarly :
  assert property (@(posedge clk_i) !rst_ni || !status_o.hiccup || hiccup_elapsed < hiccup_length);

  // Lemmas that tie the unit state to the models above
  for (genvar p = 0; p < NumPhases; p++) begin : g_run
    RunMatches :
    assert property (@(posedge clk_i) !rst_ni || escalation_run[p] == run_model_q[p]);
  end
  OvPairMatches :
  assert property (@(posedge clk_i) !rst_ni || ov_first == ov_past_q);
  UvPairMatches :
  assert property (@(posedge clk_i) !rst_ni || uv_first == uv_past_q);
  TimerMatches :
  assert property (@(posedge clk_i) !rst_ni || !status_o.hiccup || hiccup_timer == timer_expected);

  EscalatedKill :
  cover property (@(posedge clk_i) rst_ni && new_class_q[FaultOc] && cfg_i.oc_escalate == 8'd3);
  HiccupRestart :
  cover property (@(posedge clk_i) rst_ni && hiccup_ended && hiccup_length == clocks_t'(1));
  RetriesLatch :
  cover property (@(posedge clk_i) rst_ni && status_o.latched && !latched_q && retry_q == RetryW'(2) && cfg_i.latch == '0);
`else
  `AG_ASSERT(OcKills, valid_q && $past(new_class[FaultOc]) |-> kill_o && fault_new_o)
  `AG_ASSERT(OvKills, valid_q && $past(new_class[FaultOv]) |-> kill_o && fault_new_o)
  `AG_ASSERT(UvKills, valid_q && $past(new_class[FaultUv]) |-> kill_o && fault_new_o)
  `AG_ASSERT(SensorKills, valid_q && $past(new_class[FaultSensor]) |-> kill_o && fault_new_o)
  `AG_ASSERT(DriverKills, valid_q && $past(new_class[FaultDriver]) |-> kill_o && fault_new_o)
  `AG_ASSERT(NewFaultHasCause, fault_new_o |-> $past(new_class) != '0)
  `AG_ASSERT(StickyFollowsRules, valid_q |-> status_o.sticky == sticky_expected)
  `AG_ASSERT(LatchHoldsKill, status_o.latched && enable_i && !clear_i |=> kill_o)
  `AG_ASSERT(LatchKept, status_o.latched && !clear_i |=> status_o.latched)
  `AG_ASSERT(LatchByFault, $rose(status_o.latched) |-> fault_new_o)
  `AG_ASSERT(LatchWhenDue, must_latch |=> status_o.latched)
  `AG_ASSERT(HiccupWhenDue,
             must_hiccup |=> status_o.hiccup && status_o.retry_count == retry_q + RetryW'(1))
  `AG_ASSERT_NEVER(RestartNotKilled, restart_o && kill_o)
  `AG_ASSERT(RestartAfterKill, restart_o |-> valid_q && $past(kill_o) && $past(enable_i))
  `AG_ASSERT(KillHasCause, $rose(kill_o) |-> fault_new_o || $past(status_o.latched))
  `AG_ASSERT(KillHasHolder, kill_o |-> status_o.hiccup || status_o.latched)
  `AG_ASSERT(HiccupKills, status_o.hiccup |-> kill_o)
  `AG_ASSERT_NEVER(LatchedOrHiccup, status_o.latched && status_o.hiccup)
  `AG_ASSERT(NewFaultKills, fault_new_o |-> kill_o)
  `AG_ASSERT(DisableDropsKill, !enable_i |=> !kill_o && !restart_o && oc_cut_o == '0)
  `AG_ASSERT(KillClearsCuts, kill_o |=> oc_cut_o == '0)
  `AG_ASSERT(CutFollowsRules, valid_q |-> oc_cut_o == $past(cut_expected))
  `AG_ASSERT(EventAtCutStart, valid_q |-> oc_event_o == $past(cut_start))
  `AG_ASSERT(HiccupLength, hiccup_ended |-> hiccup_clocks_q == hiccup_length && restart_o)
  `AG_ASSERT(HiccupNotEarly, status_o.hiccup |-> hiccup_elapsed < hiccup_length)

  for (genvar p = 0; p < NumPhases; p++) begin : g_run
    `AG_ASSERT(RunMatches, escalation_run[p] == run_model_q[p])
  end
  `AG_ASSERT(TimerMatches, status_o.hiccup |-> hiccup_timer == timer_expected)

  `AG_COVER(EscalatedKill, new_class_q[FaultOc] && cfg_i.oc_escalate == 8'd3)
  `AG_COVER(HiccupRestart, hiccup_ended)
  `AG_COVER(RetriesLatch, $rose(status_o.latched) && retry_q == RetryW'(2) && cfg_i.latch == '0)
`endif

endmodule
