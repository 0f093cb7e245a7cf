// GATE TIMING COMMITS
// Both-off gaps of phase 0 at the pins, sorted by the edge that opened them.
// A gap opened by a high-side fall and closed by a low-side rise is a
// high-to-low dead time, and the other way round a low-to-high one.
localparam int C2GapMax = 64;

int c2_gap_hl[C2GapMax];
int c2_gap_lh[C2GapMax];
int c2_gap_run = 0;
int c2_gap_from = 0;  // 1 after a high-side fall, 2 after a low-side fall
bit c2_gap_high_q = 1'b0;
bit c2_gap_low_q = 1'b0;

always @(posedge clk) begin
  if (rst_n !== 1'b1) begin
    c2_gap_run = 0;
    c2_gap_from = 0;
  end else begin
    if (!pwmh[0] && !pwml[0]) begin
      if (c2_gap_high_q) c2_gap_from = 1;
      else if (c2_gap_low_q) c2_gap_from = 2;
      c2_gap_run++;
    end else begin
      if (c2_gap_run > 0 && c2_gap_run < C2GapMax) begin
        if (c2_gap_from == 1 && pwml[0]) c2_gap_hl[c2_gap_run]++;
        if (c2_gap_from == 2 && pwmh[0]) c2_gap_lh[c2_gap_run]++;
      end
      c2_gap_run = 0;
      c2_gap_from = 0;
    end
    c2_gap_high_q = pwmh[0];
    c2_gap_low_q = pwml[0];
  end
end

function automatic void c2_gaps_clear();
  for (int i = 0; i < C2GapMax; i++) begin
    c2_gap_hl[i] = 0;
    c2_gap_lh[i] = 0;
  end
endfunction

function automatic int c2_gap_mode(input bit high_to_low);
  int best;
  best = 0;
  for (int i = 1; i < C2GapMax; i++) begin
    if (high_to_low ? c2_gap_hl[i] > c2_gap_hl[best] : c2_gap_lh[i] > c2_gap_lh[best]) best = i;
  end
  return best;
endfunction

// The most common gaps over a window of steady switching.
task automatic c2_measure_gaps(output int gap_hl, output int gap_lh);
  c2_gaps_clear();
  tb_wait_us(10.0);
  gap_hl = c2_gap_mode(1'b1);
  gap_lh = c2_gap_mode(1'b0);
endtask

// A commit of DPWM_DEAD and DPWM_MINTIME while the loop regulates, in each
// mode, after a change of mode. Every gap at the pins must move by exactly
// the change of its dead time, the pin checker holds the minimum times, and
// the output must stay inside 2% with no fault.
task automatic c2_timing_commit(input int mode, input int dead_hl, input int dead_lh,
                                input int min_on, input int min_off, input int base_hl,
                                input int base_lh, input string where);
  int gap_hl;
  int gap_lh;
  int unsigned value;
  tb_window_t window;
  ag_mode(mode);
  ag_commit();
  tb_wait_us(10.0);
  ag_reg_write(ag_reg("DPWM_DEAD"), (dead_lh << 8) | dead_hl);
  ag_reg_write(ag_reg("DPWM_MINTIME"), (1 << 16) | (min_off << 8) | min_on);
  ag_commit();
  ag_reg_read(ag_reg("DPWM_DEAD"), value);
  tb_check(value == ((dead_lh << 8) | dead_hl), $sformatf("%s: DPWM_DEAD 0x%08h", where, value));
  ag_reg_read(ag_reg("DPWM_MINTIME"), value);
  tb_check(value == ((1 << 16) | (min_off << 8) | min_on),
           $sformatf("%s: DPWM_MINTIME 0x%08h", where, value));
  tb_wait_us(2.0);
  c2_measure_gaps(gap_hl, gap_lh);
  tb_measure(5.0, window);
  $display("%s: dead %0d/%0d, min on/off %0d/%0d: gaps %0d/%0d at the pins (reset values gave %0d/%0d), output %0.4f to %0.4f V",
           where, dead_hl, dead_lh, min_on, min_off, gap_hl, gap_lh, base_hl, base_lh,
           window.vmin, window.vmax);
  tb_check(gap_hl - base_hl == dead_hl - 4,
           $sformatf("%s: high-to-low gap %0d for dead_hl %0d (%0d at 4)", where, gap_hl,
                     dead_hl, base_hl));
  tb_check(gap_lh - base_lh == dead_lh - 4,
           $sformatf("%s: low-to-high gap %0d for dead_lh %0d (%0d at 4)", where, gap_lh,
                     dead_lh, base_lh));
  tb_check(window.vmin > 0.98 && window.vmax < 1.02,
           $sformatf("%s: output %0.4f to %0.4f V", where, window.vmin, window.vmax));
  tb_expect_no_fault(where);
endtask

task automatic test_cover2_timing_commit();
  tb_op_t op;
  longint pgood_clocks;
  int base_hl;
  int base_lh;
  tb_watchdog(1_500_000);
  op = tb_op_default();
  op.load_share = 0.3;
  tb_start(op, tb_soft_slew(op), pgood_clocks);
  tb_wait_us(20.0);
  c2_measure_gaps(base_hl, base_lh);
  $display("cover2_timing_commit: gaps %0d/%0d at the reset dead times", base_hl, base_lh);

  c2_timing_commit(LINEAR, 6, 5, 12, 10, base_hl, base_lh, "cover2_timing_commit, LINEAR");
  c2_timing_commit(LINEAR_SHED, 3, 7, 10, 12, base_hl, base_lh,
                   "cover2_timing_commit, LINEAR_SHED");
  c2_timing_commit(TOB, 8, 2, 14, 10, base_hl, base_lh, "cover2_timing_commit, TOB");
  c2_timing_commit(TOB_ADAPTIVE, 4, 4, 10, 10, base_hl, base_lh,
                   "cover2_timing_commit, TOB_ADAPTIVE");

  // and the same registers committed while disabled
  ag_enable(1'b0);
  tb_load(0.0, 1000.0);
  ag_reg_write(ag_reg("DPWM_DEAD"), 32'h0303);
  ag_commit();
  ag_reg_write(ag_reg("DPWM_DEAD"), 32'h0404);
  ag_commit();
endtask

// HANDOVER TIMEOUT
// Phase 7 gives no sample from before a commit from 8 to 7 phases, with its
// persistence count off, so its handover never sees an average inside the
// zero band. The phase must be gated off at the first counted wrap after
// PM_HANDOVER ramp + 128 counted wraps, and not before.
task automatic test_cover2_handover_timeout();
  localparam int Leaving = 7;
  localparam int RampCycles = 32;  // PM_HANDOVER ramp after reset
  localparam int TimeoutWraps = RampCycles + 128;
  tb_op_t op;
  longint pgood_clocks;
  longint written;
  longint last_on;
  longint low;
  longint high;
  int period;
  int unsigned status;
  tb_window_t window;
  tb_watchdog(600_000);
  op = tb_op_default();
  op.load_share = 0.2;
  period = tb_period_ticks(op.fsw_khz);
  watch_period = period;
  tb_start(op, tb_soft_slew(op), pgood_clocks);
  tb_wait_us(20.0);

  ag_reg_write(ag_reg("SENSE_PERSIST"), (16 << 16) | 16);
  ag_commit();
  tb_iadc_drop(Leaving, 1_000_000);
  tb_wait_clocks(4 * period);
  ag_phases(NumPhases - 1);
  ag_reg_write(ag_reg("COMMIT"), 1);
  written = tb_clock();

  // the phase must still switch shortly before the bound
  last_on = -1;
  while (tb_clock() - written < longint'(TimeoutWraps + 8) * period) begin
    @(posedge clk);
    if (pwmh[Leaving] || pwml[Leaving]) last_on = tb_clock() - 1;
  end
  // the apply wrap comes within a period of the write
  low = written + longint'(TimeoutWraps) * period;
  high = written + longint'(TimeoutWraps + 3) * period;
  $display("cover2_handover_timeout: commit written at %0d, phase %0d last on at %0d (+%0.1f periods), expected %0d to %0d",
           written, Leaving, last_on, real'(last_on - written) / period, low, high);
  tb_check(last_on >= low && last_on <= high,
           $sformatf("phase %0d last switched %0d clocks after the commit, expected %0d to %0d",
                     Leaving, last_on - written, low - written, high - written));
  tob_status(status);
  tb_check(status[23:16] == 8'h7f && status[11:8] == 4'(NumPhases - 1),
           $sformatf("STATUS 0x%08h after the handover, 7 phases expected", status));
  tb_measure(10.0, window);
  $display("cover2_handover_timeout: output %0.4f to %0.4f V on 7 phases", window.vmin,
           window.vmax);
  tb_check(window.vmin > 0.98 && window.vmax < 1.02, "output outside 2% after the timeout");
  tb_expect_no_fault("cover2_handover_timeout");
  tb_iadc_drop(Leaving, 0);
endtask

// RESET INSIDE A TRANSFER, AND MODES COMMITTED WHILE DISABLED
// Reset lands in the setup or the access phase of a transfer, with the block
// disabled, with it regulating at no load and with it regulating at 40 A. The
// first access after the release returns the ID, and the registers are back at
// their reset values, a write cut by the reset included. While disabled, every
// mode is committed at once.
task automatic c2_reset_in_transfer(input bit access, input bit write, input string where);
  int unsigned value;
  bit slverr;
  fork
    if (write) ag_reg_write(ag_reg("VREF_SLEW"), 4321);
    else ag_reg_read(ag_reg("TELEM_V"), value);
    begin
      // PSEL and PENABLE change at the rising edge, and tb_reset lands within
      // 2.8 ns of its call, so the phase seen here holds at the reset
      forever begin
        @(posedge clk);
        #0.1ns;
        if (apb_psel === 1'b1 && apb_penable === access) break;
      end
      tb_reset($urandom_range(6, 1));
    end
  join
  ag_apb_read(ag_reg("ID"), value, slverr);
  tb_check(value == 32'h4147_5057 && !slverr,
           $sformatf("%s: first read after reset gave 0x%08h", where, value));
  ag_reg_read(ag_reg("VREF_SLEW"), value);
  tb_check(value == 1000, $sformatf("%s: VREF_SLEW %0d after reset", where, value));
  ag_reg_read(ag_reg("STATUS"), value);
  tb_check(value == 32'h00ff_0800, $sformatf("%s: STATUS 0x%08h after reset", where, value));
  tb_check((pwmh | pwml) === '0, $sformatf("%s: gates on after reset", where));
endtask

task automatic test_cover2_reset_bus();
  localparam int Modes[4] = '{TOB, TOB_ADAPTIVE, LINEAR_SHED, LINEAR};
  tb_op_t op;
  longint pgood_clocks;
  bit ok;
  int unsigned status;
  tb_watchdog(800_000);
  op = tb_op_default();
  op.load_share = 0.0;

  foreach (Modes[m]) begin
    ag_mode(Modes[m]);
    ag_commit();
    tob_status(status);
    tb_check(status[25:24] == 2'(Modes[m]) && !status[StatusCommitPending],
             $sformatf("STATUS 0x%08h after committing mode %0d while disabled", status,
                       Modes[m]));
  end

  for (int access = 0; access < 2; access++) begin
    for (int write = 0; write < 2; write++) begin
      string where;
      where = $sformatf("cover2_reset_bus, disabled, %s phase of a %s", access ? "access" : "setup",
                        write ? "write" : "read");
      c2_reset_in_transfer(access, write, where);
    end
  end

  for (int access = 0; access < 2; access++) begin
    tb_start(op, tb_soft_slew(op), pgood_clocks);
    tb_wait_us(5.0);
    c2_reset_in_transfer(access, 1'b0, $sformatf("cover2_reset_bus, regulating at no load, %s phase",
                                                 access ? "access" : "setup"));
    tb_load_resistor(0.025);
    tb_wait_us(20.0);
    tb_load_resistor(0.0);
  end

  // under load
  op.load_share = 0.2;
  for (int access = 0; access < 2; access++) begin
    tb_start(op, tb_soft_slew(op), pgood_clocks);
    tb_wait_us(5.0);
    c2_reset_in_transfer(access, 1'b1,
                         $sformatf("cover2_reset_bus, regulating at %0.0f A, %s phase of a write",
                                   tb_iload(), access ? "access" : "setup"));

    // The current load would drive the output below zero with the gates off
    tb_load(0.0, 0.0);
    tb_load_resistor(0.025);
    tb_wait_us(20.0);
    tb_load_resistor(0.0);
  end
endtask

// MINIMUM TIMES COMMITTED WHILE REGULATING
// DPWM_MINTIME alone changes while the loop runs, so no dead time moves at
// the apply, then DPWM_DEAD changes while disabled. The pin checker holds the
// new limits from the apply on, and the output stays inside 2%.
task automatic test_cover2_mintime_commit();
  int min_on[3] = '{12, 6, 10};
  int min_off[3] = '{14, 8, 10};
  tb_op_t op;
  longint pgood_clocks;
  int unsigned value;
  tb_window_t window;
  tb_watchdog(600_000);
  op = tb_op_default();
  op.load_share = 0.3;
  tb_start(op, tb_soft_slew(op), pgood_clocks);
  tb_wait_us(20.0);

  foreach (min_on[i]) begin
    string where;
    where = $sformatf("cover2_mintime_commit, min on %0d off %0d", min_on[i], min_off[i]);
    ag_reg_write(ag_reg("DPWM_MINTIME"), (1 << 16) | (min_off[i] << 8) | min_on[i]);
    ag_commit();
    ag_reg_read(ag_reg("DPWM_MINTIME"), value);
    tb_check(value == ((1 << 16) | (min_off[i] << 8) | min_on[i]),
             $sformatf("%s: DPWM_MINTIME 0x%08h", where, value));
    tb_measure(10.0, window);
    $display("%s: output %0.4f to %0.4f V", where, window.vmin, window.vmax);
    tb_check(window.vmin > 0.98 && window.vmax < 1.02,
             $sformatf("%s: output %0.4f to %0.4f V", where, window.vmin, window.vmax));
    tb_expect_no_fault(where);
  end

  ag_enable(1'b0);
  tb_load(0.0, 1000.0);
  ag_reg_write(ag_reg("DPWM_DEAD"), 32'h0505);
  ag_commit();
  ag_reg_read(ag_reg("DPWM_DEAD"), value);
  tb_check(value == 32'h0505, $sformatf("DPWM_DEAD 0x%08h committed while disabled", value));
endtask

// SHEDDING WITH ZERO DWELL AND NO RAMP
// PM_DWELL of 0 acts as 1 and a PM_HANDOVER ramp of 0 sets the leaving
// phase's target to zero at once. Every shed and add must still follow the
// thresholds, down to one phase at 2 A, up to eight at 175 A and back.
task automatic test_cover2_shed_zero();
  tb_op_t op;
  int adds;
  int sheds;
  int unsigned status;
  tb_watchdog(2_000_000);
  op = tb_op_default();
  op.load_share = 2.0 / (RatedPhaseAmps * op.phases);
  adds = 0;
  sheds = 0;
  shed_start(op, 0, 0);
  ag_reg_write(ag_reg("PM_DWELL"), 0);
  ag_commit();

  shed_follow(600.0, 1, 1, 0, adds, sheds, 1);
  tb_check(watch_count_live() == 1 && sheds == 7,
           $sformatf("%0d phases left after %0d sheds at 2 A", watch_count_live(), sheds));

  adds = 0;
  sheds = 0;
  tb_load(175.0, 200_000.0);
  shed_follow(250.0, 1, 1, 0, adds, sheds);
  tb_check(adds == 7 && watch_count_live() == NumPhases,
           $sformatf("%0d adds on the way up, %0d phases at 175 A", adds, watch_count_live()));

  tb_load(5.0, 300_000.0);
  shed_follow(800.0, 1, 1, 0, adds, sheds, 1);
  ag_reg_read(ag_reg("STATUS"), status);
  $display("cover2_shed_zero: %0d adds, %0d sheds, %0d phases at the end (STATUS.N_ACTIVE %0d)",
           adds, sheds, watch_count_live(), status[11:8]);
  tb_check(sheds == 7 && watch_count_live() == 1 && status[11:8] == 4'd1,
           "count did not shed back to one phase");
  tb_expect_no_fault("cover2_shed_zero");
endtask
