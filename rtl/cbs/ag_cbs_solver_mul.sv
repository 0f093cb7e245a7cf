// Signed multiplier from registered part products, in two or three clocks.
module ag_cbs_solver_mul #(
    parameter int unsigned AW = 24,  // signed operand
    parameter int unsigned BW = 24,  // unsigned unless BSigned
    parameter bit BSigned = 1'b0,
    parameter int unsigned APieces = 2,  // 2 or 3
    parameter int unsigned BPieces = 2,  // 2, or 3 with three pieces of A
    parameter int unsigned Latency = 2,  // 3 adds the two halves of the word apart
    parameter bit BEarly = 1'b0,  // b_i comes a clock ahead of a_i, with three pieces of A
    localparam int unsigned PW = AW + BW
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic signed [AW-1:0] a_i,
    input  logic        [BW-1:0] b_i,
    output logic signed [PW-1:0] p_o
);

  `include "ag_assert.svh"

  // SPLIT OF B
  // The low half is unsigned. The high half carries a zero above it unless b
  // is signed.
  localparam int unsigned BLowW = BW / 2;
  localparam int unsigned BHighW = BW - BLowW + (BSigned ? 0 : 1);

  logic        [ BLowW-1:0] b_low;
  logic signed [BHighW-1:0] b_high;

  assign b_low = b_i[BLowW-1:0];

  if (BSigned) begin : g_b_signed
    assign b_high = $signed(b_i[BW-1:BLowW]);
  end else begin : g_b_unsigned
    assign b_high = $signed({1'b0, b_i[BW-1:BLowW]});
  end

  localparam int unsigned Addends = 9;

  logic signed [PW-1:0] addend[Addends];
  logic signed [PW-1:0] p_q;

  if (BPieces == 3) begin : g_grid
    // A AND B IN THREE PIECES EACH
    // Nine part products, each at most a third of either operand wide, which
    // keeps their carry chains short where the operands fan out widely.
    localparam int unsigned PieceW = (AW + 2) / 3;
    localparam int unsigned BPieceW = (BW + 2) / 3;

    logic signed [ PieceW:0] a_piece[3];
    logic signed [BPieceW:0] b_piece[3][3];  // by row of A, then piece of B

    assign a_piece[0] = $signed({1'b0, a_i[PieceW-1:0]});
    assign a_piece[1] = $signed({1'b0, a_i[2*PieceW-1:PieceW]});
    assign a_piece[2] = $signed({{(3 * PieceW + 1 - AW) {a_i[AW-1]}}, a_i[AW-1:2*PieceW]});

    // An early b is registered once for each row of A, as in the split below.
    for (genvar i = 0; i < 3; i++) begin : g_b_row
      logic [BW-1:0] b_row;

      if (BEarly) begin : g_copy
        (* keep *) logic [BW-1:0] b_q;

        always_ff @(posedge clk_i) begin
          b_q <= b_i;
        end

        assign b_row = b_q;
      end else begin : g_shared
        assign b_row = b_i;
      end

      assign b_piece[i][0] = $signed({1'b0, b_row[BPieceW-1:0]});
      assign b_piece[i][1] = $signed({1'b0, b_row[2*BPieceW-1:BPieceW]});

      if (BSigned) begin : g_b_top_signed
        assign b_piece[i][2] = $signed(
            {{(3 * BPieceW + 1 - BW) {b_row[BW-1]}}, b_row[BW-1:2*BPieceW]}
        );
      end else begin : g_b_top_unsigned
        assign b_piece[i][2] = $signed({{(3 * BPieceW + 1 - BW) {1'b0}}, b_row[BW-1:2*BPieceW]});
      end
    end

    // The halves of B serve the other splits only.
    logic unused_halves;

    assign unused_halves = ^{b_low, b_high};

    logic signed [PieceW+BPieceW+1:0] prod_q[3][3];

    always_ff @(posedge clk_i) begin
      for (int i = 0; i < 3; i++) begin
        for (int j = 0; j < 3; j++) begin
          prod_q[i][j] <= a_piece[i] * b_piece[i][j];
        end
      end
    end

    for (genvar i = 0; i < 3; i++) begin : g_row
      for (genvar j = 0; j < 3; j++) begin : g_column
        assign addend[3*i+j] = PW'(prod_q[i][j]) <<< (i * PieceW + j * BPieceW);
      end
    end
  end else if (APieces == 3) begin : g_three
    // A IN THREE PIECES
    // Low and middle pieces are unsigned. Products that meet end to end are
    // joined instead of added, which leaves four addends.
    localparam int unsigned PieceW = (AW + 2) / 3;
    localparam int unsigned TopW = AW - 2 * PieceW;

    logic        [PieceW-1:0] a_low;
    logic        [PieceW-1:0] a_mid;
    logic signed [  TopW-1:0] a_top;

    assign a_low = a_i[PieceW-1:0];
    assign a_mid = a_i[2*PieceW-1:PieceW];
    assign a_top = a_i[AW-1:2*PieceW];

    // Operand B for each piece of A
    // An early b is registered once for each piece, so that no register
    // drives the part products of the whole of A.
    logic        [ BLowW-1:0] b_low_piece [3];
    logic signed [BHighW-1:0] b_high_piece[3];

    if (BEarly) begin : g_b_copies
      logic unused_shared;

      assign unused_shared = ^{b_low, b_high};

      for (genvar i = 0; i < 3; i++) begin : g_piece
        (* keep *) logic [BW-1:0] b_q;

        always_ff @(posedge clk_i) begin
          b_q <= b_i;
        end

        assign b_low_piece[i] = b_q[BLowW-1:0];
        if (BSigned) begin : g_signed
          assign b_high_piece[i] = $signed(b_q[BW-1:BLowW]);
        end else begin : g_unsigned
          assign b_high_piece[i] = $signed({1'b0, b_q[BW-1:BLowW]});
        end
      end
    end else begin : g_b_shared
      for (genvar i = 0; i < 3; i++) begin : g_piece
        assign b_low_piece[i]  = b_low;
        assign b_high_piece[i] = b_high;
      end
    end

    logic        [PieceW+BLowW-1:0] low_low_q;
    logic        [PieceW+BLowW-1:0] mid_low_q;
    logic signed [    TopW+BLowW:0] top_low_q;
    logic signed [ PieceW+BHighW:0] low_high_q;
    logic signed [ PieceW+BHighW:0] mid_high_q;
    logic signed [ TopW+BHighW-1:0] top_high_q;

    always_ff @(posedge clk_i) begin
      low_low_q  <= a_low * b_low_piece[0];
      mid_low_q  <= a_mid * b_low_piece[1];
      top_low_q  <= a_top * $signed({1'b0, b_low_piece[2]});
      low_high_q <= $signed({1'b0, a_low}) * b_high_piece[0];
      mid_high_q <= $signed({1'b0, a_mid}) * b_high_piece[1];
      top_high_q <= a_top * b_high_piece[2];
    end

    logic signed [PW-1:0] outer;
    logic signed [PW-1:0] inner;

    assign outer = PW'($signed({mid_high_q, low_low_q}));
    assign inner = PW'($signed({top_high_q, mid_low_q}));
    assign addend[0] = outer;
    assign addend[1] = inner <<< PieceW;
    assign addend[2] = PW'(top_low_q) <<< (2 * PieceW);
    assign addend[3] = PW'(low_high_q) <<< BLowW;

    for (genvar i = 4; i < Addends; i++) begin : g_none
      assign addend[i] = '0;
    end
  end else begin : g_two
    // A IN TWO HALVES
    localparam int unsigned ALowW = AW / 2;
    localparam int unsigned AHighW = AW - ALowW;
    localparam int unsigned LowLowW = ALowW + BLowW;

    logic        [ ALowW-1:0] a_low;
    logic signed [AHighW-1:0] a_high;

    assign a_low  = a_i[ALowW-1:0];
    assign a_high = a_i[AW-1:ALowW];

    logic        [      LowLowW-1:0] low_low_q;
    logic signed [   ALowW+BHighW:0] low_high_q;
    logic signed [   AHighW+BLowW:0] high_low_q;
    logic signed [AHighW+BHighW-1:0] high_high_q;

    always_ff @(posedge clk_i) begin
      low_low_q   <= a_low * b_low;
      low_high_q  <= $signed({1'b0, a_low}) * b_high;
      high_low_q  <= a_high * $signed({1'b0, b_low});
      high_high_q <= a_high * b_high;
    end

    // The low-low product fits below the high-high one, so the two are
    // joined instead of added. With b unsigned, the high-high product never
    // reaches its top bit.
    logic signed [PW-1:0] outer;
    logic                 unused_top;

    assign outer = $signed({high_high_q[PW-LowLowW-1:0], low_low_q});
    assign unused_top = BSigned ? 1'b0 : high_high_q[AHighW+BHighW-1];
    assign addend[0] = outer;
    assign addend[1] = PW'(low_high_q) <<< BLowW;
    assign addend[2] = PW'(high_low_q) <<< ALowW;

    for (genvar i = 3; i < Addends; i++) begin : g_none
      assign addend[i] = '0;
    end
  end

  // SUM
  // In three clocks the low and high halves are added apart, and the carry
  // of the low half goes into the high one in the last clock, so that no
  // carry chain is longer than about half the word.
  if (Latency == 3) begin : g_sum_halves
    localparam int unsigned LowW = PW / 2;
    localparam int unsigned HighW = PW - LowW;

    logic [ LowW+3:0] low_sum;
    logic [HighW-1:0] high_sum;
    logic [ LowW+3:0] low_q;
    logic [HighW-1:0] high_q;

    always_comb begin
      low_sum  = '0;
      high_sum = '0;
      for (int i = 0; i < Addends; i++) begin
        low_sum  = low_sum + (LowW + 4)'(addend[i][LowW-1:0]);
        high_sum = high_sum + addend[i][PW-1:LowW];
      end
    end

    always_ff @(posedge clk_i) begin
      low_q  <= low_sum;
      high_q <= high_sum;
      p_q    <= {high_q + HighW'(low_q[LowW+3:LowW]), low_q[LowW-1:0]};
    end
  end else begin : g_sum_whole
    logic signed [PW-1:0] whole_sum;

    always_comb begin
      whole_sum = '0;
      for (int i = 0; i < Addends; i++) begin
        whole_sum = whole_sum + addend[i];
      end
    end

    always_ff @(posedge clk_i) begin
      p_q <= whole_sum;
    end
  end

  assign p_o = p_q;

  // ASSERTIONS
  if (BEarly) begin : g_early_known
    `AG_ASSERT(ProductKnown_A,
               !$isunknown(a_i) && !$isunknown($past(b_i)) |-> ##Latency !$isunknown(p_o))
  end else begin : g_known
    `AG_ASSERT(ProductKnown_A, !$isunknown(a_i) && !$isunknown(b_i) |-> ##Latency !$isunknown(p_o))
  end
  `AG_ASSERT_NEVER(EarlyNeedsThree, BEarly && APieces != 3)

endmodule
