// STEP AGAINST A FALSE TRIP
// TOB at 50 A with the front end opened (SENSE_HAMPEL_V k 255). An equal pair
// of 56 LSB below the true code trips as a droop and ends as a false trip, and
// a 50 A to 10 A release follows with its first sample 1 to 12 samples after
// the sample that follows the pair. The mirror is a pair above the code and a
// 50 A to 90 A step up. Each step is 20% of the rated current, so from its
// first strobe to its own takeover (a step up) or the first high side that
// its override forces down (a release) at most 48 clocks may pass, and the
// log must hold exactly one FalseTrip entry followed by the step's own entry.
localparam real FoBaseAmps = 50.0;
localparam real FoSizeAmps = 40.0;
localparam int FoLastSpacing = 12;

task automatic fo_step_after_pair(input real to, input int after, input string where,
                                  output int latency, output bit killed);
  int total_before;
  int total;
  int lost;
  int false_trips;
  bit own_entry;
  bit up;
  longint load_clock;
  longint index;
  longint t0;
  up = to > FoBaseAmps;
  tob_load_slow(FoBaseAmps);
  ag_event_count(total_before, lost);

  // the pair in the direction opposite to the step, then the step
  ft_wait_strobes(1);
  tb_vadc_inject(up ? FtPairLsb : -FtPairLsb, 2);
  ft_wait_strobes(2 + after);
  tb_load(to, 0.0);
  load_clock = tb_clock();
  tb_wait_us(5.0);
  index = vlog_at_or_after(load_clock);
  t0 = index < 0 ? -1 : vlog_clock[index % VlogDepth];
  tob_wait_closed(400_000);

  ag_event_count(total, lost);
  latency = -1;
  false_trips = 0;
  own_entry = 1'b0;
  for (int which = 0; which < total - total_before && which < 16; which++) begin
    tb_event_t entry;
    ft_event_since(total_before, which, entry);
    $display("%s: event %0d: %s", where, which, tb_event_text(entry));
    if (entry.valid && entry.fallback_reason == TbFallbackFalseTrip) false_trips++;
    if (which == 0)
      tb_check(entry.valid && entry.fallback_reason == TbFallbackFalseTrip && entry.dir == !up,
               $sformatf("%s: first entry %s, expected the pair's false trip", where,
                         tb_event_text(entry)));
    if (which == 1) begin
      own_entry = entry.valid && entry.takeover != 0 && entry.dir == up &&
                  entry.fallback_reason != TbFallbackFalseTrip;
      if (own_entry && t0 >= 0) begin
        longint takeover_clock;
        longint end_point;
        takeover_clock = tob_ts_clock_after(entry.trip_ts, load_clock - 64) + entry.takeover;
        end_point = takeover_clock;
        // a release ends at the first high side that the override forces down
        if (!up && (pin_high_at(takeover_clock) & tob_mask(NumPhases)) != 0) begin
          end_point = -1;
          for (longint d = takeover_clock + 1; d < takeover_clock + 400; d++) begin
            if ((pin_high_at(d - 1) & ~pin_high_at(d) & tob_mask(NumPhases)) != 0) begin
              end_point = d;
              break;
            end
          end
        end
        if (end_point >= 0) latency = int'(end_point - t0);
        $display("%s: takeover %0d clocks and end point %0d clocks after the step's first strobe",
                 where, takeover_clock - t0, latency);
      end
    end
  end
  $display("%s: latency %0d clocks (limit %0d), %0d FalseTrip entries", where, latency,
           TobLatencyLimit, false_trips);
  tb_check(own_entry, $sformatf("%s: the second entry is not the step's own event with an override",
                                where));
  tb_check(false_trips == 1, $sformatf("%s: %0d FalseTrip entries", where, false_trips));
  tb_check(latency >= 0 && latency <= TobLatencyLimit,
           $sformatf("%s: latency %0d clocks, limit %0d", where, latency, TobLatencyLimit));
  tb_wait_us(20.0);
  tob_killed(1.0, where, killed);
endtask

task automatic test_false_trip_opposite_step();
  tb_op_t op;
  int latency;
  int worst;
  int missing;
  bit killed;
  tb_watchdog(12_000_000);
  op = tb_op_default();
  op.load_share = FoBaseAmps / (RatedPhaseAmps * op.phases);
  tb_vadc_config(1.5, 0.0, 0, 0.0, 0.0);
  tob_start(op, TOB);
  ft_open_front_end();
  killed = 1'b0;
  worst = -1;
  missing = 0;
  for (int up = 0; up <= 1 && !killed; up++) begin
    for (int after = 1; after <= FoLastSpacing && !killed; after++) begin
      fo_step_after_pair(up ? FoBaseAmps + FoSizeAmps : FoBaseAmps - FoSizeAmps, after,
                         $sformatf("false_trip_opposite_step %s %0d after", up ? "step up" : "release",
                                   after), latency, killed);
      if (latency < 0) missing++;
      else if (latency > worst) worst = latency;
    end
  end
  $display("false_trip_opposite_step: worst latency %0d clocks (limit %0d), %0d steps without an end point",
           worst, TobLatencyLimit, missing);
  if (!killed) tob_expect_recovered(1.0, "false_trip_opposite_step");
endtask
