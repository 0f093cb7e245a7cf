// Slope window of the voltage samples: fill, age and the slope threshold test.
module ag_tdet_window
  import ag_pkg::*;
#(
    parameter int unsigned NumW = 30,
    parameter int unsigned DenW = 23
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  win_t                   window_i,
    input  vslope_t                slope_min_i,
    input  logic                   push_i,       // valid sample, beat clock
    input  logic                   purge_i,      // the two samples before the newest were outliers
    input  ts_t                    ts_i,
    input  vcode_t                 code_i,
    output logic                   win_ok_o,     // two clocks after the push
    output logic                   slope_ge_o,   // rounded slope >= MIN
    output logic                   slope_le_o,   // rounded slope <= -MIN
    output logic signed [NumW-1:0] num_o,        // slope = num / den
    output logic        [DenW-1:0] den_o
);

  `include "ag_assert.svh"

  // WIDTHS
  localparam int unsigned OffW = 8;  // offsets inside a full window, at most 16 W
  localparam int unsigned UW = VCodeW + 1;
  localparam int unsigned SqW = 2 * OffW;
  localparam int unsigned SuW = OffW + UW;
  localparam int unsigned S1W = OffW + 3;
  localparam int unsigned S2W = SqW + 3;
  localparam int unsigned V1W = UW + 3;
  localparam int unsigned P1W = SuW + 3;
  localparam int unsigned AW = S2W + 4;
  localparam int unsigned B0W = P1W + 5;
  localparam int unsigned MinW = VSlopeW + 1;  // 2 MIN - 1, signed
  localparam int unsigned MsW = MinW + S1W + 1;
  localparam int unsigned MsLowW = MsW / 2;
  localparam int unsigned MsHighW = MsW - MsLowW;
  localparam int unsigned MaW = MinW + AW;
  localparam int unsigned Mw2W = MinW + 3;
  localparam int unsigned MW = MaW + 2;
  localparam int unsigned ZW = MW + 2;
  localparam int unsigned AgeW = TsW + 1;
  localparam int unsigned RoundShift = VSlopeFracW + 1;

  typedef logic [OffW-1:0] off_t;
  typedef logic signed [UW-1:0] u_t;
  typedef logic signed [NumW-1:0] num_t;
  typedef logic [DenW-1:0] den_t;
  typedef logic signed [MinW-1:0] min_t;
  typedef logic signed [ZW-1:0] z_t;

  localparam int unsigned MTerms = 5;

  // Three vectors to a sum and a carry, with the carry's free low bit set.
  function automatic logic [2*ZW-1:0] compress(z_t a, z_t b, z_t c, logic fill);
    z_t sum;
    z_t carry;
    sum   = a ^ b ^ c;
    carry = {ZW'((a & b) | (a & c) | (b & c)) << 1} | z_t'(fill);
    return {carry, sum};
  endfunction

  // Sign of a + b + carry_in. The carry into the sign bit comes from a prefix
  // tree of generate and propagate terms, because synthesis builds the add as
  // a ripple chain, which missed the clock behind the compressors.
  function automatic logic sign_of_sum(z_t a, z_t b, logic carry_in);
    z_t carries;
    z_t spans;
    carries = a & b;
    spans = a ^ b;
    carries[0] = carries[0] | (spans[0] & carry_in);
    for (int distance = 1; distance < ZW; distance = distance * 2) begin
      // From the top down, so each step reads the previous level below it
      for (int i = ZW - 1; i >= distance; i--) begin
        carries[i] = carries[i] | (spans[i] & carries[i-distance]);
        spans[i]   = spans[i] & spans[i-distance];
      end
    end
    return a[ZW-1] ^ b[ZW-1] ^ carries[ZW-2];
  endfunction

  // WINDOW SIZE
  // The sums over the older samples take up to six clocks to follow a new W,
  // so W is taken in the clock of a push and applies from the next sample on.
  // A W sampled between pushes could meet the next push half settled.
  win_t                size_in;
  win_t                size_q;
  logic [         2:0] older;  // W - 1 older samples stay in the next window
  logic [TdetWinW-1:0] count_q;

  always_comb begin
    size_in = window_i;
    if (window_i < win_t'(WinMin)) size_in = win_t'(WinMin);
    if (window_i > win_t'(WinMax)) size_in = win_t'(WinMax);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      size_q <= win_t'(WinMax);
    end else if (push_i || count_q == '0) begin
      size_q <= size_in;
    end
  end

  assign older = 3'(size_q - 1'b1);

  // STORAGE
  // A purged pair takes the code of the sample after it at the next push. The
  // sums then settle before the push after that, so only the next sample's
  // slope still sees the pair.
  ts_t    ts_q  [WinMax];
  vcode_t code_q[WinMax];
  logic   purge_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      purge_q <= 1'b0;
    end else if (purge_i) begin
      purge_q <= 1'b1;
    end else if (push_i) begin
      purge_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      for (int i = 0; i < WinMax; i++) begin
        ts_q[i]   <= '0;
        code_q[i] <= '0;
      end
    end else if (push_i) begin
      if (count_q < TdetWinW'(WinMax)) begin
        count_q <= count_q + 1'b1;
      end
      ts_q[0]   <= ts_i;
      code_q[0] <= code_i;
      for (int i = 1; i < WinMax; i++) begin
        ts_q[i]   <= ts_q[i-1];
        code_q[i] <= code_q[i-1];
      end
      if (purge_q) begin
        code_q[2] <= code_q[0];
        code_q[3] <= code_q[0];
      end
    end
  end

  // PRECOMPUTE
  // Sums over the W - 1 newest samples, offsets taken back from the newest,
  // so that the next sample only adds its own terms. These stages run every
  // clock and settle seven clocks after a push, before the next sample.
  ts_t                   age_full [WinMax];
  off_t                  sigma    [WinMax];
  u_t                    u_old    [WinMax];
  off_t                  sigma_a_q[WinMax];  // for the products with the codes
  u_t                    u_a_q    [WinMax];
  logic        [SqW-1:0] sq_q     [WinMax];
  logic signed [SuW-1:0] su_q     [WinMax];
  off_t                  sigma_q  [WinMax];
  u_t                    u_q      [WinMax];
  ts_t                   oldest_q;

  always_comb begin
    for (int i = 0; i < WinMax; i++) begin
      age_full[i] = ts_q[0] - ts_q[i];
      sigma[i]    = (age_full[i] > ts_t'({OffW{1'b1}})) ? '1 : off_t'(age_full[i]);
      u_old[i]    = u_t'({1'b0, code_q[i]}) - u_t'({1'b0, code_q[0]});
      if (3'(i) >= older) begin
        sigma[i] = '0;
        u_old[i] = '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < WinMax; i++) begin
      sigma_a_q[i] <= sigma[i];
      u_a_q[i]     <= u_old[i];
      sq_q[i]      <= SqW'(sigma[i]) * SqW'(sigma[i]);
      su_q[i]      <= $signed({1'b0, sigma_a_q[i]}) * SuW'(u_a_q[i]);
      sigma_q[i]   <= sigma[i];
      u_q[i]       <= u_old[i];
    end
    oldest_q <= age_full[older-1'b1];
  end

  logic        [S1W-1:0] s1_sum;
  logic        [S2W-1:0] s2_sum;
  logic signed [V1W-1:0] v1_sum;
  logic signed [P1W-1:0] p1_sum;

  always_comb begin
    s1_sum = '0;
    s2_sum = '0;
    v1_sum = '0;
    p1_sum = '0;
    for (int i = 0; i < WinMax; i++) begin
      s1_sum = s1_sum + S1W'(sigma_q[i]);
      s2_sum = s2_sum + S2W'(sq_q[i]);
      v1_sum = v1_sum + V1W'(u_q[i]);
      p1_sum = p1_sum + P1W'(su_q[i]);
    end
  end

  logic        [S1W-1:0] s1_q;
  logic        [S2W-1:0] s2_q;
  logic signed [V1W-1:0] v1_q;
  logic signed [P1W-1:0] p1_q;
  ts_t                   oldest_b_q;

  always_ff @(posedge clk_i) begin
    s1_q       <= s1_sum;
    s2_q       <= s2_sum;
    v1_q       <= v1_sum;
    p1_q       <= p1_sum;
    oldest_b_q <= oldest_q;
  end

  // A = W S2 - S1^2 and B0 = W P1 - S1 V1
  // S1 u = S1 v - S1 v_newest, and the second product joins B0 before the push,
  // which keeps the subtraction of the codes off the push's multiplier.
  // The offset-times-code products take an extra clock, so P1 and the W that
  // scales it come one clock late, and W P1 meets S1 V1 without a delay stage.
  logic        [        AW-1:0] ws2_q;
  logic        [        AW-1:0] s1sq_q;
  logic signed [       B0W-1:0] wp1_q;
  logic signed [       B0W-1:0] s1v1_q;
  win_t                         size_d_q;
  logic signed [       S1W+8:0] s1v1_low_q;
  logic signed [   S1W+V1W-8:0] s1v1_high_q;
  logic signed [     MinW+12:0] ma_low_q;
  logic signed [  MinW+AW-12:0] ma_high_q;
  logic        [        AW-1:0] a_q;
  logic signed [       B0W-1:0] b0_q;
  logic        [S1W+VCodeW-1:0] s1c_q;
  logic signed [         B0W:0] b0c_q;
  logic signed [       MaW-1:0] ma_q;
  logic signed [       MsW-1:0] ms_q;
  logic signed [      Mw2W-1:0] mw2_q;
  min_t                         two_min;
  min_t                         two_min_q;

  assign two_min = slope_min_i[VSlopeW-1] ? min_t'(-1) : (min_t'(slope_min_i) <<< 1) - min_t'(1);

  always_ff @(posedge clk_i) begin
    two_min_q   <= two_min;
    ws2_q       <= AW'(size_q) * AW'(s2_q);
    s1sq_q      <= AW'(s1_q) * AW'(s1_q);
    size_d_q    <= size_q;
    wp1_q       <= $signed({1'b0, size_d_q}) * B0W'(p1_q);
    s1v1_low_q  <= $signed({1'b0, s1_q}) * $signed({1'b0, v1_q[7:0]});
    s1v1_high_q <= $signed({1'b0, s1_q}) * $signed(v1_q[V1W-1:8]);
    s1v1_q      <= B0W'(s1v1_low_q) + (B0W'(s1v1_high_q) <<< 8);
    a_q         <= ws2_q - s1sq_q;
    b0_q        <= wp1_q - s1v1_q;
    s1c_q       <= (S1W + VCodeW)'(s1_q) * (S1W + VCodeW)'(code_q[0]);
    b0c_q       <= (B0W + 1)'(b0_q) + (B0W + 1)'(s1c_q);
    ma_low_q    <= two_min_q * $signed({1'b0, a_q[11:0]});
    ma_high_q   <= two_min_q * $signed({1'b0, a_q[AW-1:12]});
    ma_q        <= MaW'(ma_low_q) + (MaW'(ma_high_q) <<< 12);
    ms_q        <= two_min_q * $signed({1'b0, s1_q, 1'b0});
    mw2_q       <= two_min_q * $signed({1'b0, older});
  end

  // BEAT, NEW SAMPLE TERMS
  ts_t                        d_full;
  off_t                       d;
  u_t                         u;
  logic        [    AgeW-1:0] age;
  logic                       full;
  logic                       ok;
  logic        [     SqW-1:0] dd_s1_q;
  logic signed [    Mw2W-1:0] mw2_s1_q;
  logic        [  2*OffW-1:0] dv1_low_s1_q;  // d v1 in two byte products
  logic signed [V1W-8+OffW:0] dv1_high_s1_q;
  num_t                       s1vb_s1_q;  // s1 v - b0
  logic signed [  UW+OffW/2:0] du_low_s1_q;  // d u in two halves of d
  logic signed [  UW+OffW/2:0] du_high_s1_q;
  logic        [S1W+OffW-1:0] s1d_s1_q;
  off_t                       d_s1_q;
  logic signed [     MsW-1:0] ms_s1_q;
  logic                       ok_s1_q;
  logic        [      AW-1:0] a_s1_q;
  logic signed [     MaW-1:0] ma_s1_q;
  logic        [         2:0] older_s1_q;

  assign d_full = ts_i - ts_q[0];
  assign d      = off_t'(d_full);
  assign u      = u_t'({1'b0, code_i}) - u_t'({1'b0, code_q[0]});
  assign age    = AgeW'(d_full) + AgeW'(oldest_b_q);
  assign full   = (count_q >= TdetWinW'(older));
  assign ok     = full && (age <= AgeW'({size_q, 4'b0000}));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ok_s1_q <= 1'b0;
    end else begin
      ok_s1_q <= push_i && ok;
    end
  end

  always_ff @(posedge clk_i) begin
    if (push_i) begin
      dd_s1_q       <= SqW'(d) * SqW'(d);
      dv1_low_s1_q  <= (2 * OffW)'(d) * (2 * OffW)'(v1_q[7:0]);
      dv1_high_s1_q <= $signed({1'b0, d}) * $signed(v1_q[V1W-1:8]);
      s1vb_s1_q     <= num_t'(s1_q) * num_t'(code_i) - num_t'(b0c_q);
      du_low_s1_q   <= $signed({1'b0, d[OffW/2-1:0]}) * (UW + OffW / 2 + 1)'(u);
      du_high_s1_q  <= $signed({1'b0, d[OffW-1:OffW/2]}) * (UW + OffW / 2 + 1)'(u);
      s1d_s1_q      <= (S1W + OffW)'(s1_q) * (S1W + OffW)'(d);
      ms_s1_q       <= ms_q;
      d_s1_q        <= d;
      a_s1_q        <= a_q;
      ma_s1_q       <= ma_q;
      mw2_s1_q      <= mw2_q;
      older_s1_q    <= older;
    end
  end

  // NUMERATOR, DENOMINATOR AND THRESHOLD TERMS
  // The product of ms by the offset is split by the halves of ms rather than
  // of the offset, because each part's final add is a ripple chain as long
  // as its width and the offset's register also feeds the observer.
  num_t                          num_s2_q;
  den_t                          den_s2_q;
  logic signed [    Mw2W+OffW:0] mt1_low_s2_q;
  logic signed [    Mw2W+OffW:0] mt1_high_s2_q;
  logic signed [  MsLowW+OffW:0] mt2_low_s2_q;
  logic signed [ MsHighW+OffW:0] mt2_high_s2_q;
  logic signed [        MaW-1:0] ma_s2_q;
  logic                          ok_s2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ok_s2_q <= 1'b0;
    end else begin
      ok_s2_q <= ok_s1_q;
    end
  end

  always_ff @(posedge clk_i) begin
    num_s2_q <= s1vb_s1_q - num_t'(dv1_low_s1_q) -
        (num_t'(dv1_high_s1_q) <<< 8) + num_t'(du_low_s1_q) * $signed({1'b0, older_s1_q}) +
        ((num_t'(du_high_s1_q) * $signed({1'b0, older_s1_q})) <<< (OffW / 2));
    den_s2_q <= den_t'(a_s1_q) + den_t'(dd_s1_q) * den_t'(older_s1_q) + (den_t'(s1d_s1_q) << 1);
    mt1_low_s2_q <= mw2_s1_q * $signed({1'b0, dd_s1_q[OffW-1:0]});
    mt1_high_s2_q <= mw2_s1_q * $signed({1'b0, dd_s1_q[SqW-1:OffW]});
    mt2_low_s2_q <= $signed({1'b0, ms_s1_q[MsLowW-1:0]}) * $signed({1'b0, d_s1_q});
    mt2_high_s2_q <= $signed(ms_s1_q[MsW-1:MsLowW]) * $signed({1'b0, d_s1_q});
    ma_s2_q <= ma_s1_q;
  end

  // THRESHOLD TEST
  // The slope rounded half up is at least MIN when 2048 N >= (2 MIN - 1) D,
  // and at most -MIN when 2048 N + (2 MIN - 1) D < 0.
  // Only the sign of each sum is needed, and synthesis builds long adders as
  // ripple chains. The six terms are therefore reduced to two by hand, and
  // only the carry into the sign bit of their sum is formed.
  z_t z_num;
  z_t z_terms[MTerms];
  z_t up_sum;
  z_t up_carry;
  z_t down_sum;
  z_t down_carry;
  logic up_negative;
  logic down_negative;

  assign z_num = z_t'(num_s2_q) <<< RoundShift;
  assign z_terms[0] = z_t'(ma_s2_q);
  assign z_terms[1] = z_t'(mt1_low_s2_q);
  assign z_terms[2] = z_t'(mt1_high_s2_q) <<< OffW;
  assign z_terms[3] = z_t'(mt2_low_s2_q);
  assign z_terms[4] = z_t'(mt2_high_s2_q) <<< MsLowW;

  // The five inverted terms of the up test need five ones, which go into the
  // free low bits of the four carries and the carry into the last add.
  always_comb begin
    z_t sum_a;
    z_t carry_a;
    z_t sum_b;
    z_t carry_b;
    z_t sum_c;
    z_t carry_c;

    {carry_a, sum_a} = compress(z_num, ~z_terms[0], ~z_terms[1], 1'b1);
    {carry_b, sum_b} = compress(~z_terms[2], ~z_terms[3], ~z_terms[4], 1'b1);
    {carry_c, sum_c} = compress(sum_a, carry_a, sum_b, 1'b1);
    {up_carry, up_sum} = compress(sum_c, carry_c, carry_b, 1'b1);

    {carry_a, sum_a} = compress(z_num, z_terms[0], z_terms[1], 1'b0);
    {carry_b, sum_b} = compress(z_terms[2], z_terms[3], z_terms[4], 1'b0);
    {carry_c, sum_c} = compress(sum_a, carry_a, sum_b, 1'b0);
    {down_carry, down_sum} = compress(sum_c, carry_c, carry_b, 1'b0);
  end

  assign up_negative = sign_of_sum(up_sum, up_carry, 1'b1);
  assign down_negative = sign_of_sum(down_sum, down_carry, 1'b0);

  assign win_ok_o = ok_s2_q;
  assign slope_ge_o = ok_s2_q && !up_negative;
  assign slope_le_o = ok_s2_q && down_negative;
  assign num_o = ok_s2_q ? num_s2_q : '0;
  assign den_o = ok_s2_q ? den_s2_q : '0;

  // ASSERTIONS
  // The precomputed sums settle seven clocks after a push or a reset.
  logic [2:0] since_push_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_push_q <= '0;
    end else if (push_i) begin
      since_push_q <= '0;
    end else if (since_push_q != 3'd7) begin
      since_push_q <= since_push_q + 1'b1;
    end
  end

  `AG_ASSERT_NEVER(ANegative_A, since_push_q == 3'd7 && ws2_q < s1sq_q)
  `AG_ASSERT(SumsKnown_A, push_i |-> !$isunknown({a_q, b0c_q, ma_q, ms_q, mw2_q, s1_q, v1_q}))
  `AG_ASSERT(SizeHeld_A, count_q != '0 && !$past(push_i) |-> $stable(size_q))
  `AG_ASSERT_NEVER(PushSpacing_A, push_i && count_q != '0 && since_push_q < 3'd7)
  `AG_ASSERT(DenPositive_A, ok_s2_q |-> den_s2_q != '0)
  `AG_ASSERT_KNOWN(WinOkKnown_A, win_ok_o)

endmodule
