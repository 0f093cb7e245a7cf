// Pin properties of one gate guard, proved with FORMAL and asserted in simulation otherwise.
module ag_gate_guard_props
  import ag_pkg::*;
#(
    parameter bit CheckRequest = 1'b1  // also check the pins against the request
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic  [   DeadW-1:0] dead_hl_i,
    input logic  [   DeadW-1:0] dead_lh_i,
    input logic  [MinTimeW-1:0] min_on_i,
    input logic  [MinTimeW-1:0] min_off_i,
    input gate_t                request_i,
    input logic                 kill_i,
    input logic                 oc_cut_i,
    input logic                 low_disable_i,
    input gate_t                gate_o,
    input logic                 blank_o,
    input logic  [MinTimeW-1:0] timer_high_on,   // guard timers, for the proof lemmas
    input logic  [MinTimeW-1:0] timer_high_off,
    input logic  [   DeadW-1:0] timer_low_off
);

  `include "ag_assert.svh"

  // Runs saturate at 255, which is at or above every dead and minimum time.
  typedef logic [MinTimeW-1:0] run_t;
  typedef logic [MinTimeW:0] wide_run_t;

  localparam run_t RunMax = '1;

  function automatic run_t bump(input run_t value);
    return (value == RunMax) ? value : value + run_t'(1);
  endfunction

  function automatic run_t at_least_one(input run_t value);
    return (value == '0) ? run_t'(1) : value;
  endfunction

  // PIN HISTORY
  // Each run counts the cycles up to and including the previous one, from the
  // pins and inputs alone, and starts at 0 out of reset like the guard.
  logic  valid_q;  // previous cycle was out of reset
  gate_t gate_q;
  gate_t request_q;
  logic  kill_q;
  logic  cut_q;
  logic  low_disable_q;
  run_t  dead_hl_q;
  run_t  dead_lh_q;
  run_t  min_on_q;
  run_t  min_off_q;
  run_t  high_run_q;  // cycles with the high side on
  run_t  high_gap_q;  // cycles with the high side off
  run_t  low_gap_q;  // cycles with the low side off
  run_t  kill_run_q;
  run_t  cut_run_q;
  logic  high_fresh_q;  // no high-side pulse since reset
  logic  low_fresh_q;  // no low-side pulse since reset

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q       <= 1'b0;
      gate_q        <= '0;
      request_q     <= '0;
      kill_q        <= 1'b0;
      cut_q         <= 1'b0;
      low_disable_q <= 1'b0;
      dead_hl_q     <= '0;
      dead_lh_q     <= '0;
      min_on_q      <= '0;
      min_off_q     <= '0;
      high_run_q    <= '0;
      high_gap_q    <= '0;
      low_gap_q     <= '0;
      kill_run_q    <= '0;
      cut_run_q     <= '0;
      high_fresh_q  <= 1'b1;
      low_fresh_q   <= 1'b1;
    end else begin
      valid_q       <= 1'b1;
      gate_q        <= gate_o;
      request_q     <= request_i;
      kill_q        <= kill_i;
      cut_q         <= oc_cut_i;
      low_disable_q <= low_disable_i;
      dead_hl_q     <= run_t'(dead_hl_i);
      dead_lh_q     <= run_t'(dead_lh_i);
      min_on_q      <= min_on_i;
      min_off_q     <= min_off_i;
      high_run_q    <= gate_o.high ? bump(high_run_q) : '0;
      high_gap_q    <= gate_o.high ? '0 : bump(high_gap_q);
      low_gap_q     <= gate_o.low ? '0 : bump(low_gap_q);
      kill_run_q    <= kill_i ? bump(kill_run_q) : '0;
      cut_run_q     <= oc_cut_i ? bump(cut_run_q) : '0;
      high_fresh_q  <= high_fresh_q && !gate_o.high;
      low_fresh_q   <= low_fresh_q && !gate_o.low;
    end
  end

  // EDGES AND REQUEST
  logic high_rose;
  logic high_fell;
  logic low_rose;
  logic asked_high;
  logic asked_low;
  logic high_allowed;
  logic low_allowed;
  logic blank_expected;

  assign high_rose = valid_q && gate_o.high && !gate_q.high;
  assign high_fell = valid_q && !gate_o.high && gate_q.high;
  assign low_rose = valid_q && gate_o.low && !gate_q.low;
  assign asked_high = request_q.high && !request_q.low;
  assign asked_low = request_q.low && !request_q.high;
  assign high_allowed = asked_high && !kill_q && !cut_q;
  assign low_allowed = (asked_low || (asked_high && cut_q)) && !kill_q && !low_disable_q;
  assign blank_expected = gate_o.high && (wide_run_t'(high_run_q) + wide_run_t'(1) < wide_run_t'(min_on_i));

  // TIMER LEMMAS
  // These tie the guard timers to the pin runs so that induction closes in a
  // few steps. The guard does not count the reset cycle, so a timer equals the
  // pin run, one lower than usual, until that side has pulsed once.
  localparam run_t LowOffMax = run_t'((1 << DeadW) - 1);

  run_t             expect_high_on;
  run_t             expect_high_off;
  run_t             low_off_full;
  logic [DeadW-1:0] expect_low_off;

  assign expect_high_on = gate_o.high ? bump(high_run_q) : '0;
  assign expect_high_off = gate_o.high ? '0 : (high_fresh_q ? high_gap_q : bump(high_gap_q));
  assign low_off_full = gate_o.low ? '0 : (low_fresh_q ? low_gap_q : bump(low_gap_q));
  assign expect_low_off  = (low_off_full > LowOffMax) ? LowOffMax[DeadW-1:0] : low_off_full[DeadW-1:0];

  // PROPERTIES
  // The proof form is one expression per clocked assertion, and the simulation
  // form below states the same rule as an implication.
`ifdef FORMAL
  // Every trace starts in reset. The flag has an initial value, the one place
  // that relies on one, because the proof front end takes no initial assume.
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) first_q <= 1'b0;

  always_comb begin
    if (first_q) assume (!rst_ni);
  end

  GateOverlap :
  assert property (@(posedge clk_i) !rst_ni || !(gate_o.high && gate_o.low));
  DeadLowToHigh :
  assert property (@(posedge clk_i) !rst_ni || !high_rose || low_gap_q >= at_least_one(dead_lh_q));
  DeadHighToLow :
  assert property (@(posedge clk_i) !rst_ni || !low_rose || high_gap_q >= at_least_one(dead_hl_q));
  MinOn :
  assert property (@(posedge clk_i) !rst_ni || !high_fell || high_run_q >= at_least_one(min_on_q));
  MinOff :
  assert property (@(posedge clk_i) !rst_ni || !high_rose || high_gap_q >= at_least_one(min_off_q));
  KillLowAtOnce :
  assert property (@(posedge clk_i) !rst_ni || !valid_q || !kill_q || !gate_o.low);
  KillHighOnceMet :
  assert property (@(posedge clk_i) !rst_ni || !valid_q || !kill_q || high_run_q < min_on_q || !gate_o.high);
  KillHighBound :
  assert property (@(posedge clk_i) !rst_ni || kill_run_q < at_least_one(min_on_q) || !gate_o.high);
  CutHighOnceMet :
  assert property (@(posedge clk_i) !rst_ni || !valid_q || !cut_q || high_run_q < min_on_q || !gate_o.high);
  CutHighBound :
  assert property (@(posedge clk_i) !rst_ni || cut_run_q < at_least_one(min_on_q) || !gate_o.high);
  NoHighRiseInKill :
  assert property (@(posedge clk_i) !rst_ni || !high_rose || (!kill_q && !cut_q));
  NoLowRiseInKill :
  assert property (@(posedge clk_i) !rst_ni || !low_rose || (!kill_q && !low_disable_q));
  LowDisableDrops :
  assert property (@(posedge clk_i) !rst_ni || !valid_q || !low_disable_q || !gate_o.low);
  BlankMatchesPins :
  assert property (@(posedge clk_i) !rst_ni || blank_o == blank_expected);

  TimerHighOn :
  assert property (@(posedge clk_i) !rst_ni || timer_high_on == expect_high_on);
  TimerHighOff :
  assert property (@(posedge clk_i) !rst_ni || timer_high_off == expect_high_off);
  TimerLowOff :
  assert property (@(posedge clk_i) !rst_ni || timer_low_off == expect_low_off);
  KillWithinPulse :
  assert property (@(posedge clk_i) !rst_ni || !gate_o.high || kill_run_q <= high_run_q);
  CutWithinPulse :
  assert property (@(posedge clk_i) !rst_ni || !gate_o.high || cut_run_q <= high_run_q);

  if (CheckRequest) begin : g_request
    HighRiseOnRequest :
    assert property (@(posedge clk_i) !rst_ni || !high_rose || high_allowed);
    HighHeldForMinOn :
    assert property (@(posedge clk_i) !rst_ni || !valid_q || !gate_q.high || !gate_o.high || high_allowed || high_run_q < min_on_q);
    LowOnRequest :
    assert property (@(posedge clk_i) !rst_ni || !valid_q || !gate_o.low || low_allowed);

    KillDuringPulse :
    cover property (@(posedge clk_i) rst_ni && high_fell && kill_q && high_run_q >= 8'd3 && min_on_q == 8'd3);
    DeadThenHigh :
    cover property (@(posedge clk_i) rst_ni && high_rose && low_gap_q == 8'd2 && dead_lh_q == 8'd2);
    CutToLow :
    cover property (@(posedge clk_i) rst_ni && low_rose && cut_q && asked_high);
  end

`else
  `AG_ASSERT_NEVER(GateOverlap, gate_o.high && gate_o.low)
  `AG_ASSERT(DeadLowToHigh, high_rose |-> low_gap_q >= at_least_one($past(run_t'(dead_lh_i))))
  `AG_ASSERT(DeadHighToLow, low_rose |-> high_gap_q >= at_least_one($past(run_t'(dead_hl_i))))
  `AG_ASSERT(MinOn, high_fell |-> high_run_q >= at_least_one($past(min_on_i)))
  `AG_ASSERT(MinOff, high_rose |-> high_gap_q >= at_least_one($past(min_off_i)))
  `AG_ASSERT(KillLowAtOnce, valid_q && $past(kill_i) |-> !gate_o.low)
  `AG_ASSERT(KillHighOnceMet, valid_q && $past(kill_i) && high_run_q >= $past(min_on_i)
                              |-> !gate_o.high)
  `AG_ASSERT(KillHighBound, kill_run_q >= at_least_one($past(min_on_i)) |-> !gate_o.high)
  `AG_ASSERT(CutHighOnceMet, valid_q && $past(oc_cut_i) && high_run_q >= $past(min_on_i)
                             |-> !gate_o.high)
  `AG_ASSERT(CutHighBound, cut_run_q >= at_least_one($past(min_on_i)) |-> !gate_o.high)
  `AG_ASSERT(NoHighRiseInKill, high_rose |-> !$past(kill_i) && !$past(oc_cut_i))
  `AG_ASSERT(NoLowRiseInKill, low_rose |-> !$past(kill_i) && !$past(low_disable_i))
  `AG_ASSERT(LowDisableDrops, valid_q && $past(low_disable_i) |-> !gate_o.low)
  `AG_ASSERT(BlankMatchesPins, blank_o == blank_expected)

  `AG_ASSERT(TimerHighOn, timer_high_on == expect_high_on)
  `AG_ASSERT(TimerHighOff, timer_high_off == expect_high_off)
  `AG_ASSERT(TimerLowOff, timer_low_off == expect_low_off)
  `AG_ASSERT(KillWithinPulse, gate_o.high |-> kill_run_q <= high_run_q)
  `AG_ASSERT(CutWithinPulse, gate_o.high |-> cut_run_q <= high_run_q)

  if (CheckRequest) begin : g_request
    `AG_ASSERT(HighRiseOnRequest, high_rose |-> high_allowed)
    `AG_ASSERT(HighHeldForMinOn,
               valid_q && $past(
                   gate_o.high
               ) && gate_o.high && !high_allowed |-> high_run_q < $past(
                   min_on_i
               ))
    `AG_ASSERT(LowOnRequest, valid_q && gate_o.low |-> low_allowed)

    `AG_COVER(KillDuringPulse, high_fell && kill_q && high_run_q >= 8'd3 && min_on_q == 8'd3)
    `AG_COVER(DeadThenHigh, high_rose && low_gap_q == 8'd2 && dead_lh_q == 8'd2)
    `AG_COVER(CutToLow, low_rose && cut_q && asked_high)
  end

`endif

endmodule
