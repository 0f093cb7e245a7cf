// DUTY AFTER SATURATION
// The compensator duty is read through TELEM_DUTY as fast as the bus allows,
// next to the plant's output. Once the duty has sat at DUTY_MIN and left it,
// it may not rise above its steady value while the output is still above the
// reference (Compensator arithmetic, anti-windup). The output counts as above
// the reference from 5 mV on, which keeps the converter's noise and the
// ripple out of the verdict.
localparam real CsAboveV = 0.005;
localparam int CsFollowUs = 80;

localparam int CsDutyMin = 0;  // COMP_DUTY_LIM.MIN reset value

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

// Reads the duty from the disturbance on for the given time. The disturbance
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

function automatic void cs_judge(input cs_follow_t result, input real vref_v, input longint start,
                                 input string where);
  $display("%s: %0d duty reads, steady duty %0d, lowest %0d, DUTY_MIN from %0d to %0d clocks after the start, output %0.2f to %0.2f mV",
           where, result.reads, result.steady_duty, result.lowest_duty,
           result.clamp_clock < 0 ? -1 : result.clamp_clock - start,
           result.release_clock < 0 ? -1 : result.release_clock - start,
           1000.0 * result.vmin, 1000.0 * result.vmax);
  if (result.worst_clock >= 0)
    $display("%s: highest duty after DUTY_MIN with the output above the reference: %0d at %0d clocks, output %0.2f mV above, %0d reads above the steady duty",
             where, result.worst_duty, result.worst_clock - start,
             1000.0 * (result.worst_vout - vref_v), result.high_reads);
  tb_check(result.clamp_clock >= 0, $sformatf("%s: the duty never reached DUTY_MIN", where));
  tb_check(result.high_reads == 0,
           $sformatf("%s: duty %0d against the steady %0d with the output %0.2f mV above the reference, %0d clocks after the start",
                     where, result.worst_duty, result.steady_duty,
                     1000.0 * (result.worst_vout - vref_v), result.worst_clock - start));
endfunction

// CLAMP RELEASE
// LINEAR at a heavy load, released to 20 A within one clock. The stage can
// absorb the release with the duty at zero, so the output must stay below OV
// (120% of the reference) and come back inside 1%.
task automatic test_linear_clamp_release(input real from_a, input string name);
  localparam real ToAmps = 20.0;
  tb_op_t op;
  longint pgood_clocks;
  longint start;
  int steady;
  cs_follow_t result;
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
  tb_load(ToAmps, 0.0);
  cs_follow(1.0, steady, start, result);
  $display("%s: %0.0f A released to %0.0f A", name, from_a, ToAmps);
  cs_judge(result, 1.0, start, name);
  tb_check(result.vmax < 1.2, $sformatf("%s: output peak %0.2f mV reaches OV at 1200 mV", name,
                                        1000.0 * result.vmax));
  tob_killed(1.0, name, killed);
  if (!killed) begin
    tb_wait_us(60.0);
    tob_expect_recovered(1.0, name);
  end
endtask

// REFERENCE JUMP
// VREF_SLEW 0 moves the reference to the target in one step. A 40 mV jump
// down at 30 A must settle at the new reference without an OV kill.
task automatic test_linear_reference_jump();
  localparam int TargetMv = 960;
  tb_op_t op;
  longint pgood_clocks;
  longint start;
  int steady;
  cs_follow_t result;
  int unsigned vref_now;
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
  ag_reg_write(ag_reg("VREF_TARGET"), TargetMv);
  cs_follow(TargetMv / 1000.0, steady, start, result);
  ag_reg_read(ag_reg("VREF_NOW"), vref_now);
  $display("linear_reference_jump: 1000 mV to %0d mV at 30 A, VREF_NOW %0d", TargetMv, vref_now);
  cs_judge(result, TargetMv / 1000.0, start, "linear_reference_jump");
  tb_check(vref_now == TargetMv * 2, $sformatf("linear_reference_jump: VREF_NOW %0d", vref_now));
  tb_check(result.vmax < 1.2, $sformatf("linear_reference_jump: output peak %0.2f mV reaches OV at 1200 mV",
                                        1000.0 * result.vmax));
  tob_killed(TargetMv / 1000.0, "linear_reference_jump", killed);
  if (!killed) begin
    tb_wait_us(60.0);
    tob_expect_recovered(TargetMv / 1000.0, "linear_reference_jump");
  end
endtask
