localparam int SensorStuckLimit = 64;  // voltage stuck check, shortened from 2048 samples

// Noise, outliers and pairs for at least 200,000 clocks: no fault, an over
// pulse exactly where two raw samples in a row are over the limit, a cut only
// after such a pulse, and the output inside 1%.
task automatic test_sensor_noise_loop();
  localparam longint RunClocks = 240_000;
  localparam real OutlierRate = 1e-3;
  localparam real PairShare = 0.25;
  tb_op_t op;
  int unsigned faults;
  int unsigned status;
  longint outliers_before;
  int kills_before;
  int presets_before;
  int cuts[NumPhases];
  int pairs_total;
  int pulses_total;
  int cuts_total;
  real target;

  tb_watchdog(900_000);
  op = tb_op_default();
  op.load_share = 0.4;
  watch_period = tb_period_ticks(op.fsw_khz);
  mdl_start(op);
  target = op.vout_mv / 1000.0;

  tb_vadc_config(2.0, OutlierRate, 60, PairShare, 0.0);
  for (int k = 0; k < NumPhases; k++) begin
    mdl_iadc_set(k, 2.0, OutlierRate, 600, 0);
    tb_iadc_pairs(k, PairShare);
  end
  mdl_busy_wait(mdl_us(5.0));

  watch_clear_pairs();
  for (int k = 0; k < NumPhases; k++) mdl_oc_events[k] = 0;
  outliers_before = tb_adc_outliers();
  kills_before = mdl_kill_count;
  presets_before = mdl_preset_count;
  tb_stats_clear();
  mdl_busy_wait(RunClocks);

  // quiet converters, so that no pair is cut off at the end of the count
  tb_vadc_config(2.0, 0.0, 0, 0.0, 0.0);
  for (int k = 0; k < NumPhases; k++) mdl_iadc_set(k, 2.0, 0.0, 0, 0);
  tb_wait_clocks(64);

  pairs_total = 0;
  pulses_total = 0;
  cuts_total = 0;
  for (int k = 0; k < NumPhases; k++) begin
    cuts[k] = mdl_oc_events[k];
    pairs_total += watch_over_pairs[k];
    pulses_total += watch_over_pulses[k];
    cuts_total += cuts[k];
    tb_check(watch_over_pulses[k] == watch_over_pairs[k],
             $sformatf("phase %0d: %0d over pulses for %0d over-limit pairs", k,
                       watch_over_pulses[k], watch_over_pairs[k]));
    tb_check(cuts[k] <= watch_over_pulses[k],
             $sformatf("phase %0d: %0d cuts for %0d over pulses", k, cuts[k], watch_over_pulses[k]));
  end
  ag_reg_read(ag_reg("FAULT_STATUS"), faults);
  ag_reg_read(ag_reg("STATUS"), status);
  $display("noise and outliers over %0d clocks: %0d outliers injected, %0d over-limit pairs at the pins, %0d over pulses, %0d cuts",
           RunClocks, tb_adc_outliers() - outliers_before, pairs_total, pulses_total, cuts_total);
  $display("  output mean %0.2f mV, from %0.2f to %0.2f mV, FAULT_STATUS 0x%08h, STATUS 0x%08h",
           1000.0 * (tb_stats_vmean() - target), 1000.0 * (tb_stats_vmin() - target),
           1000.0 * (tb_stats_vmax() - target), faults, status);
  tb_check(tb_adc_outliers() - outliers_before > 150, "too few outliers injected");
  tb_check(faults == 0, "fault raised by noise and outliers");
  tb_check(mdl_kill_count == kills_before, "kill during noise and outliers");
  tb_check(mdl_preset_count == presets_before, "soft start redone during noise and outliers");
  tb_check(status[StatusPgood] && status[StatusRun], "power good lost");
  tb_check(tb_stats_vmean() - target < 0.003 && tb_stats_vmean() - target > -0.003,
           "mean output error beyond 3 mV");
  tb_check(tb_stats_vmin() > 0.99 * target && tb_stats_vmax() < 1.01 * target,
           "output outside 1% under noise and outliers");
  tb_check(mdl_comp_mismatches() == 0, "compensator checker mismatches");
endtask

// Starts at the default point with the voltage stuck check shortened.
task automatic sensor_start(input real load_share);
  tb_op_t op;
  op = tb_op_default();
  op.load_share = load_share;
  watch_period = tb_period_ticks(op.fsw_khz);
  mdl_start(op);
  ag_reg_write(ag_reg("SENSE_STUCK"), (2048 << 16) | SensorStuckLimit);
  ag_commit();
  watch_v_stuck_limit = SensorStuckLimit;
  mdl_busy_wait(mdl_us(3.0) + $urandom_range(333, 0));
endtask

task automatic sensor_expect_first(input int channel);
  int unsigned faults;
  int unsigned first;
  ag_reg_read(ag_reg("FAULT_STATUS"), faults);
  ag_reg_read(ag_reg("FAULT_FIRST"), first);
  $display("FAULT_STATUS 0x%08h, FAULT_FIRST 0x%08h", faults, first);
  tb_check(faults[FaultClassSensor], "sensor sticky bit not set");
  tb_check(first[0] && first[6:4] == 3'(FaultClassSensor) &&
           (channel < 0 || first[11:8] == 4'(channel)),
           $sformatf("FAULT_FIRST 0x%08h, expected a sensor fault on channel %0d", first, channel));
endtask

// A frozen voltage code: stuck after the limit, a fault after the persistence.
task automatic test_sensor_stuck_kill();
  tb_watchdog(600_000);
  sensor_start(0.3);
  watch_arm_sensor = 1'b1;
  tb_vadc_stuck(100_000);
  watch_check_kill("stuck Vout", NumPhases);
  sensor_expect_first(ChannelVout);
  watch_disarm();
  tb_vadc_stuck(0);
endtask

// Voltage strobes stop: a missing verdict at the first timeout and one more
// count at every further timeout, so the fault follows the last strobe by
// persistence x timeout clocks plus the front end's two.
task automatic test_sensor_missing_kill();
  localparam int Timeout = 24;  // SENSE_TIMEOUT voltage after reset
  longint last;
  tb_watchdog(600_000);
  sensor_start(0.3);
  tb_vadc_drop(100_000);
  tb_wait_clocks(2 * NominalSpacing + 4);
  last = watch_v_strobe;
  $display("last voltage strobe at %0d, timeout %0d, persistence %0d", last, Timeout,
           watch_persist);
  watch_arm(KillSensor, FaultClassSensor, last + watch_persist * Timeout + 3,
            "missing Vout strobes");
  watch_check_kill("missing Vout", NumPhases);
  sensor_expect_first(ChannelVout);
  watch_disarm();
  tb_vadc_drop(0);
endtask

// A current sensor saturates at its top code while the voltage converter is
// stuck. Whichever count completes first sets clock 0.
task automatic test_sensor_sat_stuck();
  tb_watchdog(600_000);
  sensor_start(0.3);
  watch_arm_sensor = 1'b1;
  tb_vadc_stuck(100_000);
  mdl_busy_wait((SensorStuckLimit - 4) * NominalSpacing);
  mdl_iadc_set(2, 1.0, 0.0, 0, 700);
  watch_check_kill("saturated phase 2 and stuck Vout", NumPhases);
  sensor_expect_first(-1);
  watch_disarm();
  tb_vadc_stuck(0);
  mdl_iadc_set(2, 1.0, 0.0, 0, 0);
endtask
