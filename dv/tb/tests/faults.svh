// Every fault class raised in a running regulator with bus traffic, each kill
// measured against its bound in clocks, and the hiccup, latch and clear rules.

localparam int FaultClassOc = 0;
localparam int FaultClassOv = 1;
localparam int FaultClassUv = 2;
localparam int FaultClassSensor = 3;
localparam int FaultClassDriver = 4;
localparam int ChannelVout = 8;
localparam int FrontEndDelay = 2;

// OC bound from the second over-limit sample of the escalating cycle, which is
// two cycles before the front end's over pulse.
task automatic mdl_check_oc_kill(input string cls);
  longint clock0;
  if (mdl_kill_over < 0) begin
    tb_fail($sformatf("%s: kill with no over pulse before it", cls));
    return;
  end
  clock0 = mdl_kill_over - FrontEndDelay;
  mdl_check_kill(cls, FaultClassOc, clock0);
endtask

task automatic test_fault_oc();
  tb_op_t op;
  int unsigned faults;
  longint start;

  tb_watchdog(800_000);
  op = tb_op_default();
  op.load_share = 0.4;
  mdl_start(op);
  mdl_prot_ovuv(2400, 1000);  // UV far away, so the current limit acts first
  mdl_busy_wait(mdl_us(10.0));

  // 380 A against a limit of 45 A a phase
  start = mdl_cycle;
  for (int k = 0; k < NumPhases; k++) mdl_oc_events[k] = 0;
  tb_load(380.0, 2000.0);
  mdl_busy_wait(mdl_us(200.0), 1'b1);
  if (mdl_kill_rise < start) begin
    tb_fail($sformatf("no kill with 380 A of load (phase 0 at %0.1f A)", tb_iph(0)));
    return;
  end
  mdl_check_oc_kill("OC");
  tb_load(0.0, 100.0);
  ag_reg_read(ag_reg("FAULT_STATUS"), faults);
  $display("OC: FAULT_STATUS 0x%08h, %0d over pulses", faults, mdl_over_count);
  tb_check(faults[FaultClassOc], "OC sticky bit not set");
  tb_check(faults[15:8] != 0, "no OC phase recorded");
  for (int k = 0; k < NumPhases; k++) begin
    if (faults[8 + k])
      tb_check(mdl_oc_events[k] >= 8, $sformatf("phase %0d escalated after %0d cuts", k,
                                                mdl_oc_events[k]));
  end
  ag_reg_read(ag_reg("FAULT_FIRST"), faults);
  tb_check(faults[6:4] == 3'(FaultClassOc), $sformatf("first fault class %0d", faults[6:4]));
endtask

task automatic test_fault_ov();
  tb_op_t op;
  int unsigned faults;

  tb_watchdog(600_000);
  op = tb_op_default();
  mdl_start(op);
  mdl_prot_ovuv(2040, 1600);  // 1.020 V
  mdl_busy_wait(mdl_us(5.0));

  mdl_v_strobe = -1;
  mdl_v_level = 2040;
  mdl_v_watch = 1;
  ag_vref_ramp(1040, 10.0);
  mdl_busy_wait(mdl_us(20.0), 1'b1);
  mdl_v_watch = 0;
  if (mdl_v_strobe < 0) begin
    tb_fail("no valid sample above the OV code");
    return;
  end
  mdl_check_kill("OV", FaultClassOv, mdl_v_strobe);
  ag_reg_read(ag_reg("FAULT_STATUS"), faults);
  tb_check(faults[4:0] == 5'b00010, $sformatf("FAULT_STATUS 0x%08h after OV", faults));
  mdl_expect_first(FaultClassOv, ChannelVout);
endtask

task automatic test_fault_uv();
  tb_op_t op;
  int unsigned faults;

  tb_watchdog(600_000);
  op = tb_op_default();
  mdl_start(op);
  mdl_prot_ovuv(2400, 1960);  // 0.980 V
  mdl_busy_wait(mdl_us(5.0));
  tb_check(u_dut.pgood === 1'b1, "no power good before the UV case");

  mdl_v_strobe = -1;
  mdl_v_level = 1960;
  mdl_v_watch = -1;
  ag_vref_ramp(960, 10.0);
  mdl_busy_wait(mdl_us(20.0), 1'b1);
  mdl_v_watch = 0;
  if (mdl_v_strobe < 0) begin
    tb_fail("no valid sample below the UV code");
    return;
  end
  mdl_check_kill("UV", FaultClassUv, mdl_v_strobe);
  ag_reg_read(ag_reg("FAULT_STATUS"), faults);
  tb_check(faults[FaultClassUv] && !faults[FaultClassOv],
           $sformatf("FAULT_STATUS 0x%08h after UV", faults));
  mdl_expect_first(FaultClassUv, ChannelVout);
endtask

// A stuck voltage converter and a saturated current sensor at once. Nothing
// suspect may reach the compensator, which its checker sees bit by bit.
task automatic test_fault_sensor();
  tb_op_t op;
  int unsigned faults;
  int unsigned first;
  int updates_before;

  tb_watchdog(800_000);
  op = tb_op_default();
  op.load_share = 0.3;
  mdl_start(op);
  ag_reg_write(ag_reg("SENSE_STUCK"), (2048 << 16) | 64);  // voltage stuck after 64 samples
  ag_commit();
  mdl_busy_wait(mdl_us(5.0));

  mdl_sensor_rise = -1;
  updates_before = int'(u_dut.u_comp_check.compared);

  // the voltage check needs 64 equal samples and the current one 16 suspect
  // samples, so the saturation starts 48 samples later to make both due together
  tb_vadc_stuck(100_000);
  mdl_busy_wait(48 * 8);
  mdl_iadc_set(2, 1.0, 0.0, 0, 700);  // phase 2 reads the top code
  mdl_busy_wait(mdl_us(10.0), 1'b1);
  if (mdl_sensor_rise < 0) begin
    tb_fail("no sensor fault");
    return;
  end
  mdl_check_kill("sensor", FaultClassSensor, mdl_sensor_rise);
  ag_reg_read(ag_reg("FAULT_STATUS"), faults);
  ag_reg_read(ag_reg("FAULT_FIRST"), first);
  $display("sensor: FAULT_STATUS 0x%08h FAULT_FIRST 0x%08h, levels vout %0d phase 2 %0d, %0d compensator updates checked since the faults began",
           faults, first, u_dut.sensor_fault.vout, u_dut.sensor_fault.iph[2],
           int'(u_dut.u_comp_check.compared) - updates_before);
  tb_check(faults[FaultClassSensor], "sensor sticky bit not set");
  tb_check(first[6:4] == 3'(FaultClassSensor) &&
           (first[11:8] == 4'(ChannelVout) || first[11:8] == 4'd2),
           $sformatf("FAULT_FIRST 0x%08h, expected a sensor fault on Vout or phase 2", first));

  // the stuck check stops with the switching, the range check does not
  mdl_busy_wait(mdl_us(2.0));
  tb_check(u_dut.sensor_fault.iph[2] === 1'b1, "saturated phase 2 not flagged under the kill");
  tb_check(mdl_comp_mismatches() == 0, "compensator consumed a suspect sample");
  tb_vadc_stuck(0);
  mdl_iadc_set(2, 1.0, 0.0, 0, 0);
endtask

task automatic test_fault_driver();
  tb_op_t op;
  int unsigned faults;

  tb_watchdog(600_000);
  op = tb_op_default();
  mdl_start(op);
  mdl_busy_wait(mdl_us(3.0) + $urandom_range(400, 0));
  mdl_drv_rise = -1;
  tb_drv_fault(3, 1);
  mdl_busy_wait(mdl_us(2.0), 1'b1);
  if (mdl_drv_rise < 0) begin
    tb_fail("driver fault never reached the pin");
    return;
  end
  mdl_check_kill("driver", FaultClassDriver, mdl_drv_rise);
  ag_reg_read(ag_reg("FAULT_STATUS"), faults);
  tb_check(faults[FaultClassDriver] && faults[23:16] == 8'h08,
           $sformatf("FAULT_STATUS 0x%08h after a fault on phase 3", faults));
  mdl_expect_first(FaultClassDriver, 3);
  tb_drv_fault(3, 0);
endtask

// A driver fault that stays: three hiccups of exactly the programmed length,
// then a latch; the clear restarts through soft start.
task automatic test_hiccup_retry();
  localparam int HiccupUnits = 2;
  tb_op_t op;
  int unsigned faults;
  int unsigned status;
  longint rises[$];
  longint falls[$];
  longint start;
  bit kill_q;

  tb_watchdog(900_000);
  op = tb_op_default();
  mdl_start(op);
  mdl_resistive_load(op);
  ag_reg_write(ag_reg("PROT_HICCUP"), HiccupUnits);
  ag_reg_write(ag_reg("PROT_RESP"), 3 << 8);
  ag_commit();
  mdl_busy_wait(mdl_us(5.0));

  start = mdl_cycle;
  tb_drv_fault(5, 1);
  kill_q = 1'b0;
  while (mdl_cycle - start < 5 * HiccupUnits * 1024 + 2000) begin
    @(posedge clk);
    if (u_dut.kill === 1'b1 && !kill_q) rises.push_back(mdl_cycle);
    if (u_dut.kill !== 1'b1 && kill_q) falls.push_back(mdl_cycle);
    kill_q = u_dut.kill === 1'b1;
  end

  $display("hiccup: %0d kill rises, %0d falls", rises.size(), falls.size());
  tb_check(rises.size() == 4, $sformatf("%0d kills for 3 retries, expected 4", rises.size()));
  tb_check(falls.size() == 3, $sformatf("%0d restarts for 3 retries, expected 3", falls.size()));
  for (int i = 0; i < falls.size() && i < rises.size(); i++) begin
    $display("hiccup %0d: kill held %0d cycles", i, falls[i] - rises[i]);
    tb_check(falls[i] - rises[i] == HiccupUnits * 1024,
             $sformatf("hiccup %0d lasted %0d cycles", i, falls[i] - rises[i]));
  end
  ag_reg_read(ag_reg("FAULT_STATUS"), faults);
  tb_check(faults[24] && !faults[25] && faults[31:28] == 4'd3,
           $sformatf("FAULT_STATUS 0x%08h after the retries", faults));
  ag_reg_read(ag_reg("STATUS"), status);
  tb_check(status[StatusLatched] && status[StatusKill], "not latched after the retries");

  // clear with the fault gone
  tb_drv_fault(5, 0);
  mdl_busy_wait(100);
  ag_reg_write(ag_reg("FAULT_CLEAR"), 1);
  mdl_check_restart("after the latch");
endtask

// A current-source load would drive the output negative while the gates are
// off, so tests that restart carry the same current through a resistor.
task automatic mdl_resistive_load(input tb_op_t op);
  tb_load_resistor(op.vout_mv / 1000.0 / tb_op_load(op));
  tb_load(0.0, 1000.0);
  mdl_busy_wait(mdl_us(20.0));
endtask

task automatic mdl_check_restart(input string where);
  longint pgood_clocks;
  bit ok;
  int unsigned faults;
  int unsigned first;
  $display("%s: restart from %0.4f V at %0.1f A of load", where, tb_vout(), tb_iload());
  tb_stats_clear();
  repeat (4) @(posedge clk);
  tb_check(u_dut.kill !== 1'b1, $sformatf("%s: kill still high after FAULT_CLEAR", where));
  tb_wait_pgood(mdl_us(200.0), pgood_clocks, ok);
  tb_check(ok, $sformatf("%s: no power good after the clear", where));
  ag_reg_read(ag_reg("FAULT_STATUS"), faults);
  ag_reg_read(ag_reg("FAULT_FIRST"), first);
  tb_check(faults == 0, $sformatf("%s: FAULT_STATUS 0x%08h FAULT_FIRST 0x%08h after the clear, output peak %0.4f V",
                                  where, faults, first, tb_stats_vmax()));
endtask

task automatic test_latch_clear();
  tb_op_t op;
  int unsigned status;
  longint kill_at;

  tb_watchdog(900_000);
  op = tb_op_default();
  mdl_start(op);
  mdl_resistive_load(op);
  ag_reg_write(ag_reg("PROT_HICCUP"), 1);
  ag_reg_write(ag_reg("PROT_RESP"), (3 << 8) | (1 << FaultClassOv));
  mdl_prot_ovuv(2030, 1600);
  mdl_busy_wait(mdl_us(3.0));

  ag_vref_ramp(1030, 20.0);
  mdl_busy_wait(mdl_us(10.0), 1'b1);
  kill_at = mdl_kill_rise;
  tb_check(kill_at > 0, "no OV kill");

  // latched, so the kill outlives several hiccup lengths
  mdl_busy_wait(6 * 1024);
  ag_reg_read(ag_reg("STATUS"), status);
  tb_check(status[StatusKill] && status[StatusLatched],
           $sformatf("STATUS 0x%08h, OV did not latch", status));
  tb_check(mdl_kill_rise == kill_at && u_dut.kill === 1'b1, "latched kill dropped");

  // the clear brings the converter back up at the old reference
  ag_reg_write(ag_reg("PROT_OVUV"), (1600 << 16) | 2400);
  ag_reg_write(ag_reg("VREF_TARGET"), 1000);
  ag_commit();
  ag_reg_write(ag_reg("FAULT_CLEAR"), 1);
  mdl_check_restart("latch");
  ag_reg_read(ag_reg("STATUS"), status);
  tb_check(!status[StatusLatched], "LATCHED after the clear");
endtask

// A hard output short during soft start: the current sensor saturates and the
// gates go off within the OC escalation, with the phase current bounded.
task automatic test_short_soft_start();
  localparam real LimitAmps = (907 - 427) * 0.09375;
  localparam int Escalation = 8;
  tb_op_t op;
  int unsigned faults;
  int unsigned status;
  longint short_at;
  real peak;
  real bound;
  real slope;
  int period;

  tb_watchdog(600_000);
  op = tb_op_default();
  op.load_share = 0.0;
  tb_plant_setup(op);
  tb_vadc_config(0.0, 0.0, 0, 0.0, 0.0);
  tb_program(op, 2_000);
  ag_enable(1'b1);

  // short in the middle of the ramp
  do ag_reg_read(ag_reg("STATUS"), status); while (!status[3] && mdl_cycle < mdl_us(100.0));
  mdl_busy_wait(mdl_us(40.0));
  tb_stats_clear();
  mdl_first_over = -1;
  short_at = mdl_cycle;
  tb_load_resistor(0.00005);
  mdl_busy_wait(mdl_us(300.0), 1'b1);
  if (u_dut.kill !== 1'b1 || mdl_kill_rise < short_at) begin
    tb_fail($sformatf("no kill after the short, phase 0 at %0.1f A", tb_iph(0)));
    return;
  end
  mdl_busy_wait(2000);

  period = tb_period_ticks(op.fsw_khz);
  slope = op.vin_mv / 1000.0 / (op.l_nh * 1e-9) * 3e-9;  // A per tick with the output at 0 V
  bound = LimitAmps + (Escalation + 1) * slope * (mdl_min_on() + 2 * NominalSpacing + 4);
  peak = 0.0;
  for (int k = 0; k < NumPhases; k++) if (tb_stats_imax(k) > peak) peak = tb_stats_imax(k);
  ag_reg_read(ag_reg("FAULT_STATUS"), faults);
  $display("short: first over pulse %0d cycles after the short, kill %0d cycles after it, peak phase current %0.1f A (bound %0.1f A), FAULT_STATUS 0x%08h",
           mdl_first_over - short_at, mdl_kill_rise - mdl_first_over, peak, bound, faults);
  tb_check(mdl_first_over > 0, "no over pulse after the short");
  tb_check(mdl_kill_rise - mdl_first_over <= (Escalation + 1) * period + 3,
           "kill later than the OC escalation");
  tb_check(peak <= bound, $sformatf("peak phase current %0.1f A above %0.1f A", peak, bound));
  tb_check(faults[FaultClassOc] || faults[FaultClassSensor],
           $sformatf("short not seen as OC or sensor fault, FAULT_STATUS 0x%08h", faults));
  tb_check(mdl_last_any_on < mdl_kill_rise + 3 + mdl_min_on(), "gates on after the kill bound");
  tb_load_resistor(0.0);
endtask
