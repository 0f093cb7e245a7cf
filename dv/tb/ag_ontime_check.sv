// Per-cycle on-time checker, bound to the modulator's boundary in the top.
module ag_ontime_check
  import ag_pkg::*;
(
  input logic                         clk_i,
  input logic                         rst_ni,
  input cfg_dpwm_t                    cfg_i,
  input logic                         run_i,
  input phase_mask_t                  active_i,
  input duty_t       [NumPhases-1:0]  duty_i,
  input logic                         kill_i,
  input phase_mask_t                  oc_cut_i,
  input logic                         low_disable_i,
  input logic                         override_busy_i,
  input phase_mask_t                  cstart_i,
  input phase_mask_t                  pwmh_i,
  input phase_mask_t                  pwml_i,
  input logic [NumPhases-1:0][DeadW:0] dead_comp_i  // dead time taken for the phase current
);

  import "DPI-C" function int model_dpi_ontime(input int duty, input int period);

  localparam int PeriodMin = 167;
  localparam int PeriodMax = 667;
  localparam int SettleCycles = 2 * PeriodMax + 16;  // after a period change
  localparam int MaxReports = 10;
  localparam int Fraction = 16;
  localparam logic [Fraction-1:0] AllStates = '1;

  // PER-PHASE STATE
  duty_t           duty_q1  [NumPhases];  // duty_i one and two cycles back
  duty_t           duty_q2  [NumPhases];
  int              comp_q1  [NumPhases];  // dead-time compensation of the latching cycle
  logic            armed    [NumPhases];
  logic            judge    [NumPhases];  // the window may be judged
  longint          start    [NumPhases];  // carrier start cycle
  longint          rise     [NumPhases];
  longint          fall     [NumPhases];
  longint          last_fall[NumPhases];
  logic            high_q   [NumPhases];
  int              ontime   [NumPhases];  // T, ticks with 4 fraction bits
  int              dead     [NumPhases];
  logic            dither   [NumPhases];
  logic            known    [NumPhases];  // the on-time of the window is certain
  logic [Fraction-1:0] states [NumPhases];  // dither accumulator values still possible

  longint          cycle = 0;
  longint          period_change = 0;
  period_t         period_q = '0;
  int unsigned     judged = 0;
  int unsigned     skipped = 0;
  int unsigned     mismatches = 0;
  int unsigned     reports = 0;

  function automatic int clamp_period(input period_t period);
    if (period < PeriodMin) return PeriodMin;
    if (period > PeriodMax) return PeriodMax;
    return int'(period);
  endfunction

  function automatic logic [Fraction-1:0] advance(input logic [Fraction-1:0] from, input int frac,
                                                   input int carry);
    logic [Fraction-1:0] next;
    next = '0;
    for (int a = 0; a < Fraction; a++) begin
      if (from[a] && (carry < 0 || ((a + frac) >> 4) == carry)) next[(a + frac) & 15] = 1'b1;
    end
    return next;
  endfunction

  function automatic void report(input int phase, input string text);
    mismatches++;
    if (reports < MaxReports) begin
      reports++;
      $error("on-time check: phase %0d, carrier start at cycle %0d: %s", phase, start[phase], text);
    end
  endfunction

  // Closes the window of a phase: its pulse against the on-time latched at the start.
  function automatic void close_window(input int p);
    int whole;
    int frac;
    int dead_eff;
    int carry;
    whole = ontime[p] >> 4;
    frac = ontime[p] & 15;
    dead_eff = dead[p] < 1 ? 1 : dead[p];
    carry = -1;
    if (judge[p] && rise[p] >= 0 && fall[p] >= 0) begin
      judged++;
      carry = int'(fall[p] - rise[p]) + dead_eff - whole;
      if (rise[p] != start[p] + 1 + dead_eff)
        report(p, $sformatf("high side rose in cycle %0d, expected %0d", rise[p],
                            start[p] + 1 + dead_eff));
      if (carry < 0 || carry > (dither[p] ? 1 : 0)) begin
        report(p, $sformatf("pulse of %0d ticks for an on-time of %0d/16 (dither %0d)",
                            fall[p] - rise[p], ontime[p], dither[p]));
        carry = -1;
      end
    end else begin
      skipped++;
    end

    // dither accumulator
    if (!dither[p]) begin
      states[p] = 16'h0001;
    end else if (!known[p]) begin
      states[p] = AllStates;
    end else begin
      logic [Fraction-1:0] next;
      next = advance(states[p], frac, carry);
      if (next == '0) begin
        report(p, $sformatf("carry %0d fits no accumulator state (on-time %0d/16)", carry,
                            ontime[p]));
        next = advance(states[p], frac, -1);
      end
      states[p] = next;
    end
    armed[p] = 1'b0;
  endfunction

  initial begin
    for (int p = 0; p < NumPhases; p++) begin
      armed[p] = 1'b0;
      states[p] = AllStates;
      last_fall[p] = -PeriodMax;
      high_q[p] = 1'b0;
    end
  end

  initial forever @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int p = 0; p < NumPhases; p++) begin
        armed[p] = 1'b0;
        states[p] = 16'h0001;  // reset clears the accumulator
        last_fall[p] = -PeriodMax;
        high_q[p] = 1'b0;
      end
      period_change = cycle;
    end else begin
      cycle++;
      if (cfg_i.period != period_q) period_change = cycle;
      period_q = cfg_i.period;

      for (int p = 0; p < NumPhases; p++) begin
        logic disturbed;
        disturbed = !run_i || !active_i[p] || kill_i || oc_cut_i[p] || low_disable_i ||
                    override_busy_i;

        // pins of the open window
        // The DPWM uses the dead time as it stands in each cycle, so a commit
        // between the carrier start and the rise moves the rise.
        if (armed[p]) begin
          if (disturbed) judge[p] = 1'b0;
          if (rise[p] < 0) dead[p] = int'(cfg_i.dead_lh);
          if (pwmh_i[p] && rise[p] < 0) rise[p] = cycle;
          if (!pwmh_i[p] && rise[p] >= 0 && fall[p] < 0) fall[p] = cycle;
        end
        if (high_q[p] && !pwmh_i[p]) last_fall[p] = cycle;
        high_q[p] = pwmh_i[p];

        // a carrier start closes one window and opens the next
        if (cstart_i[p]) begin
          int whole;
          if (armed[p]) begin
            if (fall[p] < 0) judge[p] = 1'b0;
            close_window(p);
          end
          start[p] = cycle;
          rise[p] = -1;
          fall[p] = -1;
          // The modulator latches the on-time less the dead-time compensation of the
          // cycle before the carrier start. Whether that compensation is right is the
          // DPWM unit's check, so the value is taken from the block here.
          ontime[p] = model_dpi_ontime(int'(duty_q2[p]), clamp_period(cfg_i.period))
              - 16 * comp_q1[p];
          dead[p] = int'(cfg_i.dead_lh);
          dither[p] = cfg_i.dither_en;
          known[p] = cycle - period_change > SettleCycles;
          whole = ontime[p] >> 4;
          judge[p] = !disturbed && pwml_i[p] && !pwmh_i[p] && ontime[p] >= 0 &&
                     known[p] &&
                     whole > int'(cfg_i.dead_lh) + int'(cfg_i.min_on) + 2 &&
                     whole < clamp_period(cfg_i.period) - int'(cfg_i.min_off) - 2 &&
                     cycle + 1 + int'(cfg_i.dead_lh) - last_fall[p] > int'(cfg_i.min_off) + 1;
          armed[p] = 1'b1;
        end

        // The DPWM clears the accumulator in every cycle in which the phase is
        // not enabled. The set is opened rather than reset to zero, so that the
        // clock of the clear against the carrier start does not matter.
        if (!run_i || !active_i[p]) states[p] = AllStates;

        duty_q2[p] = duty_q1[p];
        duty_q1[p] = duty_i[p];
        comp_q1[p] = int'(dead_comp_i[p]);
      end
    end
  end

  final begin
    $display("on-time check: %0d pulses judged, %0d skipped, %0d mismatches", judged, skipped,
             mismatches);
  end

endmodule

bind ag_top ag_ontime_check u_ontime_check (
  .clk_i           (clk_i),
  .rst_ni          (rst_n),
  .cfg_i           (cfg_dpwm),
  .run_i           (run),
  .active_i        (active),
  .duty_i          (phase_duty),
  .kill_i          (kill),
  .oc_cut_i        (oc_cut),
  .low_disable_i   (low_disable),
  .override_busy_i (override_busy),
  .cstart_i        (cstart),
  .pwmh_i          (pwmh_o),
  .pwml_i          (pwml_o),
  .dead_comp_i     (u_dpwm.dead_comp)
);
