// Sine tones forced onto the output voltage port with the power stage run by
// the bench's own modulator, so the compensator sees an open loop. The
// compensator checker writes every update it has matched for the
// frequency-response script.

localparam real SampleRateHz = 1.0e9 / (ClockPs / 1000.0) / 8.0;
localparam int FreqVref = 2000;    // 1.000 V
localparam int FreqSettle = 256;   // samples before a tone is recorded
localparam int FreqRate = 2;

vcode_t mdl_freq_code = vcode_t'(FreqVref);

task automatic test_comp_freq_drive();
  // Type-III set for the default plant at a 10.4 MHz control rate
  int coef[7] = '{1652, -1587, -1651, 1588, -2067678, 1207108, -188006};
  real tone_hz[8] = '{10e3, 20e3, 50e3, 100e3, 200e3, 500e3, 1e6, 2e6};
  real tone_amp[8] = '{48.0, 88.0, 100.0, 78.0, 43.0, 23.0, 19.0, 24.0};
  string path;
  int file;
  int rows;
  tb_op_t op;
  longint pgood_clocks;
  bit ok;

  tb_watchdog(2_000_000);
  if (!$value$plusargs("FREQ_OUT=%s", path)) path = "comp_freq_trace.txt";
  op = tb_op_default();
  op.load_share = 0.0;
  tb_plant_setup(op);
  bench_pwm_on = 1'b1;
  force vout_code = mdl_freq_code;

  ag_plant(op.l_nh, op.c_uf, op.esr_uohm, op.vin_mv);
  ag_reg_write(ag_reg("DPWM_PERIOD"), tb_period_ticks(op.fsw_khz));
  ag_reg_write(ag_reg("SEQ_SS_SLEW"), 30_000);
  ag_reg_write(ag_reg("VREF_TARGET"), FreqVref / 2);
  for (int i = 0; i < 7; i++)
    ag_reg_write(ag_reg("COEF0_B0") + 4 * i, coef[i] & 32'h00ff_ffff);
  ag_reg_write(ag_reg("COMP_CFG"), FreqRate);
  ag_reg_write(ag_reg("SENSE_STUCK"), 2048 << 16);  // the held level is no stuck converter
  ag_reg_write(ag_reg("SENSE_HAMPEL_V"), (8 << 16) | (255 << 8) | 255);
  ag_commit();
  ag_enable(1'b1);
  tb_wait_pgood(200_000, pgood_clocks, ok);
  if (!ok) begin
    tb_fail("no power good with the output held at the target");
    release vout_code;
    return;
  end
  tb_check(u_dut.vref == vcode_t'(FreqVref), $sformatf("reference %0d at power good", u_dut.vref));
  tb_wait_us(10.0);

  file = $fopen(path, "w");
  if (file == 0) begin
    tb_fail($sformatf("cannot write %s", path));
    release vout_code;
    return;
  end
  $fdisplay(file, "rate %0d", FreqRate);
  $fdisplay(file, "coef %0d %0d %0d %0d %0d %0d %0d", coef[0], coef[1], coef[2],
            coef[3], coef[4], coef[5], coef[6]);
  u_dut.u_comp_check.trace_file = file;
  rows = int'(u_dut.u_comp_check.compared);

  for (int tone = 0; tone < 8; tone++) begin
    real omega;
    int per_cycle;
    int samples;
    omega = 2.0 * 3.14159265358979 * tone_hz[tone] / SampleRateHz;
    per_cycle = $rtoi(SampleRateHz / tone_hz[tone] + 0.5);
    samples = per_cycle * ((2000 + per_cycle - 1) / per_cycle);
    if (samples < 2 * per_cycle) samples = 2 * per_cycle;
    $fdisplay(file, "tone %0d %0.12f %0.3f", tone, omega, tone_amp[tone]);
    for (int n = 0; n < samples + FreqSettle; n++) begin
      if (n == FreqSettle) u_dut.u_comp_check.trace_tag = tone;
      @(posedge clk iff vout_stb === 1'b1);
      mdl_freq_code <= vcode_t'(FreqVref - $rtoi($floor(tone_amp[tone] * $cos(omega * (n + 1)) + 0.5)));
    end
    u_dut.u_comp_check.trace_tag = -1;
  end

  rows = int'(u_dut.u_comp_check.compared) - rows;
  u_dut.u_comp_check.trace_file = 0;
  $fclose(file);
  release vout_code;
  $display("comp freq: %0d updates checked while the tones ran, trace in %s", rows, path);
  tb_check(rows > 4000, "too few updates");
  tb_check(mdl_comp_mismatches() == 0, "compensator checker mismatches");
  ag_enable(1'b0);
  bench_pwm_on = 1'b0;
endtask
