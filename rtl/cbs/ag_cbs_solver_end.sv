// End condition: the total ripple at the end of the override, as a change of the last interval.
module ag_cbs_solver_end
  import ag_pkg::*;
#(
    localparam int unsigned InvTW = 21,  // Q0.28
    localparam int unsigned MW = 26,  // Q10.16 current LSB per tick
    localparam int unsigned CycW = 20,  // Q0.20 cycle
    localparam int unsigned TqW = 20  // signed Q15.4 ticks
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    // Stage 1
    input  logic        [       InvTW-1:0]        inv_period_i,
    input  phase_cnt_t                            n_i,
    input  logic        [          MW-1:0]        m1_i,
    input  logic        [          MW-1:0]        m2_i,
    input  logic        [       InvMW-1:0]        inv_m1_i,
    input  logic        [       InvMW-1:0]        inv_m2_i,
    // Stage 9
    input  logic        [NumPhases-1:0][CycW-1:0] phase_i,      // carrier phase at the takeover
    input  phase_mask_t                           take_i,
    input  logic        [        CycW-1:0]        duty_i,
    input  logic        [          CycW:0]        duty_rest_i,
    input  period_t                               period_i,
    // Stage 39, instants in Q.4 ticks, limited and not negative
    input  logic signed [         TqW-1:0]        t_on_i,
    input  logic signed [         TqW-1:0]        t_hold_i,
    input  logic signed [         TqW-1:0]        t_off_i,
    // Stage 46
    output logic signed [         TqW-1:0]        on_change_o,  // r_end / m1
    output logic signed [         TqW-1:0]        off_change_o  // -r_end / m2
);

  `include "ag_assert.svh"

  localparam int unsigned StTerms = 9;
  localparam int unsigned StEnd = 39;
  localparam int unsigned StCoef = StEnd + 4;  // coefficients meet the sums
  localparam int unsigned SumW = CycW + 3;  // Q3.20
  localparam int unsigned RatioW = 24;  // Q8.16
  localparam int unsigned RatioProdW = MW + 1 + InvMW;  // Q.36
  localparam int unsigned RatioShift = 20;
  localparam int unsigned TnW = 27;  // Q11.16 ticks per cycle
  localparam int unsigned TermCoefW = 31;  // Q15.16
  localparam int unsigned TermW = TermCoefW + 1 + SumW + 1;  // Q.36
  localparam int unsigned TsumW = TqW + 1;
  localparam int unsigned EndProdW = TsumW + InvTW;

  typedef logic signed [TqW-1:0] tq_t;
  typedef logic [TermCoefW-1:0] coef_t;

  // 1 / N in Q0.16, rounded up so that T / N never falls short
  function automatic logic [16:0] inv_count(phase_cnt_t n);
    case (n)
      phase_cnt_t'(1): inv_count = 17'(65536);
      phase_cnt_t'(2): inv_count = 17'(32768);
      phase_cnt_t'(3): inv_count = 17'(21846);
      phase_cnt_t'(4): inv_count = 17'(16384);
      phase_cnt_t'(5): inv_count = 17'(13108);
      phase_cnt_t'(6): inv_count = 17'(10923);
      phase_cnt_t'(7): inv_count = 17'(9363);
      default: inv_count = 17'(8192);
    endcase
  endfunction

  // COEFFICIENTS
  // The change of the high-side time is (T / N) (S_on - (m2 / m1) S_off + (D / 2) dn)
  // and that of the low-side time -(T / N) ((m1 / m2) S_on - S_off + ((1 - D) / 2) dn),
  // with S_on and S_off the carrier phases summed over the phases on each side
  // of the carrier and dn the phases low less the phases high.
  logic [16:0] inv_n_b_q;

  always_ff @(posedge clk_i) begin
    inv_n_b_q <= inv_count(n_i);
  end

  logic [16:0] inv_n_i;

  ag_cbs_solver_delay #(
      .Width(17),
      .Depth(StTerms - 2)
  ) u_delay_n (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(inv_n_b_q),
      .data_o(inv_n_i)
  );

  // Stage 10: T / N
  logic [PeriodW+17:0] t_per_n;
  logic [TnW-1:0] t_per_n_j_q;
  logic [CycW-1:0] duty_j_q;
  logic [CycW:0] duty_rest_j_q;

  assign t_per_n = (PeriodW + 18)'(period_i) * (PeriodW + 18)'(inv_n_i);

  always_ff @(posedge clk_i) begin
    t_per_n_j_q   <= TnW'(t_per_n);
    duty_j_q      <= duty_i;
    duty_rest_j_q <= duty_rest_i;
  end

  // T / N is at most 667 ticks, below 2^10 in Q.16.
  logic unused_t_per_n;

  assign unused_t_per_n = ^t_per_n[PeriodW+17:TnW];

  // Stages 11 and 12: D T / (2 N) and (1 - D) T / (2 N)
  logic signed [TnW+CycW+1:0] half_on;
  logic signed [TnW+CycW+1:0] half_off;

  ag_cbs_solver_mul #(
      .AW(TnW + 1),
      .BW(CycW + 1)
  ) u_mul_half_on (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .a_i   ($signed({1'b0, t_per_n_j_q})),
      .b_i   ({1'b0, duty_j_q}),
      .p_o   (half_on)
  );

  ag_cbs_solver_mul #(
      .AW(TnW + 1),
      .BW(CycW + 1)
  ) u_mul_half_off (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .a_i   ($signed({1'b0, t_per_n_j_q})),
      .b_i   (duty_rest_j_q),
      .p_o   (half_off)
  );

  // Slope ratios m2 / m1 and m1 / m2 in Q8.16, each slope times the other's
  // inverse, ready in stage 4 and held to stage 16. Only a request with the
  // plant's inverse slopes has phases that take part, and the other requests
  // leave the ratios unused.
  logic signed [RatioProdW-1:0] ratio_on_prod;
  logic signed [RatioProdW-1:0] ratio_off_prod;

  ag_cbs_solver_mul #(
      .AW(MW + 1),
      .BW(InvMW)
  ) u_mul_ratio_on (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .a_i   ($signed({1'b0, m2_i})),
      .b_i   (inv_m1_i),
      .p_o   (ratio_on_prod)
  );

  ag_cbs_solver_mul #(
      .AW(MW + 1),
      .BW(InvMW)
  ) u_mul_ratio_off (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .a_i   ($signed({1'b0, m1_i})),
      .b_i   (inv_m2_i),
      .p_o   (ratio_off_prod)
  );

  logic [RatioW-1:0] ratio_on_d_q;
  logic [RatioW-1:0] ratio_off_d_q;

  always_ff @(posedge clk_i) begin
    ratio_on_d_q <= (ratio_on_prod[RatioProdW-1:RatioW+RatioShift] != '0) ? '1 :
        ratio_on_prod[RatioW+RatioShift-1:RatioShift];
    ratio_off_d_q <= (ratio_off_prod[RatioProdW-1:RatioW+RatioShift] != '0) ? '1 :
        ratio_off_prod[RatioW+RatioShift-1:RatioShift];
  end

  logic unused_ratio;

  assign unused_ratio = ^{ratio_on_prod[RatioShift-1:0], ratio_off_prod[RatioShift-1:0]};

  logic [RatioW-1:0] ratio_on_p_q;
  logic [RatioW-1:0] ratio_off_p_q;

  ag_cbs_solver_delay #(
      .Width(2 * RatioW),
      .Depth(16 - 4)
  ) u_delay_ratio (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i({ratio_on_d_q, ratio_off_d_q}),
      .data_o({ratio_on_p_q, ratio_off_p_q})
  );

  // Stages 17 and 18: (T / N) times the ratios, Q15.16
  logic [TnW-1:0] t_per_n_p;

  ag_cbs_solver_delay #(
      .Width(TnW),
      .Depth(16 - 10)
  ) u_delay_t_per_n (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(t_per_n_j_q),
      .data_o(t_per_n_p)
  );

  logic signed [TnW+RatioW:0] cross_on;
  logic signed [TnW+RatioW:0] cross_off;

  ag_cbs_solver_mul #(
      .AW(TnW + 1),
      .BW(RatioW)
  ) u_mul_cross_on (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .a_i   ($signed({1'b0, t_per_n_p})),
      .b_i   (ratio_on_p_q),
      .p_o   (cross_on)
  );

  ag_cbs_solver_mul #(
      .AW(TnW + 1),
      .BW(RatioW)
  ) u_mul_cross_off (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .a_i   ($signed({1'b0, t_per_n_p})),
      .b_i   (ratio_off_p_q),
      .p_o   (cross_off)
  );

  coef_t cross_on_s_q;
  coef_t cross_off_s_q;
  coef_t half_on_m_q;
  coef_t half_off_m_q;

  always_ff @(posedge clk_i) begin
    cross_on_s_q  <= (cross_on[TnW+RatioW:TermCoefW+16] != '0) ? '1 : cross_on[TermCoefW+15:16];
    cross_off_s_q <= (cross_off[TnW+RatioW:TermCoefW+16] != '0) ? '1 : cross_off[TermCoefW+15:16];
    half_on_m_q   <= TermCoefW'(half_on >>> (CycW + 1));
    half_off_m_q  <= TermCoefW'(half_off >>> (CycW + 1));
  end

  logic unused_cross;

  assign unused_cross = ^{cross_on[15:0], cross_off[15:0], half_on[CycW:0], half_off[CycW:0]};

  // Coefficients held to the stage of the sums
  coef_t t_per_n_e;
  coef_t half_on_e;
  coef_t half_off_e;
  coef_t cross_on_e;
  coef_t cross_off_e;

  ag_cbs_solver_delay #(
      .Width(2 * TermCoefW),
      .Depth(StCoef - 13)
  ) u_delay_coef_early (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i({half_on_m_q, half_off_m_q}),
      .data_o({half_on_e, half_off_e})
  );

  ag_cbs_solver_delay #(
      .Width(TermCoefW),
      .Depth(StCoef - 16)
  ) u_delay_coef_period (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(TermCoefW'(t_per_n_p)),
      .data_o(t_per_n_e)
  );

  ag_cbs_solver_delay #(
      .Width(2 * TermCoefW),
      .Depth(StCoef - 19)
  ) u_delay_coef_late (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i({cross_on_s_q, cross_off_s_q}),
      .data_o({cross_on_e, cross_off_e})
  );

  // STAGES 40 AND 41: CYCLES FROM THE TAKEOVER TO THE END
  logic [InvTW-1:0] inv_period_e;

  ag_cbs_solver_delay #(
      .Width(InvTW),
      .Depth(StEnd)
  ) u_delay_inv_period (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(inv_period_i),
      .data_o(inv_period_e)
  );

  logic [TsumW-1:0] t_sum_q;

  always_ff @(posedge clk_i) begin
    t_sum_q <= TsumW'(t_on_i) + TsumW'(t_hold_i) + TsumW'(t_off_i);
  end

  logic [EndProdW-1:0] end_prod;
  logic [CycW-1:0] end_cycles_q;

  assign end_prod = EndProdW'(t_sum_q) * EndProdW'(inv_period_e);

  // Q.4 ticks times Q0.28 is Q.32
  always_ff @(posedge clk_i) begin
    end_cycles_q <= end_prod[31-:CycW];
  end

  logic unused_end;

  assign unused_end = ^{end_prod[EndProdW-1:32], end_prod[31-CycW:0]};

  // STAGE 42: CARRIER PHASE OF EACH PHASE AT THE END
  logic [NumPhases-1:0][CycW-1:0] phase_e;
  phase_mask_t take_e;
  logic [CycW-1:0] duty_e;

  ag_cbs_solver_delay #(
      .Width(NumPhases * CycW + NumPhases + CycW),
      .Depth(StEnd + 2 - StTerms)
  ) u_delay_phase (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i({phase_i, take_i, duty_i}),
      .data_o({phase_e, take_e, duty_e})
  );

  logic [NumPhases-1:0][CycW-1:0] phase_end;
  logic [NumPhases-1:0][CycW-1:0] part_on_q;
  logic [NumPhases-1:0][CycW-1:0] part_off_q;
  logic [NumPhases-1:0] count_on_q;
  logic [NumPhases-1:0] count_off_q;

  always_comb begin
    for (int p = 0; p < NumPhases; p++) begin
      phase_end[p] = phase_e[p] + end_cycles_q;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < NumPhases; p++) begin
      count_on_q[p]  <= take_e[p] && (phase_end[p] < duty_e);
      count_off_q[p] <= take_e[p] && !(phase_end[p] < duty_e);
      part_on_q[p]   <= (take_e[p] && (phase_end[p] < duty_e)) ? phase_end[p] : '0;
      part_off_q[p]  <= (take_e[p] && !(phase_end[p] < duty_e)) ? phase_end[p] - duty_e : '0;
    end
  end

  // STAGE 43: SUMS OVER THE PHASES
  logic [SumW-1:0] sum_on;
  logic [SumW-1:0] sum_off;
  logic [PhaseCntW-1:0] count_on_sum;
  logic [PhaseCntW-1:0] count_off_sum;
  logic [SumW-1:0] sum_on_q;
  logic [SumW-1:0] sum_off_q;
  logic [PhaseCntW-1:0] count_on_sum_q;
  logic [PhaseCntW-1:0] count_off_sum_q;

  always_comb begin
    sum_on = '0;
    sum_off = '0;
    count_on_sum = '0;
    count_off_sum = '0;
    for (int p = 0; p < NumPhases; p++) begin
      sum_on = sum_on + SumW'(part_on_q[p]);
      sum_off = sum_off + SumW'(part_off_q[p]);
      count_on_sum = count_on_sum + PhaseCntW'(count_on_q[p]);
      count_off_sum = count_off_sum + PhaseCntW'(count_off_q[p]);
    end
  end

  always_ff @(posedge clk_i) begin
    sum_on_q        <= sum_on;
    sum_off_q       <= sum_off;
    count_on_sum_q  <= count_on_sum;
    count_off_sum_q <= count_off_sum;
  end

  // STAGES 44 AND 45: TERMS IN Q.36 TICKS
  logic signed [TermW-2:0] on_term_on;  // T / N times S_on
  logic signed [TermW-2:0] on_term_off;
  logic signed [TermW-2:0] off_term_on;
  logic signed [TermW-2:0] off_term_off;

  ag_cbs_solver_mul #(
      .AW     (TermCoefW + 1),
      .BW     (SumW),
      .APieces(3),
      .BPieces(3)
  ) u_mul_on_sum_on (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .a_i   ($signed({1'b0, t_per_n_e})),
      .b_i   (sum_on_q),
      .p_o   (on_term_on)
  );

  ag_cbs_solver_mul #(
      .AW     (TermCoefW + 1),
      .BW     (SumW),
      .APieces(3),
      .BPieces(3)
  ) u_mul_on_sum_off (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .a_i   ($signed({1'b0, cross_on_e})),
      .b_i   (sum_off_q),
      .p_o   (on_term_off)
  );

  ag_cbs_solver_mul #(
      .AW     (TermCoefW + 1),
      .BW     (SumW),
      .APieces(3),
      .BPieces(3)
  ) u_mul_off_sum_on (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .a_i   ($signed({1'b0, cross_off_e})),
      .b_i   (sum_on_q),
      .p_o   (off_term_on)
  );

  ag_cbs_solver_mul #(
      .AW     (TermCoefW + 1),
      .BW     (SumW),
      .APieces(3),
      .BPieces(3)
  ) u_mul_off_sum_off (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .a_i   ($signed({1'b0, t_per_n_e})),
      .b_i   (sum_off_q),
      .p_o   (off_term_off)
  );

  logic signed [TermW-1:0] on_count_r_q;
  logic signed [TermW-1:0] off_count_r_q;

  // The count terms are half T / N times dn. Its magnitude has four bits, so
  // the products are two pairs of shifted copies, added up in the next clock
  // with the sign of dn.
  localparam int unsigned CountProdW = TermCoefW + PhaseCntW;

  function automatic logic [CountProdW-1:0] pair(coef_t coef, logic [1:0] bits, int unsigned shift);
    return (bits[0] ? (CountProdW'(coef) << shift) : '0) + (bits[1] ? (CountProdW'(coef) << (shift + 1)) : '0);
  endfunction

  logic signed [PhaseCntW:0] count_diff;
  logic [PhaseCntW-1:0] count_mag;

  assign count_diff = $signed({1'b0, count_off_sum_q}) - $signed({1'b0, count_on_sum_q});
  assign count_mag  = (count_diff < 0) ? PhaseCntW'(-count_diff) : PhaseCntW'(count_diff);

  logic [CountProdW-1:0] on_pair_low_q;
  logic [CountProdW-1:0] on_pair_high_q;
  logic [CountProdW-1:0] off_pair_low_q;
  logic [CountProdW-1:0] off_pair_high_q;
  logic count_neg_q;

  always_ff @(posedge clk_i) begin
    on_pair_low_q   <= pair(half_on_e, count_mag[1:0], 0);
    on_pair_high_q  <= pair(half_on_e, count_mag[3:2], 2);
    off_pair_low_q  <= pair(half_off_e, count_mag[1:0], 0);
    off_pair_high_q <= pair(half_off_e, count_mag[3:2], 2);
    count_neg_q     <= count_diff < 0;
  end

  logic [CountProdW-1:0] on_count_mag;
  logic [CountProdW-1:0] off_count_mag;

  assign on_count_mag  = on_pair_low_q + on_pair_high_q;
  assign off_count_mag = off_pair_low_q + off_pair_high_q;

  always_ff @(posedge clk_i) begin
    on_count_r_q  <= count_neg_q ? -(TermW'(on_count_mag) <<< CycW) : TermW'(on_count_mag) <<< CycW;
    off_count_r_q <= count_neg_q ? -(TermW'(off_count_mag) <<< CycW) : TermW'(off_count_mag) <<< CycW;
  end

  // STAGE 46: CHANGES IN Q.4 TICKS
  localparam tq_t TqMax = {1'b0, {(TqW - 1) {1'b1}}};
  localparam tq_t TqMin = {1'b1, {(TqW - 1) {1'b0}}};

  function automatic tq_t to_tq(logic signed [TermW+1:0] value);
    logic signed [TermW+1:0] shifted;
    shifted = (value + (TermW + 2)'(1 << (CycW + 11))) >>> (CycW + 12);
    return (shifted > (TermW + 2)'(TqMax)) ? TqMax : (shifted < (TermW + 2)'(TqMin)) ? TqMin :
        tq_t'(shifted);
  endfunction

  tq_t on_change_q;
  tq_t off_change_q;

  always_ff @(posedge clk_i) begin
    on_change_q <= to_tq((TermW + 2)'(on_term_on) - (TermW + 2)'(on_term_off) +
                         (TermW + 2)'(on_count_r_q));
    off_change_q <= to_tq((TermW + 2)'(off_term_off) - (TermW + 2)'(off_term_on) -
                          (TermW + 2)'(off_count_r_q));
  end

  assign on_change_o  = on_change_q;
  assign off_change_o = off_change_q;

endmodule
