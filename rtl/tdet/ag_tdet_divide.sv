// Pipelined rounded quotient round(N 2^NumShift / (D 2^DenShift)) with a tag.
module ag_tdet_divide #(
    parameter int unsigned NumW = 28,  // signed numerator
    parameter int unsigned DenW = 22,  // unsigned denominator
    parameter int unsigned NumShift = 10,
    parameter int unsigned DenShift = 0,
    parameter int unsigned OutW = 16,  // signed, saturated quotient
    parameter int unsigned TagW = 4,
    parameter int unsigned NumLag = 0,  // num_i comes this many clocks after valid_i, at most 4 - Wide
    parameter bit          Wide = 1'b0  // split the offset add and the remainder for wide operands
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   valid_i,
    input  logic signed [NumW-1:0] num_i,
    input  logic        [DenW-1:0] den_i,
    input  logic        [TagW-1:0] tag_i,
    output logic                   valid_o,
    output logic signed [OutW-1:0] quot_o,
    output logic        [TagW-1:0] tag_o
);

  `include "ag_assert.svh"

  // WIDTHS
  localparam int unsigned XStages = Wide ? 2 : 0;  // hidden under the reciprocal
  localparam int unsigned SumStages = Wide ? 2 : 0;  // more clocks to the quotient
  localparam int unsigned NumAt = NumLag + XStages;  // clocks from valid_i to mag_q's load
  localparam int unsigned Latency = 13 + SumStages;
  localparam int unsigned RecipLatency = 8;
  localparam int unsigned RecipFracW = 24;
  localparam int unsigned RecipW = RecipFracW + 1;
  localparam int unsigned ShiftW = $clog2(DenW);
  localparam int unsigned Guard = 4;  // estimate bits below the quotient
  localparam int unsigned XW = NumW + NumShift + 2;  // X = 2 N 2^a + D 2^b, and its magnitude
  localparam int unsigned YShift = DenShift + 1;  // Y = D 2^(b+1)
  localparam int unsigned NormW = OutW + Guard;  // X / Y scaled by 2^Guard, when not saturated
  localparam int unsigned WideW = XW + Guard;
  localparam int unsigned RecipParts = 5;  // reciprocal slices, each with its own product
  localparam int unsigned RecipPartW = (RecipW + RecipParts - 1) / RecipParts;
  localparam int unsigned ProdW = NormW + RecipW;
  localparam int unsigned QuotW = OutW;  // unsigned estimate, below 2^(OutW-1) when used
  localparam int unsigned DenParts = Wide ? 4 : 2;
  localparam int unsigned DenPartW = (DenW + DenParts - 1) / DenParts;
  localparam int unsigned RemW = DenW + YShift + 3;  // signed remainder, within (-Y, 2Y)
  localparam int unsigned DelayW = RecipLatency - 3;
  localparam int unsigned AlignLast = DelayW - 1 - NumAt;
  localparam int unsigned XLowW = XW / 2;
  localparam int unsigned XHighW = XW - XLowW;
  localparam int unsigned AmountW = $clog2(DenW + YShift + 1);

  typedef logic signed [XW-1:0] x_t;
  typedef logic [XW-1:0] mag_t;
  typedef logic [DenW-1:0] den_t;
  typedef logic [NormW-1:0] norm_t;
  typedef logic [QuotW-1:0] quot_t;
  typedef logic signed [RemW-1:0] rem_t;
  typedef logic signed [OutW-1:0] out_t;

  function automatic logic [AmountW-1:0] msb_index(den_t value);
    logic [AmountW-1:0] index = '0;
    for (int i = 0; i < DenW; i++) begin
      if (value[i]) begin
        index = AmountW'(i);
      end
    end
    return index;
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

  // NUMERATOR ENTRY
  // The reciprocal starts from den_i at once. The numerator path waits for a
  // late num_i and makes up the clocks in the alignment delay below.
  logic            num_valid;
  den_t            num_den;
  logic [TagW-1:0] num_tag;

  if (NumLag == 0) begin : g_num_now
    assign num_valid = valid_i;
    assign num_den   = den_i;
    assign num_tag   = tag_i;
  end else begin : g_num_late
    den_t            den_lag_q[NumLag];
    logic [TagW-1:0] tag_lag_q[NumLag];

    always_ff @(posedge clk_i) begin
      den_lag_q[0] <= den_i;
      tag_lag_q[0] <= tag_i;
      for (int i = 1; i < NumLag; i++) begin
        den_lag_q[i] <= den_lag_q[i-1];
        tag_lag_q[i] <= tag_lag_q[i-1];
      end
    end

    assign num_valid = valid_q[NumLag-1];
    assign num_den   = den_lag_q[NumLag-1];
    assign num_tag   = tag_lag_q[NumLag-1];
  end

  // OFFSET NUMERATOR
  // Round half up is floor(X / Y) with X = 2 N 2^a + D 2^b. A wide X is added
  // in two halves over two clocks, which the alignment delay makes up.
  x_t              num_x;
  x_t              den_x;
  x_t              x_q;
  den_t            den_a_q;
  logic [TagW-1:0] tag_a_q;

  assign num_x = x_t'(num_i) <<< (NumShift + 1);
  assign den_x = x_t'(num_den) << DenShift;

  if (Wide) begin : g_x_split
    logic [   XLowW:0] x_low_q;  // with its carry
    logic [XW-XLowW-1:0] num_high_q;
    logic [XW-XLowW-1:0] den_high_q;
    den_t              den_x_q;
    logic [ TagW-1:0]  tag_x_q;

    always_ff @(posedge clk_i) begin
      if (num_valid) begin
        x_low_q    <= (XLowW + 1)'(num_x[XLowW-1:0]) + (XLowW + 1)'(den_x[XLowW-1:0]);
        num_high_q <= num_x[XW-1:XLowW];
        den_high_q <= den_x[XW-1:XLowW];
        den_x_q    <= num_den;
        tag_x_q    <= num_tag;
      end
      if (valid_q[NumAt-2]) begin
        x_q     <= {num_high_q + den_high_q + (XW - XLowW)'(x_low_q[XLowW]), x_low_q[XLowW-1:0]};
        den_a_q <= den_x_q;
        tag_a_q <= tag_x_q;
      end
    end
  end else begin : g_x_whole
    // Conditional sum in four segments, to keep a long ripple out of the clock
    localparam int unsigned Segments = 4;
    localparam int unsigned SegW = (XW + Segments - 1) / Segments;
    localparam int unsigned PadW = Segments * SegW;

    logic [PadW-1:0] num_word;
    logic [PadW-1:0] den_word;
    logic [PadW-1:0] x_sum;

    assign num_word = PadW'(num_x);
    assign den_word = PadW'(den_x);

    always_comb begin
      logic          carry;
      logic [SegW:0] seg_zero;
      logic [SegW:0] seg_one;
      carry = 1'b0;
      for (int i = 0; i < Segments; i++) begin
        seg_zero = (SegW + 1)'(num_word[i*SegW+:SegW]) + (SegW + 1)'(den_word[i*SegW+:SegW]);
        seg_one = (SegW + 1)'(num_word[i*SegW+:SegW]) + (SegW + 1)'(den_word[i*SegW+:SegW]) +
            (SegW + 1)'(1);
        x_sum[i*SegW+:SegW] = carry ? seg_one[SegW-1:0] : seg_zero[SegW-1:0];
        carry = carry ? seg_one[SegW] : seg_zero[SegW];
      end
    end

    logic unused_pad;

    assign unused_pad = ^x_sum[PadW-1:XW-1];

    always_ff @(posedge clk_i) begin
      if (num_valid) begin
        x_q     <= x_sum[XW-1:0];
        den_a_q <= num_den;
        tag_a_q <= num_tag;
      end
    end
  end

  // MAGNITUDE
  // A negative X takes floor(X / Y) = -floor((Y - 1 - X) / Y), and Y - 1 - X
  // is Y + ~X. A wide one is taken in two halves over two clocks.
  mag_t            mag_q;
  logic            neg_b_q;
  den_t            den_b_q;
  logic [TagW-1:0] tag_b_q;
  x_t              y_x;

  assign y_x = x_t'(den_a_q) << YShift;

  if (Wide) begin : g_mag_split
    logic [ XLowW:0] mag_low_q;  // with its carry
    logic [XHighW-1:0] x_high_q;
    logic [XHighW-1:0] y_high_q;
    logic            neg_m_q;
    den_t            den_m_q;
    logic [TagW-1:0] tag_m_q;

    always_ff @(posedge clk_i) begin
      if (valid_q[NumAt-1]) begin
        mag_low_q <= x_q[XW-1] ? (XLowW + 1)'(~x_q[XLowW-1:0]) + (XLowW + 1)'(y_x[XLowW-1:0])
                               : (XLowW + 1)'(x_q[XLowW-1:0]);
        x_high_q  <= x_q[XW-1:XLowW];
        y_high_q  <= y_x[XW-1:XLowW];
        neg_m_q   <= x_q[XW-1];
        den_m_q   <= den_a_q;
        tag_m_q   <= tag_a_q;
      end
      if (valid_q[NumAt]) begin
        mag_q[XW-1:XLowW] <= neg_m_q ? ~x_high_q + y_high_q + XHighW'(mag_low_q[XLowW]) : x_high_q;
        mag_q[XLowW-1:0]  <= mag_low_q[XLowW-1:0];
        neg_b_q           <= neg_m_q;
        den_b_q           <= den_m_q;
        tag_b_q           <= tag_m_q;
      end
    end
  end else begin : g_mag_whole
    always_ff @(posedge clk_i) begin
      if (valid_q[NumAt]) begin
        mag_q   <= x_q[XW-1] ? mag_t'(y_x - x_t'(1) - x_q) : mag_t'(x_q);
        neg_b_q <= x_q[XW-1];
        den_b_q <= den_a_q;
        tag_b_q <= tag_a_q;
      end
    end
  end

  // NORMALIZE
  logic  [AmountW-1:0] den_msb;
  logic  [AmountW-1:0] amount;
  /* verilator lint_off UNUSEDSIGNAL */
  logic  [  WideW-1:0] wide;  // the top bits matter only when saturated
  /* verilator lint_on UNUSEDSIGNAL */
  norm_t               norm_q;
  logic                sat_q;
  logic                neg_c_q;
  logic                zero_c_q;
  den_t                den_c_q;
  mag_t                mag_c_q;
  logic  [   TagW-1:0] tag_c_q;

  assign den_msb = msb_index(den_b_q);
  assign amount  = den_msb + AmountW'(YShift);
  assign wide    = (WideW'(mag_q) << Guard) >> amount;

  always_ff @(posedge clk_i) begin
    if (valid_q[NumAt+1]) begin
      norm_q   <= norm_t'(wide);
      sat_q    <= (WideW'(mag_q) >= (WideW'(den_b_q) << (YShift + OutW - 1)));
      neg_c_q  <= neg_b_q;
      zero_c_q <= (den_b_q == '0);
      den_c_q  <= den_b_q;
      mag_c_q  <= mag_q;
      tag_c_q  <= tag_b_q;
    end
  end

  // ALIGN WITH THE RECIPROCAL
  norm_t            norm_d_q[DelayW];
  logic             sat_d_q [DelayW];
  logic             neg_d_q [DelayW];
  logic             zero_d_q[DelayW];
  den_t             den_d_q [DelayW];
  mag_t             mag_d_q [DelayW];
  logic  [TagW-1:0] tag_d_q [DelayW];

  always_ff @(posedge clk_i) begin
    norm_d_q[0] <= norm_q;
    sat_d_q[0]  <= sat_q;
    neg_d_q[0]  <= neg_c_q;
    zero_d_q[0] <= zero_c_q;
    den_d_q[0]  <= den_c_q;
    mag_d_q[0]  <= mag_c_q;
    tag_d_q[0]  <= tag_c_q;
    for (int i = 1; i < DelayW; i++) begin
      norm_d_q[i] <= norm_d_q[i-1];
      sat_d_q[i]  <= sat_d_q[i-1];
      neg_d_q[i]  <= neg_d_q[i-1];
      zero_d_q[i] <= zero_d_q[i-1];
      den_d_q[i]  <= den_d_q[i-1];
      mag_d_q[i]  <= mag_d_q[i-1];
      tag_d_q[i]  <= tag_d_q[i-1];
    end
  end

  // RECIPROCAL OF THE DENOMINATOR
  logic              recip_valid;
  logic [RecipW-1:0] recip;
  logic [ShiftW-1:0] recip_shift;
  logic              recip_zero;

  ag_newton_recip #(
      .InW  (DenW),
      .FracW(RecipFracW)
  ) u_recip (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(valid_i),
      .x_i    (den_i),
      .valid_o(recip_valid),
      .recip_o(recip),
      .shift_o(recip_shift),
      .zero_o (recip_zero)
  );

  // ESTIMATE
  // The normalized magnitude over the mantissa reciprocal is X / Y times
  // 2^Guard, low by less than one.
  localparam int unsigned PartW = NormW + RecipPartW;
  localparam int unsigned RecipPadW = RecipParts * RecipPartW;

  logic  [RecipPadW-1:0] recip_pad;
  logic  [    PartW-1:0] part_q    [RecipParts];
  logic  [    ProdW-1:0] prod;
  quot_t                 est_q;
  logic                  sat_e_q;
  logic                  sat_f_q;
  logic                  neg_e_q;
  logic                  neg_f_q;
  logic                  zero_e_q;
  logic                  zero_f_q;
  den_t                  den_e_q;
  den_t                  den_f_q;
  mag_t                  mag_e_q;
  mag_t                  mag_f_q;
  logic  [     TagW-1:0] tag_e_q;
  logic  [     TagW-1:0] tag_f_q;

  always_comb begin
    recip_pad             = '0;
    recip_pad[RecipW-1:0] = recip;
  end

  always_comb begin
    prod = '0;
    for (int i = 0; i < RecipParts; i++) begin
      prod = prod + (ProdW'(part_q[i]) << (i * RecipPartW));
    end
  end

  always_ff @(posedge clk_i) begin
    if (recip_valid) begin
      for (int i = 0; i < RecipParts; i++) begin
        part_q[i] <= PartW'(norm_d_q[AlignLast]) * PartW'(recip_pad[i*RecipPartW+:RecipPartW]);
      end
      sat_e_q  <= sat_d_q[AlignLast];
      neg_e_q  <= neg_d_q[AlignLast];
      zero_e_q <= zero_d_q[AlignLast] | recip_zero;
      den_e_q  <= den_d_q[AlignLast];
      mag_e_q  <= mag_d_q[AlignLast];
      tag_e_q  <= tag_d_q[AlignLast];
    end
    if (valid_q[RecipLatency]) begin
      est_q    <= quot_t'(prod >> (RecipFracW + Guard));
      sat_f_q  <= sat_e_q;
      neg_f_q  <= neg_e_q;
      zero_f_q <= zero_e_q;
      den_f_q  <= den_e_q;
      mag_f_q  <= mag_e_q;
      tag_f_q  <= tag_e_q;
    end
  end

  // REMAINDER
  // Only the low bits of Q D reach the remainder. A wide instance takes the
  // product in four slices of D, adds them a clock later and subtracts it in
  // two halves over two more clocks.
  localparam int unsigned QdW = RemW - YShift;
  localparam int unsigned QdPartW = QuotW + DenPartW;
  localparam int unsigned DenPadW = DenParts * DenPartW;

  logic  [ DenPadW-1:0] den_pad;
  logic  [ QdPartW-1:0] qd_part_q[DenParts];
  logic  [     QdW-1:0] qd;
  quot_t                est_g_q;
  quot_t                est_h_q;
  rem_t                 rem_q;
  logic                 sat_g_q;
  logic                 sat_h_q;
  logic                 neg_g_q;
  logic                 neg_h_q;
  logic                 zero_g_q;
  logic                 zero_h_q;
  den_t                 den_g_q;
  rem_t                 y_h_q;
  /* verilator lint_off UNUSEDSIGNAL */
  mag_t                 mag_g_q;  // the remainder needs the low bits only
  /* verilator lint_on UNUSEDSIGNAL */
  logic  [    TagW-1:0] tag_g_q;
  logic  [    TagW-1:0] tag_h_q;

  always_comb begin
    den_pad             = '0;
    den_pad[DenW-1:0]   = den_f_q;
  end

  always_comb begin
    qd = '0;
    for (int i = 0; i < DenParts; i++) begin
      qd = qd + (QdW'(qd_part_q[i]) << (i * DenPartW));
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[RecipLatency+1]) begin
      for (int i = 0; i < DenParts; i++) begin
        qd_part_q[i] <= QdPartW'(est_q) * QdPartW'(den_pad[i*DenPartW+:DenPartW]);
      end
      est_g_q  <= est_q;
      sat_g_q  <= sat_f_q;
      neg_g_q  <= neg_f_q;
      zero_g_q <= zero_f_q;
      den_g_q  <= den_f_q;
      mag_g_q  <= mag_f_q;
      tag_g_q  <= tag_f_q;
    end
  end

  // Sum of the slices and the remainder
  localparam int unsigned RemLowW = RemW / 2;
  localparam int unsigned RemHighW = RemW - RemLowW;

  rem_t            rem;
  quot_t           est_s;
  logic            sat_s;
  logic            neg_s;
  logic            zero_s;
  den_t            den_s;
  logic [TagW-1:0] tag_s;

  if (Wide) begin : g_rem_split
    logic [QdW-1:0]      qd_q;
    rem_t                qd_y;
    logic [RemLowW:0]    rem_low_q;  // with its borrow
    logic [RemHighW-1:0] mag_high_q;
    logic [RemHighW-1:0] qd_high_q;
    /* verilator lint_off UNUSEDSIGNAL */
    mag_t                mag_s_q;  // the remainder needs the low bits only
    /* verilator lint_on UNUSEDSIGNAL */
    quot_t               est_s_q[2];
    logic                sat_s_q[2];
    logic                neg_s_q[2];
    logic                zero_s_q[2];
    den_t                den_s_q[2];
    logic [TagW-1:0]     tag_s_q[2];

    assign qd_y = rem_t'(RemW'(qd_q) << YShift);

    always_ff @(posedge clk_i) begin
      if (valid_q[RecipLatency+2]) begin
        qd_q        <= qd;
        mag_s_q     <= mag_g_q;
        est_s_q[0]  <= est_g_q;
        sat_s_q[0]  <= sat_g_q;
        neg_s_q[0]  <= neg_g_q;
        zero_s_q[0] <= zero_g_q;
        den_s_q[0]  <= den_g_q;
        tag_s_q[0]  <= tag_g_q;
      end
      if (valid_q[RecipLatency+3]) begin
        rem_low_q   <= (RemLowW + 1)'(mag_s_q[RemLowW-1:0]) - (RemLowW + 1)'(qd_y[RemLowW-1:0]);
        mag_high_q  <= mag_s_q[RemW-1:RemLowW];
        qd_high_q   <= qd_y[RemW-1:RemLowW];
        est_s_q[1]  <= est_s_q[0];
        sat_s_q[1]  <= sat_s_q[0];
        neg_s_q[1]  <= neg_s_q[0];
        zero_s_q[1] <= zero_s_q[0];
        den_s_q[1]  <= den_s_q[0];
        tag_s_q[1]  <= tag_s_q[0];
      end
    end

    assign rem    = {mag_high_q - qd_high_q - RemHighW'(rem_low_q[RemLowW]), rem_low_q[RemLowW-1:0]};
    assign est_s  = est_s_q[1];
    assign sat_s  = sat_s_q[1];
    assign neg_s  = neg_s_q[1];
    assign zero_s = zero_s_q[1];
    assign den_s  = den_s_q[1];
    assign tag_s  = tag_s_q[1];
  end else begin : g_rem_whole
    assign rem    = rem_t'(mag_g_q) - rem_t'(RemW'(qd) << YShift);
    assign est_s  = est_g_q;
    assign sat_s  = sat_g_q;
    assign neg_s  = neg_g_q;
    assign zero_s = zero_g_q;
    assign den_s  = den_g_q;
    assign tag_s  = tag_g_q;
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[RecipLatency+2+SumStages]) begin
      rem_q    <= rem;
      y_h_q    <= rem_t'(den_s) <<< YShift;
      est_h_q  <= est_s;
      sat_h_q  <= sat_s;
      neg_h_q  <= neg_s;
      zero_h_q <= zero_s;
      tag_h_q  <= tag_s;
    end
  end

  // CORRECT, SIGN AND SATURATE
  quot_t            quot_fixed;
  out_t             quot;
  out_t             quot_q;
  logic  [TagW-1:0] tag_q;

  always_comb begin
    quot_fixed = est_h_q;
    if (rem_q < 0) begin
      quot_fixed = est_h_q - 1'b1;
    end else if (rem_q >= y_h_q) begin
      quot_fixed = est_h_q + 1'b1;
    end
    if (zero_h_q) begin
      quot = '0;
    end else if (sat_h_q) begin
      quot = neg_h_q ? {1'b1, {(OutW - 1) {1'b0}}} : {1'b0, {(OutW - 1) {1'b1}}};
    end else begin
      quot = neg_h_q ? -out_t'(quot_fixed) : out_t'(quot_fixed);
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[RecipLatency+3+SumStages]) begin
      quot_q <= quot;
      tag_q  <= tag_h_q;
    end
  end

  assign valid_o = valid_q[Latency-1];
  assign quot_o  = quot_q;
  assign tag_o   = tag_q;

  // The reciprocal's own exponent is not needed, the normalization above
  // takes the same leading one.
  logic unused_shift;
  assign unused_shift = ^recip_shift;

  // ASSERTIONS
  `AG_ASSERT(RecipAligned_A, recip_valid == valid_q[RecipLatency-1])
  `AG_ASSERT(
      EstimateClose_A,
      valid_q[RecipLatency+3+SumStages] && !sat_h_q && !zero_h_q |-> rem_q > -y_h_q && rem_q < (y_h_q <<< 1))
  `AG_ASSERT_KNOWN(ValidKnown_A, valid_o)
  `AG_ASSERT(ResultKnown_A, valid_o |-> !$isunknown({quot_o, tag_o}))

endmodule
