// Load steps up and down with the linear loop alone.
task automatic test_load_step_linear();
  localparam real StepAmps = 50.0;
  localparam real EdgeNs = 100.0;
  localparam real SettleLimitUs = 200.0;
  localparam real PeakLimit = 0.1;
  tb_op_t op;
  longint pgood_clocks;
  real base;

  tb_watchdog(500_000);
  op = tb_op_default();
  tb_start(op, 20_000, pgood_clocks);
  tb_wait_us(30.0);
  base = tb_op_load(op);

  for (int direction = 0; direction < 2; direction++) begin
    real peak;
    real settle_us;
    tb_track_start(op.vout_mv / 1000.0, 0.01 * op.vout_mv / 1000.0);
    tb_load(direction == 0 ? base + StepAmps : base, EdgeNs);
    tb_wait_step(SettleLimitUs);
    peak = tb_track_peak();
    settle_us = tb_track_settle() / ClockMhz;
    $display("linear %s step of %0.0f A in %0.0f ns: peak %0.1f mV, settled to 1%% in %0.1f us",
             direction == 0 ? "up" : "down", StepAmps, EdgeNs, 1000.0 * peak, settle_us);
    tb_check(peak < PeakLimit && peak > -PeakLimit, "peak deviation beyond 100 mV");
    tb_check(settle_us < SettleLimitUs - 20.0, "no settling to 1%");
  end
  tb_expect_no_fault("linear load step");
endtask
