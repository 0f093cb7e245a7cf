// STEPS DURING A FAST REFERENCE RAMP
// TOB at 60 A after power good with OV at 1.5 V. The reference ramps between
// 1000 and 1100 mV at the top slew (65,535 uV/us, 509 clocks a ramp), and the
// load steps to 100 A during each ramp up and back to 60 A during each ramp
// down, at eight places from a quarter to three quarters of the ramp. Every
// step is 20% of the rated current, so its override must reach the gates
// within three voltage samples plus 24 clocks of its first strobe.
localparam int FrSlew = 65_535;
localparam int FrLowMv = 1000;
localparam int FrHighMv = 1100;
localparam real FrLowAmps = 60.0;
localparam real FrHighAmps = 100.0;
localparam int FrPlaces = 8;
localparam real FrFirstPlace = 0.26;
localparam real FrLastPlace = 0.74;

// steps of a ramp by the reference sequencer's arithmetic
function automatic int fr_ramp_clocks(input int from_mv, input int to_mv);
  longint inc;
  longint distance;
  inc = (longint'(FrSlew) * 25770) >>> 8;
  distance = longint'(to_mv > from_mv ? to_mv - from_mv : from_mv - to_mv) * 2 * (longint'(1) << 24);
  return int'((distance + inc - 1) / inc);
endfunction

// Starts a ramp, steps the load at a fraction of it, follows the event and
// judges the latency.
task automatic fr_step_in_ramp(input tb_op_t op, input int target_mv, input real to_a,
                               input real place, input string where, output bit killed);
  tob_step_t step;
  int ramp_clocks;
  longint go_clock;
  longint wait_clocks;
  ramp_clocks = fr_ramp_clocks(target_mv == FrHighMv ? FrLowMv : FrHighMv, target_mv);
  ag_reg_write(ag_reg("VREF_TARGET"), target_mv);
  go_clock = tb_clock();
  // the step waits for the next strobe after a log read, about 12 clocks
  wait_clocks = longint'(place * ramp_clocks) - 12;
  if (wait_clocks > 0) tb_wait_clocks(wait_clocks);
  tob_step_begin(to_a, 0.0, target_mv / 1000.0, step, 1'b0);
  tob_step_follow(step);
  tob_step_finish(target_mv / 1000.0, op.phases, 150.0, step);
  $display("%s: step %0d clocks into the ramp of %0d clocks (%0.2f of it)", where,
           step.step_clock - go_clock, ramp_clocks,
           real'(step.step_clock - go_clock) / ramp_clocks);
  $display("%s: %s", where, tob_step_text(step));
  $display("%s: %s", where, tb_event_text(step.entry));
  tb_check(step.entry.valid && step.entry.dir == (to_a > step.from_a),
           $sformatf("%s: no event of the step's direction logged: %s", where,
                     tb_event_text(step.entry)));
  tob_check_latency(step, where);
  tob_killed(target_mv / 1000.0, where, killed);
  if (!killed) begin
    tob_wait_closed(400_000);
    tb_wait_us(20.0);
  end
endtask

task automatic test_tob_step_40a_fast_ramp();
  tb_op_t op;
  bit killed;
  tb_watchdog(4_000_000);
  op = tb_op_default();
  op.load_share = FrLowAmps / (RatedPhaseAmps * op.phases);
  tb_vadc_config(1.5, 0.0, 0, 0.0, 0.0);
  tob_ov_extra_mv = 500;
  tob_start(op, TOB);
  ag_reg_write(ag_reg("VREF_SLEW"), FrSlew);
  tb_wait_us(20.0);
  killed = 1'b0;
  for (int n = 0; n < FrPlaces && !killed; n++) begin
    real place;
    place = FrFirstPlace + n * (FrLastPlace - FrFirstPlace) / (FrPlaces - 1);
    fr_step_in_ramp(op, FrHighMv, FrHighAmps, place,
                    $sformatf("tob_step_40a_fast_ramp up %0d", n), killed);
    if (killed) break;
    fr_step_in_ramp(op, FrLowMv, FrLowAmps, place,
                    $sformatf("tob_step_40a_fast_ramp down %0d", n), killed);
  end
  tob_print_latency("tob_step_40a_fast_ramp");
  tb_check(killed || tob_latency_checked == 2 * FrPlaces,
           $sformatf("tob_step_40a_fast_ramp: %0d steps judged on latency of %0d",
                     tob_latency_checked, 2 * FrPlaces));
  if (!killed) tob_expect_recovered(FrLowMv / 1000.0, "tob_step_40a_fast_ramp");
endtask
