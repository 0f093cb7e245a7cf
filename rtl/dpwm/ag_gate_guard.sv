// Gate guard of one phase, the only place where the gate invariants are enforced.
module ag_gate_guard
  import ag_pkg::*;
(
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic  [   DeadW-1:0] dead_hl_i,
    input  logic  [   DeadW-1:0] dead_lh_i,
    input  logic  [MinTimeW-1:0] min_on_i,
    input  logic  [MinTimeW-1:0] min_off_i,
    input  gate_t                request_i,
    input  logic                 kill_i,
    input  logic                 oc_cut_i,
    input  logic                 low_disable_i,
    output gate_t                gate_o,
    output logic                 blank_o
);

  `include "ag_assert.svh"

  typedef logic [MinTimeW-1:0] count_t;
  typedef logic [DeadW-1:0] low_count_t;

  // REQUEST
  // A request for both switches is read as a request for neither. An OC cut
  // turns a high-side request into a low-side one so the phase freewheels
  // through its low side for the rest of the cut.
  logic ask_high;
  logic ask_low;
  logic want_high;
  logic want_low;

  assign ask_high  = request_i.high & !request_i.low;
  assign ask_low   = request_i.low & !request_i.high;
  assign want_high = ask_high & !kill_i & !oc_cut_i;
  assign want_low  = (ask_low | (ask_high & oc_cut_i)) & !kill_i & !low_disable_i;

  // STATE
  logic       high_q;
  logic       high_d;
  logic       low_q;
  logic       low_d;
  count_t     high_on_q;  // ticks the high side has been on
  count_t     high_on_d;
  count_t     high_off_q;  // ticks the high side has been off
  count_t     high_off_d;
  low_count_t low_off_q;  // ticks the low side has been off
  low_count_t low_off_d;

  logic       high_may_rise;
  logic       high_may_fall;
  logic       low_may_rise;

  assign high_may_rise = !low_q && low_off_q >= dead_lh_i && high_off_q >= min_off_i;
  assign high_may_fall = high_on_q >= min_on_i;
  assign low_may_rise  = !high_q && high_off_q >= count_t'(dead_hl_i);

  // NEXT GATES
  always_comb begin
    if (high_q) begin
      high_d = want_high | !high_may_fall;
    end else begin
      high_d = want_high & high_may_rise;
    end

    low_d = want_low & !high_q & !high_d & (low_q | low_may_rise);
  end

  // TIMERS
  always_comb begin
    if (high_d) begin
      high_on_d  = high_q ? high_on_q + count_t'(high_on_q != '1) : count_t'(1);
      high_off_d = '0;
    end else begin
      high_on_d  = '0;
      high_off_d = high_q ? count_t'(1) : high_off_q + count_t'(high_off_q != '1);
    end

    if (low_d) begin
      low_off_d = '0;
    end else begin
      low_off_d = low_q ? low_count_t'(1) : low_off_q + low_count_t'(low_off_q != '1);
    end
  end

  // Both gates clear on the reset edge itself, without waiting for a clock.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      high_q     <= 1'b0;
      low_q      <= 1'b0;
      high_on_q  <= '0;
      high_off_q <= '0;
      low_off_q  <= '0;
    end else begin
      high_q     <= high_d;
      low_q      <= low_d;
      high_on_q  <= high_on_d;
      high_off_q <= high_off_d;
      low_off_q  <= low_off_d;
    end
  end

  // OUTPUTS
  assign gate_o.high = high_q;
  assign gate_o.low  = low_q;
  assign blank_o     = high_q && high_on_q < min_on_i;

`ifndef SYNTHESIS
  // PIN MONITORS
  // Counted from the pins alone, as whole cycles before this one, so the checks
  // below do not lean on the timers above.
  localparam int unsigned MonitorMax = 1 << 12;

  int unsigned mon_high_on;
  int unsigned mon_high_off;
  int unsigned mon_low_off;
  int unsigned mon_kill;
  int unsigned mon_cut;

  function automatic int unsigned bump(input int unsigned value);
    return (value < MonitorMax) ? value + 1 : value;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mon_high_on  <= 0;
      mon_high_off <= 0;
      mon_low_off  <= 0;
      mon_kill     <= 0;
      mon_cut      <= 0;
    end else begin
      mon_high_on  <= gate_o.high ? bump(mon_high_on) : 0;
      mon_high_off <= gate_o.high ? 0 : bump(mon_high_off);
      mon_low_off  <= gate_o.low ? 0 : bump(mon_low_off);
      mon_kill     <= kill_i ? bump(mon_kill) : 0;
      mon_cut      <= oc_cut_i ? bump(mon_cut) : 0;
    end
  end

  // PIN INVARIANTS
  `AG_ASSERT_NEVER(GateOverlap, gate_o.high && gate_o.low)
  `AG_ASSERT(HighRiseAfterLowOff, $rose(gate_o.high) |-> !$past(gate_o.low))
  `AG_ASSERT(LowRiseAfterHighOff, $rose(gate_o.low) |-> !$past(gate_o.high))
  `AG_ASSERT(DeadLowToHigh, $rose(gate_o.high) |-> mon_low_off >= $past(32'(dead_lh_i)))
  `AG_ASSERT(DeadHighToLow, $rose(gate_o.low) |-> mon_high_off >= $past(32'(dead_hl_i)))
  `AG_ASSERT(MinOn, $fell(gate_o.high) |-> mon_high_on >= $past(32'(min_on_i)))
  `AG_ASSERT(MinOff, $rose(gate_o.high) |-> mon_high_off >= $past(32'(min_off_i)))
  `AG_ASSERT(KillLowAtOnce, mon_kill >= 1 |-> !gate_o.low)
  `AG_ASSERT(KillHighBound, mon_kill >= 1 && mon_kill >= $past(32'(min_on_i)) |-> !gate_o.high)
  `AG_ASSERT(CutHighBound, mon_cut >= 1 && mon_cut >= $past(32'(min_on_i)) |-> !gate_o.high)
  `AG_ASSERT(NoRiseInKill, $rose(gate_o.high) |-> !$past(kill_i) && !$past(oc_cut_i))
  `AG_ASSERT(LowDisableHolds, $rose(gate_o.low) |-> !$past(low_disable_i) && !$past(kill_i))
  `AG_ASSERT(LowDisableDrops, $past(low_disable_i) |-> !gate_o.low)
  `AG_ASSERT(BlankMatchesPins, blank_o == (gate_o.high && mon_high_on + 1 < 32'(min_on_i)))
  `AG_ASSERT_KNOWN(GateKnown, gate_o)
  `AG_COVER(KillInBlank, kill_i && blank_o)
  `AG_COVER(CutInBlank, oc_cut_i && blank_o)
`endif

endmodule
