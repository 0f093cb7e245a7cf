// Summed ripple of the phases at the hold's start and at the takeover, for the level a hold keeps.
module ag_cbs_solver_average
  import ag_pkg::*;
#(
    localparam int unsigned CycW = 20,  // Q0.20 cycle
    localparam int unsigned MtW = 24,  // Q16.8 current LSB per cycle
    localparam int unsigned CurW = 30  // signed Q17.12 current LSB
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    // Stage 9
    input  logic        [        MtW-1:0]         rise_rate_i,       // m1 T / N
    input  logic        [        MtW-1:0]         fall_rate_i,       // m2 T / N
    input  logic        [NumPhases-1:0][CycW-1:0] phase_i,           // carrier phase at the takeover
    input  phase_mask_t                           take_i,
    input  logic        [       CycW-1:0]         duty_i,
    input  logic        [       CycW-1:0]         duty_prod_i,       // D (1 - D)
    // Stage 13
    input  logic        [       CycW-1:0]         ramp_fraction_i,   // of the ramp bound, in cycles
    // Stage 19
    input  logic        [       CycW-1:0]         start_fraction_i,  // of G, in cycles
    // Stage 22
    output logic signed [     CurW+3:0]         ripple_start_o,    // at the ramp bound moved by G
    output logic signed [     CurW+3:0]         ripple_takeover_o
);

  `include "ag_assert.svh"

  // In the hold every phase runs on its carrier from the hold's start, so the
  // sum holds its level there less the summed ripple r there. A phase w cycles
  // into its carrier has rip(w) = W N min(w, D) - V N w - k T / 2, with
  // W = (m1 + m2) T / N and V = m2 T / N, so r is the sum over the phases of W w
  // on the high part and V on the low part, less V times the sum of the
  // positions and n k T / (2 N). Each phase's position is its position at the
  // takeover plus the fractions of the ramp bound and of G, less the carries,
  // and every product with a position at the takeover is formed ahead of G.
  localparam int unsigned RateW = MtW + 1;  // Q17.8 per cycle
  localparam int unsigned SumW = CurW + 4;  // signed Q21.12
  localparam int unsigned CountW = PhaseCntW + 1;
  localparam int unsigned TkSumW = CycW + 3;  // Q3.20
  localparam int unsigned PosProdW = CycW + 1 + RateW;  // Q.28
  localparam int unsigned TkProdW = TkSumW + 1 + MtW;  // Q.28
  localparam int unsigned NvProdW = CountW + MtW;  // Q.8
  localparam int unsigned NwProdW = CountW + RateW;  // Q.8
  localparam int unsigned FracProdW = CycW + NvProdW;  // Q.28
  localparam int unsigned HalfProdW = NwProdW + CycW;  // Q.28

  typedef logic signed [SumW-1:0] sum_t;
  typedef logic [SumW-1:0] word_t;

  function automatic logic [1:0][SumW-1:0] compress(word_t a, word_t b, word_t c);
    return {((a & b) | (a & c) | (b & c)) << 1, a ^ b ^ c};
  endfunction

  // Sum of two words. The upper half is added for both carries and picked by
  // the lower half's carry, because synthesis builds these adders as ripple
  // chains and one of the whole word does not fit behind a compression.
  localparam int unsigned LowW = SumW / 2;
  localparam int unsigned HighW = SumW - LowW;

  function automatic sum_t split_add(word_t a, word_t b);
    logic [ LowW:0] low;
    logic [HighW-1:0] high;
    logic [HighW-1:0] high_carry;
    low        = {1'b0, a[LowW-1:0]} + {1'b0, b[LowW-1:0]};
    high       = a[SumW-1:LowW] + b[SumW-1:LowW];
    high_carry = a[SumW-1:LowW] + b[SumW-1:LowW] + HighW'(1);
    return {low[LowW] ? high_carry : high, low[LowW-1:0]};
  endfunction

  // Sum of eight terms in carry-save form ahead of one add
  function automatic sum_t total(sum_t terms[NumPhases]);
    word_t word[NumPhases];
    word_t first[6];
    word_t second[4];
    word_t third[3];
    word_t last[2];
    for (int p = 0; p < NumPhases; p++) word[p] = word_t'(terms[p]);
    {first[1], first[0]}   = compress(word[0], word[1], word[2]);
    {first[3], first[2]}   = compress(word[3], word[4], word[5]);
    first[4]               = word[6];
    first[5]               = word[7];
    {second[1], second[0]} = compress(first[0], first[1], first[2]);
    {second[3], second[2]} = compress(first[3], first[4], first[5]);
    {third[1], third[0]}   = compress(second[0], second[1], second[2]);
    third[2]               = second[3];
    {last[1], last[0]}     = compress(third[0], third[1], third[2]);
    return split_add(last[0], last[1]);
  endfunction

  // Stage 10: rates, count and positions at the takeover
  logic [RateW-1:0] rate_w_j_q;
  logic [MtW-1:0] rate_u_j_q;
  logic [MtW-1:0] rate_v_j_q;
  logic [CountW-1:0] count_j_q;
  logic [TkSumW-1:0] tk_sum_j_q;
  logic [CycW-1:0] tk_j_q[NumPhases];
  phase_mask_t tk_high_j_q;
  phase_mask_t take_avg_j_q;
  logic [CycW-1:0] duty_prod_j_q;
  sum_t tk_taken[NumPhases];

  always_comb begin
    for (int p = 0; p < NumPhases; p++) tk_taken[p] = take_i[p] ? sum_t'(phase_i[p]) : '0;
  end

  always_ff @(posedge clk_i) begin
    rate_w_j_q    <= RateW'(rise_rate_i) + RateW'(fall_rate_i);
    rate_u_j_q    <= rise_rate_i;
    rate_v_j_q    <= fall_rate_i;
    count_j_q     <= CountW'($countones(take_i));
    tk_sum_j_q    <= TkSumW'(total(tk_taken));
    for (int p = 0; p < NumPhases; p++) begin
      tk_j_q[p]      <= phase_i[p];
      tk_high_j_q[p] <= phase_i[p] < duty_i;
    end
    take_avg_j_q  <= take_i;
    duty_prod_j_q <= duty_prod_i;
  end

  logic [CycW-1:0] tk_m[NumPhases];

  ag_cbs_solver_delay #(
      .Width(NumPhases * CycW),
      .Depth(3)
  ) u_delay_tk (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i({tk_j_q[7], tk_j_q[6], tk_j_q[5], tk_j_q[4], tk_j_q[3], tk_j_q[2], tk_j_q[1],
               tk_j_q[0]}),
      .data_o({tk_m[7], tk_m[6], tk_m[5], tk_m[4], tk_m[3], tk_m[2], tk_m[1], tk_m[0]})
  );

  // Stages 11 and 12: W times each position, V times their sum, n V and n W
  logic signed [PosProdW-1:0] tk_prod[NumPhases];

  for (genvar p = 0; p < NumPhases; p++) begin : g_tk_prod
    ag_cbs_solver_mul #(
        .AW     (CycW + 1),
        .BW     (RateW),
        .APieces(3)
    ) u_mul_tk (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .a_i   ($signed({1'b0, tk_j_q[p]})),
        .b_i   (rate_w_j_q),
        .p_o   (tk_prod[p])
    );
  end

  logic signed [TkProdW-1:0] tk_sum_prod;
  logic signed [NvProdW-1:0] count_v_prod;
  logic signed [NwProdW-1:0] count_w_prod;

  ag_cbs_solver_mul #(
      .AW(TkSumW + 1),
      .BW(MtW)
  ) u_mul_tk_sum (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .a_i   ($signed({1'b0, tk_sum_j_q})),
      .b_i   (rate_v_j_q),
      .p_o   (tk_sum_prod)
  );

  ag_cbs_solver_mul #(
      .AW(CountW),
      .BW(MtW)
  ) u_mul_count_v (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .a_i   ($signed(count_j_q)),
      .b_i   (rate_v_j_q),
      .p_o   (count_v_prod)
  );

  ag_cbs_solver_mul #(
      .AW(CountW),
      .BW(RateW)
  ) u_mul_count_w (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .a_i   ($signed(count_j_q)),
      .b_i   (rate_w_j_q),
      .p_o   (count_w_prod)
  );

  phase_mask_t tk_high_l;
  phase_mask_t take_avg_l;
  logic [MtW-1:0] rate_u_l;
  logic [MtW-1:0] rate_v_l;
  logic [RateW-1:0] rate_w_l;
  logic [CycW-1:0] duty_prod_avg_l;

  ag_cbs_solver_delay #(
      .Width(2 * NumPhases + 2 * MtW + RateW + CycW),
      .Depth(2)
  ) u_delay_avg_terms (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i({tk_high_j_q, take_avg_j_q, rate_u_j_q, rate_v_j_q, rate_w_j_q, duty_prod_j_q}),
      .data_o({tk_high_l, take_avg_l, rate_u_l, rate_v_l, rate_w_l, duty_prod_avg_l})
  );

  // Stage 13: terms in current
  sum_t tk_cur_m_q[NumPhases];
  sum_t tk_v_m_q;
  phase_mask_t tk_high_m_q;
  phase_mask_t take_avg_m_q;
  sum_t rate_u_m_q;
  sum_t rate_v_m_q;
  logic [RateW-1:0] rate_w_m_q;
  logic [NvProdW-2:0] count_v_m_q;

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < NumPhases; p++) begin
      tk_cur_m_q[p] <= sum_t'(tk_prod[p] >>> 16);
    end
    tk_v_m_q          <= sum_t'(tk_sum_prod >>> 16);
    tk_high_m_q       <= tk_high_l;
    take_avg_m_q      <= take_avg_l;
    rate_u_m_q        <= sum_t'({rate_u_l, 4'b0});
    rate_v_m_q        <= sum_t'({rate_v_l, 4'b0});
    rate_w_m_q        <= rate_w_l;
    count_v_m_q       <= count_v_prod[NvProdW-2:0];
  end

  // Stages 13 and 14: half the ripple of the phases that take part,
  // n k T / (2 N) = n W D (1 - D) / 2
  logic signed [HalfProdW-1:0] half_prod;

  ag_cbs_solver_mul #(
      .AW     (NwProdW),
      .BW     (CycW),
      .APieces(3)
  ) u_mul_half (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .a_i   (count_w_prod),
      .b_i   (duty_prod_avg_l),
      .p_o   (half_prod)
  );

  // Stages 14 and 15: the ramp bound's fraction times W and n V
  logic signed [PosProdW-1:0] ramp_w_prod;
  logic signed [FracProdW-1:0] ramp_v_prod;

  ag_cbs_solver_mul #(
      .AW     (CycW + 1),
      .BW     (RateW),
      .APieces(3)
  ) u_mul_ramp_w (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .a_i   ($signed({1'b0, ramp_fraction_i})),
      .b_i   (rate_w_m_q),
      .p_o   (ramp_w_prod)
  );

  ag_cbs_solver_mul #(
      .AW     (CycW + 1),
      .BW     (NvProdW - 1),
      .APieces(3)
  ) u_mul_ramp_v (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .a_i   ($signed({1'b0, ramp_fraction_i})),
      .b_i   (count_v_m_q),
      .p_o   (ramp_v_prod)
  );

  // Stage 14: ripple at the takeover less its constant terms
  sum_t tk_terms[NumPhases];
  sum_t ripple_tk_n_q;
  sum_t tk_v_n_q;

  always_comb begin
    for (int p = 0; p < NumPhases; p++) begin
      tk_terms[p] = !take_avg_m_q[p] ? '0 : tk_high_m_q[p] ? tk_cur_m_q[p] : rate_v_m_q;
    end
  end

  // Each phase at the ramp bound, with its carry
  logic [CycW-1:0] bound_pos_n_q[NumPhases];
  logic [NumPhases-1:0] bound_carry_n_q;

  always_ff @(posedge clk_i) begin
    ripple_tk_n_q <= total(tk_terms);
    tk_v_n_q      <= tk_v_m_q;
    for (int p = 0; p < NumPhases; p++) begin
      {bound_carry_n_q[p], bound_pos_n_q[p]} <= (CycW + 1)'(tk_m[p]) + (CycW + 1)'(ramp_fraction_i);
    end
  end

  // Stage 15: ripple at the takeover less V times the positions, and the
  // constant terms at the hold's start
  sum_t ripple_tk_o_q;
  sum_t constant_o_q;  // V times the positions at the takeover, plus n k T / (2 N)
  sum_t half_o;
  sum_t half_o_q;

  assign half_o = sum_t'(half_prod >>> 17);

  always_ff @(posedge clk_i) begin
    ripple_tk_o_q <= ripple_tk_n_q - tk_v_n_q;
    half_o_q      <= half_o;
    constant_o_q  <= tk_v_n_q + half_o;
  end

  // Stage 16: the same with the ramp bound's fraction, and the ripple at the
  // takeover. The ripple waits for the result in any case, so its second
  // subtraction takes a stage of the wait.
  sum_t constant_p_q;
  sum_t ramp_w_p_q;
  sum_t ripple_tk_p_q;

  always_ff @(posedge clk_i) begin
    constant_p_q  <= constant_o_q + sum_t'(ramp_v_prod >>> 16);
    ramp_w_p_q    <= sum_t'(ramp_w_prod >>> 16);
    ripple_tk_p_q <= ripple_tk_o_q - half_o_q;
  end

  // Stage 19: high-part terms of each phase for a carry of 0, 1 and 2, whose
  // positions have W taken off in whole cycles
  sum_t tk_cur_r[NumPhases];
  sum_t ramp_w_r;
  sum_t rate_u_r;
  sum_t rate_v_r;
  logic [CycW-1:0] bound_pos_r[NumPhases];
  logic [NumPhases-1:0] bound_carry_r;
  phase_mask_t take_avg_r;

  ag_cbs_solver_delay #(
      .Width(NumPhases * SumW),
      .Depth(5)
  ) u_delay_tk_cur (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i({tk_cur_m_q[7], tk_cur_m_q[6], tk_cur_m_q[5], tk_cur_m_q[4], tk_cur_m_q[3],
               tk_cur_m_q[2], tk_cur_m_q[1], tk_cur_m_q[0]}),
      .data_o({tk_cur_r[7], tk_cur_r[6], tk_cur_r[5], tk_cur_r[4], tk_cur_r[3], tk_cur_r[2],
               tk_cur_r[1], tk_cur_r[0]})
  );

  ag_cbs_solver_delay #(
      .Width(NumPhases * CycW + NumPhases),
      .Depth(4)
  ) u_delay_bound_pos (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i({bound_pos_n_q[7], bound_pos_n_q[6], bound_pos_n_q[5], bound_pos_n_q[4],
               bound_pos_n_q[3], bound_pos_n_q[2], bound_pos_n_q[1], bound_pos_n_q[0],
               bound_carry_n_q}),
      .data_o({bound_pos_r[7], bound_pos_r[6], bound_pos_r[5], bound_pos_r[4], bound_pos_r[3],
               bound_pos_r[2], bound_pos_r[1], bound_pos_r[0], bound_carry_r})
  );

  ag_cbs_solver_delay #(
      .Width(NumPhases + 2 * SumW),
      .Depth(5)
  ) u_delay_rate_r (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i({take_avg_m_q, rate_u_m_q, rate_v_m_q}),
      .data_o({take_avg_r, rate_u_r, rate_v_r})
  );

  ag_cbs_solver_delay #(
      .Width(SumW),
      .Depth(2)
  ) u_delay_ramp_w (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(ramp_w_p_q),
      .data_o(ramp_w_r)
  );

  sum_t high_term_s_q[NumPhases][3];
  sum_t low_term_s_q[3];
  logic [CycW-1:0] bound_pos_s_q[NumPhases];
  logic [NumPhases-1:0] bound_carry_s_q;
  phase_mask_t take_avg_s_q;
  logic [CycW-1:0] duty_s;

  ag_cbs_solver_delay #(
      .Width(CycW),
      .Depth(10)
  ) u_delay_duty_avg (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(duty_i),
      .data_o(duty_s)
  );

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < NumPhases; p++) begin
      high_term_s_q[p][0] <= tk_cur_r[p] + ramp_w_r;
      high_term_s_q[p][1] <= tk_cur_r[p] + ramp_w_r - rate_u_r;
      high_term_s_q[p][2] <= tk_cur_r[p] + ramp_w_r - (rate_u_r <<< 1);
    end
    low_term_s_q[0]  <= rate_v_r;
    low_term_s_q[1]  <= rate_v_r <<< 1;
    low_term_s_q[2]  <= rate_v_r + (rate_v_r <<< 1);
    bound_pos_s_q    <= bound_pos_r;
    bound_carry_s_q  <= bound_carry_r;
    take_avg_s_q     <= take_avg_r;
  end

  // Stage 20: each phase at the hold's start, on its high or low part, with
  // its term. A carry takes V off the positions' sum as well, so the low-part
  // term carries it and the high-part term takes m1 T / N off instead of W.
  logic [CycW:0] start_pos[NumPhases];
  logic [1:0] carries[NumPhases];
  sum_t term_t_q[NumPhases];
  phase_mask_t high_t_q;

  always_comb begin
    for (int p = 0; p < NumPhases; p++) begin
      start_pos[p] = (CycW + 1)'(bound_pos_s_q[p]) + (CycW + 1)'(start_fraction_i);
      carries[p]   = 2'(bound_carry_s_q[p]) + 2'(start_pos[p][CycW]);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < NumPhases; p++) begin
      high_t_q[p] <= take_avg_s_q[p] && (start_pos[p][CycW-1:0] < duty_s);
      if (!take_avg_s_q[p]) begin
        term_t_q[p] <= '0;
      end else if (start_pos[p][CycW-1:0] < duty_s) begin
        term_t_q[p] <= (carries[p] == 2'd0) ? high_term_s_q[p][0] :
            (carries[p] == 2'd1) ? high_term_s_q[p][1] : high_term_s_q[p][2];
      end else begin
        term_t_q[p] <= (carries[p] == 2'd0) ? low_term_s_q[0] :
            (carries[p] == 2'd1) ? low_term_s_q[1] : low_term_s_q[2];
      end
    end
  end

  // Stages 20 and 21: G's fraction times W and n V
  logic [NvProdW-2:0] count_v_s;

  ag_cbs_solver_delay #(
      .Width(NvProdW - 1),
      .Depth(6)
  ) u_delay_count_v (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(count_v_m_q),
      .data_o(count_v_s)
  );

  logic [RateW-1:0] rate_w_s;

  ag_cbs_solver_delay #(
      .Width(RateW),
      .Depth(6)
  ) u_delay_rate_w (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(rate_w_m_q),
      .data_o(rate_w_s)
  );

  logic signed [PosProdW-1:0] start_w_prod;
  logic signed [FracProdW-1:0] start_v_prod;

  ag_cbs_solver_mul #(
      .AW     (CycW + 1),
      .BW     (RateW),
      .APieces(3)
  ) u_mul_start_w (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .a_i   ($signed({1'b0, start_fraction_i})),
      .b_i   (rate_w_s),
      .p_o   (start_w_prod)
  );

  ag_cbs_solver_mul #(
      .AW     (CycW + 1),
      .BW     (NvProdW - 1),
      .APieces(3)
  ) u_mul_start_v (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .a_i   ($signed({1'b0, start_fraction_i})),
      .b_i   (count_v_s),
      .p_o   (start_v_prod)
  );

  // Stage 21: sum of the phase terms less the constant terms, kept in
  // carry-save form, because the carry chain does not fit behind nine words
  sum_t terms_u_q[2];
  sum_t constant_t;

  ag_cbs_solver_delay #(
      .Width(SumW),
      .Depth(4)
  ) u_delay_constant (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(constant_p_q),
      .data_o(constant_t)
  );

  logic [3:0] highs_u_q;  // phases on their high part, up to eight

  // The constant terms go in as a ninth word, complemented, whose one is
  // added in the next stage.
  function automatic logic [1:0][SumW-1:0] total_less(sum_t terms[NumPhases], sum_t less);
    word_t word[NumPhases+1];
    word_t first[6];
    word_t second[4];
    word_t third[3];
    word_t last[2];
    for (int p = 0; p < NumPhases; p++) word[p] = word_t'(terms[p]);
    word[NumPhases]        = ~word_t'(less);
    {first[1], first[0]}   = compress(word[0], word[1], word[2]);
    {first[3], first[2]}   = compress(word[3], word[4], word[5]);
    {first[5], first[4]}   = compress(word[6], word[7], word[8]);
    {second[1], second[0]} = compress(first[0], first[1], first[2]);
    {second[3], second[2]} = compress(first[3], first[4], first[5]);
    {third[1], third[0]}   = compress(second[0], second[1], second[2]);
    third[2]               = second[3];
    {last[1], last[0]}     = compress(third[0], third[1], third[2]);
    return {last[1], last[0]};
  endfunction

  always_ff @(posedge clk_i) begin
    {terms_u_q[1], terms_u_q[0]} <= total_less(term_t_q, constant_t);
    highs_u_q <= 4'($countones(high_t_q));
  end

  // Stage 22: ripple at the hold's start. The count of phases on their high
  // part has four bits, so G's fraction times W for each of them is four
  // shifted copies, reduced with the other terms in carry-save form.
  sum_t start_w;
  sum_t ripple_v_q;
  word_t start_level0[8];
  word_t start_level1[6];
  word_t start_level2[4];
  word_t start_level3[3];
  word_t start_level4[2];

  assign start_w = sum_t'(start_w_prod >>> 16);

  always_comb begin
    for (int b = 0; b < 4; b++) begin
      start_level0[b] = highs_u_q[b] ? word_t'(start_w) << b : '0;
    end
    start_level0[4] = word_t'(terms_u_q[0]);
    start_level0[5] = word_t'(terms_u_q[1]);
    start_level0[6] = ~word_t'(sum_t'(start_v_prod >>> 16));
    start_level0[7] = word_t'(2);  // the ones of the two complements
    {start_level1[1], start_level1[0]} = compress(start_level0[0], start_level0[1], start_level0[2]);
    {start_level1[3], start_level1[2]} = compress(start_level0[3], start_level0[4], start_level0[5]);
    start_level1[4] = start_level0[6];
    start_level1[5] = start_level0[7];
    {start_level2[1], start_level2[0]} = compress(start_level1[0], start_level1[1], start_level1[2]);
    {start_level2[3], start_level2[2]} = compress(start_level1[3], start_level1[4], start_level1[5]);
    {start_level3[1], start_level3[0]} = compress(start_level2[0], start_level2[1], start_level2[2]);
    start_level3[2] = start_level2[3];
    {start_level4[1], start_level4[0]} = compress(start_level3[0], start_level3[1], start_level3[2]);
  end

  always_ff @(posedge clk_i) begin
    ripple_v_q <= split_add(start_level4[0], start_level4[1]);
  end

  ag_cbs_solver_delay #(
      .Width(SumW),
      .Depth(6)
  ) u_delay_ripple_tk (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(ripple_tk_p_q),
      .data_o(ripple_takeover_o)
  );


  logic unused_avg;

  always_comb begin
    unused_avg = ^{ramp_w_prod[15:0], ramp_v_prod[15:0], half_prod[16:0], start_w_prod[15:0],
                   start_v_prod[15:0], tk_sum_prod[15:0], count_v_prod[NvProdW-1]};
    for (int p = 0; p < NumPhases; p++) unused_avg ^= ^tk_prod[p][15:0];
  end

  assign ripple_start_o = ripple_v_q;

  // ASSERTIONS
  // The term tables hold no, one and two carries.
  for (genvar p = 0; p < NumPhases; p++) begin : g_carries
    `AG_ASSERT_NEVER(CarryRange_A, !$isunknown(carries[p]) && carries[p] == 2'd3)
  end

endmodule
