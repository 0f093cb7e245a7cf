// A driver fault on a running regulator: all gates off within the driver
// class's bound, the fault recorded, and a hiccup restart back to power good.
task automatic test_driver_fault_kill();
  localparam int HiccupUnits = 4;  // 4096 clocks
  tb_op_t op;
  longint pgood_clocks;
  longint latency;
  int unsigned faults;
  int unsigned first;
  bit ok;

  tb_watchdog(300_000);
  op = tb_op_default();
  tb_plant_setup(op);
  ag_reg_write(ag_reg("PROT_HICCUP"), HiccupUnits);
  tb_start(op, 20_000, pgood_clocks);
  tb_wait_us(10.0);

  ag_driver_fault(2, 1'b1);
  tb_wait_us(1.0);
  latency = kill_seen_off < 0 ? -1 : kill_seen_off - kill_clock0;
  ag_driver_fault(2, 1'b0);
  ag_reg_read(ag_reg("FAULT_STATUS"), faults);
  ag_reg_read(ag_reg("FAULT_FIRST"), first);
  $display("driver fault: all gates off after %0d clocks (bound %0d), FAULT_STATUS 0x%08h, FAULT_FIRST 0x%08h",
           latency, tb_kill_bound(KillDriver), faults, first);
  tb_check(latency >= 0, "gates never all off");
  tb_check(faults[4] && faults[18], "driver class or phase 2 missing in FAULT_STATUS");
  tb_check(first[0] && first[6:4] == 3'd4 && first[11:8] == 4'd2, "FAULT_FIRST is not driver phase 2");
  tb_kill_disarm();

  // hiccup and a new soft start
  tb_wait_pgood(longint'(HiccupUnits) * 1024 + 100_000, pgood_clocks, ok);
  tb_check(ok, "no power good after the hiccup");
  $display("power good again %0.1f us after the fault was dropped", pgood_clocks / ClockMhz);
endtask
