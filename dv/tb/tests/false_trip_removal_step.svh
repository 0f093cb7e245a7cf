// STEP DURING A FALSE TRIP'S REMOVAL
// An equal pair in the step's direction opens a false trip, and a real step
// follows whose first sample comes a number of samples after the pair's
// second one (0 makes it the sample that the false-trip check reads). The
// latency runs from the step's first strobe to the first forced gate edge and
// is held to three voltage samples plus 24 clocks, as for any step of 20% of
// rated current or more.
localparam real FrBaseAmps = 50.0;

typedef struct {
  int     spacing;
  real    to_a;
  longint step_clock;
  longint t0;
  longint takeover_clock;
  longint end_point;
  int     latency;
  int     events;
  bit     false_trip;  // the pair's event ended as a false trip
  tb_event_t false_entry;
  tb_event_t entry;  // the step's own event
} fr_case_t;

// The step's own event is the first one after the pair that is no false trip
// and runs an override in the step's direction.
task automatic fr_find_event(input int total_before, input bit up, inout fr_case_t result);
  int total;
  int lost;
  ag_event_count(total, lost);
  result.events = total - total_before;
  result.entry.valid = 1'b0;
  result.false_trip = 1'b0;
  for (int which = 0; which < result.events && which < 16; which++) begin
    tb_event_t entry;
    ft_event_since(total_before, which, entry);
    $display("false_trip_step_in_removal: %s %0d samples after the pair: event %0d: %s",
             up ? "step up" : "release", result.spacing, which, tb_event_text(entry));
    if (entry.valid && entry.fallback_reason == TbFallbackFalseTrip) begin
      if (!result.false_trip) result.false_entry = entry;
      result.false_trip = 1'b1;
    end
    else if (!result.entry.valid && entry.valid && entry.dir == up && entry.takeover != 0)
      result.entry = entry;
  end
endtask

task automatic fr_case(input tb_op_t op, input bit up, input int spacing, output fr_case_t result,
                       output bit killed);
  int total_before;
  int lost;
  longint index;
  result.spacing = spacing;
  result.to_a = up ? FrBaseAmps + 100.0 : FrBaseAmps - 40.0;
  result.takeover_clock = -1;
  result.end_point = -1;
  result.latency = -1;
  tob_load_slow(FrBaseAmps, 15.0);
  ag_event_count(total_before, lost);

  // pair, then the step in the clock after the chosen strobe
  ft_wait_strobes(1);
  tb_vadc_inject(up ? -FtPairLsb : FtPairLsb, 2);
  ft_wait_strobes(2 + spacing);
  tb_stats_clear();
  tb_track_start(1.0, 0.01);
  tb_load(result.to_a, 0.0);
  result.step_clock = tb_clock();
  repeat (2 * NominalSpacing + 2) @(posedge clk);
  index = vlog_at_or_after(result.step_clock);
  result.t0 = index < 0 ? -1 : vlog_clock[index % VlogDepth];

  tb_wait_us(5.0);
  tob_wait_closed(400_000);
  tb_wait_us(10.0);
  fr_find_event(total_before, up, result);
  if (result.entry.valid && tb_ts_known())
    result.takeover_clock = tob_ts_clock_after(result.entry.trip_ts, result.step_clock - 256) +
                            result.entry.takeover;

  // End points as tob_end_point takes them. The false trip's own provisional
  // override raises the high sides from its takeover on, a phase held by its
  // minimum off-time a few clocks later, and may start after the step's first
  // sample, so a step up is searched from the end of its logged t_on.
  if (result.t0 >= 0) begin
    if (up) begin
      longint from;
      from = result.t0;
      if (result.false_trip && tb_ts_known()) begin
        longint false_takeover;
        false_takeover = tob_ts_clock_after(result.false_entry.trip_ts, result.step_clock - 512) +
                         result.false_entry.takeover;
        false_takeover += result.false_entry.t_on_ticks + 1;
        if (false_takeover > from) from = false_takeover;
      end
      result.end_point = pin_first_coincident(from, result.t0 + 2000, op.phases);
    end else if (result.takeover_clock >= 0) begin
      if ((pin_high_at(result.takeover_clock) & tob_mask(op.phases)) == 0) begin
        result.end_point = result.takeover_clock;
      end else begin
        for (longint d = result.takeover_clock + 1; d < result.takeover_clock + 400; d++) begin
          if ((pin_high_at(d - 1) & ~pin_high_at(d) & tob_mask(op.phases)) != 0) begin
            result.end_point = d;
            break;
          end
        end
      end
    end
  end
  if (result.end_point >= 0) result.latency = int'(result.end_point - result.t0);
  $display("false_trip_step_in_removal: %s %0d samples after the pair: latency %0d clocks (takeover %0d clocks after the first sample), peak %0.2f mV",
           up ? "50 A to 150 A" : "50 A to 10 A", spacing, result.latency,
           result.takeover_clock < 0 ? -1 : result.takeover_clock - result.t0,
           1000.0 * (tb_stats_vmax() - 1.0 > 1.0 - tb_stats_vmin() ? tb_stats_vmax() - 1.0
                                                                    : tb_stats_vmin() - 1.0));
  tb_check(result.entry.valid, $sformatf("%s %0d samples after the pair: no event of its own with an override",
                                         up ? "step up" : "release", spacing));
  tb_check(result.latency >= 0 && result.latency <= TobLatencyLimit,
           $sformatf("%s %0d samples after the pair: latency %0d clocks, limit %0d",
                     up ? "step up" : "release", spacing, result.latency, TobLatencyLimit));
  tob_killed(1.0, $sformatf("%s %0d samples after the pair", up ? "step up" : "release", spacing),
             killed);
endtask

task automatic test_false_trip_step_in_removal();
  int up_spacings[6] = '{0, 1, 2, 4, 7, 10};
  int release_spacings[5] = '{0, 1, 2, 3, 5};
  tb_op_t op;
  bit killed;
  int worst;
  tb_watchdog(3_000_000);
  op = tb_op_default();
  op.load_share = FrBaseAmps / (RatedPhaseAmps * op.phases);
  tob_start(op, TOB);
  ft_open_front_end();
  killed = 1'b0;
  worst = -1;
  foreach (up_spacings[i]) begin
    fr_case_t result;
    if (killed) break;
    fr_case(op, 1'b1, up_spacings[i], result, killed);
    if (result.latency > worst) worst = result.latency;
  end
  foreach (release_spacings[i]) begin
    fr_case_t result;
    if (killed) break;
    fr_case(op, 1'b0, release_spacings[i], result, killed);
    if (result.latency > worst) worst = result.latency;
  end
  $display("false_trip_step_in_removal: worst latency %0d clocks (limit %0d)", worst,
           TobLatencyLimit);
  if (!killed) begin
    tob_load_slow(FrBaseAmps, 10.0);
    tob_expect_recovered(1.0, "false_trip_step_in_removal");
  end
endtask
