// DEAD TIME AND CURRENT SHARING
// Equal phases in LINEAR with a dead time or an operating point at which the
// valleys of the phase currents lie near zero. The dead-time compensation may
// not push the phases apart. They must start to power good without a fault
// and share the load as current_balance requires: every phase within 1.5 A of
// the mean over 50 us, three windows in a row.
localparam real DtBalanceAmps = 1.5;
localparam real DtWindowUs = 50.0;
localparam int DtWindowsMax = 10;
localparam real DtLoadAmps = 20.0;

typedef struct {
  int  phases;
  int  period;
  int  vin_mv;
  int  vout_mv;
  int  dead;  // DPWM_DEAD
  int  ss_slew;
  bit  coef_from_file;  // else the reset coefficients
} dt_point_t;

task automatic dt_start(input dt_point_t point, output bit ok);
  tb_op_t op;
  longint pgood_clocks;
  longint ramp_clocks;
  op = tb_op(point.phases, 1000, point.vin_mv, point.vout_mv, 0.0);
  tb_plant_setup(op);
  ag_plant(op.l_nh, op.c_uf, op.esr_uohm, op.vin_mv);
  ag_reg_write(ag_reg("PHASES"), 32'h100 | point.phases);
  ag_mode(LINEAR);
  ag_reg_write(ag_reg("DPWM_PERIOD"), point.period);
  ag_reg_write(ag_reg("DPWM_DEAD"), point.dead);
  if (point.coef_from_file) tb_coef_program(op, 0);
  ag_reg_write(ag_reg("PROT_OVUV"), (tb_code_of(op.vout_mv * 0.8) << 16) |
                                    tb_code_of(op.vout_mv * 1.2));
  ag_reg_write(ag_reg("SEQ_SS_SLEW"), point.ss_slew);
  ag_reg_write(ag_reg("VREF_TARGET"), op.vout_mv);
  ag_commit();
  ramp_clocks = longint'(op.vout_mv) * 1000 * longint'(ClockMhz) / point.ss_slew;
  tb_stats_clear();
  ag_enable(1'b1);
  tb_wait_pgood(2 * ramp_clocks + 20_000, pgood_clocks, ok);
  $display("dead time 0x%04h, %0d phases, period %0d, %0.1f V to %0.3f V: power good %0d after %0d clocks, phases %0.1f to %0.1f A in the start",
           point.dead, point.phases, point.period, op.vin_mv / 1000.0, op.vout_mv / 1000.0, ok,
           pgood_clocks, dt_lowest(point.phases), dt_highest(point.phases));
endtask

function automatic real dt_lowest(input int phases);
  real value;
  value = 1e9;
  for (int k = 0; k < phases; k++) if (tb_stats_imin(k) < value) value = tb_stats_imin(k);
  return value;
endfunction

function automatic real dt_highest(input int phases);
  real value;
  value = -1e9;
  for (int k = 0; k < phases; k++) if (tb_stats_imax(k) > value) value = tb_stats_imax(k);
  return value;
endfunction

task automatic test_dead_time_balance(input dt_point_t point, input string name);
  tb_window_t window;
  int unsigned faults;
  int unsigned first;
  int windows_inside;
  real spread;
  bit ok;
  tb_watchdog(1_200_000);
  dt_start(point, ok);
  ag_reg_read(ag_reg("FAULT_STATUS"), faults);
  ag_reg_read(ag_reg("FAULT_FIRST"), first);
  tb_check(ok, $sformatf("%s: no power good, FAULT_STATUS 0x%08h FAULT_FIRST 0x%08h", name, faults,
                         first));
  if (!ok) return;
  tb_load(DtLoadAmps, 1000.0);
  tb_wait_us(20.0);

  windows_inside = 0;
  spread = 0.0;
  for (int w = 0; w < DtWindowsMax && windows_inside < 3; w++) begin
    real mean;
    string text;
    tb_measure(DtWindowUs, window);
    mean = 0.0;
    for (int k = 0; k < point.phases; k++) mean += window.imean[k] / point.phases;
    spread = 0.0;
    text = "";
    for (int k = 0; k < point.phases; k++) begin
      real offset;
      offset = window.imean[k] - mean;
      if (offset < 0.0) offset = -offset;
      if (offset > spread) spread = offset;
      text = {text, $sformatf(" %0.2f", window.imean[k])};
    end
    $display("%s: window %0d: spread %0.2f A from the mean %0.2f A, phases%s A", name, w, spread,
             mean, text);
    if (spread < DtBalanceAmps) windows_inside++;
    else windows_inside = 0;
  end
  tb_check(windows_inside >= 3, $sformatf("%s: phases %0.2f A from their mean at the end, bound %0.2f A",
                                  name, spread, DtBalanceAmps));
  tb_expect_no_fault(name);
endtask

function automatic dt_point_t dt_wide_dead();
  dt_point_t point;
  point.phases = 8;
  point.period = tb_period_ticks(1000);
  point.vin_mv = 12000;
  point.vout_mv = 1000;
  point.dead = 32'h0c0c;
  point.ss_slew = 10_000;
  point.coef_from_file = 1'b0;
  return point;
endfunction

function automatic dt_point_t dt_low_vout();
  dt_point_t point;
  point.phases = 7;
  point.period = 167;
  point.vin_mv = 11000;
  point.vout_mv = 600;
  point.dead = 32'h0404;
  point.ss_slew = 10_000;
  point.coef_from_file = 1'b0;
  return point;
endfunction
