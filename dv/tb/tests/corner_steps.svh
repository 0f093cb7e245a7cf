localparam real CornerPeakLimit = 0.1;
localparam real CornerSettleUs = 180.0;

// A 50 A step 20 us into a 100 mV ramp at 2 mV/us. The output is followed
// every voltage sample against the ideal ramp, which the reference follows
// since no event can pause it.
task automatic test_step_in_ramp();
  localparam int TargetMv = 1100;
  localparam real SlewMvPerUs = 2.0;
  localparam real StepAfterUs = 20.0;
  localparam real StepAmps = 50.0;
  tb_op_t op;
  longint pgood_clocks;
  longint go_at;
  longint step_at;
  longint last_out;
  longint done_at;
  real start_v;
  real ramp_us;
  real peak;
  real before_step;
  int unsigned status;
  int unsigned vref_now;
  bit stepped;
  int samples;

  tb_watchdog(400_000);
  op = tb_op_default();
  watch_period = tb_period_ticks(op.fsw_khz);
  tb_start(op, 20_000, pgood_clocks);
  tb_wait_us(30.0);
  start_v = op.vout_mv / 1000.0;
  ramp_us = (TargetMv / 1000.0 - start_v) * 1000.0 / SlewMvPerUs;

  ag_vref_ramp(TargetMv, SlewMvPerUs);
  go_at = watch_now;
  step_at = -1;
  last_out = -1;
  done_at = -1;
  peak = 0.0;
  before_step = 0.0;
  stepped = 1'b0;
  samples = 0;
  while (watch_now - go_at < longint'((StepAfterUs + CornerSettleUs + 20.0) * ClockMhz)) begin
    real ideal;
    real error;
    tb_wait_clocks(NominalSpacing);
    ideal = start_v + SlewMvPerUs * 1e-3 * (watch_now - go_at) / ClockMhz;
    if (ideal > TargetMv / 1000.0) ideal = TargetMv / 1000.0;
    error = tb_vout() - ideal;
    if (!stepped && watch_now - go_at >= longint'(StepAfterUs * ClockMhz)) begin
      tb_load(tb_op_load(op) + StepAmps, 100.0);
      step_at = watch_now;
      stepped = 1'b1;
    end
    if (!stepped) begin
      if (error > before_step || -error > before_step) before_step = error < 0 ? -error : error;
    end else begin
      if (error > peak || -error > peak) peak = error < 0 ? -error : error;
      if (error > 0.01 * ideal || -error > 0.01 * ideal) last_out = watch_now;
    end
    samples++;
    if (done_at < 0 && samples % 40 == 0) begin
      ag_reg_read(ag_reg("STATUS"), status);
      if (!status[4]) done_at = watch_now;
    end
  end
  ag_reg_read(ag_reg("VREF_NOW"), vref_now);
  $display("step of %0.0f A %0.0f us into a ramp to %0d mV at %0.1f mV/us: tracking %0.2f mV before the step, peak deviation %0.2f mV, back inside 1%% of the ramp %0.1f us after the step",
           StepAmps, StepAfterUs, TargetMv, SlewMvPerUs, 1000.0 * before_step, 1000.0 * peak,
           last_out < 0 ? 0.0 : (last_out - step_at) / ClockMhz);
  $display("  ramp done after %0.1f us (ideal %0.1f us), VREF_NOW %0d", (done_at - go_at) / ClockMhz,
           ramp_us, vref_now);
  tb_check(done_at > 0, "ramp never finished");
  tb_check(done_at > 0 && (done_at - go_at) / ClockMhz < 1.1 * ramp_us + 2.0 &&
           (done_at - go_at) / ClockMhz > 0.9 * ramp_us, "ramp time beyond 10%");
  tb_check(vref_now == TargetMv * 2, "VREF_NOW off target");
  tb_check(peak < CornerPeakLimit, "peak deviation beyond 100 mV");
  tb_check(last_out < 0 || (last_out - step_at) / ClockMhz < CornerSettleUs,
           "not back inside 1% of the ramp");
  tb_expect_no_fault("step during a ramp");
endtask

// A step up and a release at 5 V in, of the size of the linear step at the
// default point. A kill hands the load to a resistor, because a current source
// would pull the output far below zero.
task automatic test_step_low_vin();
  real levels[3] = '{40.0, 90.0, 40.0};
  tb_op_t op;
  longint pgood_clocks;
  int unsigned first;

  tb_watchdog(500_000);
  op = tb_op(8, 1000, 5000, 1000, 0.2);
  watch_period = tb_period_ticks(op.fsw_khz);
  tb_start(op, 20_000, pgood_clocks);
  tb_wait_us(80.0);
  $display("5 V in at %0.1f A: output %0.4f V before the steps", tb_iload(), tb_vout());

  for (int i = 1; i < 3; i++) begin
    real peak;
    real settle_us;
    tb_stats_clear();
    tb_track_start(op.vout_mv / 1000.0, 0.01 * op.vout_mv / 1000.0);
    tb_load(levels[i], 100.0);
    tb_wait_step(CornerSettleUs + 20.0);
    if (watch_now - watch_any_on > 20) begin
      tb_load_resistor(op.vout_mv / 1000.0 / levels[i]);
      tb_load(0.0, 0.0);
      ag_reg_read(ag_reg("FAULT_FIRST"), first);
      tb_fail($sformatf("gates killed after the %0.0f A to %0.0f A step, FAULT_FIRST 0x%08h",
                        levels[i-1], levels[i], first));
      break;
    end
    peak = tb_track_peak();
    settle_us = tb_track_settle() / ClockMhz;
    $display("5 V in, %0.0f A to %0.0f A in 100 ns: peak %0.1f mV, output %0.4f to %0.4f V, settled to 1%% in %0.1f us",
             levels[i-1], levels[i], 1000.0 * peak, tb_stats_vmin(), tb_stats_vmax(), settle_us);
    tb_check(peak < CornerPeakLimit && peak > -CornerPeakLimit, "peak deviation beyond 100 mV");
    tb_check(settle_us < CornerSettleUs, "no settling to 1%");
  end
  tb_expect_no_fault("steps at 5 V in");
  tb_load_resistor(0.0);
endtask
