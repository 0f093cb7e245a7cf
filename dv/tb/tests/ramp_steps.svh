// Soft-start and ramp lengths in clocks against the reference arithmetic.

longint mdl_go_cycle = -1;
longint mdl_go_fine = 0;  // fine reference in the go cycle, where a ramp starts
longint mdl_go_next = 0;  // and in the cycle after it
bit     mdl_go_q = 1'b0;
int     mdl_go_count = 0;
longint mdl_ramp_done_cycle = -1;
longint mdl_launch_cycle = -1;
longint mdl_pgood_cycle = -1;
bit     mdl_pgood_q = 1'b0;
int     mdl_soft_target = -1;
longint mdl_soft_end_cycle = -1;  // reference first at the soft-start target

always @(posedge clk) begin
  if (mdl_go_q) mdl_go_next = longint'(u_dut.vref_fine);
  mdl_go_q = u_dut.vref_go === 1'b1 && u_dut.pgood === 1'b1;
  if (u_dut.vref_go === 1'b1 && u_dut.pgood === 1'b1) begin
    mdl_go_cycle = mdl_cycle;
    mdl_go_fine = longint'(u_dut.vref_fine);
    mdl_go_count++;
  end
  if (u_dut.ramp_done === 1'b1) mdl_ramp_done_cycle = mdl_cycle;
  if (u_dut.seq_preset === 1'b1) begin
    mdl_launch_cycle = mdl_cycle;
    mdl_soft_end_cycle = -1;
  end
  if (mdl_launch_cycle >= 0 && mdl_soft_end_cycle < 0 && mdl_soft_target >= 0 &&
      int'(u_dut.vref) == mdl_soft_target)
    mdl_soft_end_cycle = mdl_cycle;
  if (u_dut.pgood === 1'b1 && !mdl_pgood_q) mdl_pgood_cycle = mdl_cycle;
  mdl_pgood_q = u_dut.pgood === 1'b1;
end

// POWER GOOD AFTER THE RAMP
// The sequencer averages valid voltage beats in groups of 16 from the clock
// after the reference reaches the target. The bench sees the converter codes
// and not the beats, so the beat of a strobe is taken to arrive a fixed
// latency after it. Power good must rise exactly where the rule puts it for
// one latency up to four strobe spacings. Every beat counts as valid, as the
// converter runs without noise or faults here.
function automatic int ramp_pgood_latency(input longint end_cycle, input longint pgood_cycle,
                                          input int target);
  int window;
  longint first;
  window = (target >> 5) + 8;
  first = vlog_count > VlogDepth ? vlog_count - VlogDepth : 0;
  for (int latency = 0; latency <= 4 * NominalSpacing; latency++) begin
    longint sum;
    int count;
    longint raised;
    sum = 0;
    count = 0;
    raised = -1;
    for (longint i = first; i < vlog_count && raised < 0; i++) begin
      longint beat;
      int average;
      beat = vlog_clock[i % VlogDepth] + latency;
      if (beat <= end_cycle) continue;
      sum += vlog_code[i % VlogDepth];
      count++;
      if (count < 16) continue;
      average = int'(sum / 16);
      if ((average > target ? average - target : target - average) <= window) raised = beat + 1;
      sum = 0;
      count = 0;
    end
    if (raised == pgood_cycle) return latency;
  end
  return -1;
endfunction

task automatic test_ramp_steps();
  localparam int SoftSlew = 30_000;
  tb_op_t op;
  int launch_vref;
  int pgood_latency;
  longint rig_offset;
  int steps;
  int targets[4] = '{1040, 980, 980, 1000};
  int slews[4] = '{10_000, 4_321, 65_535, 7};

  tb_watchdog(900_000);
  op = tb_op_default();
  op.load_share = 0.3;
  tb_plant_setup(op);
  tb_plant_prebias(0.3);
  tb_vadc_config(0.0, 0.0, 0, 0.0, 0.0);
  tb_program(op, SoftSlew);
  mdl_soft_target = 2 * op.vout_mv;
  ag_enable(1'b1);
  @(posedge clk iff u_dut.seq_preset === 1'b1);
  @(posedge clk);
  launch_vref = int'(u_dut.vref);
  @(posedge clk iff u_dut.pgood === 1'b1);
  @(posedge clk);

  // soft start: the preset is seen in B + 3 and the target in B + 3 + N
  steps = model_dpi_ramp_steps(launch_vref, 2 * op.vout_mv, SoftSlew);
  $display("soft start from code %0d: target %0d and power good %0d cycles after the launch, %0d steps expected",
           launch_vref, mdl_soft_end_cycle - mdl_launch_cycle, mdl_pgood_cycle - mdl_launch_cycle,
           steps);
  tb_check(mdl_soft_end_cycle >= 0 && mdl_soft_end_cycle - mdl_launch_cycle == steps,
           "soft-start length");
  tb_check(mdl_pgood_cycle > mdl_soft_end_cycle, "power good before the end of the soft start");

  // power good: the first group of 16 inside the window
  // the strobe log counts the rig's clocks, which start before the model's
  rig_offset = tb_clock() - mdl_cycle;
  pgood_latency = ramp_pgood_latency(mdl_soft_end_cycle + rig_offset, mdl_pgood_cycle + rig_offset,
                                     2 * op.vout_mv);
  $display("power good matches the averaging rule with a beat latency of %0d clocks",
           pgood_latency);
  tb_check(pgood_latency >= 0, "power good does not follow the averaging rule");
  tb_load(tb_op_load(op), 1000.0);
  mdl_busy_wait(mdl_us(10.0));

  // ramps: done in clock go + N + 1, the last one so slow that it is retargeted
  for (int i = 0; i < 4; i++) begin
    int from;
    int gos;
    from = int'(u_dut.vref);
    ag_reg_write(ag_reg("VREF_SLEW"), slews[i]);
    ag_reg_write(ag_reg("VREF_TARGET"), targets[i]);
    steps = model_dpi_ramp_steps(from, 2 * targets[i], slews[i]);
    if (i == 3) begin
      mdl_busy_wait(2000);
      tb_check(u_dut.ramp_busy === 1'b1, "slow ramp not running");
      gos = mdl_go_count;
      ag_reg_write(ag_reg("VREF_SLEW"), 20_000);
      ag_reg_write(ag_reg("VREF_TARGET"), 1000);
      while (mdl_go_count == gos) @(negedge clk);
      from = int'(mdl_go_fine >> VrefFracW);
      steps = model_dpi_ramp_steps_fine(mdl_go_fine, 2000, 20_000);
    end
    mdl_ramp_done_cycle = -1;
    while (mdl_ramp_done_cycle < 0 && mdl_cycle - mdl_go_cycle < 200_000) @(posedge clk);
    @(posedge clk);
    $display("ramp from code %0d to %0d mV at %0d uV/us: done %0d cycles after go, %0d steps",
             from, targets[i], i == 3 ? 20_000 : slews[i], mdl_ramp_done_cycle - mdl_go_cycle,
             steps);
    tb_check(mdl_go_next == mdl_go_fine, "reference moved in the go cycle");
    tb_check(mdl_ramp_done_cycle - mdl_go_cycle == steps + 1, $sformatf("ramp %0d length", i));
    tb_check(int'(u_dut.vref) == 2 * (i == 3 ? 1000 : targets[i]), "reference off target");
    mdl_busy_wait(mdl_us(5.0));
  end
  tb_expect_no_fault("ramps");
endtask
