// Reference ramps down and up at programmed slews while loaded.
task automatic test_vref_ramp();
  tb_op_t op;
  longint pgood_clocks;
  int targets[2] = '{900, 1100};
  real slews[2] = '{2.0, 5.0};
  real level;

  tb_watchdog(400_000);
  op = tb_op_default();
  tb_start(op, 20_000, pgood_clocks);
  tb_wait_us(20.0);
  level = op.vout_mv / 1000.0;

  foreach (targets[i]) begin
    real target;
    real ramp_us;
    real worst;
    real elapsed_us;
    int unsigned status;
    int unsigned vref_now;
    longint start;
    bit busy;

    target = targets[i] / 1000.0;
    ramp_us = (target > level ? target - level : level - target) * 1000.0 / slews[i];
    ag_vref_ramp(targets[i], slews[i]);
    start = tb_clock();
    worst = 0.0;
    busy = 1;

    // follow the output against the ideal ramp, sampled every microsecond
    while (busy && tb_clock() - start < longint'((2.0 * ramp_us + 20.0) * ClockMhz)) begin
      real ideal;
      real error;
      tb_wait_us(1.0);
      elapsed_us = (tb_clock() - start) / ClockMhz;
      ideal = target > level ? level + slews[i] * 1e-3 * elapsed_us
                             : level - slews[i] * 1e-3 * elapsed_us;
      if ((target > level && ideal > target) || (target < level && ideal < target)) ideal = target;
      error = tb_vout() - ideal;
      if (error < 0) error = -error;
      if (error > worst) worst = error;
      tb_status(status);
      busy = status[4];
    end
    elapsed_us = (tb_clock() - start) / ClockMhz;
    ag_reg_read(ag_reg("VREF_NOW"), vref_now);
    $display("ramp to %0d mV at %0.1f mV/us: done after %0.1f us (ideal %0.1f), worst tracking %0.2f mV, VREF_NOW %0d",
             targets[i], slews[i], elapsed_us, ramp_us, 1000.0 * worst, vref_now);
    tb_check(!busy, "ramp never finished");
    tb_check(elapsed_us > 0.9 * ramp_us && elapsed_us < 1.1 * ramp_us + 2.0, "ramp time");
    tb_check(worst < 0.01, "tracking error beyond 10 mV");
    tb_check(vref_now == targets[i] * 2, "VREF_NOW off target");
    tb_wait_us(20.0);
    tb_check(tb_vout() > 0.99 * target && tb_vout() < 1.01 * target, "output off the new target");
    level = target;
  end
  tb_expect_no_fault("reference ramp");
endtask
