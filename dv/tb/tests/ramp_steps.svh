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

always @(posedge clk) begin
  if (mdl_go_q) mdl_go_next = longint'(u_dut.vref_fine);
  mdl_go_q = u_dut.vref_go === 1'b1 && u_dut.pgood === 1'b1;
  if (u_dut.vref_go === 1'b1 && u_dut.pgood === 1'b1) begin
    mdl_go_cycle = mdl_cycle;
    mdl_go_fine = longint'(u_dut.vref_fine);
    mdl_go_count++;
  end
  if (u_dut.ramp_done === 1'b1) mdl_ramp_done_cycle = mdl_cycle;
  if (u_dut.seq_preset === 1'b1) mdl_launch_cycle = mdl_cycle;
  if (u_dut.pgood === 1'b1 && !mdl_pgood_q) mdl_pgood_cycle = mdl_cycle;
  mdl_pgood_q = u_dut.pgood === 1'b1;
end

task automatic test_ramp_steps();
  localparam int SoftSlew = 30_000;
  tb_op_t op;
  longint pgood_clocks;
  int launch_vref;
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
  ag_enable(1'b1);
  @(posedge clk iff u_dut.seq_preset === 1'b1);
  @(posedge clk);
  launch_vref = int'(u_dut.vref);
  @(posedge clk iff u_dut.pgood === 1'b1);
  @(posedge clk);

  // soft start: the preset is seen in B + 3 and power good in B + 3 + N
  steps = model_dpi_ramp_steps(launch_vref, 2 * op.vout_mv, SoftSlew);
  $display("soft start from code %0d: power good %0d cycles after the launch, %0d steps expected",
           launch_vref, mdl_pgood_cycle - mdl_launch_cycle, steps);
  tb_check(mdl_pgood_cycle - mdl_launch_cycle == steps, "soft-start length");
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
