// Start into an output held at 0.5 V. The output may not be pulled down.
task automatic test_prebias_start();
  localparam int SlewUv = 10_000;
  localparam real Prebias = 0.5;
  localparam real DipAllowed = 0.005;
  tb_op_t op;
  tb_window_t window;
  longint pgood_clocks;
  real lowest;
  bit ok;

  tb_watchdog(200_000);
  op = tb_op_default();
  op.load_share = 0.0;
  tb_plant_setup(op);
  tb_plant_prebias(Prebias);
  tb_program(op, SlewUv);
  tb_wait_us(2.0);

  tb_stats_clear();
  ag_enable(1'b1);
  tb_wait_pgood(longint'(3.0 * (op.vout_mv - 1000.0 * Prebias) * 1000.0 / SlewUv * ClockMhz),
                pgood_clocks, ok);
  lowest = tb_stats_vmin();
  tb_check(ok, $sformatf("no power good after %0.1f us (output %0.4f V)", pgood_clocks / ClockMhz,
                         tb_vout()));

  tb_wait_us(10.0);
  tb_measure(10.0, window);
  $display("pre-bias start: lowest %0.4f V against %0.3f V, power good after %0.1f us, final %0.4f V",
           lowest, Prebias, pgood_clocks / ClockMhz, window.vmean);
  tb_check(lowest > Prebias - DipAllowed, "output pulled below the pre-bias");
  tb_check(window.vmean > 0.99 && window.vmean < 1.01, "final error beyond 1%");
  tb_expect_no_fault("pre-bias start");
endtask
