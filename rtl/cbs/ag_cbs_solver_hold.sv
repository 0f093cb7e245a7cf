// Hold and last ramp of the current-limited solution at the level the window allows.
module ag_cbs_solver_hold
  import ag_pkg::*;
#(
    localparam int unsigned QW = 34,  // Q29.4 current LSB tick
    localparam int unsigned RW = 40,  // Q30.10 current LSB squared
    localparam int unsigned InvSlopeW = 30,  // Q6.24 ticks per current LSB
    localparam int unsigned CurW = 30,  // signed Q17.12 current LSB
    localparam int unsigned TqW = 20  // signed Q15.4 ticks
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    // Stage 12, with q and x of the first interval's side
    input  logic signed [        QW-1:0] q_i,
    input  logic        [        RW-9:0] xsq_i,         // Q30.2
    // Stage 13
    input  logic        [ InvSlopeW-1:0] inv_first_i,
    input  logic        [ InvSlopeW-1:0] inv_second_i,
    // Stage 23
    input  logic                         valid_i,
    input  logic signed [    CurW+3:0] hold_level_i,  // L, not yet saturated
    input  logic signed [       TqW-1:0] first_i,
    // Stage 37
    output logic signed [       TqW-1:0] first_o,
    output logic signed [       TqW-1:0] hold_o,
    output logic signed [       TqW-1:0] second_o
);

  `include "ag_assert.svh"

  localparam int unsigned LevelW = CurW - 1;  // unsigned Q17.12
  localparam int unsigned RecipW = 25;  // Q1.24
  localparam int unsigned ShiftW = $clog2(LevelW);
  localparam int unsigned InvHW = 31;  // Q0.30 per current LSB
  localparam int unsigned XqW = RW - 8;
  localparam int unsigned RampProdW = XqW + 1 + InvSlopeW;  // Q.26
  localparam int unsigned AW = QW + 2;  // Q31.4
  localparam int unsigned HoldProdW = AW + InvHW;  // Q.34
  localparam int unsigned InvSumW = InvSlopeW + 1;
  localparam int unsigned LevelProdW = CurW + InvSumW;  // Q.36
  localparam int unsigned StLevel = 23;
  localparam int unsigned StRecip = StLevel + 8;  // 1 / H ready
  localparam int unsigned StProduct = StRecip + 4;  // A / H ready
  localparam int unsigned StRaise = StLevel + 4;  // first ramp's extension ready
  localparam int unsigned ShortW = CurW;  // unsigned Q18.12 current LSB
  localparam int unsigned ExtProdW = ShortW + 1 + InvSlopeW;  // Q.36

  typedef logic signed [TqW-1:0] tq_t;
  typedef logic signed [AW-1:0] a_t;

  localparam tq_t TqMax = {1'b0, {(TqW - 1) {1'b1}}};
  localparam tq_t TqMin = {1'b1, {(TqW - 1) {1'b0}}};
  localparam a_t AMax = {1'b0, {(AW - 1) {1'b1}}};
  localparam a_t AMin = {1'b1, {(AW - 1) {1'b0}}};

  function automatic tq_t tq_round(logic signed [HoldProdW:0] value, int unsigned shift);
    logic signed [HoldProdW:0] rounded;
    rounded = (value + ((HoldProdW + 1)'(1) <<< (shift - 1))) >>> shift;
    return (rounded > (HoldProdW + 1)'(TqMax)) ? TqMax :
        (rounded < (HoldProdW + 1)'(TqMin)) ? TqMin : tq_t'(rounded);
  endfunction

  // STAGES 13 TO 15: x^2 / m_first
  // The hold is A / H - H / (2 k) with A = q + x^2 / (2 m_first), so only A
  // waits for the level.
  logic [XqW-1:0] xsq_l_q;

  always_ff @(posedge clk_i) begin
    xsq_l_q <= xsq_i;
  end

  logic signed [RampProdW-1:0] ramp_prod;

  ag_cbs_solver_mul #(
      .AW     (XqW + 1),
      .BW     (InvSlopeW),
      .APieces(3)
  ) u_mul_ramp (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .a_i   ($signed({1'b0, xsq_l_q})),
      .b_i   (inv_first_i),
      .p_o   (ramp_prod)
  );

  logic signed [QW-1:0] q_n;

  ag_cbs_solver_delay #(
      .Width(QW),
      .Depth(3)
  ) u_delay_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(q_i),
      .data_o(q_n)
  );

  // STAGES 16 TO 19: A
  // The sum is taken in a low and a high half, and the carry of the low half
  // goes into the high one in the next clock.
  localparam int unsigned ASumW = RampProdW - 21;
  localparam int unsigned ALowW = ASumW / 2;

  logic signed [RampProdW-24:0] ramp_half_o_q;
  logic signed [QW-1:0] q_o_q;
  logic signed [ASumW-1:0] q_wide;
  logic signed [ASumW-1:0] ramp_wide;
  logic [ALowW:0] a_low_p_q;
  logic signed [ASumW-ALowW-1:0] a_high_p_q;

  assign q_wide    = ASumW'(q_o_q);
  assign ramp_wide = ASumW'(ramp_half_o_q);

  always_ff @(posedge clk_i) begin
    ramp_half_o_q <= ramp_prod[RampProdW-1:23];
    q_o_q         <= q_n;
    a_low_p_q     <= (ALowW + 1)'(q_wide[ALowW-1:0]) + (ALowW + 1)'(ramp_wide[ALowW-1:0]);
    a_high_p_q    <= q_wide[ASumW-1:ALowW] + ramp_wide[ASumW-1:ALowW];
  end

  logic signed [ASumW-1:0] a_sum_q_q;

  always_ff @(posedge clk_i) begin
    a_sum_q_q <= {a_high_p_q + (ASumW - ALowW)'(a_low_p_q[ALowW]), a_low_p_q[ALowW-1:0]};
  end

  a_t a_p_q;

  always_ff @(posedge clk_i) begin
    a_p_q <= (a_sum_q_q > ASumW'(AMax)) ? AMax : (a_sum_q_q < ASumW'(AMin)) ? AMin : a_t'(a_sum_q_q);
  end

  logic unused_ramp;

  assign unused_ramp = ^ramp_prod[22:0];

  // STAGES 24 TO 31: 1 / H
  logic [LevelW-1:0] level;
  logic [RecipW-1:0] recip_h;
  logic [ShiftW-1:0] shift_h;
  /* verilator lint_off UNUSEDSIGNAL */
  logic              recip_valid;
  logic              recip_zero;
  /* verilator lint_on UNUSEDSIGNAL */

  // H is saturated here, off the path of its sum. It is in range when its top
  // five bits agree.
  logic signed [CurW-1:0] level_sat;

  assign level_sat = (hold_level_i[CurW+3:CurW-1] != '0 && hold_level_i[CurW+3:CurW-1] != '1) ?
      (hold_level_i[CurW+3] ? {1'b1, {(CurW - 1) {1'b0}}} : {1'b0, {(CurW - 1) {1'b1}}}) :
      hold_level_i[CurW-1:0];
  // A level below one current LSB is raised to one LSB, because a hold
  // under the load only drives the output toward UV.
  localparam logic signed [CurW-1:0] OneLsb = CurW'(4096);

  logic raise;
  logic signed [CurW-1:0] level_used;

  assign raise      = level_sat < OneLsb;
  assign level_used = raise ? OneLsb : level_sat;
  assign level      = LevelW'(level_used);

  ag_newton_recip #(
      .InW  (LevelW),
      .FracW(RecipW - 1)
  ) u_recip_h (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(valid_i),
      .x_i    (level),
      .valid_o(recip_valid),
      .recip_o(recip_h),
      .shift_o(shift_h),
      .zero_o (recip_zero)
  );

  // Level terms: H is registered twice more for the two products, which
  // are ready in stage 28 and held to the end.
  logic [InvSumW-1:0] inv_sum_w;
  logic [InvSlopeW-1:0] inv_second_w;
  logic [InvSlopeW-1:0] inv_first_w;

  ag_cbs_solver_delay #(
      .Width(InvSumW + 2 * InvSlopeW),
      .Depth(StLevel + 1 - 13)
  ) u_delay_inv (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i({InvSumW'(inv_first_i) + InvSumW'(inv_second_i), inv_second_i, inv_first_i}),
      .data_o({inv_sum_w, inv_second_w, inv_first_w})
  );

  logic signed [CurW-1:0] level_w_q;
  logic signed [CurW-1:0] level_x_q;
  logic [InvSumW-1:0] inv_sum_x_q;
  logic [InvSlopeW-1:0] inv_second_x_q;

  // First ramp extended by the raise, (1 - L) / m_first
  logic [ShortW-1:0] short_w_q;

  always_ff @(posedge clk_i) begin
    level_w_q      <= level_used;
    short_w_q      <= raise ? OneLsb - level_sat : '0;
    level_x_q      <= level_w_q;
    inv_sum_x_q    <= inv_sum_w;
    inv_second_x_q <= inv_second_w;
  end

  logic signed [ExtProdW-1:0] ext_prod;

  ag_cbs_solver_mul #(
      .AW     (ShortW + 1),
      .BW     (InvSlopeW),
      .APieces(3),
      .BPieces(3),
      .Latency(3)
  ) u_mul_extension (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .a_i   ($signed({1'b0, short_w_q})),
      .b_i   (inv_first_w),
      .p_o   (ext_prod)
  );

  // The extension is not negative, and Q.36 turns into Q.4 ticks.
  tq_t extension;
  logic [ExtProdW-33:0] ext_ticks;

  assign ext_ticks = ext_prod[ExtProdW-1:32] + (ExtProdW - 32)'(ext_prod[31]);

  ag_cbs_solver_delay #(
      .Width(TqW),
      .Depth(StProduct - StRaise)
  ) u_delay_extension (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i((ext_ticks > (ExtProdW - 32)'(TqMax)) ? TqMax : tq_t'(ext_ticks)),
      .data_o(extension)
  );

  logic unused_extension;

  assign unused_extension = ^ext_prod[30:0];

  logic signed [LevelProdW-1:0] level_k;
  logic signed [LevelProdW-1:0] level_second;

  ag_cbs_solver_mul #(
      .AW     (CurW),
      .BW     (InvSumW),
      .APieces(3),
      .BPieces(3),
      .Latency(3)
  ) u_mul_level_k (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .a_i   (level_x_q),
      .b_i   (inv_sum_x_q),
      .p_o   (level_k)
  );

  ag_cbs_solver_mul #(
      .AW     (CurW + 1),
      .BW     (InvSlopeW),
      .APieces(3),
      .BPieces(3),
      .Latency(3)
  ) u_mul_level_second (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .a_i   ((CurW + 1)'(level_x_q)),
      .b_i   (inv_second_x_q),
      .p_o   (level_second)
  );

  // STAGE 32: 1 / H IN FIXED POINT
  // 1 / H = recip 2^(shift - 40) for H in Q.12, here in Q0.30
  logic [RecipW+2**ShiftW-1:0] inv_h_wide;
  logic [InvHW-1:0] inv_h_c_q;
  a_t a_c_q;
  a_t a_b;

  assign inv_h_wide = ((RecipW + 2 ** ShiftW)'(recip_h) << shift_h) >> 10;

  ag_cbs_solver_delay #(
      .Width(AW),
      .Depth(StRecip - 19)
  ) u_delay_a (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(a_p_q),
      .data_o(a_b)
  );

  always_ff @(posedge clk_i) begin
    inv_h_c_q <= (inv_h_wide[RecipW+2**ShiftW-1:InvHW] != '0) ? '1 : InvHW'(inv_h_wide);
    a_c_q     <= a_b;
  end

  // STAGES 33 TO 35: A / H
  logic signed [HoldProdW-1:0] hold_prod;

  ag_cbs_solver_mul #(
      .AW     (AW),
      .BW     (InvHW),
      .APieces(3),
      .BPieces(3),
      .Latency(3)
  ) u_mul_hold (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .a_i   (a_c_q),
      .b_i   (inv_h_c_q),
      .p_o   (hold_prod)
  );

  // STAGES 36 AND 37: HOLD AND LAST RAMP IN Q.4 TICKS
  logic signed [LevelProdW-1:0] level_k_e;
  logic signed [LevelProdW-1:0] level_second_e;
  tq_t first_e;

  ag_cbs_solver_delay #(
      .Width(2 * LevelProdW),
      .Depth(StProduct - 28)
  ) u_delay_level (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i({level_k, level_second}),
      .data_o({level_k_e, level_second_e})
  );

  ag_cbs_solver_delay #(
      .Width(TqW),
      .Depth(StProduct - StLevel)
  ) u_delay_first (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(first_i),
      .data_o(first_e)
  );

  // Hold in Q.4 ticks: A / H is Q.34, H / (2 k) is Q.36 before the half
  logic signed [HoldProdW:0] hold_wide_q;
  logic signed [LevelProdW-1:0] level_second_q;
  tq_t first_q;

  always_ff @(posedge clk_i) begin
    hold_wide_q    <= (HoldProdW + 1)'(hold_prod) - ((HoldProdW + 1)'(level_k_e) >>> 3);
    level_second_q <= level_second_e;
    first_q        <= ((TqW + 1)'(first_e) + (TqW + 1)'(extension) > (TqW + 1)'(TqMax)) ? TqMax :
        first_e + extension;
  end

  tq_t first_f_q;
  tq_t hold_f_q;
  tq_t second_f_q;

  always_ff @(posedge clk_i) begin
    first_f_q     <= first_q;
    hold_f_q      <= tq_round(hold_wide_q, 30);
    second_f_q    <= tq_round((HoldProdW + 1)'(level_second_q), 32);
  end

  assign first_o     = first_f_q;
  assign hold_o      = hold_f_q;
  assign second_o    = second_f_q;

endmodule
