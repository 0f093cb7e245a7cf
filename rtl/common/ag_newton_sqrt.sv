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
  localparam int unsigned Latency = 12;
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

  // SIDE PIPE
  // Exponent and flags travel alongside the mantissa stages.
  shift_t shift_norm_q;
  logic zero_norm_q;
  logic exact_seed_q;
  shift_t shift_pipe_q[Latency-2];
  logic zero_pipe_q[Latency-2];
  logic exact_pipe_q[Latency-4];

  // INPUT
  in_t in_q;

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      in_q <= x_i;
    end
  end

  // NORMALIZE
  // Shift by an even count so that m lies in [1, 4).
  shift_t zeros;
  shift_t even_zeros;
  logic   unused_odd_zero;
  in_t    norm_q;

  assign zeros = leading_zeros(in_q);
  assign even_zeros = {zeros[ShiftW-1:1], 1'b0};
  assign unused_odd_zero = zeros[0];

  always_ff @(posedge clk_i) begin
    if (valid_q[0]) begin
      norm_q       <= in_q << even_zeros;
      shift_norm_q <= (shift_t'(InW - 2) - even_zeros) >> 1;
      zero_norm_q  <= (in_q == '0);
    end
  end

  // SEED
  /* verilator lint_off UNUSEDSIGNAL */
  logic  [InW+MantW-1:0] norm_wide;  // bits below the mantissa are dropped
  /* verilator lint_on UNUSEDSIGNAL */
  mant_t                 mant;
  logic  [   IndexW-1:0] index;
  seed_t                 seed;
  mant_t                 mant_q                                            [Latency-3];
  seed_t                 seed_q                                            [        4];

  assign norm_wide = {norm_q, MantW'(0)};
  assign mant = norm_wide[InW+MantW-1-:MantW];
  assign index = mant[MantW-1] ? {1'b1, mant[MantW-2-:IndexW-1]} : {1'b0, mant[MantW-3-:IndexW-1]};

  ag_newton_seed #(
      .Sqrt(1'b1)
  ) u_seed (
      .index_i(index),
      .seed_o (seed)
  );

  always_ff @(posedge clk_i) begin
    if (valid_q[1]) begin
      exact_seed_q <= (norm_q[InW-1:InW-2] == 2'b01) && (norm_q[InW-3:0] == '0);
    end
  end

  // FIRST STEP
  // y1 = y0 (3 - m y0^2) / 2 at reduced width
  logic [SquareW-1:0] square0_q;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ ProdBW-1:0] prod_b0;  // top bits only
  /* verilator lint_on UNUSEDSIGNAL */
  mid_t               b0_q;
  mid_t               c0_q;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ ProdYW-1:0] prod_y1;  // top bits only
  /* verilator lint_on UNUSEDSIGNAL */
  y_t                 y1_q                      [4];

  assign prod_b0 = ProdBW'(mant_q[1][MantW-1-:CoarseW]) * ProdBW'(square0_q);
  assign prod_y1 = ProdYW'(seed_q[3]) * ProdYW'(c0_q);

  always_ff @(posedge clk_i) begin
    if (valid_q[2]) begin
      square0_q <= seed_q[0] * seed_q[0];
    end
    if (valid_q[3]) begin
      b0_q <= prod_b0[ProdBW-1-:MidW];
    end
    if (valid_q[4]) begin
      c0_q <= ThreeHalvesMid - (b0_q >> 1);
    end
  end

  // SECOND STEP
  /* verilator lint_off UNUSEDSIGNAL */
  logic  [ProdA2W-1:0] prod_a1;  // top bits only
  /* verilator lint_on UNUSEDSIGNAL */
  logic  [ Fine2W-1:0] square1_q;
  /* verilator lint_off UNUSEDSIGNAL */
  logic  [ProdB2W-1:0] prod_b1;  // top bits only
  /* verilator lint_on UNUSEDSIGNAL */
  fine_t               b1_q;
  fine_t               c1_q;
  /* verilator lint_off UNUSEDSIGNAL */
  logic  [ProdY2W-1:0] prod_y2;  // top bits only
  /* verilator lint_on UNUSEDSIGNAL */
  logic  [    Y2W-1:0] y2_q;

  assign prod_a1 = ProdA2W'(y1_q[0]) * ProdA2W'(y1_q[0]);
  assign prod_b1 = ProdB2W'(mant_q[5]) * ProdB2W'(square1_q);
  assign prod_y2 = ProdY2W'(y1_q[3]) * ProdY2W'(c1_q);

  always_ff @(posedge clk_i) begin
    if (valid_q[6]) begin
      square1_q <= prod_a1[ProdA2W-2-:Fine2W];
    end
    if (valid_q[7]) begin
      b1_q <= prod_b1[ProdB2W-2-:Fine3W];
    end
    if (valid_q[8]) begin
      c1_q <= ThreeHalvesFine - (b1_q >> 1);
    end
    if (valid_q[9]) begin
      y2_q <= prod_y2[ProdY2W-3-:Y2W];
    end
  end

  // ROOT
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ProdRW-1:0] prod_root;  // top bits only
  /* verilator lint_on UNUSEDSIGNAL */
  logic [FracW:0]    root_q;

  assign prod_root = ProdRW'(mant_q[Latency-4]) * ProdRW'(y2_q);

  always_ff @(posedge clk_i) begin
    if (valid_q[10]) begin
      if (zero_pipe_q[Latency-4]) begin
        root_q <= '0;
      end else if (exact_pipe_q[Latency-5]) begin
        root_q <= (FracW + 1)'(1) << FracW;
      end else begin
        root_q <= prod_root[ProdRW-3-:FracW+1];
      end
    end
  end

  // DELAY LINES
  always_ff @(posedge clk_i) begin
    if (valid_q[1]) begin
      shift_pipe_q[0] <= shift_norm_q;
      zero_pipe_q[0]  <= zero_norm_q;
    end
    for (int s = 1; s < Latency - 2; s++) begin
      if (valid_q[s+1]) begin
        shift_pipe_q[s] <= shift_pipe_q[s-1];
        zero_pipe_q[s]  <= zero_pipe_q[s-1];
      end
    end
    if (valid_q[2]) begin
      exact_pipe_q[0] <= exact_seed_q;
    end
    for (int s = 1; s < Latency - 4; s++) begin
      if (valid_q[s+2]) begin
        exact_pipe_q[s] <= exact_pipe_q[s-1];
      end
    end
    if (valid_q[1]) begin
      mant_q[0] <= mant;
      seed_q[0] <= seed;
    end
    for (int s = 1; s < Latency - 3; s++) begin
      if (valid_q[s+1]) begin
        mant_q[s] <= mant_q[s-1];
      end
    end
    for (int s = 1; s < 4; s++) begin
      if (valid_q[s+1]) begin
        seed_q[s] <= seed_q[s-1];
      end
    end
    if (valid_q[5]) begin
      y1_q[0] <= prod_y1[ProdYW-2-:YW];
    end
    for (int s = 1; s < 4; s++) begin
      if (valid_q[s+5]) begin
        y1_q[s] <= y1_q[s-1];
      end
    end
  end

  assign valid_o = valid_q[Latency-1];
  assign root_o  = root_q;
  assign shift_o = shift_pipe_q[Latency-3];
  assign zero_o  = zero_pipe_q[Latency-3];

  // ASSERTIONS
  `AG_ASSERT_KNOWN(ValidKnown_A, valid_o)
  `AG_ASSERT(ResultKnown_A, valid_o |-> !$isunknown({root_o, shift_o, zero_o}))

endmodule
