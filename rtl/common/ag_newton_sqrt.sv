// Pipelined square root through a table-seeded Newton inverse square root.
module ag_newton_sqrt #(
    parameter int unsigned InW = 32,  // even
    parameter int unsigned FracW = 24,
    localparam int unsigned ShiftW = $clog2(InW)
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              valid_i,
    input  logic [   InW-1:0] x_i,
    output logic              valid_o,
    output logic [   FracW:0] root_o,   // sqrt(m), Q1.FracW, with sqrt(x) = root * 2^shift
    output logic [ShiftW-1:0] shift_o,
    output logic              zero_o
);

  `include "ag_assert.svh"

  // WIDTHS
  localparam int unsigned Latency = 15;
  localparam int unsigned IndexW = 6;
  localparam int unsigned SeedW = 10;  // Q0.10
  localparam int unsigned MantW = FracW + 2;  // Q2.FracW
  localparam int unsigned CoarseW = 18;  // Q2.16 mantissa for the first step
  localparam int unsigned SquareW = 2 * SeedW;  // Q0.20
  localparam int unsigned MidW = 20;  // Q2.18 and Q1.19 first-step values
  localparam int unsigned YW = 19;  // Q1.18 first-step estimate
  localparam int unsigned Fine2W = 29;  // Q1.28 second-step square
  localparam int unsigned Fine3W = 31;  // Q2.29 and Q1.30 second-step values
  localparam int unsigned Y2W = FracW + 3;  // Q1.(FracW+2)
  localparam int unsigned ProdBW = CoarseW + SquareW;
  localparam int unsigned ProdYW = SeedW + MidW;
  localparam int unsigned ProdA2W = 2 * YW;
  localparam int unsigned ProdB2W = MantW + Fine2W;
  localparam int unsigned ProdY2W = YW + Fine3W;
  localparam int unsigned ProdRW = MantW + Y2W;

  // Stage that registers each step, counted from the input register
  localparam int unsigned StSeed = 0;
  localparam int unsigned StSquare0 = 1;
  localparam int unsigned StB0 = 3;
  localparam int unsigned StC0 = 4;
  localparam int unsigned StY1 = 5;
  localparam int unsigned StSquare1 = 6;
  localparam int unsigned StB1 = 8;
  localparam int unsigned StC1 = 9;
  localparam int unsigned StY2 = 11;
  localparam int unsigned StRoot = 13;

  typedef logic [InW-1:0] in_t;
  typedef logic [ShiftW-1:0] shift_t;
  typedef logic [MantW-1:0] mant_t;
  typedef logic [SeedW-1:0] seed_t;
  typedef logic [MidW-1:0] mid_t;
  typedef logic [YW-1:0] y_t;
  typedef logic [Fine3W-1:0] fine_t;

  // 1.5 in Q2.18 and Q2.29
  localparam mid_t ThreeHalvesMid = mid_t'(3) << (MidW - 3);
  localparam fine_t ThreeHalvesFine = fine_t'(3) << (Fine3W - 3);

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
  // Shift by an even count so that m lies in [1, 4).
  shift_t                 zeros;
  shift_t                 even_zeros;
  logic                   unused_odd_zero;
  in_t                    norm;
  /* verilator lint_off UNUSEDSIGNAL */
  logic   [InW+MantW-1:0] norm_wide;  // bits below the mantissa are dropped
  /* verilator lint_on UNUSEDSIGNAL */
  mant_t                  mant;
  logic   [   IndexW-1:0] index;
  seed_t                  seed;

  assign zeros = leading_zeros(in_q);
  assign even_zeros = {zeros[ShiftW-1:1], 1'b0};
  assign unused_odd_zero = zeros[0];
  assign norm = in_q << even_zeros;
  assign norm_wide = {norm, MantW'(0)};
  assign mant = norm_wide[InW+MantW-1-:MantW];
  assign index = mant[MantW-1] ? {1'b1, mant[MantW-2-:IndexW-1]} : {1'b0, mant[MantW-3-:IndexW-1]};

  ag_newton_seed #(
      .Sqrt(1'b1)
  ) u_seed (
      .index_i(index),
      .seed_o (seed)
  );

  // SIDE PIPES
  // Entry s of a pipe is written in stage s.
  mant_t  mant_q [   StRoot-1];
  seed_t  seed_q [       StY1];
  shift_t shift_q[  Latency-1];
  logic   zero_q [  Latency-1];
  logic   exact_q[     StRoot];
  y_t     y1_q   [StY2-StY1-1];

  always_ff @(posedge clk_i) begin
    if (valid_q[StSeed]) begin
      mant_q[0]  <= mant;
      seed_q[0]  <= seed;
      shift_q[0] <= (shift_t'(InW - 2) - even_zeros) >> 1;
      zero_q[0]  <= (in_q == '0);
      exact_q[0] <= (norm[InW-1:InW-2] == 2'b01) && (norm[InW-3:0] == '0);
    end
    for (int s = 1; s < Latency - 1; s++) begin
      if (valid_q[s]) begin
        shift_q[s] <= shift_q[s-1];
        zero_q[s]  <= zero_q[s-1];
      end
    end
    for (int s = 1; s < StRoot; s++) begin
      if (valid_q[s]) begin
        exact_q[s] <= exact_q[s-1];
      end
    end
    for (int s = 1; s < StRoot - 1; s++) begin
      if (valid_q[s]) begin
        mant_q[s] <= mant_q[s-1];
      end
    end
    for (int s = 1; s < StY1; s++) begin
      if (valid_q[s]) begin
        seed_q[s] <= seed_q[s-1];
      end
    end
    for (int s = 1; s < StY2 - StY1 - 1; s++) begin
      if (valid_q[StY1+s]) begin
        y1_q[s] <= y1_q[s-1];
      end
    end
  end

  // FIRST STEP
  // y1 = y0 (3 - m y0^2) / 2 at reduced width. Every product keeps its top
  // bits only. The b0 product and those of the second step are formed from
  // registered part products of the operand halves and added up in the
  // following clock.
  localparam int unsigned CoarseLowW = CoarseW / 2;
  localparam int unsigned SquareLowW = SquareW / 2;
  localparam int unsigned PartBW = CoarseW - CoarseLowW + SquareW - SquareLowW;

  typedef logic [PartBW-1:0] part_b_t;

  logic    [CoarseW-1:0] coarse;
  logic    [SquareW-1:0] square0_q;
  part_b_t               part_b0_q [4];
  /* verilator lint_off UNUSEDSIGNAL */
  logic    [ ProdBW-1:0] prod_b0;
  logic    [ ProdYW-1:0] prod_y1;
  logic    [ProdA2W-1:0] prod_a1;
  /* verilator lint_on UNUSEDSIGNAL */
  mid_t                  b0_q;
  mid_t                  c0_q;
  logic    [ Fine2W-1:0] square1_q;

  // Part 2 i + j is the half i of the mantissa times the half j of the square.
  assign coarse = mant_q[StB0-2][MantW-1-:CoarseW];
  assign prod_b0 = ProdBW'(part_b0_q[0]) + (ProdBW'(part_b0_q[1]) << SquareLowW) +
      (ProdBW'(part_b0_q[2]) << CoarseLowW) + (ProdBW'(part_b0_q[3]) << (CoarseLowW + SquareLowW));
  assign prod_y1 = ProdYW'(seed_q[StY1-1]) * ProdYW'(c0_q);
  assign prod_a1 = ProdA2W'(y1_q[0]) * ProdA2W'(y1_q[0]);

  always_ff @(posedge clk_i) begin
    if (valid_q[StSquare0]) begin
      square0_q <= seed_q[StSquare0-1] * seed_q[StSquare0-1];
    end
    if (valid_q[StB0-1]) begin
      part_b0_q[0] <= PartBW'(coarse[CoarseLowW-1:0]) * PartBW'(square0_q[SquareLowW-1:0]);
      part_b0_q[1] <= PartBW'(coarse[CoarseLowW-1:0]) * PartBW'(square0_q[SquareW-1:SquareLowW]);
      part_b0_q[2] <= PartBW'(coarse[CoarseW-1:CoarseLowW]) * PartBW'(square0_q[SquareLowW-1:0]);
      part_b0_q[3] <= PartBW'(coarse[CoarseW-1:CoarseLowW]) *
          PartBW'(square0_q[SquareW-1:SquareLowW]);
    end
    if (valid_q[StB0]) begin
      b0_q <= prod_b0[ProdBW-1-:MidW];
    end
    if (valid_q[StC0]) begin
      c0_q <= ThreeHalvesMid - (b0_q >> 1);
    end
    if (valid_q[StY1]) begin
      y1_q[0] <= prod_y1[ProdYW-2-:YW];
    end
    if (valid_q[StSquare1]) begin
      square1_q <= prod_a1[ProdA2W-2-:Fine2W];
    end
  end

  // SECOND STEP
  localparam int unsigned Fine2LowW = Fine2W / 2;
  localparam int unsigned YLowW = YW / 2;
  localparam int unsigned Fine3LowW = Fine3W / 2;
  localparam int unsigned Y2LowW = Y2W / 2;
  localparam int unsigned MantThirdW = (MantW + 2) / 3;
  localparam int unsigned PartB1W = MantThirdW + Fine2W - Fine2LowW;
  localparam int unsigned PartY2W = YW - YLowW + Fine3W - Fine3LowW;

  typedef logic [PartB1W-1:0] part_b1_t;
  typedef logic [PartY2W-1:0] part_y2_t;

  logic     [3*MantThirdW-1:0] mant_b1;
  y_t                          y1_y2;
  part_b1_t                    part_b1_q[6];
  part_y2_t                    part_y2_q[4];
  /* verilator lint_off UNUSEDSIGNAL */
  logic     [     ProdB2W-1:0] prod_b1;
  logic     [     ProdY2W-1:0] prod_y2;
  /* verilator lint_on UNUSEDSIGNAL */
  fine_t                       b1_q;
  fine_t                       c1_q;
  logic     [         Y2W-1:0] y2_q;

  assign mant_b1 = (3 * MantThirdW)'(mant_q[StB1-2]);
  assign y1_y2   = y1_q[StY2-StY1-2];

  // The b1 product has the largest parts, so its mantissa is cut into
  // thirds. Part 2 i + j is the third i of the mantissa times the half j of
  // the square.
  always_comb begin
    prod_b1 = '0;
    for (int i = 0; i < 3; i++) begin
      for (int j = 0; j < 2; j++) begin
        prod_b1 = prod_b1 + (ProdB2W'(part_b1_q[2*i+j]) << (i * MantThirdW + j * Fine2LowW));
      end
    end
  end

  // Part 2 i + j is the half i of y1 times the half j of c1.
  assign prod_y2 = ProdY2W'(part_y2_q[0]) + (ProdY2W'(part_y2_q[1]) << Fine3LowW) +
      (ProdY2W'(part_y2_q[2]) << YLowW) + (ProdY2W'(part_y2_q[3]) << (YLowW + Fine3LowW));

  always_ff @(posedge clk_i) begin
    if (valid_q[StB1-1]) begin
      for (int i = 0; i < 3; i++) begin
        part_b1_q[2*i] <= PartB1W'(mant_b1[i*MantThirdW+:MantThirdW]) *
            PartB1W'(square1_q[Fine2LowW-1:0]);
        part_b1_q[2*i+1] <= PartB1W'(mant_b1[i*MantThirdW+:MantThirdW]) *
            PartB1W'(square1_q[Fine2W-1:Fine2LowW]);
      end
    end
    if (valid_q[StB1]) begin
      b1_q <= prod_b1[ProdB2W-2-:Fine3W];
    end
    if (valid_q[StC1]) begin
      c1_q <= ThreeHalvesFine - (b1_q >> 1);
    end
    if (valid_q[StY2-1]) begin
      part_y2_q[0] <= PartY2W'(y1_y2[YLowW-1:0]) * PartY2W'(c1_q[Fine3LowW-1:0]);
      part_y2_q[1] <= PartY2W'(y1_y2[YLowW-1:0]) * PartY2W'(c1_q[Fine3W-1:Fine3LowW]);
      part_y2_q[2] <= PartY2W'(y1_y2[YW-1:YLowW]) * PartY2W'(c1_q[Fine3LowW-1:0]);
      part_y2_q[3] <= PartY2W'(y1_y2[YW-1:YLowW]) * PartY2W'(c1_q[Fine3W-1:Fine3LowW]);
    end
    if (valid_q[StY2]) begin
      y2_q <= prod_y2[ProdY2W-3-:Y2W];
    end
  end

  // ROOT
  localparam int unsigned PartRW = MantThirdW + Y2W - Y2LowW;

  typedef logic [PartRW-1:0] part_r_t;

  logic    [3*MantThirdW-1:0] mant_root;
  part_r_t                    part_r_q  [6];
  /* verilator lint_off UNUSEDSIGNAL */
  logic    [      ProdRW-1:0] prod_root;
  /* verilator lint_on UNUSEDSIGNAL */
  logic    [         FracW:0] root_q;

  assign mant_root = (3 * MantThirdW)'(mant_q[StRoot-2]);

  // Part 2 i + j is the third i of the mantissa times the half j of y2.
  // The truncated product falls just under 1.0 for some m just above 1.0.
  // Such a result is raised to 1.0, which is nearer the root.
  always_comb begin
    prod_root = '0;
    for (int i = 0; i < 3; i++) begin
      for (int j = 0; j < 2; j++) begin
        prod_root = prod_root + (ProdRW'(part_r_q[2*i+j]) << (i * MantThirdW + j * Y2LowW));
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[StRoot-1]) begin
      for (int i = 0; i < 3; i++) begin
        part_r_q[2*i] <= PartRW'(mant_root[i*MantThirdW+:MantThirdW]) * PartRW'(y2_q[Y2LowW-1:0]);
        part_r_q[2*i+1] <= PartRW'(mant_root[i*MantThirdW+:MantThirdW]) *
            PartRW'(y2_q[Y2W-1:Y2LowW]);
      end
    end
    if (valid_q[StRoot]) begin
      if (zero_q[StRoot-1]) begin
        root_q <= '0;
      end else if (exact_q[StRoot-1] || !prod_root[ProdRW-3]) begin
        root_q <= (FracW + 1)'(1) << FracW;
      end else begin
        root_q <= prod_root[ProdRW-3-:FracW+1];
      end
    end
  end

  assign valid_o = valid_q[Latency-1];
  assign root_o  = root_q;
  assign shift_o = shift_q[Latency-2];
  assign zero_o  = zero_q[Latency-2];

  // ASSERTIONS
  `AG_ASSERT_KNOWN(ValidKnown_A, valid_o)
  `AG_ASSERT(ResultKnown_A, valid_o |-> !$isunknown({root_o, shift_o, zero_o}))
  `AG_ASSERT(RootRange_A, valid_o && !zero_o |-> root_o[FracW])

endmodule
