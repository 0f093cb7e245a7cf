// REFERENCE MOVES WITHOUT A LOAD CHANGE
// A moving reference is no load step, so neither a soft start nor a fast ramp
// may open a transient event. The output must follow the reference as closely
// in TOB as in LINEAR. The bound is the LINEAR figure of the same stimulus
// plus a margin for a different draw of the converter noise: 10 mV for the
// ramps, whose lag repeats within a few mV, and 50 mV for the starts. Early in
// a start from 0 V the LINEAR loop itself overshoots a reference of 50 to
// 80 mV by 27 to 87 mV, depending on the draw.
localparam real RmTrackMarginV = 0.010;
localparam real RmStartMarginV = 0.050;

typedef struct {
  int  events;
  bit  opened;  // EVENT_OPEN seen at a poll
  bit  killed;
  bit  pgood;
  real worst_v;  // signed output minus reference of the largest deviation
  longint worst_at;  // clocks from the start of the follow
  int  worst_vref;  // VREF_NOW there
  int unsigned faults;
  longint clocks;
} rm_follow_t;

function automatic real rm_abs(input real value);
  return value < 0.0 ? -value : value;
endfunction

// Polls the reference and the output until the limit, or until power good when
// asked. The reference read is the one nearest the output taken with it.
task automatic rm_follow(input longint limit, input bit until_pgood, input int total_before,
                         output rm_follow_t result);
  int unsigned address_vref;
  int unsigned address_status;
  int unsigned vref_now;
  int unsigned status;
  int total;
  int lost;
  longint start;
  address_vref = ag_reg("VREF_NOW");
  address_status = ag_reg("STATUS");
  result.opened = 1'b0;
  result.killed = 1'b0;
  result.pgood = 1'b0;
  result.worst_v = 0.0;
  result.worst_at = 0;
  result.worst_vref = 0;
  start = tb_clock();
  while (tb_clock() - start < limit) begin
    real deviation;
    ag_reg_read(address_vref, vref_now);
    deviation = tb_vout() - 0.0005 * real'(vref_now & 32'hfff);
    if (rm_abs(deviation) > rm_abs(result.worst_v)) begin
      result.worst_v = deviation;
      result.worst_at = tb_clock() - start;
      result.worst_vref = int'(vref_now & 32'hfff);
    end
    ag_reg_read(address_status, status);
    if (status[StatusEventOpen]) result.opened = 1'b1;
    if (status[StatusKill]) result.killed = 1'b1;
    if (status[StatusPgood]) result.pgood = 1'b1;
    if (until_pgood && result.pgood) break;
  end
  result.clocks = tb_clock() - start;
  ag_event_count(total, lost);
  result.events = total - total_before;
  ag_reg_read(ag_reg("FAULT_STATUS"), result.faults);
  if (result.faults[4:0] != 0) result.killed = 1'b1;
endtask

function automatic string rm_text(input rm_follow_t result);
  return $sformatf("%0d events%s, worst tracking %0.2f mV at %0d clocks (VREF_NOW %0d), %s, FAULT_STATUS 0x%08h",
                   result.events, result.opened ? " (EVENT_OPEN seen)" : "",
                   1000.0 * result.worst_v, result.worst_at, result.worst_vref,
                   result.killed ? "killed" : "no kill", result.faults);
endfunction

// SOFT START
// A discharged output, a resistor that draws 31 A at the target (a current
// source is unphysical near 0 V) and 1.5 LSB rms of voltage noise. Each slew
// is started in LINEAR and then in TOB, each mode committed before the enable.
localparam real RmStartAmps = 31.0;

task automatic rm_soft_start(input int mode, input int slew_uv, output rm_follow_t result);
  int total_before;
  int lost;
  longint ramp_clocks;
  ag_enable(1'b0);
  tb_load(0.0, 0.0);
  tb_load_resistor(1.0 / RmStartAmps);
  repeat (64) @(posedge clk);
  tb_plant_state(0.0, 0.0);
  ag_reg_write(ag_reg("FAULT_CLEAR"), 1);
  ag_mode(mode);
  ag_reg_write(ag_reg("SEQ_SS_SLEW"), slew_uv);
  ag_commit();
  tb_plant_state(0.0, 0.0);
  ag_event_count(total_before, lost);
  ramp_clocks = 1000 * 1000 * longint'(ClockMhz) / slew_uv;
  ag_enable(1'b1);
  rm_follow(2 * ramp_clocks + 20_000, 1'b1, total_before, result);
  tb_wait_us(10.0);
  begin
    int total;
    ag_event_count(total, lost);
    result.events = total - total_before;
  end
  ag_reg_read(ag_reg("FAULT_STATUS"), result.faults);
  if (result.faults[4:0] != 0) result.killed = 1'b1;
endtask

task automatic test_tob_quiet_starts();
  int slews[3] = '{5_000, 15_000, 30_000};
  tb_op_t op;
  tb_watchdog(1_500_000);
  op = tb_op_default();
  op.load_share = 0.0;
  tb_plant_setup(op);
  tb_vadc_config(1.5, 0.0, 0, 0.0, 0.0);
  tb_program(op, slews[0]);
  foreach (slews[i]) begin
    rm_follow_t linear;
    rm_follow_t tob;
    rm_soft_start(LINEAR, slews[i], linear);
    $display("tob_soft_start_quiet: SEQ_SS_SLEW %0d LINEAR: power good %0d after %0d clocks, %s",
             slews[i], linear.pgood, linear.clocks, rm_text(linear));
    rm_soft_start(TOB, slews[i], tob);
    $display("tob_soft_start_quiet: SEQ_SS_SLEW %0d TOB: power good %0d after %0d clocks, %s",
             slews[i], tob.pgood, tob.clocks, rm_text(tob));
    if (tob.events != 0) begin
      tb_event_t entry;
      for (int age = 0; age < tob.events && age < 16; age++) begin
        ag_event_read(age, entry);
        $display("tob_soft_start_quiet: SEQ_SS_SLEW %0d TOB event at age %0d: %s", slews[i], age,
                 tb_event_text(entry));
      end
    end
    tb_check(linear.pgood && !linear.killed && linear.events == 0,
             $sformatf("SEQ_SS_SLEW %0d: the LINEAR start failed: %s", slews[i], rm_text(linear)));
    tb_check(tob.events == 0 && !tob.opened,
             $sformatf("SEQ_SS_SLEW %0d: the TOB start opened %0d events with no load change",
                       slews[i], tob.events));
    tb_check(tob.pgood && !tob.killed,
             $sformatf("SEQ_SS_SLEW %0d: the TOB start ended with power good %0d: %s", slews[i],
                       tob.pgood, rm_text(tob)));
    tb_check(rm_abs(tob.worst_v) <= rm_abs(linear.worst_v) + RmStartMarginV,
             $sformatf("SEQ_SS_SLEW %0d: TOB tracking %0.2f mV against %0.2f mV in LINEAR",
                       slews[i], 1000.0 * tob.worst_v, 1000.0 * linear.worst_v));
  end
  ag_enable(1'b0);
endtask

// FAST RAMPS
// Power good at 36 A in LINEAR, OV at 1.45 V, then four 100 mV ramps at the
// top slew (65,535 uV/us), first in LINEAR and then with TOB committed.
localparam int RmRampSlew = 65_535;

task automatic rm_ramps(input string mode_name, output rm_follow_t worst);
  int targets[4] = '{1100, 1000, 1100, 1000};
  worst.events = 0;
  worst.opened = 1'b0;
  worst.killed = 1'b0;
  worst.worst_v = 0.0;
  worst.worst_at = 0;
  worst.worst_vref = 0;
  foreach (targets[i]) begin
    rm_follow_t result;
    int total_before;
    int lost;
    ag_event_count(total_before, lost);
    ag_reg_write(ag_reg("VREF_SLEW"), RmRampSlew);
    ag_reg_write(ag_reg("VREF_TARGET"), targets[i]);
    rm_follow(longint'(30.0 * ClockMhz), 1'b0, total_before, result);
    $display("tob_fast_ramp_quiet: %s ramp to %0d mV: %s", mode_name, targets[i], rm_text(result));
    worst.events += result.events;
    worst.opened |= result.opened;
    worst.faults = result.faults;
    if (rm_abs(result.worst_v) > rm_abs(worst.worst_v)) begin
      worst.worst_v = result.worst_v;
      worst.worst_at = result.worst_at;
      worst.worst_vref = result.worst_vref;
    end
    if (result.killed) begin
      worst.killed = 1'b1;
      break;
    end
  end
endtask

task automatic test_tob_quiet_ramps();
  tb_op_t op;
  rm_follow_t linear;
  rm_follow_t tob;
  bit killed;
  tb_watchdog(1_000_000);
  op = tb_op_default();
  op.load_share = 36.0 / (RatedPhaseAmps * op.phases);
  tob_ov_extra_mv = 450;
  tob_start(op, LINEAR);
  rm_ramps("LINEAR", linear);
  ag_mode(TOB);
  ag_commit();
  tb_wait_us(5.0);
  rm_ramps("TOB", tob);
  $display("tob_fast_ramp_quiet: LINEAR %s", rm_text(linear));
  $display("tob_fast_ramp_quiet: TOB %s", rm_text(tob));
  tb_check(linear.events == 0 && !linear.killed,
           $sformatf("LINEAR ramps: %s", rm_text(linear)));
  tb_check(tob.events == 0 && !tob.opened,
           $sformatf("TOB ramps opened %0d events with no load change", tob.events));
  tb_check(!tob.killed, $sformatf("TOB ramps: %s", rm_text(tob)));
  tb_check(rm_abs(tob.worst_v) <= rm_abs(linear.worst_v) + RmTrackMarginV,
           $sformatf("TOB tracking %0.2f mV against %0.2f mV in LINEAR", 1000.0 * tob.worst_v,
                     1000.0 * linear.worst_v));
  tob_killed(1.0, "tob_fast_ramp_quiet", killed);
  if (!killed) tob_expect_recovered(1.0, "tob_fast_ramp_quiet");
endtask
