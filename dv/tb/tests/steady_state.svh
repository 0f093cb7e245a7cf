// Regulation error and ripple at one operating point.
task automatic test_steady(input tb_op_t op);
  tb_window_t window;
  longint pgood_clocks;
  real target;
  real error;
  real ripple;
  real worst_share;
  int unsigned vref_now;
  real settle_us;
  int unsigned duty;

  tb_watchdog(1_000_000);
  target = op.vout_mv / 1000.0;
  tb_start(op, tb_soft_slew(op), pgood_clocks);
  if (!$value$plusargs("SETTLE_US=%f", settle_us)) settle_us = 80.0;
  tb_wait_us(settle_us);
  tb_monitor_clear();
  tb_measure(20.0, window);

  ag_reg_read(ag_reg("VREF_NOW"), vref_now);
  ag_reg_read(ag_reg("TELEM_DUTY"), duty);
  error = window.vmean - target;
  ripple = window.vmax - window.vmin;
  worst_share = 0.0;
  for (int k = 0; k < op.phases; k++) begin
    real share;
    share = window.imean[k] * op.phases / tb_op_load(op) - 1.0;
    if (share < 0) share = -share;
    if (share > worst_share) worst_share = share;
  end
  $display("steady state at %s: error %0.2f mV (%0.2f mV in the samples), ripple %0.2f mV p-p, worst phase share %0.1f%% off",
           tb_op_text(op), 1000.0 * error, 1000.0 * (tb_monitor_vout() - target), 1000.0 * ripple,
           100.0 * worst_share);
  $display("  VREF_NOW %0d, TELEM_DUTY %0d (%0.4f)", vref_now, duty, duty / 65536.0);
  tb_check(error > -0.003 && error < 0.003, "regulation error beyond 3 mV");
  tb_check(ripple < 0.01 * target, "ripple beyond 1% p-p");
  tb_expect_no_fault("steady state");
endtask
