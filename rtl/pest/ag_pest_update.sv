// One estimator update: targets for L and C from an event's measurements, damped and bounded.
module ag_pest_update
  import ag_pkg::*;
  import ag_pest_pkg::*;
(
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic         start_i,
    input  logic         cancel_i,
    input  pest_meas_t   meas_i,
    input  phase_cnt_t   n_active_i,
    input  plant_terms_t terms_i,
    input  cfg_pest_t    cfg_i,
    input  eff_t         l_i,
    input  eff_t         c_i,
    output logic         busy_o,
    output logic         done_o,
    output logic         used_o,
    output eff_t         l_o,
    output eff_t         c_o
);

  `include "ag_assert.svh"

  // WIDTHS
  localparam int unsigned MulW = 25;  // signed operands
  localparam int unsigned ProdW = 2 * MulW;
  localparam int unsigned HalfW = MulW / 2;  // low operand halves, unsigned
  localparam int unsigned TopW = MulW - HalfW;
  localparam int unsigned GainW = 20;  // 1 / L per mV, Q.28 current LSB per tick
  localparam int unsigned GainShift = 16;  // (slope_up + slope_down) inv_vin down to Q.28
  localparam int unsigned CorrShift = 18;  // gain times sdev down to Q.12 current LSB
  localparam int unsigned SdevUseW = 24;
  localparam int unsigned PredW = 40;  // predicted ramp, Q.12 current LSB
  localparam int unsigned PredPreShift = RatioFracW - SlopeFracW;
  localparam int unsigned ChargeX8W = EndChargeW + 4;  // 64 times the mean window charge
  localparam int unsigned SwingX8W = 21;  // eight times the capacitor swing
  localparam int unsigned DividendW = 48;
  localparam int unsigned DivisorW = SwingX8W - 1;
  localparam int unsigned DiffW = EffW + 2;
  localparam int unsigned UfTimesSixteen = 9;  // uF per current LSB tick per voltage LSB, Q.4

  localparam logic signed [SdevW-1:0] SdevUseHi = SdevW'({1'b0, {(SdevUseW - 1) {1'b1}}});
  localparam logic signed [SdevW-1:0] SdevUseLo = -SdevUseHi - 1;
  localparam logic [ProdW-1:0] EffTop = ProdW'((1 << EffW) - 1);
  localparam logic signed [ProdW-1:0] EsrHalf = ProdW'(1 << (EsrGainFracW - 1));
  localparam logic signed [SwingX8W-1:0] SwingMin = SwingX8W'(DvMin * EndSamples);

  typedef logic signed [MulW-1:0] mul_t;
  typedef logic signed [ProdW-1:0] prod_t;

  typedef enum logic [4:0] {
    StepIdle   = 5'd0,
    StepGain   = 5'd1,   // issue (slope_up + slope_down) inv_vin, form N slope
    StepBase   = 5'd2,   // issue N slope times ticks
    StepEndCur = 5'd3,   // issue end load times end ticks
    StepEsr    = 5'd4,   // form N gain, issue ESR times the current difference
    StepCorr   = 5'd5,   // issue N gain times sdev, take the base
    StepCharge = 5'd6,
    StepSwing  = 5'd7,
    StepPred   = 5'd8,
    StepCheck  = 5'd9,
    StepWaitL  = 5'd10,  // wait for the L ratio, then issue L times it
    StepMulL   = 5'd11,
    StepSumL   = 5'd12,
    StepTakeL  = 5'd13,
    StepWaitC  = 5'd14,  // wait for the C ratio, damp both values
    StepApply  = 5'd15
  } step_e;

  step_e                      step_q;
  step_e                      step_d;

  // OPERANDS
  // Everything is taken at the start, so the next event's measurements and a
  // refresh of the plant terms cannot reach a running update. The end charge
  // is taken two clocks later, because the measurement adds its last sample
  // two clocks after the window is complete.
  pest_meas_t                 meas_q;
  phase_cnt_t                 n_q;
  slope_t                     slope_up_q;
  slope_t                     slope_down_q;
  logic        [ InvVinW-1:0] inv_vin_q;
  logic        [EsrGainW-1:0] esr_gain_q;
  eff_t                       l_q;
  eff_t                       c_q;
  cfg_pest_t                  cfg_q;

  // MULTIPLIER
  // Products arrive three steps after their operands are issued, from part
  // products of the operand halves. The cross products are split again by the
  // quarters of the low half, to give the part stage margin.
  localparam int unsigned QuarterW = HalfW / 2;
  mul_t                       mul_a_d;
  mul_t                       mul_b_d;
  mul_t                       mul_a_q;
  mul_t                       mul_b_q;
  logic        [ 2*HalfW-1:0] low_low_q;
  logic signed [QuarterW+TopW:0] low_high_q[2];
  logic signed [QuarterW+TopW:0] high_low_q[2];
  logic signed [  2*TopW-1:0] high_high_q;
  prod_t                      prod_q;

  // Small products with N, formed next to the multiplier
  localparam int unsigned NProdW = MulW - 1;

  logic [   NProdW-1:0] n_slope_q;
  logic [   NProdW-3:0] n_gain_low_q;  // N gain in two halves of N, joined at issue
  logic [   NProdW-3:0] n_gain_high_q;
  phase_cnt_t           n_gain_n_q;  // copy of N for the gain product

  // DIVIDER
  logic                 div_start;
  logic [DividendW-1:0] div_dividend;
  logic [ DivisorW-1:0] div_divisor;
  logic                 div_busy;
  logic                 div_done;
  logic [   RatioW-1:0] div_quot;

  ag_pest_divide #(
      .DividendW(DividendW),
      .DivisorW (DivisorW),
      .QuotW    (RatioW)
  ) u_divide (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .start_i   (div_start),
      .dividend_i(div_dividend),
      .divisor_i (div_divisor),
      .busy_o    (div_busy),
      .done_o    (div_done),
      .quotient_o(div_quot)
  );

  // INTERMEDIATE RESULTS
  logic        [    GainW-1:0] gain;
  logic signed [      PredW:0] base_x_q;  // base, inverted for a low side
  logic signed [      PredW:0] pred_sum_q;
  logic signed [    DiffW-1:0] l_moved_q;
  logic signed [    DiffW-1:0] c_moved_q;
  logic signed [    PredW-1:0] corr;
  logic signed [      PredW:0] pred;
  logic signed [    PredW-1:0] pred_sat;
  logic signed [    SdevW-1:0] sdev_use;
  logic signed [     MulW-1:0] cur_diff;
  logic signed [ChargeX8W-1:0] charge_x8;
  logic signed [ChargeX8W-1:0] charge_x8_q;
  logic signed [ SwingX8W-1:0] swing_x8;
  logic signed [ SwingX8W-1:0] swing_x8_q;
  logic signed [    ProdW-1:0] esr_drop;
  logic signed [ChargeX8W-1:0] charge_dir;
  logic signed [ChargeX8W-1:0] charge_dir_q;
  logic        [DividendW-1:0] charge_nine_q;  // nine times the directed charge
  logic signed [ SwingX8W-1:0] swing_dir;
  logic                        c_active;
  logic                        c_active_q;
  logic        [DividendW-1:0] c_dividend_q;
  logic        [ DivisorW-1:0] c_divisor_q;
  logic                        reject;
  eff_t                        l_target_q;

  assign gain = (prod_q >>> GainShift) > ProdW'((1 << GainW) - 1) ? '1 :
      GainW'(prod_q >>> GainShift);
  assign corr = PredW'(prod_q >>> CorrShift);
  // The base is kept inverted for a low side, so the sum needs no subtract
  // and the side only inverts the result (B - C = ~(~B + C)).
  assign pred = meas_q.first_high ? pred_sum_q : ~pred_sum_q;
  assign pred_sat = pred[PredW] != pred[PredW-1] ? {pred[PredW], {(PredW - 1) {~pred[PredW]}}} :
      PredW'(pred);
  assign sdev_use = meas_q.sdev > SdevUseHi ? SdevUseHi :
      meas_q.sdev < SdevUseLo ? SdevUseLo : meas_q.sdev;

  // Capacitor side: eight times the window charge less the end current over
  // the window, and eight times the swing of the capacitor voltage, in which
  // the ESR drop at the window start is taken against the end current.
  assign cur_diff = (MulW'(meas_q.isum_start) <<< EndLog2) - MulW'(meas_q.end_isum);
  assign charge_x8 = (ChargeX8W'(meas_q.end_charge) <<< 2) - ChargeX8W'(prod_q);
  assign esr_drop = (prod_q + EsrHalf) >>> EsrGainFracW;
  assign swing_x8 = (SwingX8W'(meas_q.dev_start) <<< EndLog2) - SwingX8W'(meas_q.end_dev) +
      SwingX8W'(esr_drop);
  assign charge_dir = meas_q.first_high ? charge_x8_q : -charge_x8_q;
  assign swing_dir = meas_q.first_high ? swing_x8_q : -swing_x8_q;
  assign c_active = meas_q.window && (swing_x8_q >= SwingMin || swing_x8_q <= -SwingMin);
  assign reject = pred_sat <= 0 || (c_active && (charge_dir_q <= 0 || swing_dir <= 0));

  function automatic eff_t eff_sat(prod_t product);
    prod_t scaled;
    scaled = product >>> RatioFracW;
    return scaled > $signed(EffTop) ? eff_t'(EffTop) : eff_t'(scaled);
  endfunction

  // DAMPED AND BOUNDED UPDATE
  // Both values are moved in the last clock of StepWaitC, C straight from the
  // quotient, and bounded in StepApply.
  logic signed [DiffW-1:0] l_step;
  logic signed [DiffW-1:0] l_moved;
  logic signed [DiffW-1:0] c_moved;
  logic signed [DiffW-1:0] c_moved_fit;
  logic signed [DiffW-1:0] c_hold;
  logic signed [DiffW-1:0] c_keep;
  logic signed [DiffW-1:0] c_top_rise;
  logic signed [DiffW-1:0] c_keep_q;
  logic signed [DiffW-1:0] c_keep_less_q;
  logic signed [DiffW-1:0] c_moved_top_q;
  logic        [ EffW-1:0] low_mask_q;
  logic        [ EffW-1:0] c_low_q;
  logic        [ EffW-1:0] quot_low;
  logic        [ EffW-1:0] c_rise;
  logic                    quot_over;
  logic                    c_borrow;
  logic signed [DiffW-1:0] l_min;
  logic signed [DiffW-1:0] l_max;
  logic signed [DiffW-1:0] c_min;
  logic signed [DiffW-1:0] c_max;

  assign l_step = ($signed(DiffW'(l_target_q)) - $signed(DiffW'(l_q))) >>> cfg_q.gain_shift;
  assign l_moved = $signed(DiffW'(l_q)) + l_step;

  // C is moved in the clock the quotient is done, too late for a subtract,
  // shift and add in a row. The damped step is therefore split as
  // c + ((t - c) >>> s) = (c - (c >> s)) + (t >> s) - (t mod 2^s < c mod 2^s),
  // with the terms of c formed at the start and the borrow selecting one of
  // two sums. A saturated quotient takes a sum formed at the start as well.
  assign quot_over = |div_quot[RatioW-1:EffW];
  assign quot_low = div_quot[EffW-1:0];
  assign c_rise = quot_low >> cfg_q.gain_shift;
  assign c_borrow = (quot_low & low_mask_q) < c_low_q;
  assign c_moved_fit = (c_borrow ? c_keep_less_q : c_keep_q) + $signed(DiffW'(c_rise));
  assign c_moved = c_active_q && div_done ? (quot_over ? c_moved_top_q : c_moved_fit) : c_hold;
  assign c_hold = $signed(DiffW'(c_q));
  assign c_keep = c_hold - $signed(DiffW'(c_q >> cfg_q.gain_shift));
  assign c_top_rise = $signed(DiffW'(EffTop[EffW-1:0] >> cfg_q.gain_shift));
  assign l_min = $signed(DiffW'(cfg_q.l_min_nh)) <<< EffFracW;
  assign l_max = $signed(DiffW'(cfg_q.l_max_nh)) <<< EffFracW;
  assign c_min = $signed(DiffW'(cfg_q.c_min_uf)) <<< EffFracW;
  assign c_max = $signed(DiffW'(cfg_q.c_max_uf)) <<< EffFracW;

  // STEPS
  always_comb begin
    step_d       = step_q;
    mul_a_d      = '0;
    mul_b_d      = '0;
    div_start    = 1'b0;
    div_dividend = '0;
    div_divisor  = '0;

    case (step_q)
      StepIdle: begin
        if (start_i) begin
          step_d = StepGain;
        end
      end
      StepGain: begin
        mul_a_d = MulW'(slope_up_q) + MulW'(slope_down_q);
        mul_b_d = MulW'(inv_vin_q);
        step_d  = StepBase;
      end
      StepBase: begin
        mul_a_d = MulW'(n_slope_q);
        mul_b_d = MulW'(meas_q.ramp_ticks);
        step_d  = StepEndCur;
      end
      StepEndCur: begin
        mul_a_d = MulW'(meas_q.end_load);
        mul_b_d = MulW'(meas_q.end_ticks);
        step_d  = StepEsr;
      end
      StepEsr: begin
        mul_a_d = MulW'(esr_gain_q);
        mul_b_d = cur_diff;
        step_d  = StepCorr;
      end
      StepCorr: begin
        mul_a_d = MulW'(n_gain_low_q) + (MulW'(n_gain_high_q) << 2);
        mul_b_d = MulW'(sdev_use);
        step_d  = StepCharge;
      end
      StepCharge: begin
        step_d = StepSwing;
      end
      StepSwing: begin
        step_d = StepPred;
      end
      StepPred: begin
        step_d = StepCheck;
      end
      StepCheck: begin
        if (div_busy) begin
          step_d = StepCheck;
        end else if (reject) begin
          step_d = StepIdle;
        end else begin
          div_start    = 1'b1;
          div_dividend = DividendW'(pred_sat) << PredPreShift;
          div_divisor  = DivisorW'(meas_q.ramp_rise);
          step_d       = StepWaitL;
        end
      end
      StepWaitL: begin
        if (div_done) begin
          mul_a_d = MulW'(l_q);
          mul_b_d = MulW'(div_quot);
          step_d  = StepMulL;
        end
      end
      StepMulL: begin
        step_d = StepSumL;
      end
      StepSumL: begin
        step_d = StepTakeL;
      end
      StepTakeL: begin
        if (c_active_q) begin
          div_start    = 1'b1;
          div_dividend = c_dividend_q;
          div_divisor  = c_divisor_q;
        end
        step_d = StepWaitC;
      end
      StepWaitC: begin
        if (!c_active_q || div_done) begin
          step_d = StepApply;
        end
      end
      StepApply: begin
        step_d = StepIdle;
      end
      default: begin
        step_d = StepIdle;
      end
    endcase

    if (cancel_i) begin
      step_d    = StepIdle;
      div_start = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q        <= StepIdle;
      mul_a_q       <= '0;
      mul_b_q       <= '0;
      low_low_q     <= '0;
      low_high_q    <= '{default: '0};
      high_low_q    <= '{default: '0};
      high_high_q   <= '0;
      prod_q        <= '0;
      n_slope_q     <= '0;
      n_gain_low_q  <= '0;
      n_gain_high_q <= '0;
      n_gain_n_q    <= '0;
      base_x_q      <= '0;
      pred_sum_q    <= '0;
      charge_x8_q   <= '0;
      swing_x8_q    <= '0;
      c_active_q    <= 1'b0;
      c_dividend_q  <= '0;
      charge_dir_q  <= '0;
      charge_nine_q <= '0;
      c_divisor_q   <= '0;
      l_target_q    <= '0;
      l_moved_q     <= '0;
      c_moved_q     <= '0;
      c_keep_q      <= '0;
      c_keep_less_q <= '0;
      c_moved_top_q <= '0;
      low_mask_q    <= '0;
      c_low_q       <= '0;
      meas_q        <= '0;
      n_q           <= '0;
      slope_up_q    <= '0;
      slope_down_q  <= '0;
      inv_vin_q     <= '0;
      esr_gain_q    <= '0;
      l_q           <= '0;
      c_q           <= '0;
      cfg_q         <= '0;
    end else begin
      step_q <= step_d;
      mul_a_q <= mul_a_d;
      mul_b_q <= mul_b_d;
      low_low_q <= mul_a_q[HalfW-1:0] * mul_b_q[HalfW-1:0];
      low_high_q[0] <= $signed({1'b0, mul_a_q[QuarterW-1:0]}) * $signed(mul_b_q[MulW-1:HalfW]);
      low_high_q[1] <= $signed({1'b0, mul_a_q[HalfW-1:QuarterW]}) * $signed(mul_b_q[MulW-1:HalfW]);
      high_low_q[0] <= $signed(mul_a_q[MulW-1:HalfW]) * $signed({1'b0, mul_b_q[QuarterW-1:0]});
      high_low_q[1] <= $signed(mul_a_q[MulW-1:HalfW]) * $signed({1'b0, mul_b_q[HalfW-1:QuarterW]});
      high_high_q <= $signed(mul_a_q[MulW-1:HalfW]) * $signed(mul_b_q[MulW-1:HalfW]);
      prod_q <= $signed({high_high_q, low_low_q}) +
          (ProdW'(low_high_q[0]) <<< HalfW) + (ProdW'(low_high_q[1]) <<< (HalfW + QuarterW)) +
          (ProdW'(high_low_q[0]) <<< HalfW) + (ProdW'(high_low_q[1]) <<< (HalfW + QuarterW));

      if (step_q == StepIdle && start_i) begin
        meas_q       <= meas_i;
        n_q          <= n_active_i;
        n_gain_n_q   <= n_active_i;
        slope_up_q   <= terms_i.slope_up;
        slope_down_q <= terms_i.slope_down;
        inv_vin_q    <= terms_i.inv_vin;
        esr_gain_q   <= terms_i.esr_gain;
        l_q          <= l_i;
        c_q          <= c_i;
        cfg_q        <= cfg_i;
      end

      if (step_q == StepBase) begin
        meas_q.end_charge <= meas_i.end_charge;
      end
      if (step_q == StepGain) begin
        n_slope_q <= NProdW'(n_q) * NProdW'(meas_q.first_high ? slope_up_q : slope_down_q);
        c_keep_q <= c_keep;
        c_keep_less_q <= c_keep - 1'b1;
        c_moved_top_q <= c_keep + c_top_rise;
        low_mask_q <= ~(EffW'('1) << cfg_q.gain_shift);
        c_low_q <= c_q & ~(EffW'('1) << cfg_q.gain_shift);
      end
      if (step_q == StepEsr) begin
        n_gain_low_q  <= (NProdW - 2)'(n_gain_n_q[1:0]) * (NProdW - 2)'(gain);
        n_gain_high_q <= (NProdW - 2)'(n_gain_n_q[3:2]) * (NProdW - 2)'(gain);
      end
      if (step_q == StepCorr) begin
        base_x_q <= meas_q.first_high ? (PredW + 1)'(PredW'(prod_q)) : ~(PredW + 1)'(PredW'(prod_q));
      end
      if (step_q == StepPred) begin
        pred_sum_q    <= base_x_q + (PredW + 1)'(corr);
        charge_nine_q <= DividendW'(charge_dir_q) * DividendW'(UfTimesSixteen);
      end
      if (step_q == StepCharge) begin
        charge_x8_q <= charge_x8;
      end
      if (step_q == StepSwing) begin
        swing_x8_q   <= swing_x8;
        charge_dir_q <= charge_dir;
      end
      if (step_q == StepCheck) begin
        c_active_q   <= c_active;
        c_dividend_q <= charge_nine_q >> EndLog2;
        c_divisor_q  <= DivisorW'(swing_dir);
      end
      if (step_q == StepTakeL) begin
        l_target_q <= eff_sat(prod_q);
      end
      if (step_q == StepWaitC) begin
        l_moved_q <= l_moved;
        c_moved_q <= c_moved;
      end
    end
  end

  function automatic eff_t bound(logic signed [DiffW-1:0] value, logic signed [DiffW-1:0] low,
                                 logic signed [DiffW-1:0] high);
    logic signed [DiffW-1:0] limited;
    limited = value > high ? high : value;
    limited = limited < low ? low : limited;
    return eff_t'(limited);
  endfunction

  assign busy_o = step_q != StepIdle;
  assign done_o = (step_q == StepApply || (step_q == StepCheck && !div_busy && reject)) &&
      !cancel_i;
  assign used_o = step_q == StepApply;
  assign l_o = bound(l_moved_q, l_min, l_max);
  assign c_o = bound(c_moved_q, c_min, c_max);

  // Fields checked before the start, and the plant terms the update does not use
  logic unused_inputs;
  assign unused_inputs = ^{meas_q.side, meas_q.first_len, meas_q.ramp_count,
                           meas_q.ramp_rise[ISumW], terms_i.valid, terms_i.duty_ff,
                           terms_i.inv_m1, terms_i.inv_m2, terms_i.inv_esr, terms_i.c_gain,
                           terms_i.inv_c, terms_i.inv_tau, sdev_use[SdevW-1:MulW],
                           charge_dir[ChargeX8W-1], swing_dir[SwingX8W-1],
                           esr_drop[ProdW-1:SwingX8W]};

  // CHECKS
  `AG_ASSERT_NEVER(StartWhileBusy, start_i && busy_o)
  `AG_ASSERT(LWithinBounds,
             used_o && l_min <= l_max |-> l_o >= eff_t'(l_min) && l_o <= eff_t'(l_max))
  `AG_ASSERT(CWithinBounds,
             used_o && c_min <= c_max |-> c_o >= eff_t'(c_min) && c_o <= eff_t'(c_max))
  `AG_ASSERT(RatioOperandsPositive, div_start |-> div_divisor != '0)
  `AG_ASSERT_KNOWN(StepKnown, step_q)
  `AG_COVER(Rejected, done_o && !used_o)
  `AG_COVER(CapacitorLeftAlone, used_o && !c_active_q)

endmodule
