// Per-phase current window: ramp margins, limit test and the hold level from each phase's carrier.
module ag_cbs_solver_window
  import ag_pkg::*;
#(
    localparam int unsigned XW = 28,  // Q17.10 current LSB
    localparam int unsigned RW = 40,  // Q30.10 current LSB squared
    localparam int unsigned CycW = 20,  // Q0.20 cycle
    localparam int unsigned EW = 23,  // signed Q2.20 cycle
    localparam int unsigned MtW = 24,  // Q16.8 current LSB per cycle
    localparam int unsigned CurW = 30,  // signed Q17.12 current LSB
    localparam int unsigned CurFracW = 12,
    localparam int unsigned CycLsbW = 32,  // Q0.32 cycles per current LSB
    localparam int unsigned TqW = 20,  // signed Q15.4 ticks
    localparam int unsigned InvTW = 21  // Q0.28
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    // Stage 1
    input  logic        [      InvMW-1:0]         inv_m1_i,
    input  logic        [      InvMW-1:0]         inv_m2_i,
    input  logic        [      InvTW-1:0]         inv_period_i,
    // Stage 3
    input  logic signed [         XW-1:0]         delta_p_i,
    // Stage 8
    input  phase_cnt_t                            n_i,
    input  ival_t                                 i_max_i,
    input  ival_t                                 i_min_i,
    input  isum_val_t                             i_load_i,
    // Stage 9
    input  logic signed [NumPhases-1:0][CurW-1:0] offset_i,        // o_j with its deviation
    input  logic signed [       CurW-1:0]         o_max_i,
    input  logic signed [       CurW-1:0]         o_min_i,
    input  logic signed [       CurW-1:0]         o_mean_i,        // sum of o_j over N
    input  logic signed [       CurW-1:0]         carried_i,       // ripple carried to the takeover
    input  logic        [NumPhases-1:0][CycW-1:0] phase_i,
    input  phase_mask_t                           take_i,
    input  logic        [        MtW-1:0]         m1t_i,
    input  logic        [        MtW-1:0]         m2t_i,
    input  logic        [       CycW-1:0]         duty_i,
    input  logic        [         CycW:0]         duty_rest_i,
    input  logic        [       CycW-1:0]         duty_prod_i,
    input  period_t                               period_i,
    // Stage 11
    input  logic                                  high_i,          // side of the switching curve
    input  logic        [         RW-1:0]         rad_i,           // radicand of that side
    // Stage 13
    output logic                                  limited_o,       // P above the ramp margin
    output logic        [       CycW-1:0]         ramp_fraction_o, // of the ramp bound, in cycles
    // Stage 19
    output logic        [       CycW-1:0]         start_fraction_o, // of G, in cycles
    // Stage 22
    input  logic signed [     CurW+3:0]         ripple_start_i,  // summed ripple at the hold's start
    input  logic signed [     CurW+3:0]         ripple_takeover_i, // and at the takeover
    // Stage 23
    output logic signed [     CurW+3:0]         hold_level_o,    // level held, saturated where used
    output logic signed [        TqW-1:0]         first_o,         // first ramp of the limited solution
    output logic                                  lowered_o        // the hold bound lowered H
);

  `include "ag_assert.svh"

  localparam int unsigned AW = 26;  // signed Q15.10 current LSB
  localparam int unsigned RampW = 32;  // signed Q11.20 cycles
  localparam int unsigned RampShift = 42 - CycW;  // Q.42 product to Q.20
  localparam int unsigned CycFracW = CycLsbW - 3;  // 1 / (m T) is below 1 / 8
  localparam int unsigned CycProdW = AW + CycFracW;  // Q.42
  localparam int unsigned FineProdW = InvMW + InvTW + 1;  // Q.48
  localparam int unsigned SqInW = CurW - CurFracW + 8;  // margins in Q.8 for the limit test
  localparam int unsigned HsqW = 2 * SqInW;  // Q.16
  localparam int unsigned StartW = EW + 4;
  localparam int unsigned DropW = StartW + MtW + 1;  // Q.28
  localparam int unsigned GtW = StartW + PeriodW + 1;  // Q.20 ticks
  localparam int unsigned TrW = RampW + PeriodW + 1;  // Q.20 ticks
  localparam int unsigned RateProdW = EW + CycW + 1;  // Q.40

  typedef logic signed [EW-1:0] e_t;
  typedef logic signed [CurW-1:0] cur_t;
  typedef logic signed [AW-1:0] a_t;
  typedef logic signed [RampW-1:0] ramp_t;
  typedef logic signed [TqW-1:0] tq_t;
  typedef logic signed [StartW-1:0] start_t;

  localparam cur_t CurMax = {1'b0, {(CurW - 1) {1'b1}}};
  localparam cur_t CurMin = {1'b1, {(CurW - 1) {1'b0}}};
  localparam a_t AMax = {1'b0, {(AW - 1) {1'b1}}};
  localparam a_t AMin = {1'b1, {(AW - 1) {1'b0}}};
  localparam ramp_t RampMax = {1'b0, {(RampW - 1) {1'b1}}};
  localparam ramp_t RampMin = {1'b1, {(RampW - 1) {1'b0}}};
  localparam tq_t TqMax = {1'b0, {(TqW - 1) {1'b1}}};
  localparam tq_t TqMin = {1'b1, {(TqW - 1) {1'b0}}};
  localparam e_t EMax = {1'b0, {(EW - 1) {1'b1}}};
  localparam e_t EMin = {1'b1, {(EW - 1) {1'b0}}};

  // The value is in range when its top five bits agree.
  function automatic cur_t cur_sat(logic signed [CurW+3:0] value);
    if (value[CurW+3:CurW-1] != '0 && value[CurW+3:CurW-1] != '1) begin
      return value[CurW+3] ? CurMin : CurMax;
    end
    return cur_t'(value);
  endfunction

  function automatic a_t a_sat(logic signed [AW+3:0] value);
    if (value[AW+3:AW-1] != '0 && value[AW+3:AW-1] != '1) begin
      return value[AW+3] ? AMin : AMax;
    end
    return a_t'(value);
  endfunction

  function automatic logic signed [XW-1:0] x_sat(logic signed [AW+3:0] value);
    localparam logic signed [XW-1:0] XMax = {1'b0, {(XW - 1) {1'b1}}};
    return (value > (AW + 4)'(XMax)) ? XMax : (value < -(AW + 4)'(XMax)) ? -XMax :
        XW'(value);
  endfunction

  function automatic tq_t tq_sat(logic signed [TrW+1:0] value);
    return (value > (TrW + 2)'(TqMax)) ? TqMax : (value < (TrW + 2)'(TqMin)) ? TqMin : tq_t'(value);
  endfunction

  // CYCLES PER CURRENT LSB, READY IN STAGE 3
  // 1 / (m T) is the plant's inverse slope times 1 / T, which keeps the ramp
  // bound exact over many cycles. Without the plant's inverse slopes no phase
  // takes part, so no other source is needed.
  logic signed [FineProdW-1:0] cyc_m1_prod;
  logic signed [FineProdW-1:0] cyc_m2_prod;

  ag_cbs_solver_mul #(
      .AW(InvMW + 1),
      .BW(InvTW)
  ) u_mul_cyc_m1 (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .a_i   ($signed({1'b0, inv_m1_i})),
      .b_i   (inv_period_i),
      .p_o   (cyc_m1_prod)
  );

  ag_cbs_solver_mul #(
      .AW(InvMW + 1),
      .BW(InvTW)
  ) u_mul_cyc_m2 (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .a_i   ($signed({1'b0, inv_m2_i})),
      .b_i   (inv_period_i),
      .p_o   (cyc_m2_prod)
  );

  // The product is below 1 / 8, so Q0.32 holds it.
  logic [CycLsbW-1:0] cyc_m1_j;
  logic [CycLsbW-1:0] cyc_m2_j;

  ag_cbs_solver_delay #(
      .Width(2 * CycLsbW),
      .Depth(6)
  ) u_delay_cyc (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i({CycLsbW'(cyc_m1_prod >>> 16), CycLsbW'(cyc_m2_prod >>> 16)}),
      .data_o({cyc_m1_j, cyc_m2_j})
  );

  logic unused_cyc;

  assign unused_cyc = ^{cyc_m1_prod[15:0], cyc_m2_prod[15:0]};

  // CYCLES PER CURRENT LSB OF BOTH SLOPES, READY IN STAGE 11
  // 1 / ((m1 + m2) T) is (1 - D) / (m1 T), which turns a phase's drop below
  // the extreme into cycles of the hold bound.
  localparam int unsigned UnitProdW = CycFracW + 1 + CycW + 1;  // Q.52

  logic signed [UnitProdW-1:0] unit_prod;

  ag_cbs_solver_mul #(
      .AW(CycFracW + 1),
      .BW(CycW + 1)
  ) u_mul_unit (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .a_i   ($signed({1'b0, cyc_m1_j[CycFracW-1:0]})),
      .b_i   (duty_rest_i),
      .p_o   (unit_prod)
  );

  // The drop multipliers register their own copies of the unit's last stage.
  logic [CycFracW-1:0] unit_ahead;

  ag_cbs_solver_delay #(
      .Width(CycFracW),
      .Depth(1)
  ) u_delay_unit (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(unit_prod[CycW+:CycFracW]),
      .data_o(unit_ahead)
  );

  logic unused_unit;

  assign unused_unit = ^{unit_prod[UnitProdW-1:CycW+CycFracW], unit_prod[CycW-1:0]};

  // STAGE 10: RAMP MARGINS AND THE CURRENT TO THE RAMP BOUND
  // H_r = N I_MAX - o_max + o_mean - i_load on the high side, and
  // i_load - N I_MIN + o_min - o_mean on the low side, and a = H_r + delta' or
  // H_r - delta' from the same terms. The ramp starts from the sum at the
  // takeover, so the ripple carried there is taken off delta'.
  logic signed [XW-1:0] delta_i;

  ag_cbs_solver_delay #(
      .Width(XW),
      .Depth(6)
  ) u_delay_delta (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(delta_p_i),
      .data_o(delta_i)
  );

  // The load terms come a clock early, and their products are registered.
  logic signed [ISumW:0] n_max;
  logic signed [ISumW:0] n_min;
  logic signed [CurW+3:0] base_high;
  logic signed [CurW+3:0] base_low;

  assign n_max = (ISumW + 1)'($signed({1'b0, n_i})) * (ISumW + 1)'(i_max_i);
  assign n_min = (ISumW + 1)'($signed({1'b0, n_i})) * (ISumW + 1)'(i_min_i);

  always_ff @(posedge clk_i) begin
    base_high <= ((CurW + 4)'(n_max) - (CurW + 4)'(i_load_i)) <<< CurFracW;
    base_low  <= ((CurW + 4)'(i_load_i) - (CurW + 4)'(n_min)) <<< CurFracW;
  end

  cur_t hr_high_j_q;
  cur_t hr_low_j_q;
  a_t a_high_j_q;
  a_t a_low_j_q;
  logic [CycLsbW-1:0] cyc_m1_j_q;
  logic [CycLsbW-1:0] cyc_m2_j_q;

  logic signed [CurW+3:0] margin_high;
  logic signed [CurW+3:0] margin_low;

  assign margin_high = base_high - (CurW + 4)'(o_max_i) + (CurW + 4)'(o_mean_i);
  assign margin_low  = base_low + (CurW + 4)'(o_min_i) - (CurW + 4)'(o_mean_i);

  logic signed [AW+3:0] carried_ten;
  logic signed [XW-1:0] delta_j_q;  // delta' at the takeover

  assign carried_ten = carried_i >>> (CurFracW - 10);

  // The a sums are taken whole, at the margin's scale, as one carry-save sum
  // ahead of a carry-select adder. o_mean comes straight from a register, and
  // a ripple through the margin and then through delta' would not meet the
  // clock. A multiple of four added before the shift gives the same result as
  // its quarter added after it, so the result is exact.
  localparam int unsigned SumW = CurW + 4;
  localparam int unsigned SumLowW = SumW / 2;

  typedef logic [SumW-1:0] sum_word_t;

  function automatic sum_word_t select_add(input sum_word_t x, input sum_word_t y);
    logic [SumLowW:0] low;
    logic [SumW-SumLowW-1:0] high_zero;
    logic [SumW-SumLowW-1:0] high_one;
    low = {1'b0, x[SumLowW-1:0]} + {1'b0, y[SumLowW-1:0]};
    high_zero = x[SumW-1:SumLowW] + y[SumW-1:SumLowW];
    high_one = x[SumW-1:SumLowW] + y[SumW-1:SumLowW] + 1'b1;
    return {low[SumLowW] ? high_one : high_zero, low[SumLowW-1:0]};
  endfunction

  // Five words and a constant two, which completes two of them as negations
  function automatic sum_word_t sum_six(input sum_word_t a, input sum_word_t b,
                                        input sum_word_t c, input sum_word_t d,
                                        input sum_word_t e);
    sum_word_t two;
    sum_word_t sum_abc;
    sum_word_t carry_abc;
    sum_word_t sum_de;
    sum_word_t carry_de;
    sum_word_t sum_mid;
    sum_word_t carry_mid;
    sum_word_t sum_last;
    sum_word_t carry_last;
    two        = sum_word_t'(2);
    sum_abc    = a ^ b ^ c;
    carry_abc  = ((a & b) | (a & c) | (b & c)) << 1;
    sum_de     = d ^ e ^ two;
    carry_de   = ((d & e) | (d & two) | (e & two)) << 1;
    sum_mid    = sum_abc ^ carry_abc ^ sum_de;
    carry_mid  = ((sum_abc & carry_abc) | (sum_abc & sum_de) | (carry_abc & sum_de)) << 1;
    sum_last   = sum_mid ^ carry_mid ^ carry_de;
    carry_last = ((sum_mid & carry_mid) | (sum_mid & carry_de) | (carry_mid & carry_de)) << 1;
    return select_add(sum_last, carry_last);
  endfunction

  sum_word_t delta_four;
  sum_word_t carried_four;
  sum_word_t a_high_whole;
  sum_word_t a_low_whole;
  logic signed [AW+3:0] a_high_sum;
  logic signed [AW+3:0] a_low_sum;

  assign delta_four = sum_word_t'(delta_i) << (CurFracW - 10);
  assign carried_four = sum_word_t'(carried_ten) << (CurFracW - 10);
  assign a_high_whole = sum_six(base_high, ~sum_word_t'(o_max_i), sum_word_t'(o_mean_i),
                                delta_four, ~carried_four);
  assign a_low_whole = sum_six(base_low, sum_word_t'(o_min_i), ~sum_word_t'(o_mean_i),
                               ~delta_four, carried_four);
  assign a_high_sum = a_high_whole[CurFracW-10+:AW+4];
  assign a_low_sum = a_low_whole[CurFracW-10+:AW+4];

  logic unused_whole;

  assign unused_whole = ^{a_high_whole[SumW-1-:2], a_high_whole[CurFracW-11:0],
                          a_low_whole[SumW-1-:2], a_low_whole[CurFracW-11:0]};

  always_ff @(posedge clk_i) begin
    hr_high_j_q <= cur_sat(margin_high);
    hr_low_j_q  <= cur_sat(margin_low);
    a_high_j_q  <= a_sat(a_high_sum);
    a_low_j_q   <= a_sat(a_low_sum);
    delta_j_q   <= x_sat((AW + 4)'(delta_i) - carried_ten);
    cyc_m1_j_q  <= cyc_m1_j;
    cyc_m2_j_q  <= cyc_m2_j;
  end

  // STAGES 11 AND 12: RAMP BOUND IN CYCLES OF BOTH SIDES, t_r / T = a / (m T),
  // AND THE MARGINS SQUARED
  logic signed [CycProdW-1:0] ramp_high;
  logic signed [CycProdW-1:0] ramp_low;

  ag_cbs_solver_mul #(
      .AW     (AW),
      .BW     (CycFracW),
      .APieces(3)
  ) u_mul_ramp_high (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .a_i   (a_high_j_q),
      .b_i   (cyc_m1_j_q[CycFracW-1:0]),
      .p_o   (ramp_high)
  );

  ag_cbs_solver_mul #(
      .AW     (AW),
      .BW     (CycFracW),
      .APieces(3)
  ) u_mul_ramp_low (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .a_i   (a_low_j_q),
      .b_i   (cyc_m2_j_q[CycFracW-1:0]),
      .p_o   (ramp_low)
  );

  logic unused_cyc_top;

  assign unused_cyc_top = ^{cyc_m1_j_q[CycLsbW-1:CycFracW], cyc_m2_j_q[CycLsbW-1:CycFracW]};

  logic signed [HsqW-1:0] hr_high_sq;
  logic signed [HsqW-1:0] hr_low_sq;

  ag_cbs_solver_mul #(
      .AW     (SqInW),
      .BW     (SqInW),
      .BSigned(1'b1)
  ) u_mul_hr_high (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .a_i   (SqInW'(hr_high_j_q >>> (CurFracW - 8))),
      .b_i   (SqInW'(hr_high_j_q >>> (CurFracW - 8))),
      .p_o   (hr_high_sq)
  );

  ag_cbs_solver_mul #(
      .AW     (SqInW),
      .BW     (SqInW),
      .BSigned(1'b1)
  ) u_mul_hr_low (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .a_i   (SqInW'(hr_low_j_q >>> (CurFracW - 8))),
      .b_i   (SqInW'(hr_low_j_q >>> (CurFracW - 8))),
      .p_o   (hr_low_sq)
  );

  cur_t hr_high_l;
  cur_t hr_low_l;

  ag_cbs_solver_delay #(
      .Width(2 * CurW),
      .Depth(2)
  ) u_delay_hr (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i({hr_high_j_q, hr_low_j_q}),
      .data_o({hr_high_l, hr_low_l})
  );

  // The side arrives in stage 11 and is carried from there.
  logic high_l_q;
  logic [RW-1:0] rad_l_q;

  always_ff @(posedge clk_i) begin
    high_l_q <= high_i;
    rad_l_q  <= rad_i;
  end

  // STAGE 13: LIMIT TEST AND THE CARRIER EDGE OF EACH PHASE AT THE RAMP BOUND
  // The peak leaves the window when P > H_r, that is when the radicand is
  // above H_r^2. High first, e is -q in the high part of the carrier (the last
  // rising edge) and 1 - q in the low part (the next one). Low first, e is
  // D - q. A ramp bound that saturates is far beyond every time maximum, so
  // its fraction is taken from the product as it is.
  cur_t [NumPhases-1:0] offset_l;
  cur_t o_max_l;
  cur_t o_min_l;
  logic [NumPhases-1:0][CycW-1:0] phase_l;
  phase_mask_t take_l;
  logic [CycW-1:0] duty_l;
  logic [CycW:0] duty_rest_l;
  logic [CycW-1:0] duty_prod_l;
  logic [MtW-1:0] m1t_l;
  logic [MtW-1:0] m2t_l;
  period_t period_l;
  logic signed [XW-1:0] delta_l;

  ag_cbs_solver_delay #(
      .Width(NumPhases * CurW + 2 * CurW + NumPhases * CycW + NumPhases + 3 * CycW + 1 + 2 * MtW + PeriodW),
      .Depth(3)
  ) u_delay_side_terms (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i({
        offset_i,
        o_max_i,
        o_min_i,
        phase_i,
        take_i,
        duty_i,
        duty_rest_i,
        duty_prod_i,
        m1t_i,
        m2t_i,
        period_i
      }),
      .data_o({
        offset_l,
        o_max_l,
        o_min_l,
        phase_l,
        take_l,
        duty_l,
        duty_rest_l,
        duty_prod_l,
        m1t_l,
        m2t_l,
        period_l
      })
  );

  ag_cbs_solver_delay #(
      .Width(XW),
      .Depth(2)
  ) u_delay_delta_l (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(delta_j_q),
      .data_o(delta_l)
  );

  logic signed [CycProdW-1:0] ramp_sel;
  logic signed [CycProdW-RampShift-1:0] ramp_wide;
  logic [CycW-1:0] ramp_fraction;
  logic [CycW-1:0] phase_end[NumPhases];

  assign ramp_sel      = high_l_q ? ramp_high : ramp_low;
  assign ramp_wide     = ramp_sel[CycProdW-1:RampShift];
  assign ramp_fraction = ramp_sel[RampShift+:CycW];

  always_comb begin
    for (int p = 0; p < NumPhases; p++) begin
      phase_end[p] = phase_l[p] + ramp_fraction;
    end
  end

  logic unused_ramp;

  assign unused_ramp = ^{ramp_high[RampShift-1:0], ramp_low[RampShift-1:0], ramp_sel[RampShift-1:0]};

  logic limited_m_q;
  e_t [NumPhases-1:0] edge_m_q;
  a_t [NumPhases-1:0] drop_m_q;  // offset below the extreme, in current
  logic [CycW:0] rate_m_q;  // 1 - D high first, D low first
  cur_t hr_m_q;
  logic [MtW-1:0] mt_m_q;
  ramp_t ramp_m_q;
  phase_mask_t take_m_q;
  period_t period_m_q;
  logic [CycW-1:0] duty_prod_m_q;
  logic signed [XW:0] present_m_q;  // level of the present current over the load, -x

  always_ff @(posedge clk_i) begin
    limited_m_q <= high_l_q ?
        (hr_high_l <= 0) || (HsqW'($signed({1'b0, rad_l_q, 6'b0})) > hr_high_sq) :
        (hr_low_l <= 0) || (HsqW'($signed({1'b0, rad_l_q, 6'b0})) > hr_low_sq);
    for (int p = 0; p < NumPhases; p++) begin
      if (!high_l_q) begin
        edge_m_q[p] <= e_t'(duty_l) - e_t'(phase_end[p]);
      end else if (phase_end[p] < duty_l) begin
        edge_m_q[p] <= -e_t'(phase_end[p]);
      end else begin
        edge_m_q[p] <= e_t'(1 << CycW) - e_t'(phase_end[p]);
      end
      drop_m_q[p] <= a_sat((AW + 4)'((high_l_q ? offset_l[p] - o_max_l : o_min_l - offset_l[p]) >>>
                                     (CurFracW - 10)));
    end
    rate_m_q      <= high_l_q ? duty_rest_l : (CycW + 1)'(duty_l);
    hr_m_q        <= high_l_q ? hr_high_l : hr_low_l;
    mt_m_q        <= high_l_q ? m1t_l : m2t_l;
    ramp_m_q      <= (ramp_wide > (CycProdW - RampShift)'(RampMax)) ? RampMax :
        (ramp_wide < (CycProdW - RampShift)'(RampMin)) ? RampMin : ramp_t'(ramp_wide);
    take_m_q      <= take_l;
    period_m_q    <= period_l;
    duty_prod_m_q <= duty_prod_l;
    present_m_q   <= high_l_q ? -(XW + 1)'(delta_l) : (XW + 1)'(delta_l);
  end

  // The squares are below 2^(HsqW - 1) and the radicand below 2^40 in Q.10.
  logic unused_sq;

  assign unused_sq = hr_high_sq[HsqW-1] ^ hr_low_sq[HsqW-1];

  // STAGES 14 AND 15: RATE TIMES EDGE, RAMP BOUND IN TICKS, DROPS IN CYCLES
  // A drop is normalized here rather than with the offsets, because the
  // deviations of the phases' means make it a current.
  logic signed [CycProdW-1:0] drop_cyc[NumPhases];

  for (genvar p = 0; p < NumPhases; p++) begin : g_drop
    ag_cbs_solver_mul #(
        .AW     (AW),
        .BW     (CycFracW),
        .APieces(3),
        .BEarly (1'b1)
    ) u_mul_drop (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .a_i   (drop_m_q[p]),
        .b_i   (unit_ahead),
        .p_o   (drop_cyc[p])
    );
  end

  logic signed [RateProdW-1:0] edge_rate[NumPhases];

  for (genvar p = 0; p < NumPhases; p++) begin : g_rate
    ag_cbs_solver_mul #(
        .AW     (EW),
        .BW     (CycW + 1),
        .APieces(3)
    ) u_mul_rate (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .a_i   (edge_m_q[p]),
        .b_i   (rate_m_q),
        .p_o   (edge_rate[p])
    );
  end

  logic signed [TrW-1:0] ramp_ticks;

  ag_cbs_solver_mul #(
      .AW(RampW),
      .BW(PeriodW)
  ) u_mul_ramp_ticks (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .a_i   (ramp_m_q),
      .b_i   (period_m_q),
      .p_o   (ramp_ticks[RampW+PeriodW-1:0])
  );

  assign ramp_ticks[TrW-1] = ramp_ticks[RampW+PeriodW-1];

  e_t [NumPhases-1:0] edge_n_q;
  e_t [NumPhases-1:0] edge_o_q;
  phase_mask_t take_n_q;
  phase_mask_t take_o_q;
  logic [CycW-1:0] duty_prod_n_q;
  logic [CycW-1:0] duty_prod_o_q;
  logic bound_n_q;

  // The hold bound needs a level above the load and a ramp bound after the
  // takeover. Past the ramp bound already, the current has no earlier hold
  // start to give, so G stays zero.
  always_ff @(posedge clk_i) begin
    bound_n_q     <= (hr_m_q > 0) && (ramp_m_q > 0);
    edge_n_q      <= edge_m_q;
    edge_o_q      <= edge_n_q;
    take_n_q      <= take_m_q;
    take_o_q      <= take_n_q;
    duty_prod_n_q <= duty_prod_m_q;
    duty_prod_o_q <= duty_prod_n_q;
  end

  // Each drop in cycles, saturated to the range of the edges. A drop beyond
  // it leaves the phase in bounds either way.
  logic signed [CycProdW-RampShift-1:0] drop_wide[NumPhases];
  e_t [NumPhases-1:0] drop_o;

  always_comb begin
    for (int p = 0; p < NumPhases; p++) begin
      drop_wide[p] = drop_cyc[p][CycProdW-1:RampShift];
      drop_o[p] = (drop_wide[p] > (CycProdW - RampShift)'(EMax)) ? EMax :
          (drop_wide[p] < (CycProdW - RampShift)'(EMin)) ? EMin : e_t'(drop_wide[p]);
    end
  end

  logic unused_drop_cyc;

  always_comb begin
    unused_drop_cyc = 1'b0;
    for (int p = 0; p < NumPhases; p++) unused_drop_cyc ^= ^drop_cyc[p][RampShift-1:0];
  end

  // STAGE 16: START NEEDED BEFORE THE EDGE, u = drop + rate e + D (1 - D)
  // This is the excess over the bound divided by (m1 + m2) T.
  logic signed [EW+2:0] need_p_q[NumPhases];
  e_t [NumPhases-1:0] edge_p_q;
  phase_mask_t take_p_q;

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < NumPhases; p++) begin
      need_p_q[p] <= (EW + 3)'(drop_o[p]) + (EW + 3)'(edge_rate[p] >>> CycW) +
          (EW + 3)'($signed({1'b0, duty_prod_o_q}));
    end
    edge_p_q <= edge_o_q;
    take_p_q <= take_o_q;
  end

  // STAGE 17: EARLIEST START EACH PHASE ALLOWS
  // A phase still ramping at the bound is out when it needs any time. One
  // that has turned is out when it needs more than the time to its edge.
  start_t start_q_q[NumPhases];
  logic [NumPhases-1:0] out_q_q;

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < NumPhases; p++) begin
      if (take_p_q[p] && ((edge_p_q[p] <= 0) ? (need_p_q[p] > 0) :
                          (need_p_q[p] > (EW + 3)'(edge_p_q[p])))) begin
        out_q_q[p]   <= 1'b1;
        start_q_q[p] <= StartW'(edge_p_q[p]) - StartW'(need_p_q[p]);
      end else begin
        out_q_q[p]   <= 1'b0;
        start_q_q[p] <= '0;
      end
    end
  end

  // STAGES 18 AND 19: G, THE EARLIEST OF THEM, FROM TWO OF FOUR
  start_t [1:0] earliest_r_q;
  logic lowered_r_q;

  function automatic start_t earlier(start_t a, start_t b);
    return (a < b) ? a : b;
  endfunction

  always_ff @(posedge clk_i) begin
    for (int h = 0; h < 2; h++) begin
      earliest_r_q[h] <= earlier(earlier(start_q_q[4*h], start_q_q[4*h+1]),
                                 earlier(start_q_q[4*h+2], start_q_q[4*h+3]));
    end
    lowered_r_q <= |out_q_q;
  end

  cur_t hr_r;
  logic [MtW-1:0] mt_r;
  period_t period_r;
  logic bound_r;

  ag_cbs_solver_delay #(
      .Width(1),
      .Depth(4)
  ) u_delay_bound (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(bound_n_q),
      .data_o(bound_r)
  );

  ag_cbs_solver_delay #(
      .Width(CurW + MtW + PeriodW),
      .Depth(5)
  ) u_delay_level (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i({hr_m_q, mt_m_q, period_m_q}),
      .data_o({hr_r, mt_r, period_r})
  );

  start_t earliest_s_q;
  logic lowered_s_q;
  logic bound_s_q;
  cur_t hr_s_q;
  logic [MtW-1:0] mt_s_q;
  period_t period_s_q;

  always_ff @(posedge clk_i) begin
    earliest_s_q <= !bound_r ? '0 :
        (earliest_r_q[1] < earliest_r_q[0]) ? earliest_r_q[1] : earliest_r_q[0];
    lowered_s_q  <= lowered_r_q && bound_r;
    bound_s_q    <= bound_r;
    hr_s_q       <= hr_r;
    mt_s_q       <= mt_r;
    period_s_q   <= period_r;
  end

  // STAGES 20 AND 21: m G AND G T
  logic signed [DropW-1:0] level_drop;
  logic signed [GtW-1:0] start_ticks;

  ag_cbs_solver_mul #(
      .AW     (StartW),
      .BW     (MtW),
      .APieces(3)
  ) u_mul_level_drop (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .a_i   (earliest_s_q),
      .b_i   (mt_s_q),
      .p_o   (level_drop[StartW+MtW-1:0])
  );

  ag_cbs_solver_mul #(
      .AW(StartW),
      .BW(PeriodW)
  ) u_mul_start_ticks (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .a_i   (earliest_s_q),
      .b_i   (period_s_q),
      .p_o   (start_ticks[StartW+PeriodW-1:0])
  );

  assign level_drop[DropW-1]  = level_drop[StartW+MtW-1];
  assign start_ticks[GtW-1]   = start_ticks[StartW+PeriodW-1];

  tq_t ramp_u;
  cur_t hr_u;
  logic lowered_u;
  logic bound_u;

  ag_cbs_solver_delay #(
      .Width(TqW),
      .Depth(6)
  ) u_delay_ramp (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(tq_sat((TrW + 2)'(ramp_ticks >>> (CycW - 4)))),
      .data_o(ramp_u)
  );

  ag_cbs_solver_delay #(
      .Width(CurW + 2),
      .Depth(2)
  ) u_delay_hr_u (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i({hr_s_q, lowered_s_q, bound_s_q}),
      .data_o({hr_u, lowered_u, bound_u})
  );

  // STAGE 22: H AND THE FIRST RAMP
  logic signed [CurW+3:0] level_drop_cur;
  logic signed [CurW+3:0] hold_level_v_q;
  tq_t first_v_q;
  logic lowered_v_q;
  logic bound_v_q;

  assign level_drop_cur = level_drop[CycW+8-CurFracW+CurW+3:CycW+8-CurFracW];

  always_ff @(posedge clk_i) begin
    hold_level_v_q <= (CurW + 4)'(hr_u) + level_drop_cur;
    first_v_q      <= tq_sat((TrW + 2)'(ramp_u) + (TrW + 2)'(start_ticks >>> (CycW - 4)));
    lowered_v_q    <= lowered_u;
    bound_v_q      <= bound_u;
  end

  // Side held to stage 22, and the fractions the hold average takes
  logic high_v;
  logic [CycW-1:0] ramp_fraction_m_q;

  always_ff @(posedge clk_i) begin
    ramp_fraction_m_q <= ramp_fraction;
  end

  ag_cbs_solver_delay #(
      .Width(1),
      .Depth(10)
  ) u_delay_high_avg (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(high_l_q),
      .data_o(high_v)
  );

  // STAGE 23: HOLD NO EARLIER THAN THE TAKEOVER
  // A start before the takeover means the hold is due at once, so the first
  // ramp has no length and the level is the present current, H = -x.
  logic signed [XW:0] present_v;

  ag_cbs_solver_delay #(
      .Width(XW + 1),
      .Depth(9)
  ) u_delay_present (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(present_m_q),
      .data_o(present_v)
  );

  logic start_past;
  logic signed [CurW+3:0] hold_level_w_q;
  tq_t first_w_q;
  logic lowered_w_q;

  assign start_past = bound_v_q && (first_v_q < 0);

  // The sum holds the level at the hold's start less the summed ripple there,
  // on either side of the load. A hold that would start before the takeover
  // starts there. The three sums are taken in parallel and picked by the
  // start's sign afterwards, because that sign has a wide fan-out.
  logic signed [CurW+3:0] level_present;
  logic signed [CurW+3:0] sum_present;
  logic signed [CurW+3:0] sum_held_takeover;
  logic signed [CurW+3:0] sum_held_start;

  assign level_present = (CurW + 4)'(present_v) <<< (CurFracW - 10);
  assign sum_present = high_v ? level_present - ripple_takeover_i :
      level_present + ripple_takeover_i;
  assign sum_held_takeover = high_v ? hold_level_v_q - ripple_takeover_i :
      hold_level_v_q + ripple_takeover_i;
  assign sum_held_start = high_v ? hold_level_v_q - ripple_start_i :
      hold_level_v_q + ripple_start_i;

  always_ff @(posedge clk_i) begin
    hold_level_w_q <= (first_v_q >= 0) ? sum_held_start :
        bound_v_q ? sum_present : sum_held_takeover;
    first_w_q      <= start_past ? '0 : first_v_q;
    lowered_w_q    <= lowered_v_q;
  end

  logic unused_drop;

  assign unused_drop = ^{level_drop[DropW-1:CycW+8-CurFracW+CurW+4], level_drop[CycW+7-CurFracW:0]};

  // OUTPUTS
  assign limited_o = limited_m_q;
  assign hold_level_o = hold_level_w_q;
  assign first_o = first_w_q;
  assign lowered_o = lowered_w_q;
  assign ramp_fraction_o = ramp_fraction_m_q;
  assign start_fraction_o = earliest_s_q[CycW-1:0];

  // ASSERTIONS
  `AG_ASSERT_NEVER(StartAhead_A, !$isunknown(earliest_s_q) && earliest_s_q > 0)

endmodule
