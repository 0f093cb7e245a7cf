// Phases with unequal inductance and winding resistance must share the load.
// The balance loop runs with integrator shift 4 and settles within about a
// millisecond.
task automatic test_current_balance();
  localparam real BalanceAmps = 1.5;  // per phase, from the mean
  localparam real WindowUs = 50.0;
  localparam int WindowsMax = 40;
  int BalanceShift;
  tb_op_t op;
  tb_window_t window;
  longint pgood_clocks;
  real settle_us;
  real spread;
  real first_spread;
  int windows_inside;
  bit ok;

  tb_watchdog(1_000_000);
  if (!$value$plusargs("BAL_SHIFT=%d", BalanceShift)) BalanceShift = 4;
  op = tb_op_default();
  op.load_share = 0.6;
  tb_plant_setup(op);
  if (!$test$plusargs("BAL_EQUAL"))
    for (int k = 0; k < NumPhases; k++)
      tb_plant_phase(k, 108.0 + 3.0 * k, 0.2 + 0.05 * ((3 * k) % NumPhases));
  tb_program(op, 20_000);
  ag_reg_write(ag_reg("PM_BALANCE"), (32'h200 << 16) | BalanceShift);
  ag_commit();
  ag_enable(1'b1);
  tb_wait_pgood(200_000, pgood_clocks, ok);
  tb_check(ok, "no power good");
  tb_load(tb_op_load(op), 1000.0);

  // spread per window until it stays windows_inside the bound for three windows
  settle_us = -1.0;
  windows_inside = 0;
  for (int w = 0; w < WindowsMax && windows_inside < 3; w++) begin
    real mean;
    tb_measure(WindowUs, window);
    mean = 0.0;
    for (int k = 0; k < NumPhases; k++) mean += window.imean[k] / NumPhases;
    spread = 0.0;
    for (int k = 0; k < NumPhases; k++) begin
      real offset;
      offset = window.imean[k] - mean;
      if (offset < 0) offset = -offset;
      if (offset > spread) spread = offset;
    end
    if (w == 0) first_spread = spread;
    $display("  %4.0f us: spread %0.2f A, phase 0 %0.2f A, phase 3 %0.2f A", (w + 1) * WindowUs, spread,
             window.imean[0], window.imean[3]);
    if (spread < BalanceAmps) begin
      if (windows_inside == 0) settle_us = (w + 1) * WindowUs;
      windows_inside++;
    end else begin
      windows_inside = 0;
    end
  end
  $display("current balance: spread %0.2f A in the first %0.0f us, %0.2f A at the end, inside %0.1f A after %0.0f us",
           first_spread, WindowUs, spread, BalanceAmps, settle_us);
  for (int k = 0; k < NumPhases; k++) $display("  phase %0d: %0.2f A", k, window.imean[k]);
  tb_check(windows_inside >= 3, "phase currents never balanced");
  tb_expect_no_fault("current balance");
endtask
