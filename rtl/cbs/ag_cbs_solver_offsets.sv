// Carrier phases at the origin and the takeover, and the phase offsets with each phase's deviation.
module ag_cbs_solver_offsets
  import ag_pkg::*;
#(
    localparam int unsigned InvTW = 21,  // Q0.28
    localparam int unsigned MW = 26,  // Q10.16 current LSB per tick
    localparam int unsigned DW = 24,  // Q0.24
    localparam int unsigned CycW = 20,  // carrier phase, Q0.20 cycle
    localparam int unsigned EW = 23,  // signed Q2.20 cycle
    localparam int unsigned MtW = 24,  // current LSB per cycle, Q16.8
    localparam int unsigned CurW = 30,  // signed Q17.12 current LSB
    localparam int unsigned TauW = 10  // ticks
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    // Stage 1
    input  period_t     [NumPhases-1:0]           position_i,
    input  phase_mask_t                           take_i,
    input  period_t                               period_i,
    input  logic        [    InvTW-1:0]           inv_period_i,
    input  ts_t                                   origin_i,
    input  ts_t                                   takeover_i,
    input  ts_t                                   now_i,
    input  logic        [       MW-1:0]           m1_i,
    input  logic        [       MW-1:0]           m2_i,
    input  logic        [       DW-1:0]           duty_i,
    input  phase_cnt_t                            n_i,
    input  logic        [     TauW-1:0]           tau_i,          // sample to takeover
    input  logic                                  follow_i,       // the phases run on their carriers
    input  isum_val_t   [NumPhases-1:0]           deviation_i,    // N mean_j less the sum of the means
    // Stage 9
    output logic signed [NumPhases-1:0][CurW-1:0] offset_o,       // o_j, summed-current units
    output logic signed [     CurW-1:0]           o_max_o,
    output logic signed [     CurW-1:0]           o_min_o,
    output logic signed [     CurW-1:0]           o_mean_o,       // sum of o_j over N
    output logic signed [     CurW-1:0]           carried_o,      // mean ripple, takeover less sample
    output logic        [NumPhases-1:0][CycW-1:0] phase_o,        // carrier phase at the takeover
    output phase_mask_t                           take_o,
    output logic        [      MtW-1:0]           m1t_o,          // m1 T
    output logic        [      MtW-1:0]           m2t_o,          // m2 T
    output logic        [      MtW-1:0]           rise_rate_o,    // m1 T / N
    output logic        [      MtW-1:0]           fall_rate_o,    // m2 T / N
    output logic        [     CycW-1:0]           duty_o,         // D, Q0.20
    output logic        [       CycW:0]           duty_rest_o,    // 1 - D, Q1.20
    output logic        [     CycW-1:0]           duty_prod_o,    // D (1 - D), Q0.20
    output period_t                               period_o
);

  `include "ag_assert.svh"

  localparam int unsigned StOut = 9;
  localparam int unsigned PosProdW = PeriodW + InvTW;
  localparam int unsigned DiffProdW = TsW + InvTW + 1;
  localparam int unsigned MtProdW = MW + PeriodW + 1;
  localparam int unsigned CurProdW = EW + MtW + 1;  // Q.28
  localparam int unsigned KtProdW = CycW + 1 + MtW + 1;  // Q.28
  localparam int unsigned CurFracW = 12;
  localparam int unsigned SumW = CurW + 3;  // signed Q20.12, eight offsets
  localparam int unsigned DevSumW = ISumW + 3;
  localparam int unsigned RecipW = 17;  // 2^16 / N
  localparam int unsigned MeanProdW = SumW + RecipW;

  typedef logic [CycW-1:0] cyc_t;
  typedef logic signed [CurW-1:0] cur_t;

  localparam cur_t CurMax = {1'b0, {(CurW - 1) {1'b1}}};
  localparam cur_t CurMin = {1'b1, {(CurW - 1) {1'b0}}};

  // STAGE 2: DIFFERENCES, COUNTS IN CYCLES
  logic [PosProdW-1:0] pos_prod[NumPhases];

  always_comb begin
    for (int p = 0; p < NumPhases; p++) begin
      pos_prod[p] = PosProdW'(position_i[p]) * PosProdW'(inv_period_i);
    end
  end

  cyc_t [NumPhases-1:0] pos_b_q;
  logic signed [TsW-1:0] origin_b_q;
  logic signed [TsW-1:0] takeover_b_q;
  logic [InvTW-1:0] inv_period_b_q;
  cyc_t duty_b_q;
  logic [CycW:0] duty_rest_b_q;  // 1 - D, Q1.20
  phase_mask_t take_b_q;
  period_t period_b_q;

  cyc_t duty_top;
  logic duty_round;

  assign duty_top   = duty_i[DW-1-:CycW];
  assign duty_round = duty_i[DW-CycW-1];

  // 1 - D is formed beside D from the same rounding, not from D, so that no
  // subtractor sits ahead of the D (1 - D) multiplier.
  always_ff @(posedge clk_i) begin
    for (int p = 0; p < NumPhases; p++) begin
      pos_b_q[p] <= pos_prod[p][27-:CycW];
    end
    origin_b_q     <= $signed(origin_i - now_i);
    takeover_b_q   <= $signed(takeover_i - now_i);
    inv_period_b_q <= inv_period_i;
    duty_b_q       <= (duty_top == '1) ? '1 : duty_top + cyc_t'(duty_round);
    duty_rest_b_q  <= (duty_top == '1) ? (CycW + 1)'(1) :
        {1'b0, ~duty_top} + (CycW + 1)'(!duty_round);
    take_b_q       <= take_i;
    period_b_q     <= period_i;
  end

  logic unused_pos_prod;

  always_comb begin
    unused_pos_prod = 1'b0;
    for (int p = 0; p < NumPhases; p++) begin
      unused_pos_prod ^= ^{pos_prod[p][PosProdW-1:28], pos_prod[p][27-CycW:0]};
    end
  end

  // Slopes per cycle, ready in stage 3
  logic signed [MtProdW-1:0] m1t_prod;
  logic signed [MtProdW-1:0] m2t_prod;

  ag_cbs_solver_mul #(
      .AW(MW + 1),
      .BW(PeriodW)
  ) u_mul_m1t (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .a_i   ($signed({1'b0, m1_i})),
      .b_i   (period_i),
      .p_o   (m1t_prod)
  );

  ag_cbs_solver_mul #(
      .AW(MW + 1),
      .BW(PeriodW)
  ) u_mul_m2t (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .a_i   ($signed({1'b0, m2_i})),
      .b_i   (period_i),
      .p_o   (m2t_prod)
  );

  // STAGE 3: ORIGIN AND TAKEOVER IN CYCLES
  logic signed [DiffProdW-1:0] origin_prod;
  logic signed [DiffProdW-1:0] takeover_prod;

  assign origin_prod   = DiffProdW'(origin_b_q) * $signed({1'b0, inv_period_b_q});
  assign takeover_prod = DiffProdW'(takeover_b_q) * $signed({1'b0, inv_period_b_q});

  cyc_t [NumPhases-1:0] pos_c_q;
  cyc_t origin_c_q;
  cyc_t takeover_c_q;
  cyc_t duty_c_q;
  phase_mask_t take_c_q;
  period_t period_c_q;

  always_ff @(posedge clk_i) begin
    pos_c_q      <= pos_b_q;
    origin_c_q   <= origin_prod[27-:CycW];
    takeover_c_q <= takeover_prod[27-:CycW];
    duty_c_q     <= duty_b_q;
    take_c_q     <= take_b_q;
    period_c_q   <= period_b_q;
  end

  logic unused_prod;

  assign unused_prod = ^{origin_prod[DiffProdW-1:28], origin_prod[27-CycW:0],
                         takeover_prod[DiffProdW-1:28], takeover_prod[27-CycW:0]};

  // D (1 - D), ready in stage 5
  logic signed [2*CycW+2:0] duty_prod;

  ag_cbs_solver_mul #(
      .AW     (CycW + 2),
      .BW     (CycW + 1),
      .Latency(3)
  ) u_mul_duty (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .a_i   ($signed({2'b00, duty_b_q})),
      .b_i   (duty_rest_b_q),
      .p_o   (duty_prod)
  );

  // STAGE 4: PHASES AT THE ORIGIN AND THE TAKEOVER
  // Fractions add modulo one cycle. Each phase's part of the carrier is taken
  // from its rising edge on the high side and from its falling edge on the low side.
  cyc_t [NumPhases-1:0] phase_origin;

  always_comb begin
    for (int p = 0; p < NumPhases; p++) begin
      phase_origin[p] = pos_c_q[p] + origin_c_q;
    end
  end

  cyc_t [NumPhases-1:0] phase_d_q;
  cyc_t [NumPhases-1:0] part_d_q;
  logic [NumPhases-1:0] high_d_q;
  cyc_t duty_d_q;
  logic [CycW:0] duty_rest_d_q;
  cyc_t duty_prod_e;
  logic [MtW-1:0] m1t_d_q;
  logic [MtW-1:0] m2t_d_q;
  logic [NumPhases-1:0][MtW-1:0] mt_d_q;  // slope of each phase's side
  phase_mask_t take_d_q;
  period_t period_d_q;

  function automatic logic [MtW-1:0] mt_sat(logic signed [MtProdW-9:0] product);
    return (product[MtProdW-9:MtW] != '0) ? '1 : product[MtW-1:0];
  endfunction

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < NumPhases; p++) begin
      phase_d_q[p] <= pos_c_q[p] + takeover_c_q;
      high_d_q[p]  <= phase_origin[p] < duty_c_q;
      part_d_q[p]  <= (phase_origin[p] < duty_c_q) ? phase_origin[p] : phase_origin[p] - duty_c_q;
      mt_d_q[p]    <= (phase_origin[p] < duty_c_q) ? mt_sat(m1t_prod[MtProdW-1:8]) :
          mt_sat(m2t_prod[MtProdW-1:8]);
    end
    duty_d_q      <= duty_c_q;
    duty_rest_d_q <= (CycW + 1)'(1 << CycW) - (CycW + 1)'(duty_c_q);
    m1t_d_q       <= mt_sat(m1t_prod[MtProdW-1:8]);
    m2t_d_q       <= mt_sat(m2t_prod[MtProdW-1:8]);
    take_d_q      <= take_c_q;
    period_d_q    <= period_c_q;
  end

  assign duty_prod_e = duty_prod[2*CycW-1-:CycW];

  logic unused_mt;

  assign unused_mt = ^{m1t_prod[7:0], m2t_prod[7:0], duty_prod[2*CycW+2:2*CycW], duty_prod[CycW-1:0]};

  // STAGES 5 AND 6: RIPPLE PRODUCTS
  // In current the ripple is m1 T w - k T / 2 on the high side and
  // k T / 2 - m2 T w on the low side, for a phase w cycles past its edge.
  logic signed [CurProdW-1:0] cur_prod[NumPhases];

  for (genvar p = 0; p < NumPhases; p++) begin : g_phase
    ag_cbs_solver_mul #(
        .AW(CycW + 1),
        .BW(MtW)
    ) u_mul_cur (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .a_i   ($signed({1'b0, part_d_q[p]})),
        .b_i   (mt_d_q[p]),
        .p_o   (cur_prod[p][CycW+MtW:0])
    );

    assign cur_prod[p][CurProdW-1:CycW+MtW+1] = '0;
  end

  // k T = D m1 T, ready in stage 6
  logic signed [KtProdW-1:0] kt_prod;

  ag_cbs_solver_mul #(
      .AW(CycW + 1),
      .BW(MtW)
  ) u_mul_kt (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .a_i   ($signed({1'b0, duty_d_q})),
      .b_i   (m1t_d_q),
      .p_o   (kt_prod[CycW+MtW:0])
  );

  assign kt_prod[KtProdW-1:CycW+MtW+1] = '0;

  logic [NumPhases-1:0] high_e_q;
  logic [NumPhases-1:0] high_f_q;

  always_ff @(posedge clk_i) begin
    high_e_q <= high_d_q;
    high_f_q <= high_e_q;
  end

  // DEVIATIONS FROM THE AVERAGE CURRENT
  // Each phase's deviation of its mean from the average of the phases adds to
  // its offset. It is zero for a phase that does not take part, and the sum
  // over the phases that do enters the mean offset.
  typedef logic signed [DevSumW-1:0] dev_sum_t;

  isum_val_t [NumPhases-1:0] deviation_b_q;

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < NumPhases; p++) begin
      deviation_b_q[p] <= take_i[p] ? deviation_i[p] : '0;
    end
  end

  dev_sum_t [1:0] dev_quad_c_q;
  dev_sum_t dev_sum_d_q;

  always_ff @(posedge clk_i) begin
    for (int h = 0; h < 2; h++) begin
      dev_quad_c_q[h] <= dev_sum_t'(deviation_b_q[4*h]) + dev_sum_t'(deviation_b_q[4*h+1]) +
          dev_sum_t'(deviation_b_q[4*h+2]) + dev_sum_t'(deviation_b_q[4*h+3]);
    end
    dev_sum_d_q <= dev_quad_c_q[0] + dev_quad_c_q[1];
  end

  isum_val_t [NumPhases-1:0] deviation_f;
  dev_sum_t dev_sum_f;

  ag_cbs_solver_delay #(
      .Width(NumPhases * ISumW),
      .Depth(4)
  ) u_delay_deviation (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(deviation_b_q),
      .data_o(deviation_f)
  );

  ag_cbs_solver_delay #(
      .Width(DevSumW),
      .Depth(2)
  ) u_delay_dev_sum (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(dev_sum_d_q),
      .data_o(dev_sum_f)
  );

  // STAGE 7: OFFSETS
  // Phases that do not take part also enter the extremes as the far end of
  // the range, so no mask sits in the compares.
  phase_mask_t take_f;

  ag_cbs_solver_delay #(
      .Width(NumPhases),
      .Depth(2)
  ) u_delay_take (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(take_d_q),
      .data_o(take_f)
  );

  // The ripple and the deviation are added as a - b + deviation in one
  // three-input add, with a and b picked by the side.
  cur_t half_cur;
  cur_t [NumPhases-1:0] ripple_cur;
  cur_t [NumPhases-1:0] minuend;
  cur_t [NumPhases-1:0] subtrahend;
  cur_t [NumPhases-1:0] current_next;

  assign half_cur = cur_t'(kt_prod >>> 17);

  always_comb begin
    for (int p = 0; p < NumPhases; p++) begin
      ripple_cur[p]   = cur_t'(cur_prod[p] >>> 16);
      minuend[p]      = high_f_q[p] ? ripple_cur[p] : half_cur;
      subtrahend[p]   = high_f_q[p] ? half_cur : ripple_cur[p];
      current_next[p] = minuend[p] + ~subtrahend[p] + (cur_t'(deviation_f[p]) <<< CurFracW) +
          cur_t'(1);
    end
  end

  cur_t [NumPhases-1:0] current_g_q;
  cur_t [NumPhases-1:0] for_max_g_q;
  cur_t [NumPhases-1:0] for_min_g_q;
  logic none_g_q;

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < NumPhases; p++) begin
      current_g_q[p] <= current_next[p];
      for_max_g_q[p] <= take_f[p] ? current_next[p] : CurMin;
      for_min_g_q[p] <= take_f[p] ? current_next[p] : CurMax;
    end
    none_g_q <= take_f == '0;
  end

  logic unused_cur;

  always_comb begin
    unused_cur = ^kt_prod[16:0];
    for (int p = 0; p < NumPhases; p++) begin
      unused_cur ^= ^cur_prod[p][15:0];
    end
  end

  // STAGES 8 AND 9: LARGEST AND SMALLEST OFFSET, FOUR AND THEN ONE
  function automatic cur_t larger(cur_t a, cur_t b);
    return (b > a) ? b : a;
  endfunction

  function automatic cur_t smaller(cur_t a, cur_t b);
    return (b < a) ? b : a;
  endfunction

  cur_t [1:0] max_h_q;
  cur_t [1:0] min_h_q;
  cur_t [NumPhases-1:0] current_h_q;
  logic none_h_q;

  always_ff @(posedge clk_i) begin
    for (int h = 0; h < 2; h++) begin
      max_h_q[h] <= larger(larger(for_max_g_q[4*h], for_max_g_q[4*h+1]),
                           larger(for_max_g_q[4*h+2], for_max_g_q[4*h+3]));
      min_h_q[h] <= smaller(smaller(for_min_g_q[4*h], for_min_g_q[4*h+1]),
                            smaller(for_min_g_q[4*h+2], for_min_g_q[4*h+3]));
    end
    current_h_q <= current_g_q;
    none_h_q    <= none_g_q;
  end

  cur_t [NumPhases-1:0] offset_i_q;
  cur_t o_max_i_q;
  cur_t o_min_i_q;

  always_ff @(posedge clk_i) begin
    offset_i_q <= current_h_q;
    o_max_i_q  <= none_h_q ? '0 : larger(max_h_q[0], max_h_q[1]);
    o_min_i_q  <= none_h_q ? '0 : smaller(min_h_q[0], min_h_q[1]);
  end

  // STAGES 7 TO 9: MEAN OFFSET
  // The sampled sum already holds the offsets of the phases, so the window of
  // the sum moves by their sum over N. It cancels only where the carriers
  // interleave evenly, and at one phase it is that phase's own offset.
  typedef logic signed [SumW-1:0] sum_t;
  typedef logic [SumW-1:0] word_t;
  typedef logic [RecipW-1:0] recip_t;

  localparam int unsigned Terms = 2 * NumPhases + 1;
  localparam int unsigned SumLowW = 16;
  localparam int unsigned SumHighW = SumW - SumLowW;
  localparam int unsigned RecipLowW = 8;
  localparam int unsigned RecipHighW = RecipW - RecipLowW;

  function automatic logic [1:0][SumW-1:0] compress(word_t a, word_t b, word_t c);
    return {((a & b) | (a & c) | (b & c)) << 1, a ^ b ^ c};
  endfunction

  // Term selects, stage 6
  phase_mask_t take_e_q;
  phase_mask_t keep_high_f_q;
  phase_mask_t keep_low_f_q;
  logic [3:0] taken_f_q;

  always_ff @(posedge clk_i) begin
    take_e_q      <= take_d_q;
    keep_high_f_q <= take_e_q & high_e_q;
    keep_low_f_q  <= take_e_q & ~high_e_q;
    taken_f_q     <= 4'($countones(take_e_q));
  end

  // The sum is formed in stage 7 beside the offsets in current, from the same
  // products, so that the product by 1 / N gets stages 8 and 9. A term c - h
  // is taken as c + ~h + 1 and h - c as ~c + h + 1. All terms are reduced in
  // carry-save form, and the two halves of the last add are registered apart,
  // the carry of the low half staying in its top bit. The sum of the
  // deviations has no fraction bits, so it shares one word with the count of
  // the ones.
  word_t cur_term[NumPhases];
  word_t half_term;
  word_t level0[Terms];
  word_t level1[12];
  word_t level2[8];
  word_t level3[6];
  word_t level4[4];
  word_t level5[3];
  word_t level6[2];

  assign half_term = word_t'(sum_t'(half_cur));

  always_comb begin
    for (int p = 0; p < NumPhases; p++) begin
      cur_term[p]   = word_t'(sum_t'(cur_t'(cur_prod[p] >>> 16)));
      level0[2*p]   = ({SumW{keep_high_f_q[p]}} & cur_term[p]) |
          ({SumW{keep_low_f_q[p]}} & ~cur_term[p]);
      level0[2*p+1] = ({SumW{keep_high_f_q[p]}} & ~half_term) |
          ({SumW{keep_low_f_q[p]}} & half_term);
    end
    level0[Terms-1] = word_t'(taken_f_q) | (word_t'(sum_t'(dev_sum_f)) << CurFracW);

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
  end

  // The sum is sum_high_g_q 2^16 + sum_low_g_q. The offsets in current are below 2^29
  // in magnitude, so the high half keeps its sign without the low carry.
  logic [SumLowW:0] sum_low_g_q;
  logic signed [SumHighW-1:0] sum_high_g_q;

  always_ff @(posedge clk_i) begin
    sum_low_g_q  <= (SumLowW + 1)'(level6[0][SumLowW-1:0]) + (SumLowW + 1)'(level6[1][SumLowW-1:0]);
    sum_high_g_q <= level6[0][SumW-1:SumLowW] + level6[1][SumW-1:SumLowW];
  end

  recip_t recip;

  always_comb begin
    case (n_i)
      4'd1: recip = recip_t'(65536);
      4'd2: recip = recip_t'(32768);
      4'd3: recip = recip_t'(21845);
      4'd4: recip = recip_t'(16384);
      4'd5: recip = recip_t'(13107);
      4'd6: recip = recip_t'(10923);
      4'd7: recip = recip_t'(9362);
      4'd8: recip = recip_t'(8192);
      default: recip = '0;
    endcase
  end

  recip_t recip_g;

  ag_cbs_solver_delay #(
      .Width(RecipW),
      .Depth(6)
  ) u_delay_recip (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(recip),
      .data_o(recip_g)
  );

  // Part products of the sum and 1 / N
  logic [RecipLowW-1:0] recip_low;
  logic signed [RecipHighW:0] recip_high;

  assign recip_low  = recip_g[RecipLowW-1:0];
  assign recip_high = $signed({1'b0, recip_g[RecipW-1:RecipLowW]});

  logic [SumLowW+RecipLowW:0] low_low_h_q;
  logic signed [SumLowW+RecipHighW+1:0] low_high_h_q;
  logic signed [SumHighW+RecipLowW:0] high_low_h_q;
  logic signed [SumHighW+RecipHighW:0] high_high_h_q;

  always_ff @(posedge clk_i) begin
    low_low_h_q   <= sum_low_g_q * recip_low;
    low_high_h_q  <= $signed({1'b0, sum_low_g_q}) * recip_high;
    high_low_h_q  <= sum_high_g_q * $signed({1'b0, recip_low});
    high_high_h_q <= sum_high_g_q * recip_high;
  end

  logic signed [MeanProdW-1:0] mean_prod;
  cur_t o_mean_i_q;

  assign mean_prod = MeanProdW'($signed({1'b0, low_low_h_q})) +
      (MeanProdW'(low_high_h_q) <<< RecipLowW) + (MeanProdW'(high_low_h_q) <<< SumLowW) +
      (MeanProdW'(high_high_h_q) <<< (SumLowW + RecipLowW));

  always_ff @(posedge clk_i) begin
    o_mean_i_q <= cur_t'(mean_prod >>> (RecipW - 1));
  end

  logic unused_mean;

  assign unused_mean = ^mean_prod[RecipW-2:0];

  // STAGES 2 TO 9: RIPPLE CARRIED FROM THE SAMPLE TO THE TAKEOVER
  // In a free interval or a hold every phase runs on its carrier, so the sum
  // moves from the sample to the takeover by the change of the mean ripple.
  // With a phase w cycles into its carrier, rip(w) is m1 T min(w, D) less
  // m2 T max(w - D, 0), up to a constant. The change over the phases is
  // therefore m1 T times their net high-side cycles less m2 T times their net
  // low-side cycles, and no product is needed per phase. The sample's phase
  // is the takeover's less tau, which wraps as the carrier does.
  localparam int unsigned SpanProdW = TauW + 1 + InvTW;
  localparam int unsigned StepW = CycW + 1;  // signed, one phase's net cycles
  localparam int unsigned StepSumW = CycW + 5;  // signed, eight phases
  localparam int unsigned RateProdW = MtW + 1 + RecipW;  // Q.24
  localparam int unsigned CarryProdW = StepSumW + MtW;  // Q.28

  typedef logic signed [StepW-1:0] step_t;
  typedef logic signed [StepSumW-1:0] step_sum_t;
  typedef logic [StepSumW-1:0] step_word_t;

  logic signed [SpanProdW-1:0] span_prod;

  ag_cbs_solver_mul #(
      .AW(TauW + 1),
      .BW(InvTW)
  ) u_mul_span (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .a_i   ($signed({1'b0, tau_i})),
      .b_i   (inv_period_i),
      .p_o   (span_prod)
  );

  logic unused_span;

  assign unused_span = ^{span_prod[SpanProdW-1:28], span_prod[27-CycW:0]};

  logic follow_b_q;
  logic follow_c_q;
  logic follow_d_q;
  cyc_t [NumPhases-1:0] sample_d_q;  // carrier phase at the sample
  cyc_t [NumPhases-1:0] sample_pos;
  cyc_t [NumPhases-1:0] takeover_pos;
  logic [NumPhases-1:0] sample_high_d_q;  // on the high side at the sample
  logic [NumPhases-1:0] takeover_high_d_q;  // and at the takeover

  // The sides are decided here, one stage ahead of the net cycles, to keep
  // the compare off their subtractions.
  always_comb begin
    for (int p = 0; p < NumPhases; p++) begin
      takeover_pos[p] = pos_c_q[p] + takeover_c_q;
      sample_pos[p]   = takeover_pos[p] - span_prod[27-:CycW];
    end
  end

  always_ff @(posedge clk_i) begin
    follow_b_q <= follow_i;
    follow_c_q <= follow_b_q;
    follow_d_q <= follow_c_q;
    for (int p = 0; p < NumPhases; p++) begin
      sample_d_q[p]        <= sample_pos[p];
      sample_high_d_q[p]   <= sample_pos[p] < duty_c_q;
      takeover_high_d_q[p] <= takeover_pos[p] < duty_c_q;
    end
  end

  // Stage 5: net cycles of each phase on either side
  cyc_t  [NumPhases-1:0] high_end;
  cyc_t  [NumPhases-1:0] high_start;
  cyc_t  [NumPhases-1:0] low_end;
  cyc_t  [NumPhases-1:0] low_start;
  step_t                 rise_e_q [NumPhases];
  step_t                 fall_e_q [NumPhases];

  always_comb begin
    for (int p = 0; p < NumPhases; p++) begin
      high_end[p]   = takeover_high_d_q[p] ? phase_d_q[p] : duty_d_q;
      high_start[p] = sample_high_d_q[p] ? sample_d_q[p] : duty_d_q;
      low_end[p]    = takeover_high_d_q[p] ? '0 : phase_d_q[p] - duty_d_q;
      low_start[p]  = sample_high_d_q[p] ? '0 : sample_d_q[p] - duty_d_q;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < NumPhases; p++) begin
      if (follow_d_q && take_d_q[p]) begin
        rise_e_q[p] <= step_t'({1'b0, high_end[p]}) - step_t'({1'b0, high_start[p]});
        fall_e_q[p] <= step_t'({1'b0, low_end[p]}) - step_t'({1'b0, low_start[p]});
      end else begin
        rise_e_q[p] <= '0;
        fall_e_q[p] <= '0;
      end
    end
  end

  // Stage 6: sums over the phases, in carry-save form ahead of one add
  function automatic logic [1:0][StepSumW-1:0] step_compress(step_word_t a, step_word_t b,
                                                             step_word_t c);
    return {((a & b) | (a & c) | (b & c)) << 1, a ^ b ^ c};
  endfunction

  function automatic step_sum_t step_total(step_t steps[NumPhases]);
    step_word_t word[NumPhases];
    step_word_t first[6];
    step_word_t second[4];
    step_word_t third[3];
    step_word_t last[2];
    for (int p = 0; p < NumPhases; p++) word[p] = step_word_t'(step_sum_t'(steps[p]));
    {first[1], first[0]}   = step_compress(word[0], word[1], word[2]);
    {first[3], first[2]}   = step_compress(word[3], word[4], word[5]);
    first[4]               = word[6];
    first[5]               = word[7];
    {second[1], second[0]} = step_compress(first[0], first[1], first[2]);
    {second[3], second[2]} = step_compress(first[3], first[4], first[5]);
    {third[1], third[0]}   = step_compress(second[0], second[1], second[2]);
    third[2]               = second[3];
    {last[1], last[0]}     = step_compress(third[0], third[1], third[2]);
    return step_sum_t'(last[0] + last[1]);
  endfunction

  step_sum_t rise_f_q;
  step_sum_t fall_f_q;

  always_ff @(posedge clk_i) begin
    rise_f_q <= step_total(rise_e_q);
    fall_f_q <= step_total(fall_e_q);
  end

  // Each phase's slopes per cycle, m1 T / N and m2 T / N, ready in stage 5
  recip_t recip_c;

  ag_cbs_solver_delay #(
      .Width(RecipW),
      .Depth(2)
  ) u_delay_recip_c (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(recip),
      .data_o(recip_c)
  );

  logic signed [RateProdW-1:0] rise_rate_prod;
  logic signed [RateProdW-1:0] fall_rate_prod;

  ag_cbs_solver_mul #(
      .AW(MtW + 1),
      .BW(RecipW)
  ) u_mul_rise_rate (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .a_i   ($signed({1'b0, mt_sat(m1t_prod[MtProdW-1:8])})),
      .b_i   (recip_c),
      .p_o   (rise_rate_prod)
  );

  ag_cbs_solver_mul #(
      .AW(MtW + 1),
      .BW(RecipW)
  ) u_mul_fall_rate (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .a_i   ($signed({1'b0, mt_sat(m2t_prod[MtProdW-1:8])})),
      .b_i   (recip_c),
      .p_o   (fall_rate_prod)
  );

  // A phase's slope per cycle is below the summed one, so it fits MtW bits.
  logic [MtW-1:0] rise_rate_f_q;
  logic [MtW-1:0] fall_rate_f_q;

  always_ff @(posedge clk_i) begin
    rise_rate_f_q <= MtW'(rise_rate_prod >>> (RecipW - 1));
    fall_rate_f_q <= MtW'(fall_rate_prod >>> (RecipW - 1));
  end

  logic unused_rate;

  assign unused_rate = ^{rise_rate_prod[RateProdW-1:MtW+RecipW-1], rise_rate_prod[RecipW-2:0],
                         fall_rate_prod[RateProdW-1:MtW+RecipW-1], fall_rate_prod[RecipW-2:0]};

  // Stages 7 and 8: the two sides in current, stage 9: their difference
  logic signed [CarryProdW-1:0] rise_prod;
  logic signed [CarryProdW-1:0] fall_prod;

  ag_cbs_solver_mul #(
      .AW(StepSumW),
      .BW(MtW)
  ) u_mul_rise (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .a_i   (rise_f_q),
      .b_i   (rise_rate_f_q),
      .p_o   (rise_prod)
  );

  ag_cbs_solver_mul #(
      .AW(StepSumW),
      .BW(MtW)
  ) u_mul_fall (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .a_i   (fall_f_q),
      .b_i   (fall_rate_f_q),
      .p_o   (fall_prod)
  );

  localparam int unsigned CarriedW = CarryProdW - 14;

  logic signed [CarriedW-1:0] carried_full;
  cur_t carried_i_q;

  assign carried_full = CarriedW'(rise_prod >>> 16) - CarriedW'(fall_prod >>> 16);

  always_ff @(posedge clk_i) begin
    carried_i_q <= (carried_full > CarriedW'(CurMax)) ? CurMax :
        (carried_full < CarriedW'(CurMin)) ? CurMin : cur_t'(carried_full);
  end

  logic unused_carried;

  assign unused_carried = ^{rise_prod[15:0], fall_prod[15:0]};

  // ALIGN TO STAGE 9
  ag_cbs_solver_delay #(
      .Width(NumPhases * CycW + NumPhases + 2 * MtW + CycW + CycW + 1 + PeriodW),
      .Depth(StOut - 4)
  ) u_delay_terms (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i({phase_d_q, take_d_q, m1t_d_q, m2t_d_q, duty_d_q, duty_rest_d_q, period_d_q}),
      .data_o({phase_o, take_o, m1t_o, m2t_o, duty_o, duty_rest_o, period_o})
  );

  ag_cbs_solver_delay #(
      .Width(2 * MtW),
      .Depth(StOut - 6)
  ) u_delay_rates (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i({rise_rate_f_q, fall_rate_f_q}),
      .data_o({rise_rate_o, fall_rate_o})
  );

  ag_cbs_solver_delay #(
      .Width(CycW),
      .Depth(StOut - 5)
  ) u_delay_duty_prod (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(duty_prod_e),
      .data_o(duty_prod_o)
  );

  assign offset_o     = offset_i_q;
  assign o_max_o      = o_max_i_q;
  assign o_min_o      = o_min_i_q;
  assign o_mean_o     = o_mean_i_q;
  assign carried_o    = carried_i_q;

  // ASSERTIONS
  `AG_ASSERT_NEVER(OffsetOrder_A, !$isunknown({o_max_i_q, o_min_i_q}) && o_max_i_q < o_min_i_q)


endmodule
