// Solver state: deficits, projection to the takeover and the two radicands.
module ag_cbs_solver_state
  import ag_pkg::*;
#(
    localparam int unsigned DeltaW = 16,  // current LSB
    localparam int unsigned DvW = 13,  // voltage LSB
    localparam int unsigned TauW = 10,  // ticks
    localparam int unsigned MW = 26,  // Q10.16 current LSB per tick
    localparam int unsigned SW = MW + 1,
    localparam int unsigned PartW = 34,
    localparam int unsigned EsrPartW = 5,
    localparam int unsigned EsrParts = EsrGainW / EsrPartW,
    localparam int unsigned GainHalfW = CGainW / 2,
    localparam int unsigned XW = 28,  // Q17.10
    localparam int unsigned ZW = 29,  // Q18.10
    localparam int unsigned QW = 34,  // Q29.4
    localparam int unsigned RW = 40,  // Q30.10
    localparam int unsigned KW = 29,  // D m1, Q9.20
    localparam int unsigned DW = 24  // Q0.24
) (
    input logic clk_i,
    input logic rst_ni,
    // Stage 1
    input logic signed [DeltaW-1:0] delta_i,
    input logic signed [DvW-1:0] dv_i,
    input logic [TauW-1:0] tau_i,
    input logic signed [SW-1:0] slope_i,  // of the running interval
    input logic [MW-1:0] m1_i,
    input phase_cnt_t n_i,
    input duty_t duty_i,
    input logic [CGainW-1:0] c_gain_i,
    input logic [EsrParts-1:0][1:0][GainHalfW+EsrPartW-1:0] ce_parts_i,  // halves by fifths
    input logic [PartW-1:0] k_one_i,  // duty_ff slope_up, Q6.28
    input logic fine_i,  // the background k and D apply
    input logic [KW-1:0] k_fine_i,
    input logic [DW-1:0] duty_fine_i,
    input logic [MinTimeW-1:0] min_on_i,
    // Stage 3
    output logic signed [XW-1:0] delta_p_c_o,  // projected current deficit
    // Stage 11
    output logic signed [XW-1:0] delta_p_o,  // projected current deficit
    output logic signed [QW-1:0] charge_p_o,  // projected charge deficit
    output logic [RW-9:0] delta_sq_o,  // delta_p^2, Q30.2
    output logic signed [RW:0] rad_high_o,  // D delta_p^2 + 2 k Q'
    output logic signed [RW:0] rad_low_o,  // (1 - D) delta_p^2 - 2 k Q'
    output logic signed [ZW-1:0] off_zero_o,  // m1 0 - delta_p
    output logic signed [ZW-1:0] off_min_o,  // m1 min_on - delta_p
    output logic fine_o  // the plant's inverse slopes apply
);

  `include "ag_assert.svh"

  // WIDTHS
  // A 200 A step is about 2133 current LSB and its charge about 1e5 LSB ticks,
  // so Q' at Q29.4 and the radicands at Q30.10 (P up to 2^15) keep wide
  // margins. The fraction bits of delta_p and of the radicands are set by the
  // slowest slope, about 0.13 LSB per tick, where 0.1 LSB of P is one tick.
  localparam int unsigned CeW = 28;  // C ESR in ticks, Q16.12
  localparam int unsigned KOneW = 26;  // Q6.20
  localparam int unsigned CdvW = CGainW + DvW + 1;  // Q29.8
  localparam int unsigned DtauW = DeltaW + TauW + 1;
  localparam int unsigned StauW = SW + TauW;  // Q20.16
  localparam int unsigned Stau2W = StauW + TauW + 1;  // Q30.16
  localparam int unsigned YW = MW + MinTimeW;  // Q18.16
  localparam int unsigned CedW = DeltaW + CeW;  // Q32.12
  localparam int unsigned SqW = XW + XW - 1;  // Q34.20
  localparam int unsigned DaW = RW + 1 + DW;  // Q30.34
  localparam int unsigned KqW = QW + KW;  // Q38.24
  localparam int unsigned SumW = 40;

  typedef logic signed [XW-1:0] x_t;
  typedef logic signed [QW-1:0] q_t;
  typedef logic signed [RW:0] rad_t;

  localparam x_t XMax = x_t'((1 << (XW - 1)) - 1);
  localparam q_t QMax = {1'b0, {(QW - 1) {1'b1}}};
  localparam q_t QMin = {1'b1, {(QW - 1) {1'b0}}};
  localparam rad_t RadMax = {2'b00, {(RW - 1) {1'b1}}};
  localparam rad_t RadMin = {1'b1, {RW{1'b0}}};

  // STAGE 2: TERM PRODUCTS AND FIRST PRODUCTS
  // s tau is formed as shifted copies of s in four groups of three, three,
  // two and two bits of tau. Each group is a short sum of its own, and the
  // four are added in with delta in stage 3.
  localparam int unsigned StauGroups = 4;
  localparam int unsigned GroupW = SW + 3;
  localparam int unsigned Group1Lsb = 3;
  localparam int unsigned Group2Lsb = 6;
  localparam int unsigned Group3Lsb = 8;

  function automatic int unsigned group_lsb(int unsigned group);
    case (group)
      0: return 0;
      1: return Group1Lsb;
      2: return Group2Lsb;
      3: return Group3Lsb;
      default: return TauW;
    endcase
  endfunction

  typedef logic signed [GroupW-1:0] group_t;

  group_t stau_part[StauGroups];

  always_comb begin
    for (int group = 0; group < StauGroups; group++) begin
      stau_part[group] = '0;
      for (int i = group_lsb(group); i < group_lsb(group + 1); i++) begin
        stau_part[group] = stau_part[group] +
            (tau_i[i] ? (GroupW'(slope_i) <<< (i - group_lsb(group))) : '0);
      end
    end
  end

  logic        [  CeW+16:0] ce_full;
  logic        [     CeW:0] ce_round;
  logic        [   CeW-1:0] ce_q;
  logic        [    KW-1:0] k_low_q;  // D m1 in two halves of N, joined a stage later
  logic        [    KW-1:0] k_high_q;
  logic signed [ DtauW-1:0] dtau_q;
  group_t                   stau_part_q[StauGroups];
  logic signed [    SW-1:0] slope_b_q;
  logic        [2*TauW-1:0] tau_sq_q;
  logic signed [DeltaW-1:0] delta_b_q;
  duty_t                    duty_b_q;

  always_comb begin
    ce_full = '0;
    for (int part = 0; part < EsrParts; part++) begin
      for (int half = 0; half < 2; half++) begin
        ce_full = ce_full +
            ((CeW + 17)'(ce_parts_i[part][half]) << (part * EsrPartW + half * GainHalfW));
      end
    end
  end

  assign ce_round = (CeW + 1)'((ce_full + (CeW + 17)'(1 << 15)) >> 16);

  always_ff @(posedge clk_i) begin
    ce_q        <= ce_round[CeW] ? '1 : ce_round[CeW-1:0];
    k_low_q     <= fine_i ? k_fine_i : KW'(k_one_i[PartW-1:PartW-KOneW]) * KW'(n_i[1:0]);
    k_high_q    <= fine_i ? '0 : KW'(k_one_i[PartW-1:PartW-KOneW]) * KW'(n_i[PhaseCntW-1:2]);
    dtau_q      <= delta_i * $signed({1'b0, tau_i});
    stau_part_q <= stau_part;
    slope_b_q   <= slope_i;
    tau_sq_q    <= tau_i * tau_i;
    delta_b_q   <= delta_i;
    duty_b_q    <= duty_i;
  end

  // FINE TERMS
  logic          fine_b_q;
  logic          fine_c_q;
  logic [DW-1:0] duty_fine_b_q;
  logic [DW-1:0] duty_fine_c_q;

  always_ff @(posedge clk_i) begin
    fine_b_q      <= fine_i;
    fine_c_q      <= fine_b_q;
    duty_fine_b_q <= duty_fine_i;
    duty_fine_c_q <= duty_fine_b_q;
  end

  // The term k = D m1 equals (1 - D) m2, so both radicands share it.
  logic unused_bits;

  assign unused_bits = ^k_one_i[PartW-KOneW-1:0];

  // m1 min_on, ready in stage 3
  logic signed [YW:0] y_full;

  ag_cbs_solver_mul #(
      .AW(MW + 1),
      .BW(MinTimeW)
  ) u_mul_y (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .a_i   ($signed({1'b0, m1_i})),
      .b_i   (min_on_i),
      .p_o   (y_full[YW:0])
  );

  logic unused_y;

  assign unused_y = ^{y_full[YW], y_full[5:0]};

  // STAGE 3: PROJECTED CURRENT DEFICIT
  // s tau arrives as four partial products. The rounding half is placed in the
  // clear low bits of delta.
  logic signed [StauW+1:0] dp_full;
  logic signed [StauW-4:0] dp_round;
  x_t                      dp_sat;
  x_t                      dp_c_q;
  logic signed [ CdvW-1:0] cdv_c;
  logic signed [DtauW-1:0] dtau_c_q;
  logic        [   KW-1:0] k_c_q;
  duty_t                   duty_c_q;

  assign dp_full = (((StauW + 2)'(delta_b_q) <<< 16) | (StauW + 2)'(32)) -
      (StauW + 2)'(stau_part_q[0]) - ((StauW + 2)'(stau_part_q[1]) <<< Group1Lsb) -
      ((StauW + 2)'(stau_part_q[2]) <<< Group2Lsb) - ((StauW + 2)'(stau_part_q[3]) <<< Group3Lsb);
  assign dp_round = (StauW - 3)'(dp_full >>> 6);
  assign dp_sat   = (dp_round > (StauW - 3)'(XMax)) ? XMax :
      (dp_round < -(StauW - 3)'(XMax)) ? -XMax : x_t'(dp_round);

  always_ff @(posedge clk_i) begin
    dp_c_q   <= dp_sat;
    dtau_c_q <= dtau_q;
    k_c_q    <= k_low_q + (k_high_q << 2);
    duty_c_q <= duty_b_q;
  end

  // C_eff (vref - v), ready in stage 3
  logic signed [CGainW+DvW:0] cdv_full;

  ag_cbs_solver_mul #(
      .AW(DvW),
      .BW(CGainW)
  ) u_mul_cdv (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .a_i   (dv_i),
      .b_i   (c_gain_i),
      .p_o   (cdv_full[CGainW+DvW-1:0])
  );

  assign cdv_full[CGainW+DvW] = cdv_full[CGainW+DvW-1];
  assign cdv_c = cdv_full;

  // s tau^2 as s times tau^2, ready in stage 4
  logic signed [Stau2W-2:0] stau2;

  ag_cbs_solver_mul #(
      .AW(SW),
      .BW(2 * TauW)
  ) u_mul_stau2 (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .a_i   (slope_b_q),
      .b_i   (tau_sq_q),
      .p_o   (stau2)
  );

  // C ESR delta, ready in stage 4
  logic signed [CedW-1:0] ced;

  ag_cbs_solver_mul #(
      .AW(DeltaW),
      .BW(CeW)
  ) u_mul_ced (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .a_i   (delta_b_q),
      .b_i   (ce_q),
      .p_o   (ced)
  );

  // STAGE 4: PROJECTED CHARGE DEFICIT
  // Q' = C (vref - v) - C ESR delta + delta tau - s tau^2 / 2, in Q.4.
  logic signed [ SumW-1:0] q_sum;
  logic signed [ SumW-1:0] q_part_d_q;  // C_eff (vref - v) + delta tau
  logic        [   KW-1:0] k_d_q;
  logic        [   DW-1:0] duty_d_q;
  logic                    fine_d_q;
  x_t                      dp_d_q;
  logic signed [   ZW-1:0] off_zero_d_q;
  logic signed [   ZW-1:0] off_min_d_q;
  logic signed [   ZW+1:0] off_min_full;

  assign off_min_full = (ZW + 2)'($signed({1'b0, y_full[YW-1:6]})) - (ZW + 2)'(dp_c_q);

  always_ff @(posedge clk_i) begin
    q_part_d_q <= (SumW'(cdv_c) >>> 4) + (SumW'(dtau_c_q) <<< 4);
    k_d_q <= k_c_q;
    duty_d_q <= fine_c_q ? duty_fine_c_q : {duty_c_q, {(DW - DutyW) {1'b0}}};
    fine_d_q <= fine_c_q;
    dp_d_q <= dp_c_q;
    off_zero_d_q <= -(ZW'(dp_c_q));
    off_min_d_q  <= (off_min_full > (ZW + 2)'(2 ** (ZW - 1) - 1)) ? ZW'(2 ** (ZW - 1) - 1) :
        (off_min_full < -(ZW + 2)'(2 ** (ZW - 1) - 1)) ? -ZW'(2 ** (ZW - 1) - 1) :
        ZW'(off_min_full);
  end

  assign q_sum = q_part_d_q - SumW'(ced >>> 8) - SumW'(stau2 >>> 13);

  // delta_p^2, ready in stage 6
  // Both factors are signed, which spares the magnitude of delta_p. The
  // limit keeps the square below 2^54.
  logic signed [2*XW-1:0] sq_full;
  logic signed [ SqW-1:0] sq;

  ag_cbs_solver_mul #(
      .AW     (XW),
      .BW     (XW),
      .BSigned(1'b1),
      .APieces(3),
      .Latency(3)
  ) u_mul_sq (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .a_i   (dp_c_q),
      .b_i   (dp_c_q),
      .p_o   (sq_full)
  );

  assign sq = SqW'(sq_full);

  logic unused_square;

  assign unused_square = sq_full[2*XW-1];

  // STAGE 5: SUM OF Q'
  // The sum is registered ahead of its saturation, because the three-operand
  // add and the range test did not fit one clock together.
  logic signed [SumW-1:0] q_sum_e_q;
  logic        [  KW-1:0] k_e_q;
  logic        [  DW-1:0] duty_e_q;

  always_ff @(posedge clk_i) begin
    q_sum_e_q <= q_sum;
    k_e_q     <= k_d_q;
    duty_e_q  <= duty_d_q;
  end

  // STAGE 6: SATURATED Q'
  q_t            charge_f_q;
  logic [KW-1:0] k_f_q;
  logic [DW-1:0] duty_f_q;

  always_ff @(posedge clk_i) begin
    charge_f_q <= (q_sum_e_q > SumW'(QMax)) ? QMax :
        (q_sum_e_q < SumW'(QMin)) ? QMin : q_t'(q_sum_e_q);
    k_f_q <= k_e_q;
    duty_f_q <= duty_e_q;
  end

  // D delta_p^2 from delta_p^2 in Q30.10, ready in stage 9
  logic signed [SqW-1:0] sq_ten_wide;
  logic        [ RW-1:0] sq_sat;
  logic signed [DaW-1:0] da;

  assign sq_ten_wide = sq >>> 10;
  assign sq_sat      = (sq_ten_wide > SqW'({RW{1'b1}})) ? '1 : RW'(sq_ten_wide);

  ag_cbs_solver_mul #(
      .AW     (RW + 1),
      .BW     (DW),
      .APieces(3),
      .Latency(3)
  ) u_mul_da (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .a_i   ($signed({1'b0, sq_sat})),
      .b_i   (duty_f_q),
      .p_o   (da)
  );

  // k Q', ready in stage 9
  // k and Q' are both cut in three pieces, which keeps the part products short.
  logic signed [  KqW:0] kq_full;
  logic signed [KqW-1:0] kq;

  ag_cbs_solver_mul #(
      .AW     (KW + 1),
      .BW     (QW),
      .BSigned(1'b1),
      .APieces(3),
      .BPieces(3),
      .Latency(3)
  ) u_mul_kq (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .a_i   ($signed({1'b0, k_f_q})),
      .b_i   (charge_f_q),
      .p_o   (kq_full)
  );

  assign kq = KqW'(kq_full);

  logic unused_kq;

  assign unused_kq = kq_full[KqW];

  // STAGES 7 TO 9: ALIGN
  logic signed [SqW-1:0] sq_g_q;
  logic signed [SqW-1:0] sq_h_q;
  logic signed [SqW-1:0] sq_i_q;

  always_ff @(posedge clk_i) begin
    sq_g_q <= sq;
    sq_h_q <= sq_g_q;
    sq_i_q <= sq_h_q;
  end

  // STAGE 10: RADICAND SUMS
  // Both are in Q.10. The high side adds only the low 43 bits of k Q', next
  // to the range test of the whole. D delta_p^2 lies in [0, 2^40), so a k Q'
  // above 2^40 or below -2^41 saturates the sum either way. Each sum is added
  // in a low and a high half, and the carry of the low half goes into the high
  // one in stage 11, ahead of the saturation.
  localparam int unsigned RadSumW = KqW - 13 + 2;
  localparam int unsigned RadHighW = RW + 3;
  localparam int unsigned HighLowW = RadHighW / 2;
  localparam int unsigned LowLowW = RadSumW / 2;

  typedef logic signed [RadSumW-1:0] rad_sum_t;
  typedef logic signed [RadHighW-1:0] rad_high_t;

  localparam rad_high_t KqHigh = rad_high_t'(1) <<< RW;
  localparam rad_high_t KqLow = -(rad_high_t'(1) <<< (RW + 1));

  rad_sum_t  sq_ten;
  rad_sum_t  da_ten;
  rad_sum_t  kq_ten;
  rad_high_t da_short;
  rad_high_t kq_short;
  rad_sum_t  da_not;  // ~x + 1 = -x, both ones go into the low half
  rad_sum_t  kq_not;

  assign sq_ten   = RadSumW'(sq_i_q >>> 10);
  assign da_ten   = RadSumW'(da >>> 24);
  assign kq_ten   = RadSumW'(kq >>> 13);
  assign da_short = rad_high_t'(da_ten);
  assign kq_short = rad_high_t'(kq_ten);
  assign da_not   = ~da_ten;
  assign kq_not   = ~kq_ten;

  logic     [           HighLowW:0] high_low_q;
  logic     [RadHighW-HighLowW-1:0] high_high_q;
  logic     [          LowLowW+1:0] low_low_q;
  logic     [  RadSumW-LowLowW-1:0] low_high_q;
  rad_sum_t                         sq_ten_q;
  logic                             kq_over_q;
  logic                             kq_under_q;

  always_ff @(posedge clk_i) begin
    high_low_q <= (HighLowW + 1)'(da_short[HighLowW-1:0]) + (HighLowW + 1)'(kq_short[HighLowW-1:0]);
    high_high_q <= da_short[RadHighW-1:HighLowW] + kq_short[RadHighW-1:HighLowW];
    low_low_q   <= (LowLowW + 2)'(sq_ten[LowLowW-1:0]) + (LowLowW + 2)'(da_not[LowLowW-1:0]) +
        (LowLowW + 2)'(kq_not[LowLowW-1:0]) + (LowLowW + 2)'(2);
    low_high_q <= sq_ten[RadSumW-1:LowLowW] + da_not[RadSumW-1:LowLowW] + kq_not[RadSumW-1:LowLowW];
    sq_ten_q <= sq_ten;
    kq_over_q <= kq_ten > RadSumW'(KqHigh);
    kq_under_q <= kq_ten < RadSumW'(KqLow);
  end

  // STAGE 11: RADICANDS
  // Saturation keeps the sign, which picks the side.
  rad_high_t          rad_high_short;
  rad_sum_t           rad_high_sum;
  rad_sum_t           rad_low_sum;
  rad_t               rad_high_q;
  rad_t               rad_low_q;
  logic      [RW-9:0] delta_sq_q;

  assign rad_high_short = {
    high_high_q + (RadHighW - HighLowW)'(high_low_q[HighLowW]), high_low_q[HighLowW-1:0]
  };
  assign rad_high_sum = RadSumW'(rad_high_short);
  assign rad_low_sum = {
    low_high_q + (RadSumW - LowLowW)'(low_low_q[LowLowW+1:LowLowW]), low_low_q[LowLowW-1:0]
  };

  always_ff @(posedge clk_i) begin
    rad_high_q <= kq_over_q ? RadMax : kq_under_q ? RadMin :
        (rad_high_sum > RadSumW'(RadMax)) ? RadMax :
        (rad_high_sum < RadSumW'(RadMin)) ? RadMin : rad_t'(rad_high_sum);
    rad_low_q <= (rad_low_sum > RadSumW'(RadMax)) ? RadMax :
        (rad_low_sum < RadSumW'(RadMin)) ? RadMin : rad_t'(rad_low_sum);
    delta_sq_q <= (sq_ten_q > RadSumW'(RadMax)) ? '1 : (RW - 8)'(sq_ten_q >>> 8);
  end

  // ALIGN TO STAGE 11
  ag_cbs_solver_delay #(
      .Width(XW),
      .Depth(7)
  ) u_delay_delta (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(dp_d_q),
      .data_o(delta_p_o)
  );

  ag_cbs_solver_delay #(
      .Width(QW),
      .Depth(5)
  ) u_delay_charge (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(charge_f_q),
      .data_o(charge_p_o)
  );

  ag_cbs_solver_delay #(
      .Width(2 * ZW),
      .Depth(7)
  ) u_delay_off (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i({off_zero_d_q, off_min_d_q}),
      .data_o({off_zero_o, off_min_o})
  );

  ag_cbs_solver_delay #(
      .Width(1),
      .Depth(7)
  ) u_delay_fine (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(fine_d_q),
      .data_o(fine_o)
  );

  assign delta_p_c_o = dp_c_q;
  assign delta_sq_o = delta_sq_q;
  assign rad_high_o = rad_high_q;
  assign rad_low_o  = rad_low_q;

  // ASSERTIONS
  `AG_ASSERT_NEVER(SqNegative_A, !$isunknown(sq) && sq < 0)
  `AG_ASSERT_NEVER(DaNegative_A, !$isunknown(da) && da < 0)
  // The two radicands add up to delta_p^2 unless one of them saturated.
  logic rad_exact;

  assign rad_exact = (rad_high_q != RadMax) && (rad_low_q != RadMax) && (rad_high_q != RadMin) &&
      (rad_low_q != RadMin) && (delta_sq_q != '1);

  `AG_ASSERT_NEVER(RadSum_A, !$isunknown({rad_high_q, rad_low_q, delta_sq_q})
                   && rad_exact && (((rad_high_q + rad_low_q) >>> 8) != (RW + 1)'($signed
                   ({2'b00, delta_sq_q}))))

endmodule
