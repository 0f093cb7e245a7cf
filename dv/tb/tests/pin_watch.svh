// PIN WATCH
// Phase activity, stopped phases, over-limit pairs and voltage-channel health,
// all taken from the gate pins and from the strobes that the converters drive.
// A value sampled at a rising edge belongs to the cycle that the edge ends,
// which is rig clock tb_clock() - 1, the numbering of the kill-bound watch.

localparam int WatchMargin = 64;  // clocks past a period before a phase counts as stopped
localparam int HandoverZeroLsb = 16;  // PM_HANDOVER zero band after reset
localparam int HandoverSlackLsb = 4;  // the block judges sampled means, we judge the plant's

int          watch_period = 333;
longint      watch_now = -1;
phase_mask_t watch_high_q = '0;
phase_mask_t watch_live = '0;
longint      watch_rise      [NumPhases];
longint      watch_gate_on   [NumPhases];
int          watch_high_run  [NumPhases];  // cycles the high side has been on, this one included
real         watch_amps_sum  [NumPhases];
int          watch_amps_count[NumPhases];
real         watch_cycle_amps[NumPhases];  // plant current over the last cycle between two rises
real         watch_last_amps [NumPhases];  // plant current in the last cycle with a gate on
longint      watch_low_on = -1;
longint      watch_any_on = -1;
int          watch_starts = 0;
bit          watch_gaps = 1'b0;  // +WATCH_GAPS prints every gap of both gates in a live phase
longint      watch_gap_start[NumPhases];

// phases that stopped switching
int          watch_stop_phase[$];
longint      watch_stop_cycle[$];
real         watch_stop_mean [$];
real         watch_stop_amps [$];

// over-limit pairs on the current codes
int          watch_oc_limit = 907;
bit          watch_over_q    [NumPhases];
int          watch_over_pairs[NumPhases];
longint      watch_first_pair = -1;  // strobe of the first pair since the test cleared it
longint      watch_first_clear_pair = -1;  // the same, outside blanking by two cycles or more

// suspect runs on the current codes (range ends only)
int          watch_i_lo = 1;
int          watch_i_hi = 1022;
int          watch_i_suspect[NumPhases];
bit          watch_i_due    [NumPhases];  // the count is complete, its verdict comes with the next strobe

// voltage channel
int          watch_v_code = -1;
longint      watch_v_strobe = -1;
int          watch_v_equal = 0;  // stuck count after the last sample
int          watch_v_stuck_limit = 2048;
int          watch_v_suspect = 0;
bit          watch_v_due = 1'b0;
int          watch_v_dir = 0;  // 1 above, -1 below, 0 off
int          watch_v_level = 0;
longint      watch_v_cross = -1;
longint      watch_v_past = -1;  // strobe of the previous sample when it was past the level
int          watch_persist = 16;

// kill-bound arming: the first predicted clock 0 wins
bit          watch_arm_oc = 1'b0;
bit          watch_arm_v = 1'b0;
bit          watch_arm_sensor = 1'b0;
longint      watch_clock0 = -1;
int          watch_class = -1;
string       watch_cause = "";

initial begin
  for (int k = 0; k < NumPhases; k++) begin
    watch_rise[k] = -1;
    watch_gate_on[k] = -1;
    watch_high_run[k] = 0;
    watch_amps_sum[k] = 0.0;
    watch_amps_count[k] = 0;
    watch_cycle_amps[k] = 0.0;
    watch_last_amps[k] = 0.0;
    watch_over_q[k] = 1'b0;
    watch_over_pairs[k] = 0;
    watch_i_suspect[k] = 0;
    watch_i_due[k] = 1'b0;
    watch_gap_start[k] = -1;
  end
  watch_gaps = $test$plusargs("WATCH_GAPS");
end

function automatic int watch_count_live();
  return $countones(watch_live);
endfunction

function automatic void watch_arm(input int kind, input int fault_class, input longint clock0,
                                  input string cause);
  if (watch_clock0 >= 0) return;
  watch_clock0 = clock0;
  watch_class = fault_class;
  watch_cause = cause;
  tb_kill_arm(kind, clock0, cause);
  $display("kill bound armed for %s, clock 0 = %0d", cause, clock0);
endfunction

function automatic void watch_disarm();
  watch_arm_oc = 1'b0;
  watch_arm_v = 1'b0;
  watch_arm_sensor = 1'b0;
  watch_clock0 = -1;
  watch_class = -1;
  tb_kill_disarm();
endfunction

// GATES AND PHASE CURRENTS
always @(posedge clk) begin
  watch_now = tb_clock() - 1;
  if (rst_n === 1'b1) begin
    if (|pwmh || |pwml) watch_any_on = watch_now;
    if (|pwml) watch_low_on = watch_now;
    for (int k = 0; k < NumPhases; k++) begin
      real amps;
      amps = tb_iph(k);
      watch_high_run[k] = pwmh[k] ? watch_high_run[k] + 1 : 0;
      if (pwmh[k] || pwml[k]) begin
        if (watch_gaps && watch_live[k] && watch_now - watch_gate_on[k] > 40)
          $display("watch: phase %0d gates off for %0d cycles up to %0.3f us, %0.2f A", k,
                   watch_now - watch_gate_on[k] - 1, tb_us(), amps);
        watch_gate_on[k] = watch_now;
        watch_last_amps[k] = amps;
      end

      // a rise closes the phase's cycle average
      if (pwmh[k] && !watch_high_q[k]) begin
        if (watch_amps_count[k] > 0 && watch_live[k])
          watch_cycle_amps[k] = watch_amps_sum[k] / watch_amps_count[k];
        watch_amps_sum[k] = 0.0;
        watch_amps_count[k] = 0;
        if (!watch_live[k]) watch_starts++;
        watch_live[k] = 1'b1;
        watch_rise[k] = watch_now;
      end
      watch_amps_sum[k] += amps;
      watch_amps_count[k]++;

      // stopped when both gates stay off for a period
      if (watch_live[k] && watch_now - watch_gate_on[k] > watch_period + WatchMargin) begin
        watch_live[k] = 1'b0;
        watch_stop_phase.push_back(k);
        watch_stop_cycle.push_back(watch_gate_on[k]);
        watch_stop_mean.push_back(watch_cycle_amps[k]);
        watch_stop_amps.push_back(watch_last_amps[k]);
      end
    end
    watch_high_q = pwmh;
  end else begin
    watch_high_q = '0;
    watch_live = '0;
    for (int k = 0; k < NumPhases; k++) watch_high_run[k] = 0;
  end
end

// +WATCH_TRACE_US=<n> prints the live phases and their cycle means every n us.
initial begin
  real trace_us;
  if ($value$plusargs("WATCH_TRACE_US=%f", trace_us)) begin
    forever begin
      string text;
      tb_wait_us(trace_us);
      text = "";
      for (int k = 0; k < NumPhases; k++)
        text = {text, watch_live[k] ? $sformatf(" %6.2f", watch_cycle_amps[k]) : "      -"};
      $display("watch %8.2f us: %0.4f V, %6.1f A, cycle means%s", tb_us(), tb_vout(), tb_iload(),
               text);
    end
  end
end

// CURRENT CODES
always @(posedge clk) begin
  if (rst_n === 1'b1) begin
    for (int k = 0; k < NumPhases; k++) begin
      if (iph_stb[k] === 1'b1) begin
        bit over;
        bit suspect;
        over = int'(iph_code[k]) > watch_oc_limit || iph_code[k] == ICodeW'(ICodeTop);
        if (over && watch_over_q[k]) begin
          bit clear;
          // blanking is judged in the strobe cycle, one cycle of slack either side
          clear = !pwmh[k] || watch_high_run[k] >= shadow_committed.min_on + 2;
          watch_over_pairs[k]++;
          if (watch_first_pair < 0) watch_first_pair = watch_now;
          if (clear && watch_live[k] && watch_first_clear_pair < 0) begin
            watch_first_clear_pair = watch_now;
            if (watch_arm_oc)
              watch_arm(KillOc, 0, watch_now, $sformatf("OC on phase %0d", k));
          end
        end
        watch_over_q[k] = over;

        // the verdict on a completed count comes with the next strobe, two clocks later
        if (watch_i_due[k] && watch_arm_sensor)
          watch_arm(KillSensor, 3, watch_now + 3, $sformatf("sensor on phase %0d", k));
        watch_i_due[k] = 1'b0;
        suspect = int'(iph_code[k]) < watch_i_lo || int'(iph_code[k]) > watch_i_hi ||
                  iph_code[k] == '0 || iph_code[k] == ICodeW'(ICodeTop);
        watch_i_suspect[k] = suspect ? watch_i_suspect[k] + 1 : 0;
        if (watch_i_suspect[k] == watch_persist) watch_i_due[k] = 1'b1;
      end
    end
  end
end

// Over pulses at the front end's boundary, per phase, for comparison with the pairs.
int watch_over_pulses[NumPhases];

initial for (int k = 0; k < NumPhases; k++) watch_over_pulses[k] = 0;

always @(posedge clk) begin
  for (int k = 0; k < NumPhases; k++) if (u_dut.over[k] === 1'b1) watch_over_pulses[k]++;
end

// VOLTAGE CODES
always @(posedge clk) begin
  if (rst_n === 1'b1 && vout_stb === 1'b1) begin
    int code;
    code = int'(vout_code);
    if (watch_v_due && watch_arm_sensor) watch_arm(KillSensor, 3, watch_now + 3, "sensor on Vout");
    watch_v_due = 1'b0;

    watch_v_equal = code == watch_v_code ? watch_v_equal + 1 : 0;
    if (watch_v_stuck_limit != 0 && watch_v_equal >= watch_v_stuck_limit) watch_v_suspect++;
    else watch_v_suspect = 0;
    if (watch_v_suspect == watch_persist) watch_v_due = 1'b1;

    // Clock 0 is the first of two consecutive samples past the level.
    if (watch_v_dir == 0 || !((watch_v_dir > 0 && code > watch_v_level) ||
                              (watch_v_dir < 0 && code < watch_v_level))) begin
      watch_v_past = -1;
    end else begin
      if (watch_v_cross < 0 && watch_v_past >= 0) begin
        watch_v_cross = watch_v_past;
        if (watch_arm_v)
          watch_arm(KillOvUv, watch_v_dir > 0 ? 1 : 2, watch_v_past,
                    watch_v_dir > 0 ? "OV" : "UV");
      end
      watch_v_past = watch_now;
    end
    watch_v_code = code;
    watch_v_strobe = watch_now;
  end
end

// KILL MEASUREMENT
// Waits until every gate has stayed off for a while, then measures the last
// low side and the last gate from clock 0 against the protection bounds. Low
// sides that fall before the bound's own kill cycle mean an early kill, which
// cannot happen by chance with several phases interleaved.
task automatic watch_check_kill(input string cause, input int phases, input longint earliest = -1);
  int bound_kill;
  int bound_low;
  int bound_all;
  longint low_off;
  longint all_off;
  int waited;
  waited = 0;
  while ((watch_clock0 < 0 || watch_now - watch_any_on < 200) && waited < 400_000) begin
    @(posedge clk);
    waited++;
  end
  if (watch_clock0 < 0) begin
    tb_fail($sformatf("%s: the kill bound was never armed", cause));
    return;
  end
  if (watch_now - watch_any_on < 200) begin
    tb_fail($sformatf("%s: gates still switching %0d cycles after clock 0", cause,
                      watch_now - watch_clock0));
    return;
  end
  bound_kill = model_dpi_kill_bound(watch_class, shadow_committed.min_on, VerdictSpacing, 0);
  bound_low = model_dpi_kill_bound(watch_class, shadow_committed.min_on, VerdictSpacing, 1);
  bound_all = model_dpi_kill_bound(watch_class, shadow_committed.min_on, VerdictSpacing, 2);
  low_off = watch_low_on + 1 - watch_clock0;
  all_off = watch_any_on + 1 - watch_clock0;
  $display("%s: clock 0 at %0d, low sides off at +%0d (bound %0d), all gates off at +%0d (bound %0d), kill bound %0d, watch saw all off at +%0d",
           watch_cause, watch_clock0, low_off, bound_low, all_off, bound_all, bound_kill,
           kill_seen_off < 0 ? -1 : kill_seen_off - watch_clock0);
  tb_check(low_off <= bound_low, $sformatf("%s: low sides off %0d cycles after clock 0, bound %0d",
                                           cause, low_off, bound_low));
  tb_check(all_off <= bound_all, $sformatf("%s: gates off %0d cycles after clock 0, bound %0d",
                                           cause, all_off, bound_all));
  if (earliest < 0) earliest = watch_clock0;
  if (phases >= 4)
    tb_check(watch_low_on + 1 - earliest >= bound_low,
             $sformatf("%s: low sides off %0d cycles after the earliest trigger, before the kill can come",
                       cause, watch_low_on + 1 - earliest));
endtask

// Stopped phases since an index, checked against a current band.
function automatic int watch_check_stops(input int from, input real band_amps, input string where);
  int bad;
  bad = 0;
  for (int i = from; i < watch_stop_phase.size(); i++) begin
    real mean;
    mean = watch_stop_mean[i];
    $display("%s: phase %0d gated off at cycle %0d, last cycle mean %0.2f A, %0.2f A at the last gate",
             where, watch_stop_phase[i], watch_stop_cycle[i], mean, watch_stop_amps[i]);
    if (mean > band_amps || mean < -band_amps) begin
      bad++;
      tb_fail($sformatf("%s: phase %0d gated off at %0.2f A, band %0.2f A", where,
                        watch_stop_phase[i], mean, band_amps));
    end
  end
  return bad;
endfunction

function automatic void watch_clear_pairs();
  watch_first_pair = -1;
  watch_first_clear_pair = -1;
  for (int k = 0; k < NumPhases; k++) begin
    watch_over_pairs[k] = 0;
    watch_over_pulses[k] = 0;
  end
endfunction

function automatic int watch_pairs_total();
  int total;
  total = 0;
  for (int k = 0; k < NumPhases; k++) total += watch_over_pairs[k];
  return total;
endfunction
