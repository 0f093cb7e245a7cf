// The stage, the converters and the gate checker, run from the bench's own
// gates with the block disabled.
task automatic test_env_selftest();
  tb_op_t op;
  tb_window_t window;
  real on_fraction;
  real vexpect;
  real ripple_expect;
  real worst_ripple;
  real period_ripple;
  real code_error;
  int clean_counts[4];
  int planted_counts[4];

  tb_watchdog(200_000);
  op = tb_op_default();
  tb_plant_setup(op);

  // OPEN LOOP
  bench_period = 333;
  bench_on = 28;
  bench_dead = 4;
  bench_phases = 8;
  on_fraction = real'(bench_on) / bench_period;
  vexpect = 12.0 * on_fraction - 0.7 * 2.0 * bench_dead / bench_period - 0.2e-3 * 5.0;
  ripple_expect = (12.0 - vexpect) * on_fraction * 1.0e-6 / 120e-9;
  tb_load(40.0, 0.0);
  tb_plant_state(vexpect, 5.0);
  bench_pwm_on = 1'b1;
  tb_wait_us(20.0);

  // ripple over exactly one switching period, away from the slow ringing
  tb_measure(1.0, window);
  period_ripple = window.ipp[0];
  worst_ripple = 0.0;
  for (int k = 0; k < NumPhases; k++) begin
    real error;
    error = (window.ipp[k] - ripple_expect) / ripple_expect;
    if (error < 0) error = -error;
    if (error > worst_ripple) worst_ripple = error;
  end
  tb_monitor_clear();
  tb_measure(24.0, window);
  $display("open loop: mean %0.4f V (expected %0.4f), phase ripple %0.2f A (expected %0.2f, worst %0.1f%% off)",
           window.vmean, vexpect, period_ripple, ripple_expect, 100.0 * worst_ripple);
  for (int k = 0; k < NumPhases; k++) $display("  phase %0d: %0.2f A", k, window.imean[k]);
  tb_check(window.vmean > vexpect - 3e-3 && window.vmean < vexpect + 3e-3, "open-loop output");
  tb_check(worst_ripple < 0.05, "phase ripple");

  // CONVERTERS
  code_error = (tb_monitor_vout() - window.vmean) / 0.5e-3;
  $display("converters: vout %0.4f V, vin %0.3f V, phase 0 %0.2f A (plant %0.2f A), %0d strobe spacing errors",
           tb_monitor_vout(), tb_monitor_vin(), tb_monitor_iph(0), window.imean[0], mon_spacing_errors);
  tb_check(code_error > -1.0 && code_error < 1.0, "output voltage codes");
  tb_check(tb_monitor_vin() > 11.99 && tb_monitor_vin() < 12.01, "input voltage codes");
  for (int k = 0; k < NumPhases; k++)
    tb_check(tb_monitor_iph(k) > window.imean[k] - 0.4 && tb_monitor_iph(k) < window.imean[k] + 0.4,
             $sformatf("phase %0d current codes", k));
  tb_check(mon_spacing_errors == 0, "current strobe spacing");

  // DRIVER FAULT
  tb_drv_fault(3, 1);
  tb_wait_us(2.0);
  tb_check(drv_fault[3] === 1'b1 && drv_fault[2] === 1'b0, "driver fault pin");
  tb_check(tb_iph(3) == 0.0, $sformatf("phase 3 current %0.3f A after its driver faulted", tb_iph(3)));
  tb_drv_fault(3, 0);
  tb_wait_clocks(4);
  tb_check(drv_fault === '0, "driver fault release");

  // LOAD STEP
  tb_track_start(window.vmean, 0.01);
  tb_load(80.0, 1000.0);
  tb_wait_us(3.0);
  $display("open-loop 40 A step: %0.1f mV after 3 us", 1000.0 * tb_track_peak());
  tb_check(tb_track_peak() < -0.012, "load step droop");

  // PLANTED GATE FAULTS
  bench_hold_high = '0;
  bench_hold_low = '0;
  bench_pwm_on = 1'b0;
  tb_wait_clocks(2);
  bench_check_rst_n = 1'b0;
  tb_wait_clocks(2);
  bench_check_rst_n = 1'b1;
  clean_counts = '{bench_overlaps, bench_dead_errors, bench_min_on, bench_min_off};
  tb_bench_gate(1, 0, 12);
  tb_bench_gate(0, 0, 2);
  tb_bench_gate(0, 1, 20);  // dead time 2
  tb_bench_gate(0, 0, 4);
  tb_bench_gate(1, 0, 5);   // pulse of 5
  tb_bench_gate(0, 0, 3);
  tb_bench_gate(1, 0, 12);  // off for 3
  tb_bench_gate(1, 1, 1);   // overlap, and the low side rises with no dead time
  tb_bench_gate(0, 0, 20);
  planted_counts = '{bench_overlaps, bench_dead_errors, bench_min_on, bench_min_off};
  $display("planted faults: %0d overlap, %0d dead time, %0d min on, %0d min off (before %0d %0d %0d %0d)",
           planted_counts[0] - clean_counts[0], planted_counts[1] - clean_counts[1], planted_counts[2] - clean_counts[2], planted_counts[3] - clean_counts[3],
           clean_counts[0], clean_counts[1], clean_counts[2], clean_counts[3]);
  tb_check(clean_counts.sum() == 0, "checker flagged the clean bench gates");
  tb_check(planted_counts[0] - clean_counts[0] == 1 && planted_counts[1] - clean_counts[1] == 2 && planted_counts[2] - clean_counts[2] == 1 &&
           planted_counts[3] - clean_counts[3] == 1, "checker missed or invented a planted fault");
endtask
