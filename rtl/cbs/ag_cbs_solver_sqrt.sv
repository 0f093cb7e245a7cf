// Short square root for the solver from the shared seed table and one Newton step.
module ag_cbs_solver_sqrt #(
    parameter int unsigned InW = 40,  // even
    localparam int unsigned RootW = 21,  // Q2.19
    localparam int unsigned HalfShiftW = $clog2(InW / 2)
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic [       InW-1:0] x_i,
    output logic [     RootW-1:0] root_o,   // sqrt(m), with sqrt(x) = root * 2^shift
    output logic [HalfShiftW-1:0] shift_o,
    output logic                  zero_o
);

  `include "ag_assert.svh"

  // WIDTHS
  localparam int unsigned ShiftW = $clog2(InW);
  localparam int unsigned IndexW = 6;
  localparam int unsigned SeedW = 10;  // Q0.10
  localparam int unsigned MantW = 20;  // Q2.18, m in [1, 4)
  localparam int unsigned FirstW = 21;  // m y0, Q2.19
  localparam int unsigned ProdFirstW = MantW + SeedW;
  localparam int unsigned ProdBW = FirstW + SeedW;  // Q2.29
  localparam int unsigned BW = 22;  // Q2.20
  localparam int unsigned CW = 22;  // Q1.21
  localparam int unsigned ProdRootW = FirstW + CW;
  localparam int unsigned BLowW = BW / 2;
  localparam int unsigned BHighW = BW - BLowW;
  localparam int unsigned FirstLowW = FirstW / 2;
  localparam int unsigned FirstHighW = FirstW - FirstLowW;
  localparam int unsigned Depth = 6;
  localparam int unsigned SeedLowW = SeedW / 2;

  typedef logic [InW-1:0] in_t;
  typedef logic [ShiftW-1:0] shift_t;
  typedef logic [HalfShiftW-1:0] half_shift_t;

  function automatic shift_t leading_zeros(in_t value);
    shift_t count = shift_t'(InW - 1);
    for (int i = 0; i < InW; i++) begin
      if (value[i]) begin
        count = shift_t'(InW - 1 - i);
      end
    end
    return count;
  endfunction

  // NORMALIZE AND SEED
  // The shift is even, so that the exponent halves exactly.
  /* verilator lint_off UNUSEDSIGNAL */
  shift_t                   zeros;  // the odd bit is dropped
  in_t                      norm;  // bits below the mantissa are dropped
  /* verilator lint_on UNUSEDSIGNAL */
  shift_t                   even_zeros;
  logic        [ MantW-1:0] mant;
  logic        [IndexW-1:0] index;
  logic        [ SeedW-1:0] seed;
  logic        [ MantW-1:0] mant_a_q;
  logic        [ SeedW-1:0] seed_a_q;
  half_shift_t              shift_q                                      [Depth];
  logic                     zero_q                                       [Depth];

  assign zeros = leading_zeros(x_i);
  assign even_zeros = {zeros[ShiftW-1:1], 1'b0};
  assign norm = x_i << even_zeros;
  assign mant = norm[InW-1-:MantW];
  assign index = mant[MantW-1] ? {1'b1, mant[MantW-2-:IndexW-1]} : {1'b0, mant[MantW-3-:IndexW-1]};

  ag_newton_seed #(
      .Sqrt(1'b1)
  ) u_seed (
      .index_i(index),
      .seed_o (seed)
  );

  always_ff @(posedge clk_i) begin
    mant_a_q   <= mant;
    seed_a_q   <= seed;
    shift_q[0] <= half_shift_t'((shift_t'(InW - 2) - even_zeros) >> 1);
    zero_q[0]  <= (x_i == '0);
    for (int s = 1; s < Depth; s++) begin
      shift_q[s] <= shift_q[s-1];
      zero_q[s]  <= zero_q[s-1];
    end
  end

  // FIRST PRODUCTS
  // m y0 is kept for the root and for the correction.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ProdFirstW-1:0] prod_first;
  logic [    ProdBW-1:0] prod_b;
  logic [ ProdRootW-1:0] prod_root;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [    FirstW-1:0] first_b_q;
  logic [    FirstW-1:0] first_c_q;
  logic [    FirstW-1:0] first_d_q;
  logic [    FirstW-1:0] first_e_q;
  logic [     SeedW-1:0] seed_b_q;

  assign prod_first = ProdFirstW'(mant_a_q) * ProdFirstW'(seed_a_q);

  always_ff @(posedge clk_i) begin
    first_b_q <= prod_first[ProdFirstW-1-:FirstW];
    seed_b_q  <= seed_a_q;
    first_c_q <= first_b_q;
    first_d_q <= first_c_q;
    first_e_q <= first_d_q;
  end

  // CORRECTION
  // b = m y0^2, formed as (m y0) y0 from two part products of 21 by 5 bits,
  // and c = (3 - b) / 2, so that the root is m y0 c.
  logic [FirstW+SeedLowW-1:0] b_low_c_q;
  logic [FirstW+SeedW-SeedLowW-1:0] b_high_c_q;
  logic [BW-1:0] b_q;

  always_ff @(posedge clk_i) begin
    b_low_c_q  <= (FirstW + SeedLowW)'(first_b_q) * (FirstW + SeedLowW)'(seed_b_q[SeedLowW-1:0]);
    b_high_c_q <= (FirstW + SeedW - SeedLowW)'(first_b_q) *
        (FirstW + SeedW - SeedLowW)'(seed_b_q[SeedW-1:SeedLowW]);
  end

  assign prod_b = (ProdBW'(b_high_c_q) << SeedLowW) + ProdBW'(b_low_c_q);

  always_ff @(posedge clk_i) begin
    b_q <= prod_b[ProdBW-1-:BW];
  end

  // ROOT
  // The root m y0 (3 - b) / 2 is formed as 3/2 m y0 - m y0 b / 2, from part
  // products of m y0 b, because b stays below 3 and the difference is exact.
  // The root stays below 2.0001, so Q2.19 never overflows.
  logic [ FirstLowW-1:0] first_low;
  logic [FirstHighW-1:0] first_high;
  logic [     BLowW-1:0] b_low;
  logic [    BHighW-1:0] b_high;
  logic [ ProdRootW-1:0] low_low_q;
  logic [ ProdRootW-1:0] low_high_q;
  logic [ ProdRootW-1:0] high_low_q;
  logic [ ProdRootW-1:0] high_high_q;
  logic [ ProdRootW-1:0] first_b;
  logic [     RootW-1:0] root_q;

  assign first_low  = first_d_q[FirstLowW-1:0];
  assign first_high = first_d_q[FirstW-1:FirstLowW];
  assign b_low      = b_q[BLowW-1:0];
  assign b_high     = b_q[BW-1:BLowW];

  always_ff @(posedge clk_i) begin
    low_low_q   <= ProdRootW'(first_low) * ProdRootW'(b_low);
    low_high_q  <= (ProdRootW'(first_low) * ProdRootW'(b_high)) << BLowW;
    high_low_q  <= (ProdRootW'(first_high) * ProdRootW'(b_low)) << FirstLowW;
    high_high_q <= (ProdRootW'(first_high) * ProdRootW'(b_high)) << (FirstLowW + BLowW);
  end

  assign first_b = low_low_q + low_high_q + high_low_q + high_high_q;
  assign prod_root = (ProdRootW'(first_e_q) << (CW - 1)) + (ProdRootW'(first_e_q) << (CW - 2)) -
      first_b;

  always_ff @(posedge clk_i) begin
    root_q <= zero_q[Depth-2] ? '0 : prod_root[ProdRootW-2-:RootW];
  end

  assign root_o  = root_q;
  assign shift_o = shift_q[Depth-1];
  assign zero_o  = zero_q[Depth-1];

  // ASSERTIONS
  `AG_ASSERT_NEVER(RootHigh_A, !zero_o && !$isunknown(root_o) && root_o[RootW-1:RootW-2] == 2'b11)
  `AG_ASSERT_NEVER(RootOverflow_A, !$isunknown(prod_root) && prod_root[ProdRootW-1])

endmodule
