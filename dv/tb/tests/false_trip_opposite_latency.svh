// STEP AGAINST A FALSE TRIP
// An equal pair against the step's direction opens a false trip, and a real
// step follows whose first sample comes 1 to 12 samples after the pair's
// second one: a release of 40 A after a pair below the code, a step up of
// 100 A after a pair above it. The step must take the false trip's event over
// and reach the gates within three voltage samples plus 24 clocks of its first
// strobe. The false trip logs exactly one FalseTrip entry, and the next entry
// is the step's own, whose pair begins no earlier than the sample before the
// step's first. A droop pair's provisional raises the output by about the low
// threshold, so the same pairs without a step must log one entry each.
localparam real FlBaseAmps = 50.0;
localparam int FlSpacingMax = 12;

typedef struct {
  int        spacing;
  longint    step_clock;
  longint    t0;
  longint    takeover_clock;
  longint    trip_clock;
  longint    end_point;
  int        latency;
  int        false_trips;
  bit        next_is_own;  // the entry after the false trip is the step's own
  tb_event_t entry;
} fl_case_t;

task automatic fl_find_event(input int total_before, input bit up, inout fl_case_t result);
  int  total;
  int  lost;
  bit  after_false;
  ag_event_count(total, lost);
  result.entry.valid = 1'b0;
  result.false_trips = 0;
  result.next_is_own = 1'b0;
  after_false = 1'b0;
  for (int which = 0; which < total - total_before && which < 16; which++) begin
    tb_event_t entry;
    bit own;
    ft_event_since(total_before, which, entry);
    $display("false_trip_opposite_latency: %s %0d samples after the pair: event %0d: %s",
             up ? "step up" : "release", result.spacing, which, tb_event_text(entry));
    own = entry.valid && entry.dir == up && entry.takeover != 0 &&
        entry.fallback_reason != TbFallbackFalseTrip;
    if (after_false && own) result.next_is_own = 1'b1;
    after_false = entry.valid && entry.fallback_reason == TbFallbackFalseTrip;
    if (after_false) result.false_trips++;
    if (!result.entry.valid && own) result.entry = entry;
  end
endtask

task automatic fl_case(input tb_op_t op, input bit up, input int spacing, output fl_case_t result,
                       output bit killed);
  int total_before;
  int lost;
  longint index;
  result.spacing = spacing;
  result.takeover_clock = -1;
  result.trip_clock = -1;
  result.end_point = -1;
  result.latency = -1;
  tob_load_slow(FlBaseAmps, 15.0);
  ag_event_count(total_before, lost);

  // pair against the step, then the step in the clock after the chosen strobe
  ft_wait_strobes(1);
  tb_vadc_inject(up ? FtPairLsb : -FtPairLsb, 2);
  ft_wait_strobes(2 + spacing);
  tb_load(up ? FlBaseAmps + 100.0 : FlBaseAmps - 40.0, 0.0);
  result.step_clock = tb_clock();
  repeat (2 * NominalSpacing + 2) @(posedge clk);
  index = vlog_at_or_after(result.step_clock);
  result.t0 = index < 0 ? -1 : vlog_clock[index % VlogDepth];

  tb_wait_us(5.0);
  tob_wait_closed(400_000);
  tb_wait_us(10.0);
  fl_find_event(total_before, up, result);
  if (result.entry.valid && tb_ts_known()) begin
    result.trip_clock = tob_ts_clock_after(result.entry.trip_ts, result.step_clock - 256);
    result.takeover_clock = result.trip_clock + result.entry.takeover;
  end

  // The false trip's removal already drives the step's side, so no edge marks
  // the take-over and the end point is the takeover that the entry logs. A
  // release still waits for a running high-side pulse's minimum on-time.
  if (result.t0 >= 0 && result.takeover_clock >= 0) begin
    result.end_point = result.takeover_clock;
    if (!up && (pin_high_at(result.takeover_clock) & tob_mask(op.phases)) != 0) begin
      result.end_point = -1;
      for (longint d = result.takeover_clock + 1; d < result.takeover_clock + 400; d++) begin
        if ((pin_high_at(d - 1) & ~pin_high_at(d) & tob_mask(op.phases)) != 0) begin
          result.end_point = d;
          break;
        end
      end
    end
  end
  if (result.end_point >= 0) result.latency = int'(result.end_point - result.t0);
  $display("false_trip_opposite_latency: %s %0d samples after the pair: latency %0d clocks, %0d FalseTrip entries%s",
           up ? "50 A to 150 A" : "50 A to 10 A", spacing, result.latency, result.false_trips,
           result.next_is_own ? ", taken over" : "");
  tb_check(result.entry.valid, $sformatf("%s %0d samples after the pair: no event of its own with an override",
                                         up ? "step up" : "release", spacing));
  tb_check(result.false_trips == 1,
           $sformatf("%s %0d samples after the pair: %0d FalseTrip entries",
                     up ? "step up" : "release", spacing, result.false_trips));
  tb_check(result.next_is_own,
           $sformatf("%s %0d samples after the pair: the entry after the false trip is not the step's own",
                     up ? "step up" : "release", spacing));
  tb_check(result.trip_clock >= result.t0 - NominalSpacing,
           $sformatf("%s %0d samples after the pair: its event's pair began %0d clocks before the step's first sample",
                     up ? "step up" : "release", spacing, result.t0 - result.trip_clock));
  tb_check(result.latency >= 0 && result.latency <= TobLatencyLimit,
           $sformatf("%s %0d samples after the pair: latency %0d clocks, limit %0d",
                     up ? "step up" : "release", spacing, result.latency, TobLatencyLimit));
  tob_killed(1.0, $sformatf("%s %0d samples after the pair", up ? "step up" : "release", spacing),
             killed);
endtask

// The pair alone, without a step, mostly droops: one FalseTrip entry and
// nothing else.
task automatic fl_pair_alone(input bit droop, input int which, output bit killed);
  int total_before;
  int total;
  int lost;
  tb_event_t entry;
  tob_load_slow(FlBaseAmps, 15.0);
  ag_event_count(total_before, lost);
  ft_wait_strobes(1 + which % 4);
  tb_vadc_inject(droop ? -FtPairLsb : FtPairLsb, 2);
  tb_wait_us(5.0);
  tob_wait_closed(400_000);
  tb_wait_us(10.0);
  ag_event_count(total, lost);
  ft_event_since(total_before, 0, entry);
  $display("false_trip_opposite_latency: pair of %0d LSB alone at %0.0f A: %0d entries, first %s",
           droop ? -FtPairLsb : FtPairLsb, FlBaseAmps, total - total_before, tb_event_text(entry));
  tb_check(total - total_before == 1 && entry.fallback_reason == TbFallbackFalseTrip,
           $sformatf("pair of %0d LSB alone: %0d entries, first %s", droop ? -FtPairLsb : FtPairLsb,
                     total - total_before, tb_event_text(entry)));
  tob_killed(1.0, "pair alone", killed);
endtask

task automatic test_false_trip_opposite_latency();
  tb_op_t op;
  bit killed;
  int worst[2];
  tb_watchdog(6_000_000);
  op = tb_op_default();
  op.load_share = FlBaseAmps / (RatedPhaseAmps * op.phases);
  tob_start(op, TOB);
  ft_open_front_end();
  killed = 1'b0;
  worst = '{-1, -1};
  for (int up = 0; up <= 1 && !killed; up++) begin
    for (int spacing = 1; spacing <= FlSpacingMax && !killed; spacing++) begin
      fl_case_t result;
      fl_case(op, up[0], spacing, result, killed);
      if (result.latency > worst[up]) worst[up] = result.latency;
    end
  end
  for (int which = 0; which < 8 && !killed; which++) fl_pair_alone(which < 6, which, killed);
  $display("false_trip_opposite_latency: worst latency %0d clocks on a release, %0d on a step up (limit %0d)",
           worst[0], worst[1], TobLatencyLimit);
  if (!killed) begin
    tob_load_slow(FlBaseAmps, 10.0);
    tob_expect_recovered(1.0, "false_trip_opposite_latency");
  end
endtask
