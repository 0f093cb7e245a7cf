// Pipelined reciprocal by a table seed and two Newton steps.
module ag_newton_recip #(
    parameter int unsigned InW = 32,
    parameter int unsigned FracW = 24,
    localparam int unsigned ShiftW = $clog2(InW)
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              valid_i,
    input  logic [   InW-1:0] x_i,
    output logic              valid_o,
    output logic [   FracW:0] recip_o,  // 1/m, Q1.FracW, with x = m * 2^(InW-1-shift)
    output logic [ShiftW-1:0] shift_o,  // leading zeros of x
    output logic              zero_o
);

  `include "ag_assert.svh"

  // WIDTHS
  localparam int unsigned Latency = 8;
  localparam int unsigned IndexW = 6;
  localparam int unsigned SeedW = 10;  // Q0.10
  localparam int unsigned MantW = FracW + 2;  // Q1.(FracW+1)
  localparam int unsigned CoarseW = 17;  // Q1.16 mantissa for the first step
  localparam int unsigned MidW = 19;  // Q1.18 first-step results
  localparam int unsigned FineW = FracW + 3;  // Q1.(FracW+2) second-step product
  localparam int unsigned Prod0W = CoarseW + SeedW;
  localparam int unsigned Prod1W = SeedW + MidW;
  localparam int unsigned Prod2W = MantW + MidW;
  localparam int unsigned Prod3W = MidW + FineW;

  // Split points of the second-step products
  localparam int unsigned MidLowW = (MidW + 1) / 2;
  localparam int unsigned MantLowW = MantW / 2;
  localparam int unsigned FineLowW = FineW / 2;

  typedef logic [InW-1:0] in_t;
  typedef logic [ShiftW-1:0] shift_t;
  typedef logic [MantW-1:0] mant_t;
  typedef logic [SeedW-1:0] seed_t;
  typedef logic [MidW-1:0] mid_t;
  typedef logic [FineW-1:0] fine_t;

  function automatic shift_t leading_zeros(in_t value);
    shift_t count = shift_t'(InW - 1);
    for (int i = 0; i < InW; i++) begin
      if (value[i]) begin
        count = shift_t'(InW - 1 - i);
      end
    end
    return count;
  endfunction

  // VALID PIPE
  logic [Latency-1:0] valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Latency-2:0], valid_i};
    end
  end

  // INPUT
  in_t in_q;

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      in_q <= x_i;
    end
  end

  // NORMALIZE AND SEED
  shift_t                 zeros;
  in_t                    norm;
  /* verilator lint_off UNUSEDSIGNAL */
  logic   [InW+MantW-1:0] norm_wide;  // bits below the mantissa are dropped
  /* verilator lint_on UNUSEDSIGNAL */
  mant_t                  mant;
  seed_t                  seed;
  mant_t                  mant_q;
  seed_t                  seed_q;
  shift_t                 shift_b_q;
  logic                   zero_b_q;
  logic                   exact_b_q;

  assign zeros = leading_zeros(in_q);
  assign norm = in_q << zeros;
  assign norm_wide = {norm, MantW'(0)};
  assign mant = norm_wide[InW+MantW-1-:MantW];

  ag_newton_seed #(
      .Sqrt(1'b0)
  ) u_seed (
      .index_i(mant[MantW-2-:IndexW]),
      .seed_o (seed)
  );

  always_ff @(posedge clk_i) begin
    if (valid_q[0]) begin
      mant_q    <= mant;
      seed_q    <= seed;
      shift_b_q <= zeros;
      zero_b_q  <= (in_q == '0);
      exact_b_q <= (norm[InW-2:0] == '0);
    end
  end

  // FIRST STEP
  // 2 - p is taken as the ones' complement of p, which is one LSB low.
  // Products keep their top bits only.
  /* verilator lint_off UNUSEDSIGNAL */
  logic   [Prod0W-1:0] prod0;
  logic   [Prod1W-1:0] prod1;
  /* verilator lint_on UNUSEDSIGNAL */
  mid_t                p0_q;
  mid_t                two_minus_p0;
  mid_t                y1_q;
  mant_t               mant_c_q;
  mant_t               mant_d_q;
  seed_t               seed_c_q;
  shift_t              shift_c_q;
  shift_t              shift_d_q;
  logic                zero_c_q;
  logic                zero_d_q;
  logic                exact_c_q;
  logic                exact_d_q;

  assign prod0 = Prod0W'(mant_q[MantW-1-:CoarseW]) * Prod0W'(seed_q);
  assign two_minus_p0 = ~p0_q;
  assign prod1 = Prod1W'(seed_c_q) * Prod1W'(two_minus_p0);

  always_ff @(posedge clk_i) begin
    if (valid_q[1]) begin
      p0_q      <= prod0[Prod0W-1-:MidW];
      mant_c_q  <= mant_q;
      seed_c_q  <= seed_q;
      shift_c_q <= shift_b_q;
      zero_c_q  <= zero_b_q;
      exact_c_q <= exact_b_q;
    end
    if (valid_q[2]) begin
      y1_q      <= prod1[Prod1W-1-:MidW];
      mant_d_q  <= mant_c_q;
      shift_d_q <= shift_c_q;
      zero_d_q  <= zero_c_q;
      exact_d_q <= exact_c_q;
    end
  end

  // SECOND STEP
  // Each product is formed from four registered part products of the
  // operand halves, and added up in the following clock.
  localparam int unsigned Part2W = MantW - MantLowW + MidLowW;
  localparam int unsigned Part3W = MidLowW + FineW - FineLowW;

  typedef logic [Part2W-1:0] part2_t;
  typedef logic [Part3W-1:0] part3_t;

  part2_t              part2_q      [4];
  part3_t              part3_q      [4];
  /* verilator lint_off UNUSEDSIGNAL */
  logic   [Prod2W-1:0] prod2;
  logic   [Prod3W-1:0] prod3;
  /* verilator lint_on UNUSEDSIGNAL */
  fine_t               p1_q;
  fine_t               two_minus_p1;
  mid_t                y1_e_q;
  mid_t                y1_f_q;
  logic   [   FracW:0] recip_q;
  shift_t              shift_e_q;
  shift_t              shift_f_q;
  shift_t              shift_g_q;
  shift_t              shift_q;
  logic                zero_e_q;
  logic                zero_f_q;
  logic                zero_g_q;
  logic                zero_q;
  logic                exact_e_q;
  logic                exact_f_q;
  logic                exact_g_q;

  // Part 2 i + j is the mantissa half i times the y1 half j.
  assign prod2 = Prod2W'(part2_q[0]) + (Prod2W'(part2_q[1]) << MidLowW) +
      (Prod2W'(part2_q[2]) << MantLowW) + (Prod2W'(part2_q[3]) << (MantLowW + MidLowW));
  assign two_minus_p1 = ~p1_q;

  // Part 2 i + j is the y1 half i times the (2 - p1) half j.
  assign prod3 = Prod3W'(part3_q[0]) + (Prod3W'(part3_q[1]) << FineLowW) +
      (Prod3W'(part3_q[2]) << MidLowW) + (Prod3W'(part3_q[3]) << (MidLowW + FineLowW));

  always_ff @(posedge clk_i) begin
    if (valid_q[3]) begin
      part2_q[0] <= Part2W'(mant_d_q[MantLowW-1:0]) * Part2W'(y1_q[MidLowW-1:0]);
      part2_q[1] <= Part2W'(mant_d_q[MantLowW-1:0]) * Part2W'(y1_q[MidW-1:MidLowW]);
      part2_q[2] <= Part2W'(mant_d_q[MantW-1:MantLowW]) * Part2W'(y1_q[MidLowW-1:0]);
      part2_q[3] <= Part2W'(mant_d_q[MantW-1:MantLowW]) * Part2W'(y1_q[MidW-1:MidLowW]);
      y1_e_q     <= y1_q;
      shift_e_q  <= shift_d_q;
      zero_e_q   <= zero_d_q;
      exact_e_q  <= exact_d_q;
    end
    if (valid_q[4]) begin
      p1_q      <= prod2[Prod2W-2-:FineW];
      y1_f_q    <= y1_e_q;
      shift_f_q <= shift_e_q;
      zero_f_q  <= zero_e_q;
      exact_f_q <= exact_e_q;
    end
    if (valid_q[5]) begin
      part3_q[0] <= Part3W'(y1_f_q[MidLowW-1:0]) * Part3W'(two_minus_p1[FineLowW-1:0]);
      part3_q[1] <= Part3W'(y1_f_q[MidLowW-1:0]) * Part3W'(two_minus_p1[FineW-1:FineLowW]);
      part3_q[2] <= Part3W'(y1_f_q[MidW-1:MidLowW]) * Part3W'(two_minus_p1[FineLowW-1:0]);
      part3_q[3] <= Part3W'(y1_f_q[MidW-1:MidLowW]) * Part3W'(two_minus_p1[FineW-1:FineLowW]);
      shift_g_q  <= shift_f_q;
      zero_g_q   <= zero_f_q;
      exact_g_q  <= exact_f_q;
    end
    if (valid_q[6]) begin
      recip_q <= exact_g_q ? (FracW + 1)'(1) << FracW : prod3[Prod3W-2-:FracW+1];
      shift_q <= shift_g_q;
      zero_q  <= zero_g_q;
    end
  end

  assign valid_o = valid_q[Latency-1];
  assign recip_o = recip_q;
  assign shift_o = shift_q;
  assign zero_o  = zero_q;

  // ASSERTIONS
  `AG_ASSERT_KNOWN(ValidKnown_A, valid_o)
  `AG_ASSERT(ResultKnown_A, valid_o |-> !$isunknown({recip_o, shift_o, zero_o}))
  `AG_ASSERT(NotAboveOne_A, valid_o |-> recip_o <= (FracW + 1)'(1) << FracW)

endmodule
