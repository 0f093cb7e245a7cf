// INPUT VOLTAGE STROBES
// The rig drops no input voltage strobe of its own, so these tests hold the
// strobe low at the block's port. Strobes are numbered as the pin watch
// numbers its cycles.
localparam int C2VinTimeout = 512;  // SENSE_TIMEOUT input voltage after reset
localparam int C2VinPersist = 16;  // SENSE_PERSIST input voltage after reset
localparam int C2VinSpacing = 64;
localparam int C2ChannelVin = 9;

longint c2_vin_strobe = -1;

always @(posedge clk) if (rst_n === 1'b1 && vin_stb === 1'b1) c2_vin_strobe = tb_clock() - 1;

// Holds the strobe low from just after one strobe for the given clocks.
task automatic c2_vin_gap(input int clocks);
  @(posedge clk iff vin_stb === 1'b1);
  @(negedge clk);
  force vin_stb = 1'b0;
  tb_wait_clocks(clocks);
  @(negedge clk);
  release vin_stb;
endtask

task automatic c2_expect_no_fault(input string where);
  int unsigned status;
  int unsigned faults;
  ag_reg_read(ag_reg("STATUS"), status);
  ag_reg_read(ag_reg("FAULT_STATUS"), faults);
  $display("%s: STATUS 0x%08h, FAULT_STATUS 0x%08h", where, status, faults);
  tb_check(faults[4:0] == 0 && !status[StatusKill],
           $sformatf("%s: fault raised, FAULT_STATUS 0x%08h", where, faults));
  tb_check(status[StatusPgood], $sformatf("%s: power good lost", where));
endtask

// Gaps of two strobes, of a few timeouts twice with valid samples between,
// and then no strobe at all: no fault until the persistence count of
// timeouts in a row, then a sensor kill on channel 9 within its bound.
task automatic test_cover2_vin_missing();
  localparam int ShortTimeouts = C2VinPersist - 6;  // two runs add up past the persistence
  tb_op_t op;
  int unsigned telemetry;
  longint last;
  longint pgood_clocks;
  tb_watchdog(400_000);
  op = tb_op_default();
  op.load_share = 0.3;
  watch_period = tb_period_ticks(op.fsw_khz);
  tb_start(op, tb_soft_slew(op), pgood_clocks);
  tb_wait_us(20.0);

  // two strobes missing, well inside the timeout
  c2_vin_gap(2 * C2VinSpacing + C2VinSpacing / 2);
  tb_wait_clocks(4 * C2VinSpacing);
  c2_expect_no_fault("cover2_vin_missing, two strobes");
  ag_reg_read(ag_reg("TELEM_V"), telemetry);
  tb_check(telemetry[27:16] > 2980 && telemetry[27:16] < 3020,
           $sformatf("TELEM_V Vin code %0d at 12 V", telemetry[27:16]));

  // fewer timeouts than the persistence, twice, with valid samples between
  // that set the suspect count back to zero
  for (int i = 0; i < 2; i++) begin
    c2_vin_gap(ShortTimeouts * C2VinTimeout + C2VinTimeout / 2);
    tb_wait_clocks(4 * C2VinSpacing);
    c2_expect_no_fault($sformatf("cover2_vin_missing, %0d timeouts, gap %0d", ShortTimeouts, i));
  end

  // no strobe from here on
  @(posedge clk iff vin_stb === 1'b1);
  @(negedge clk);
  force vin_stb = 1'b0;
  last = c2_vin_strobe;
  watch_arm(KillSensor, FaultClassSensor, last + C2VinPersist * C2VinTimeout + 3,
            "missing Vin strobes");
  watch_check_kill("missing Vin", NumPhases);
  sensor_expect_first(C2ChannelVin);
  watch_disarm();
  release vin_stb;
  tb_load_resistor(1.0 / tb_op_load(op));
  tb_load(0.0, 0.0);
endtask

// STUCK PHASE CURRENT
// Phase 2 repeats one code, away from the range ends. While the block is
// disabled the phases do not switch, so no sample counts as stuck and no
// fault may come. Once the block switches, with SENSE_STUCK current at 8,
// the run of equal codes must end in a sensor fault on channel 2 within the
// stuck count, the persistence and a few samples of the phase.
task automatic test_cover2_current_stuck();
  localparam int Phase = 2;
  localparam int StuckSamples = 8;
  localparam int PhaseSpacingMax = 10;
  tb_op_t op;
  int unsigned faults;
  int unsigned first;
  longint enabled_at;
  longint first_on;
  longint all_off;
  tb_watchdog(400_000);
  op = tb_op_default();
  op.load_share = 0.0;

  tb_plant_setup(op);
  tb_program(op, tb_soft_slew(op));
  ag_reg_write(ag_reg("SENSE_STUCK"), (StuckSamples << 16) | 2048);
  ag_commit();
  tb_iadc_stuck(Phase, 1_000_000);
  tb_wait_clocks(40 * PhaseSpacingMax);
  ag_reg_read(ag_reg("FAULT_STATUS"), faults);
  tb_check(faults == 0, $sformatf("FAULT_STATUS 0x%08h with the block disabled", faults));

  ag_enable(1'b1);
  enabled_at = tb_clock();
  first_on = -1;
  all_off = -1;
  while (tb_clock() - enabled_at < 20_000 && all_off < 0) begin
    @(posedge clk);
    if (first_on < 0 && (pwmh[Phase] || pwml[Phase])) first_on = tb_clock() - 1;
    if (first_on >= 0 && (pwmh | pwml) == '0 && tb_clock() - 1 - first_on > 40) begin
      ag_reg_read(ag_reg("FAULT_STATUS"), faults);
      if (faults[FaultClassSensor]) all_off = tb_clock() - 1;
    end
  end
  ag_reg_read(ag_reg("FAULT_STATUS"), faults);
  ag_reg_read(ag_reg("FAULT_FIRST"), first);
  $display("cover2_current_stuck: phase %0d first switched %0d clocks after the enable, all gates off %0d clocks after that, FAULT_STATUS 0x%08h, FAULT_FIRST 0x%08h",
           Phase, first_on - enabled_at, all_off < 0 ? -1 : all_off - first_on, faults, first);
  tb_check(first_on >= 0, "the stuck phase never switched");
  tb_check(all_off >= 0 && all_off - first_on <= (StuckSamples + 16 + 3) * PhaseSpacingMax + 20,
           $sformatf("no sensor kill within %0d clocks of the first switching",
                     (StuckSamples + 16 + 3) * PhaseSpacingMax + 20));
  tb_check(first[0] && first[6:4] == 3'(FaultClassSensor) && first[11:8] == 4'(Phase),
           $sformatf("FAULT_FIRST 0x%08h, expected a sensor fault on channel %0d", first, Phase));
  tb_iadc_stuck(Phase, 0);
endtask
