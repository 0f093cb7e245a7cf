// DUTY AFTER SATURATION
// Releases and a reference jump in LINEAR that take the duty to DUTY_MIN.
// The compensator checker judges every update through the clamp and the
// linear response after it, so the tests ask that it saw the window's
// updates, some of them clamped, without a mismatch.
localparam real CsAboveV = 0.005;  // output counted above the reference in the printout
localparam int CsFollowUs = 80;
localparam int CsMinUpdates = 400;  // about 830 at RATE 2 in the follow time alone
localparam int CsDutyMin = 0;  // COMP_DUTY_LIM.MIN reset value

// Releases are held to the peak and settling of load_step_linear and the jump
// to the 1% band of vref_ramp (Top-level verification, Tests).
localparam real CsPeakLimit = 0.1;
localparam real CsSettleLimitUs = 180.0;
localparam real CsWaitLimitUs = 200.0;
localparam real CsJumpSettleUs = 20.0;

typedef struct {
  int     reads;
  int     steady_duty;
  longint clamp_clock;  // first read at DUTY_MIN, -1 for none
  longint release_clock;  // first read above DUTY_MIN after it
  int     worst_duty;  // highest duty read after the release with the output above
  real    worst_vout;  // output at that read
  longint worst_clock;
  int     high_reads;  // reads above the steady duty with the output above
  int     lowest_duty;
  real    vmax;
  real    vmin;
} cs_follow_t;

typedef struct {
  int unsigned compared;
  int unsigned at_limit;
} cs_checked_t;

task automatic cs_steady_duty(output int duty);
  int unsigned address;
  int unsigned value;
  longint sum;
  address = ag_reg("TELEM_DUTY");
  sum = 0;
  for (int i = 0; i < 256; i++) begin
    ag_reg_read(address, value);
    sum += value & 32'hffff;
  end
  duty = int'(sum / 256);
endtask

function automatic cs_checked_t cs_checked_now();
  cs_checked_t now;
  now.compared = u_dut.u_comp_check.compared;
  now.at_limit = u_dut.u_comp_check.at_limit;
  return now;
endfunction

task automatic cs_ov_volts(output real volts);
  int unsigned value;
  ag_reg_read(ag_reg("PROT_OVUV"), value);
  volts = 0.0005 * (value & 32'hfff);
endtask

// Reads the duty from the disturbance on for the follow time. The disturbance
// starts at the clock passed in.
task automatic cs_follow(input real vref_v, input int steady_duty, input longint start,
                         output cs_follow_t result);
  int unsigned address;
  int unsigned value;
  address = ag_reg("TELEM_DUTY");
  result.reads = 0;
  result.steady_duty = steady_duty;
  result.clamp_clock = -1;
  result.release_clock = -1;
  result.worst_duty = -1;
  result.worst_vout = 0.0;
  result.worst_clock = -1;
  result.high_reads = 0;
  result.lowest_duty = 1 << 16;
  tb_stats_clear();
  while (tb_clock() - start < longint'(CsFollowUs * ClockMhz)) begin
    int duty;
    real vout;
    ag_reg_read(address, value);
    duty = int'(value & 32'hffff);
    vout = tb_vout();
    result.reads++;
    if (duty < result.lowest_duty) result.lowest_duty = duty;
    if ($test$plusargs("DUTY_TRACE") && tb_clock() - start < 3000)
      $display("duty %0d at %0d, output %0.2f mV", duty, tb_clock() - start, 1000.0 * vout);
    if (result.clamp_clock < 0) begin
      if (duty <= CsDutyMin) result.clamp_clock = tb_clock();
    end else begin
      if (result.release_clock < 0 && duty > CsDutyMin)
        result.release_clock = tb_clock();
      if (result.release_clock >= 0 && vout > vref_v + CsAboveV) begin
        if (duty > result.worst_duty) begin
          result.worst_duty = duty;
          result.worst_vout = vout;
          result.worst_clock = tb_clock();
        end
        if (duty > steady_duty) result.high_reads++;
      end
    end
  end
  result.vmax = tb_stats_vmax();
  result.vmin = tb_stats_vmin();
endtask

// Clamp, arithmetic and protection. The output peak is the plant's, and OV is
// the code in PROT_OVUV.
task automatic cs_judge(input cs_follow_t result, input cs_checked_t at_start, input real vref_v,
                        input longint start, input string where);
  int unsigned status;
  int unsigned faults;
  int unsigned compared;
  int unsigned clamped;
  real ov_v;

  compared = u_dut.u_comp_check.compared - at_start.compared;
  clamped = u_dut.u_comp_check.at_limit - at_start.at_limit;
  $display("%s: %0d duty reads, steady duty %0d, lowest %0d, DUTY_MIN from %0d to %0d clocks after the start, output %0.2f to %0.2f mV",
           where, result.reads, result.steady_duty, result.lowest_duty,
           result.clamp_clock < 0 ? -1 : result.clamp_clock - start,
           result.release_clock < 0 ? -1 : result.release_clock - start,
           1000.0 * result.vmin, 1000.0 * result.vmax);
  if (result.worst_clock >= 0)
    $display("%s: highest duty after DUTY_MIN with the output above the reference: %0d at %0d clocks, output %0.2f mV above, %0d reads above the steady duty",
             where, result.worst_duty, result.worst_clock - start,
             1000.0 * (result.worst_vout - vref_v), result.high_reads);
  $display("%s: %0d compensator updates checked from the start on, %0d of them at a duty limit",
           where, compared, clamped);
  tb_check(result.clamp_clock >= 0, $sformatf("%s: the duty never reached DUTY_MIN", where));
  tb_check(result.release_clock >= 0, $sformatf("%s: the duty never left DUTY_MIN", where));
  tb_check(mdl_comp_mismatches() == 0, $sformatf("%s: compensator checker mismatches", where));
  tb_check(compared >= CsMinUpdates,
           $sformatf("%s: %0d compensator updates checked against %0d", where, compared,
                     CsMinUpdates));
  tb_check(clamped > 0, $sformatf("%s: no checked update at a duty limit", where));

  cs_ov_volts(ov_v);
  ag_reg_read(ag_reg("STATUS"), status);
  ag_reg_read(ag_reg("FAULT_STATUS"), faults);
  tb_check(!faults[FaultClassOv] && !status[StatusKill],
           $sformatf("%s: OV or kill, STATUS 0x%08h FAULT_STATUS 0x%08h", where, status, faults));
  tb_check(result.vmax < ov_v, $sformatf("%s: output peak %0.2f mV reaches OV at %0.1f mV", where,
                                         1000.0 * result.vmax, 1000.0 * ov_v));
endtask

// CLAMP RELEASE
// LINEAR at a heavy load, released to 20 A within one clock.
task automatic test_linear_clamp_release(input real from_a, input string name);
  localparam real ToAmps = 20.0;
  tb_op_t op;
  longint pgood_clocks;
  longint start;
  int steady;
  cs_follow_t result;
  cs_checked_t at_start;
  real peak;
  real settle_us;
  bit killed;
  tb_watchdog(1_500_000);
  op = tb_op_default();
  op.load_share = from_a / (RatedPhaseAmps * op.phases);
  tb_start(op, tb_soft_slew(op), pgood_clocks);
  tb_wait_us(40.0);
  tb_expect_no_fault($sformatf("%s: at %0.0f A", name, from_a));
  cs_steady_duty(steady);

  @(posedge clk iff vout_stb === 1'b1);
  start = tb_clock();
  at_start = cs_checked_now();
  tb_track_start(1.0, 0.01);
  tb_load(ToAmps, 0.0);
  cs_follow(1.0, steady, start, result);
  tb_wait_step(CsWaitLimitUs - CsFollowUs);
  peak = tb_track_peak();
  settle_us = tb_track_settle() / ClockMhz;
  $display("%s: %0.0f A released to %0.0f A, peak %0.2f mV, settled to 1%% in %0.1f us", name,
           from_a, ToAmps, 1000.0 * peak, settle_us);
  cs_judge(result, at_start, 1.0, start, name);
  tb_check(peak < CsPeakLimit && peak > -CsPeakLimit,
           $sformatf("%s: peak deviation %0.2f mV beyond 100 mV", name, 1000.0 * peak));
  tb_check(settle_us < CsSettleLimitUs,
           $sformatf("%s: settled to 1%% in %0.1f us, not within 180 us", name, settle_us));
  tob_killed(1.0, name, killed);
  if (!killed) tob_expect_recovered(1.0, name);
endtask

// REFERENCE JUMP
// VREF_SLEW 0 moves the reference to the target in one step, here 40 mV down
// at 30 A.
task automatic test_linear_reference_jump();
  localparam int TargetMv = 960;
  localparam real TargetV = TargetMv / 1000.0;
  tb_op_t op;
  longint pgood_clocks;
  longint start;
  int steady;
  cs_follow_t result;
  cs_checked_t at_start;
  int unsigned vref_now;
  real peak;
  real settle_us;
  bit killed;
  tb_watchdog(1_500_000);
  op = tb_op_default();
  op.load_share = 30.0 / (RatedPhaseAmps * op.phases);
  tb_start(op, tb_soft_slew(op), pgood_clocks);
  tb_wait_us(40.0);
  tb_expect_no_fault("linear_reference_jump: at 30 A");
  cs_steady_duty(steady);

  ag_reg_write(ag_reg("VREF_SLEW"), 0);
  start = tb_clock();
  at_start = cs_checked_now();
  tb_track_start(TargetV, 0.01 * TargetV);
  ag_reg_write(ag_reg("VREF_TARGET"), TargetMv);
  cs_follow(TargetV, steady, start, result);
  tb_wait_step(CsWaitLimitUs - CsFollowUs);
  peak = tb_track_peak();
  settle_us = tb_track_settle() / ClockMhz;
  ag_reg_read(ag_reg("VREF_NOW"), vref_now);
  $display("linear_reference_jump: 1000 mV to %0d mV at 30 A, VREF_NOW %0d, output %0.2f to %0.2f mV, inside 1%% from %0.1f us",
           TargetMv, vref_now, 1000.0 * result.vmin, 1000.0 * result.vmax, settle_us);
  cs_judge(result, at_start, TargetV, start, "linear_reference_jump");
  tb_check(vref_now == TargetMv * 2, $sformatf("linear_reference_jump: VREF_NOW %0d", vref_now));
  tb_check(settle_us < CsJumpSettleUs,
           $sformatf("linear_reference_jump: output inside 1%% of %0d mV only from %0.1f us",
                     TargetMv, settle_us));
  tob_killed(TargetV, "linear_reference_jump", killed);
  if (!killed) tob_expect_recovered(TargetV, "linear_reference_jump");
endtask
