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
    input  logic                                  high_i,       // high side first
    input  logic                                  limited_i,
    // Stage 46
    output logic signed [         TqW-1:0]        on_change_o,  // (r_end - r_held) / m1
    output logic signed [         TqW-1:0]        off_change_o, // (r_held - r_end) / m2
    // Stage 42, one phase
    output logic        [        CycW-1:0]        end_pos_o,    // carrier phase at the end
    output logic        [        CycW-1:0]        held_pos_o,   // and at the hold's end
    output logic                                  held_o,       // a limited result
    output logic                                  single_o,     // one phase takes part of one
    output logic                                  high_o,
    output logic        [        CycW-1:0]        duty_o,
    output logic        [          CycW:0]        duty_rest_o,  // 1 - D
    output period_t                               period_o
);

  `include "ag_assert.svh"

  localparam int unsigned StTerms = 9;
  localparam int unsigned StEnd = 39;
  localparam int unsigned StCoef = StEnd + 4;  // coefficients meet the sums
  localparam int unsigned SumW = CycW + 4;  // signed Q3.20, end less hold's end
  localparam int unsigned RatioW = 24;  // Q8.16
  localparam int unsigned RatioProdW = MW + 1 + InvMW;  // Q.36
  localparam int unsigned RatioShift = 20;
  localparam int unsigned TnW = 27;  // Q11.16 ticks per cycle
  localparam int unsigned TermCoefW = 31;  // Q15.16
  localparam int unsigned TermW = TermCoefW + 1 + SumW;  // Q.36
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
  logic [PeriodW-1:0] period_j_q;
  logic [CycW-1:0] duty_j_q;
  logic [CycW:0] duty_rest_j_q;

  assign t_per_n = (PeriodW + 18)'(period_i) * (PeriodW + 18)'(inv_n_i);

  always_ff @(posedge clk_i) begin
    t_per_n_j_q   <= TnW'(t_per_n);
    period_j_q    <= period_i;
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
  // Each product takes its own copy of the delay's last stage, because one
  // register feeding both missed the clock on its fanout.
  logic [TnW-1:0] t_per_n_o;
  logic [TnW-1:0] t_per_n_p;

  ag_cbs_solver_delay #(
      .Width(TnW),
      .Depth(16 - 10 - 1)
  ) u_delay_t_per_n (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(t_per_n_j_q),
      .data_o(t_per_n_o)
  );

  (* keep *) logic [TnW-1:0] t_per_n_on_q;
  (* keep *) logic [TnW-1:0] t_per_n_off_q;

  always_ff @(posedge clk_i) begin
    t_per_n_p     <= t_per_n_o;
    t_per_n_on_q  <= t_per_n_o;
    t_per_n_off_q <= t_per_n_o;
  end

  logic signed [TnW+RatioW:0] cross_on;
  logic signed [TnW+RatioW:0] cross_off;

  ag_cbs_solver_mul #(
      .AW     (TnW + 1),
      .BW     (RatioW),
      .APieces(3)
  ) u_mul_cross_on (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .a_i   ($signed({1'b0, t_per_n_on_q})),
      .b_i   (ratio_on_p_q),
      .p_o   (cross_on)
  );

  ag_cbs_solver_mul #(
      .AW     (TnW + 1),
      .BW     (RatioW),
      .APieces(3)
  ) u_mul_cross_off (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .a_i   ($signed({1'b0, t_per_n_off_q})),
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

  // ONE PHASE
  // At one phase the average moves only while the phase is on the part of its
  // carrier that runs against the last ramp (its high part under a low-side
  // ramp, its low part under a high-side one), at m1 + m2. The move within
  // that part is therefore D or (1 - D) times the move at m2 or m1, so the
  // coefficients are scaled, and an end on the other part is moved across it
  // (stages 42 to 46).
  logic one_b_q;
  logic one_i;
  logic single_j_q;

  always_ff @(posedge clk_i) begin
    one_b_q <= n_i == phase_cnt_t'(1);
  end

  ag_cbs_solver_delay #(
      .Width(1),
      .Depth(StTerms - 2)
  ) u_delay_one (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(one_b_q),
      .data_o(one_i)
  );

  always_ff @(posedge clk_i) begin
    single_j_q <= one_i && ($countones(take_i) == 1);
  end

  // Coefficients at stage 19, scaled in stages 20 to 22, chosen in stage 23
  coef_t half_on_s;
  coef_t half_off_s;
  coef_t t_per_n_s;
  logic [CycW-1:0] duty_r;
  logic [CycW:0] duty_rest_r;
  logic single_s;

  ag_cbs_solver_delay #(
      .Width(2 * TermCoefW),
      .Depth(19 - 13)
  ) u_delay_coef_early (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i({half_on_m_q, half_off_m_q}),
      .data_o({half_on_s, half_off_s})
  );

  ag_cbs_solver_delay #(
      .Width(TermCoefW),
      .Depth(19 - 16)
  ) u_delay_coef_period (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(TermCoefW'(t_per_n_p)),
      .data_o(t_per_n_s)
  );

  // The duties go to the scale multipliers a clock early, and each
  // multiplier registers its own copies of them.
  ag_cbs_solver_delay #(
      .Width(2 * CycW + 1),
      .Depth(19 - 10 - 1)
  ) u_delay_coef_duty (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i({duty_j_q, duty_rest_j_q}),
      .data_o({duty_r, duty_rest_r})
  );

  ag_cbs_solver_delay #(
      .Width(1),
      .Depth(19 - 10)
  ) u_delay_coef_single (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(single_j_q),
      .data_o(single_s)
  );

  localparam int unsigned ScaleProdW = TermCoefW + 1 + CycW + 1;

  coef_t plain_s[6];  // high-side time: T / N, cross, half; then the low-side time's
  logic [CycW:0] scale_r[6];  // a clock ahead of the plain coefficients
  logic signed [ScaleProdW-1:0] scaled[6];

  always_comb begin
    plain_s[0] = t_per_n_s;
    plain_s[1] = cross_on_s_q;
    plain_s[2] = half_on_s;
    plain_s[3] = t_per_n_s;
    plain_s[4] = cross_off_s_q;
    plain_s[5] = half_off_s;
    for (int c = 0; c < 3; c++) begin
      scale_r[c]   = duty_rest_r;
      scale_r[c+3] = {1'b0, duty_r};
    end
  end

  for (genvar c = 0; c < 6; c++) begin : g_scale
    ag_cbs_solver_mul #(
        .AW     (TermCoefW + 1),
        .BW     (CycW + 1),
        .APieces(3),
        .BPieces(3),
        .Latency(3),
        .BEarly (1'b1)
    ) u_mul_scale (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .a_i   ($signed({1'b0, plain_s[c]})),
        .b_i   (scale_r[c]),
        .p_o   (scaled[c])
    );
  end

  coef_t plain_u[6];
  logic single_u;

  ag_cbs_solver_delay #(
      .Width(6 * TermCoefW + 1),
      .Depth(3)
  ) u_delay_plain (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i({plain_s[0], plain_s[1], plain_s[2], plain_s[3], plain_s[4], plain_s[5], single_s}),
      .data_o({plain_u[0], plain_u[1], plain_u[2], plain_u[3], plain_u[4], plain_u[5], single_u})
  );

  coef_t chosen_w_q[6];

  always_ff @(posedge clk_i) begin
    for (int c = 0; c < 6; c++) begin
      chosen_w_q[c] <= single_u ? TermCoefW'(scaled[c] >>> CycW) : plain_u[c];
    end
  end

  logic unused_scaled;

  always_comb begin
    unused_scaled = 1'b0;
    for (int c = 0; c < 6; c++) begin
      unused_scaled ^= ^{scaled[c][ScaleProdW-1:TermCoefW+CycW], scaled[c][CycW-1:0]};
    end
  end

  // Coefficients held to the stage of the sums
  coef_t t_per_n_on_e;
  coef_t cross_on_e;
  coef_t half_on_e;
  coef_t t_per_n_off_e;
  coef_t cross_off_e;
  coef_t half_off_e;

  ag_cbs_solver_delay #(
      .Width(6 * TermCoefW),
      .Depth(StCoef - 23)
  ) u_delay_coef (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i({chosen_w_q[0], chosen_w_q[1], chosen_w_q[2], chosen_w_q[3], chosen_w_q[4],
               chosen_w_q[5]}),
      .data_o({t_per_n_on_e, cross_on_e, half_on_e, t_per_n_off_e, cross_off_e, half_off_e})
  );

  // STAGES 40 AND 41: CYCLES FROM THE TAKEOVER TO THE END
  // Each product takes its own copy of the delay's last stage, because one
  // register feeding both missed the clock on its fanout.
  logic [InvTW-1:0] inv_period_d;

  ag_cbs_solver_delay #(
      .Width(InvTW),
      .Depth(StEnd - 1)
  ) u_delay_inv_period (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(inv_period_i),
      .data_o(inv_period_d)
  );

  (* keep *) logic [InvTW-1:0] inv_period_end_q;
  (* keep *) logic [InvTW-1:0] inv_period_held_q;

  always_ff @(posedge clk_i) begin
    inv_period_end_q  <= inv_period_d;
    inv_period_held_q <= inv_period_d;
  end

  // A limited result also needs the end of its hold, where the last ramp
  // starts from the level held plus the summed ripple there.
  logic [TsumW-1:0] t_sum_q;
  logic [TsumW-1:0] t_held_q;
  logic held_q;

  always_ff @(posedge clk_i) begin
    t_sum_q  <= TsumW'(t_on_i) + TsumW'(t_hold_i) + TsumW'(t_off_i);
    t_held_q <= TsumW'(high_i ? t_on_i : t_off_i) + TsumW'(t_hold_i);
    held_q   <= limited_i;
  end

  logic [EndProdW-1:0] end_prod;
  logic [EndProdW-1:0] held_prod;
  logic [CycW-1:0] end_cycles_q;
  logic [CycW-1:0] held_cycles_q;
  logic held_r_q;

  assign end_prod  = EndProdW'(t_sum_q) * EndProdW'(inv_period_end_q);
  assign held_prod = EndProdW'(t_held_q) * EndProdW'(inv_period_held_q);

  // Q.4 ticks times Q0.28 is Q.32
  always_ff @(posedge clk_i) begin
    end_cycles_q  <= end_prod[31-:CycW];
    held_cycles_q <= held_prod[31-:CycW];
    held_r_q      <= held_q;
  end

  logic unused_end;

  assign unused_end = ^{end_prod[EndProdW-1:32], end_prod[31-CycW:0], held_prod[EndProdW-1:32],
                        held_prod[31-CycW:0]};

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
  logic [NumPhases-1:0][CycW-1:0] phase_held;
  logic [NumPhases-1:0][CycW-1:0] part_on_q;
  logic [NumPhases-1:0][CycW-1:0] part_off_q;
  logic [NumPhases-1:0][CycW-1:0] held_on_q;
  logic [NumPhases-1:0][CycW-1:0] held_off_q;
  logic [NumPhases-1:0] count_on_q;
  logic [NumPhases-1:0] count_off_q;
  logic [NumPhases-1:0] held_count_on_q;
  logic [NumPhases-1:0] held_count_off_q;

  always_comb begin
    for (int p = 0; p < NumPhases; p++) begin
      phase_end[p]  = phase_e[p] + end_cycles_q;
      phase_held[p] = phase_e[p] + held_cycles_q;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < NumPhases; p++) begin
      count_on_q[p]       <= take_e[p] && (phase_end[p] < duty_e);
      count_off_q[p]      <= take_e[p] && !(phase_end[p] < duty_e);
      part_on_q[p]        <= (take_e[p] && (phase_end[p] < duty_e)) ? phase_end[p] : '0;
      part_off_q[p]       <= (take_e[p] && !(phase_end[p] < duty_e)) ? phase_end[p] - duty_e : '0;
      held_count_on_q[p]  <= held_r_q && take_e[p] && (phase_held[p] < duty_e);
      held_count_off_q[p] <= held_r_q && take_e[p] && !(phase_held[p] < duty_e);
      held_on_q[p]        <= (held_r_q && take_e[p] && (phase_held[p] < duty_e)) ?
          phase_held[p] : '0;
      held_off_q[p]       <= (held_r_q && take_e[p] && !(phase_held[p] < duty_e)) ?
          phase_held[p] - duty_e : '0;
    end
  end

  // STAGE 43: SUMS OVER THE PHASES, AT THE END LESS AT THE HOLD'S END
  // Each side is eight parts less eight parts, taken in carry-save form with
  // a part h subtracted as ~h + 1, and the eight ones added as one constant.
  typedef logic [SumW-1:0] word_t;

  function automatic logic [1:0][SumW-1:0] compress(word_t a, word_t b, word_t c);
    return {((a & b) | (a & c) | (b & c)) << 1, a ^ b ^ c};
  endfunction

  function automatic logic signed [SumW-1:0] difference(
      logic [NumPhases-1:0][CycW-1:0] plus, logic [NumPhases-1:0][CycW-1:0] minus);
    word_t level0[17];
    word_t level1[12];
    word_t level2[8];
    word_t level3[6];
    word_t level4[4];
    word_t level5[3];
    word_t level6[2];
    for (int p = 0; p < NumPhases; p++) begin
      level0[2*p]   = word_t'(plus[p]);
      level0[2*p+1] = ~word_t'(minus[p]);
    end
    level0[16] = word_t'(NumPhases);
    for (int i = 0; i < 5; i++) begin
      {level1[2*i+1], level1[2*i]} = compress(level0[3*i], level0[3*i+1], level0[3*i+2]);
    end
    level1[10] = level0[15];
    level1[11] = level0[16];
    for (int i = 0; i < 4; i++) begin
      {level2[2*i+1], level2[2*i]} = compress(level1[3*i], level1[3*i+1], level1[3*i+2]);
    end
    for (int i = 0; i < 2; i++) begin
      {level3[2*i+1], level3[2*i]} = compress(level2[3*i], level2[3*i+1], level2[3*i+2]);
    end
    level3[4] = level2[6];
    level3[5] = level2[7];
    for (int i = 0; i < 2; i++) begin
      {level4[2*i+1], level4[2*i]} = compress(level3[3*i], level3[3*i+1], level3[3*i+2]);
    end
    {level5[1], level5[0]} = compress(level4[0], level4[1], level4[2]);
    level5[2] = level4[3];
    {level6[1], level6[0]} = compress(level5[0], level5[1], level5[2]);
    return $signed(level6[0] + level6[1]);
  endfunction

  logic [SumW-1:0] sum_on_q;  // end less hold's end, plus the bias
  logic [SumW-1:0] sum_off_q;
  logic signed [PhaseCntW+2:0] count_diff;
  logic [PhaseCntW:0] count_mag_q;
  logic count_sign_q;

  // The count of phases low less high at the end less the same at the hold's
  // end is formed here, a clock ahead of its products, because the products
  // of the next clock leave no room for the adds and the magnitude.
  assign count_diff = $signed({3'b000, PhaseCntW'($countones(count_off_q))}) -
      $signed({3'b000, PhaseCntW'($countones(count_on_q))}) -
      $signed({3'b000, PhaseCntW'($countones(held_count_off_q))}) +
      $signed({3'b000, PhaseCntW'($countones(held_count_on_q))});

  // The differences lie within eight cycles either way, so they go to the
  // products with eight cycles added, as unsigned words, and the coefficients'
  // eight cycles are taken off again with the change.
  localparam logic [SumW-1:0] Bias = SumW'(NumPhases) << CycW;

  always_ff @(posedge clk_i) begin
    sum_on_q        <= difference(part_on_q, held_on_q) + Bias;
    sum_off_q       <= difference(part_off_q, held_off_q) + Bias;
    count_mag_q     <= (count_diff < 0) ? (PhaseCntW + 1)'(-count_diff) :
        (PhaseCntW + 1)'(count_diff);
    count_sign_q    <= count_diff < 0;
  end

  // STAGES 44 AND 45: TERMS IN Q.36 TICKS
  logic signed [TermW-1:0] on_term_on;  // T / N times S_on
  logic signed [TermW-1:0] on_term_off;
  logic signed [TermW-1:0] off_term_on;
  logic signed [TermW-1:0] off_term_off;

  ag_cbs_solver_mul #(
      .AW     (TermCoefW + 1),
      .BW     (SumW),
      .APieces(3),
      .BPieces(3)
  ) u_mul_on_sum_on (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .a_i   ($signed({1'b0, t_per_n_on_e})),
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
      .a_i   ($signed({1'b0, t_per_n_off_e})),
      .b_i   (sum_off_q),
      .p_o   (off_term_off)
  );

  logic signed [TermW-1:0] on_count_r_q;
  logic signed [TermW-1:0] off_count_r_q;

  // The count terms are half T / N times dn, the phases low less the phases
  // high at the end less the same at the hold's end. Its magnitude has five
  // bits, so the products are two pairs and one more of shifted copies, added
  // up in the next clock with the sign of dn.
  localparam int unsigned CountProdW = TermCoefW + PhaseCntW + 1;

  function automatic logic [CountProdW-1:0] pair(coef_t coef, logic [1:0] bits, int unsigned shift);
    return (bits[0] ? (CountProdW'(coef) << shift) : '0) + (bits[1] ? (CountProdW'(coef) << (shift + 1)) : '0);
  endfunction

  logic [CountProdW-1:0] on_pair_low_q;
  logic [CountProdW-1:0] on_pair_high_q;
  logic [CountProdW-1:0] on_top_q;
  logic [CountProdW-1:0] off_pair_low_q;
  logic [CountProdW-1:0] off_pair_high_q;
  logic [CountProdW-1:0] off_top_q;
  logic count_neg_q;

  always_ff @(posedge clk_i) begin
    on_pair_low_q   <= pair(half_on_e, count_mag_q[1:0], 0);
    on_pair_high_q  <= pair(half_on_e, count_mag_q[3:2], 2);
    on_top_q        <= count_mag_q[4] ? CountProdW'(half_on_e) << 4 : '0;
    off_pair_low_q  <= pair(half_off_e, count_mag_q[1:0], 0);
    off_pair_high_q <= pair(half_off_e, count_mag_q[3:2], 2);
    off_top_q       <= count_mag_q[4] ? CountProdW'(half_off_e) << 4 : '0;
    count_neg_q     <= count_sign_q;
  end

  logic [CountProdW-1:0] on_count_mag;
  logic [CountProdW-1:0] off_count_mag;

  assign on_count_mag  = on_pair_low_q + on_pair_high_q + on_top_q;
  assign off_count_mag = off_pair_low_q + off_pair_high_q + off_top_q;

  always_ff @(posedge clk_i) begin
    on_count_r_q  <= count_neg_q ? -(TermW'(on_count_mag) <<< CycW) : TermW'(on_count_mag) <<< CycW;
    off_count_r_q <= count_neg_q ? -(TermW'(off_count_mag) <<< CycW) : TermW'(off_count_mag) <<< CycW;
  end

  // The bias in Q.36 ticks, (coefficient less cross coefficient) times eight cycles
  logic signed [TermW-1:0] on_bias_q;
  logic signed [TermW-1:0] off_bias_q;
  logic signed [TermW-1:0] on_bias_r_q;
  logic signed [TermW-1:0] off_bias_r_q;

  always_ff @(posedge clk_i) begin
    on_bias_q    <= (TermW'(t_per_n_on_e) - TermW'(cross_on_e)) <<< (CycW + 3);
    off_bias_q   <= (TermW'(t_per_n_off_e) - TermW'(cross_off_e)) <<< (CycW + 3);
    on_bias_r_q  <= on_bias_q;
    off_bias_r_q <= off_bias_q;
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
                         (TermW + 2)'(on_count_r_q) - (TermW + 2)'(on_bias_r_q));
    off_change_q <= to_tq((TermW + 2)'(off_term_off) - (TermW + 2)'(off_term_on) -
                          (TermW + 2)'(off_count_r_q) - (TermW + 2)'(off_bias_r_q));
  end

  // ONE PHASE, STAGE 42: THE PHASE AT THE END AND AT THE HOLD'S END
  // The ticks an end crosses are formed from these in ag_cbs_solver_crossing.


  logic [PeriodW-1:0] period_o_e;
  logic single_e;
  logic high_a_q;
  logic high_b_q;

  ag_cbs_solver_delay #(
      .Width(PeriodW + 1),
      .Depth(StEnd + 2 - 10)
  ) u_delay_single (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i({period_j_q, single_j_q}),
      .data_o({period_o_e, single_e})
  );

  always_ff @(posedge clk_i) begin
    high_a_q <= high_i;
    high_b_q <= high_a_q;
  end

  // Stage 42: the phase's position at the end and at the hold's end
  logic [CycW-1:0] end_pos;
  logic [CycW-1:0] held_pos;
  logic [CycW-1:0] end_pos_q;
  logic [CycW-1:0] held_pos_q;
  logic held_pos_valid_q;
  logic single_q;
  logic high_c_q;
  logic [CycW-1:0] duty_c_q;
  logic [CycW:0] duty_rest_c_q;
  logic [PeriodW-1:0] period_c_q;

  always_comb begin
    end_pos  = '0;
    held_pos = '0;
    for (int p = 0; p < NumPhases; p++) begin
      end_pos  |= take_e[p] ? phase_end[p] : '0;
      held_pos |= take_e[p] ? phase_held[p] : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    end_pos_q        <= end_pos;
    held_pos_q       <= held_pos;
    held_pos_valid_q <= held_r_q;
    single_q         <= single_e;
    high_c_q         <= high_b_q;
    duty_c_q         <= duty_e;
    duty_rest_c_q    <= (CycW + 1)'(1 << CycW) - (CycW + 1)'(duty_e);
    period_c_q       <= period_o_e;
  end

  assign on_change_o  = on_change_q;
  assign off_change_o = off_change_q;
  assign end_pos_o    = end_pos_q;
  assign held_pos_o   = held_pos_q;
  assign held_o       = held_pos_valid_q;
  assign single_o     = single_q;
  assign high_o       = high_c_q;
  assign duty_o       = duty_c_q;
  assign duty_rest_o  = duty_rest_c_q;
  assign period_o     = period_c_q;

endmodule
