// Soft start from a discharged output into a resistive load at the default plant.
task automatic test_cold_start();
  localparam int SlewUv = 10_000;  // uV/us, a 100 us ramp
  tb_op_t op;
  tb_window_t window;
  longint pgood_clocks;
  real ramp_us;
  real pgood_us;
  real start_max;
  bit ok;

  tb_watchdog(200_000);
  op = tb_op_default();
  op.load_share = 0.0;
  tb_plant_setup(op);
  tb_load_resistor(0.025);  // 40 A at 1.0 V
  tb_program(op, SlewUv);

  tb_stats_clear();
  ag_enable(1'b1);
  ramp_us = op.vout_mv * 1000.0 / SlewUv;
  tb_wait_pgood(longint'(3.0 * ramp_us * ClockMhz), pgood_clocks, ok);
  pgood_us = pgood_clocks / ClockMhz;
  tb_check(ok, $sformatf("no power good after %0.1f us (output %0.4f V)", pgood_us, tb_vout()));

  tb_wait_us(20.0);
  start_max = tb_stats_vmax();
  tb_measure(20.0, window);
  $display("cold start: power good after %0.1f us (ramp %0.1f us), peak %0.4f V, final %0.4f V (error %0.2f mV), ripple %0.2f mV",
           pgood_us, ramp_us, start_max, window.vmean, 1000.0 * (window.vmean - 1.0),
           1000.0 * (window.vmax - window.vmin));
  tb_check(pgood_us > 0.8 * ramp_us && pgood_us < 1.3 * ramp_us + 20.0, "time to power good");
  tb_check(start_max < 1.03, "overshoot above 3% during the start");
  tb_check(window.vmean > 0.99 && window.vmean < 1.01, "final error beyond 1%");
  tb_expect_no_fault("cold start");
endtask
