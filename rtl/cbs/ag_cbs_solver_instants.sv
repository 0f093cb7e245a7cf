// Instants of the charge-balance solution: current limit, square-root_i and limited paths, ticks.
module ag_cbs_solver_instants
  import ag_pkg::*;
#(
    localparam int unsigned XW = 28,  // Q17.10 current LSB
    localparam int unsigned ZW = 29,  // Q18.10
    localparam int unsigned QW = 34,  // Q29.4 current LSB tick
    localparam int unsigned HW = 16,  // current LSB
    localparam int unsigned RW = 40,  // Q30.10 current LSB squared
    localparam int unsigned HsqW = 31,
    localparam int unsigned RecipW = 25,  // Q1.24
    localparam int unsigned MShiftW = 5,
    localparam int unsigned HShiftW = 4,
    localparam int unsigned RootW = 21,  // Q2.19
    localparam int unsigned RootShiftW = 5
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    // Stage 11, with x, q and H of the first interval's side
    input  logic                         high_i,
    input  logic signed [        XW-1:0] x_i,
    input  logic signed [        QW-1:0] q_i,
    input  logic signed [        HW-1:0] h_i,
    input  logic        [      HsqW-1:0] hsq_i,
    input  logic        [        RW-1:0] rad_i,
    input  logic        [        RW-9:0] xsq_i,         // Q30.2
    input  logic signed [        ZW-1:0] off_zero_i,    // m1 0 - delta_p
    input  logic signed [        ZW-1:0] off_min_i,     // m1 min_on - delta_p
    input  logic                         fine_i,        // the plant's inverse slopes apply
    input  logic        [     InvMW-1:0] inv_m1_i,
    input  logic        [     InvMW-1:0] inv_m2_i,
    input  logic        [    RecipW-1:0] recip_m1_i,
    input  logic        [   MShiftW-1:0] shift_m1_i,
    input  logic        [    RecipW-1:0] recip_m2_i,
    input  logic        [   MShiftW-1:0] shift_m2_i,
    input  logic        [    RecipW-1:0] recip_high_i,
    input  logic        [   HShiftW-1:0] shift_high_i,
    input  logic        [    RecipW-1:0] recip_low_i,
    input  logic        [   HShiftW-1:0] shift_low_i,
    // Stage 15
    input  logic        [     RootW-1:0] root_i,
    input  logic        [RootShiftW-1:0] root_shift_i,
    input  logic                         root_zero_i,
    // From stage 19 registers, bit TickW set above the tick range
    output logic        [       TickW:0] on_o,
    output logic        [       TickW:0] off_o,
    output logic        [       TickW:0] hold_o,
    output logic                         limited_o,
    output logic                         high_o,
    output logic        [       TickW:0] off_zero_o,
    output logic        [       TickW:0] off_min_o
);

  `include "ag_assert.svh"

  // WIDTHS
  localparam int unsigned InvSlopeW = 30;  // Q6.24 ticks per current LSB, slopes down to 1/64
  localparam int unsigned InvHW = 31;  // Q0.30 per current LSB
  localparam int unsigned PW = 26;  // Q16.10 peak excursion
  localparam int unsigned TimeProdW = ZW + InvSlopeW;  // Q.34 ticks
  localparam int unsigned ChargeW = 34;  // Q31.2 current LSB squared
  localparam int unsigned ChargeProdW = ChargeW + InvSlopeW;  // Q.26
  localparam int unsigned HoldProdW = QW + InvHW;  // Q.34 ticks
  localparam int unsigned NumW = QW + 7;
  localparam int unsigned TickFullW = 66;

  // Stages in which results are registered, counted from the request
  localparam int unsigned StSide = 11;
  localparam int unsigned StInverse = 12;
  localparam int unsigned StLimitTicks = 15;
  localparam int unsigned StRoot = 15;
  localparam int unsigned StPeak = 16;
  localparam int unsigned StCharge = 16;
  localparam int unsigned StHold = 19;
  localparam int unsigned StTicks = 19;

  typedef logic signed [XW-1:0] x_t;
  typedef logic signed [ZW-1:0] z_t;
  typedef logic signed [QW-1:0] q_t;
  typedef logic [InvSlopeW-1:0] inv_m_t;
  typedef logic [InvHW-1:0] inv_h_t;
  typedef logic signed [TickFullW-1:0] tick_full_t;

  localparam q_t QMax = {1'b0, {(QW - 1) {1'b1}}};
  localparam q_t QMin = {1'b1, {(QW - 1) {1'b0}}};
  localparam tick_t TickMax = '1;

  // Round a product with frac fraction bits to whole ticks, limited to the
  // tick range. Bit TickW is set when the value was above it.
  function automatic logic [TickW:0] to_ticks(tick_full_t value, int unsigned frac);
    tick_full_t rounded;
    rounded = (value + (tick_full_t'(1) <<< (frac - 1))) >>> frac;
    if (rounded < 0) begin
      return '0;
    end else if (rounded > tick_full_t'(TickMax)) begin
      return {1'b1, TickMax};
    end
    return {1'b0, tick_t'(rounded)};
  endfunction

  // A reciprocal r 2^(shift - 9) in the fixed format of the width given.
  function automatic logic [InvHW:0] to_fixed(logic [RecipW-1:0] recip, logic [MShiftW-1:0] shift,
                                              int unsigned width);
    logic [RecipW+2**MShiftW-1:0] wide;
    wide = ((RecipW + 2 ** MShiftW)'(recip) << shift) >> 9;
    if (wide >= (RecipW + 2 ** MShiftW)'(1) << width) begin
      return (InvHW + 1)'((longint'(1) << width) - 1);
    end
    return (InvHW + 1)'(wide);
  endfunction

  // STAGE 12: LIMIT TEST AND INVERSES
  // The peak leaves the window when P > H, that is when the radicand is above H^2.
  inv_m_t fix_m1;
  inv_m_t fix_m2;
  inv_h_t fix_h_high;
  inv_h_t fix_h_low;

  assign fix_m1 = fine_i ? InvSlopeW'({inv_m1_i, 4'b0000}) : InvSlopeW'(to_fixed(
      recip_m1_i, shift_m1_i, InvSlopeW
  ));
  assign fix_m2 = fine_i ? InvSlopeW'({inv_m2_i, 4'b0000}) : InvSlopeW'(to_fixed(
      recip_m2_i, shift_m2_i, InvSlopeW
  ));
  assign fix_h_high = InvHW'(to_fixed(recip_high_i, MShiftW'(shift_high_i), InvHW));
  assign fix_h_low = InvHW'(to_fixed(recip_low_i, MShiftW'(shift_low_i), InvHW));

  logic                      limited_j_q;
  logic                      h_nonpos_j_q;
  inv_m_t                    inv_first_j_q;
  inv_m_t                    inv_second_j_q;
  inv_m_t                    inv_m2_j_q;
  inv_h_t                    inv_h_j_q;
  z_t                        hx_j_q;
  z_t                        h_j_q;
  logic signed [ChargeW-1:0] hsq_xsq_j_q;
  logic signed [ChargeW-1:0] hsq_j_q;
  z_t                        off_zero_j_q;
  z_t                        off_min_j_q;

  always_ff @(posedge clk_i) begin
    h_nonpos_j_q   <= (h_i <= 0);
    limited_j_q    <= (h_i <= 0) || ({1'b0, rad_i} > {hsq_i, 10'b0});
    inv_first_j_q  <= high_i ? fix_m1 : fix_m2;
    inv_second_j_q <= high_i ? fix_m2 : fix_m1;
    inv_m2_j_q     <= fix_m2;
    inv_h_j_q      <= high_i ? fix_h_high : fix_h_low;
    hx_j_q         <= (ZW'(h_i) <<< 10) + ZW'(x_i);
    h_j_q          <= ZW'(h_i) <<< 10;
    hsq_xsq_j_q    <= $signed({1'b0, hsq_i, 2'b00}) - $signed({2'b00, xsq_i});
    hsq_j_q        <= $signed({1'b0, hsq_i, 2'b00});
    off_zero_j_q   <= off_zero_i;
    off_min_j_q    <= off_min_i;
  end

  // STAGES 13 AND 14: PRODUCTS OF THE LIMITED SOLUTION AND THE MINIMUM ON-TIME
  logic signed [  TimeProdW-1:0] first_lim;
  logic signed [  TimeProdW-1:0] second_lim;
  logic signed [  TimeProdW-1:0] off_zero_time;
  logic signed [  TimeProdW-1:0] off_min_time;
  logic signed [ChargeProdW-1:0] ramp_first;
  logic signed [ChargeProdW-1:0] ramp_second;

  ag_cbs_solver_mul #(
      .AW(ZW),
      .BW(InvSlopeW)
  ) u_mul_first_lim (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .a_i   (hx_j_q),
      .b_i   (inv_first_j_q),
      .p_o   (first_lim)
  );

  ag_cbs_solver_mul #(
      .AW(ZW),
      .BW(InvSlopeW)
  ) u_mul_second_lim (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .a_i   (h_j_q),
      .b_i   (inv_second_j_q),
      .p_o   (second_lim)
  );

  ag_cbs_solver_mul #(
      .AW(ZW),
      .BW(InvSlopeW)
  ) u_mul_off_zero (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .a_i   (off_zero_j_q),
      .b_i   (inv_m2_j_q),
      .p_o   (off_zero_time)
  );

  ag_cbs_solver_mul #(
      .AW(ZW),
      .BW(InvSlopeW)
  ) u_mul_off_min (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .a_i   (off_min_j_q),
      .b_i   (inv_m2_j_q),
      .p_o   (off_min_time)
  );

  // Twice the charge of the ramps, (H^2 - x^2) / m_first and H^2 / m_second
  ag_cbs_solver_mul #(
      .AW     (ChargeW),
      .BW     (InvSlopeW),
      .APieces(3)
  ) u_mul_ramp_first (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .a_i   (hsq_xsq_j_q),
      .b_i   (inv_first_j_q),
      .p_o   (ramp_first)
  );

  ag_cbs_solver_mul #(
      .AW     (ChargeW),
      .BW     (InvSlopeW),
      .APieces(3)
  ) u_mul_ramp_second (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .a_i   (hsq_j_q),
      .b_i   (inv_second_j_q),
      .p_o   (ramp_second)
  );

  q_t     q_l;
  inv_h_t inv_h_l;

  ag_cbs_solver_delay #(
      .Width(QW),
      .Depth(StLimitTicks - 1 - StSide)
  ) u_delay_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(q_i),
      .data_o(q_l)
  );

  ag_cbs_solver_delay #(
      .Width(InvHW),
      .Depth(StCharge - StInverse)
  ) u_delay_inv_h (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(inv_h_j_q),
      .data_o(inv_h_l)
  );

  // STAGE 15: LIMITED RAMPS IN TICKS AND THE CHARGE OF BOTH RAMPS
  logic [TickW:0] first_lim_m_q;
  logic [TickW:0] second_lim_m_q;
  logic [TickW:0] off_zero_m_q;
  logic [TickW:0] off_min_m_q;
  localparam int unsigned RampLowW = 20;

  logic [RampLowW:0] ramps_low_m_q;  // low halves of both charges, summed
  logic [NumW-RampLowW-1:0] ramps_high_m_q;
  q_t q_m_q;

  always_ff @(posedge clk_i) begin
    first_lim_m_q <= to_ticks(TickFullW'(first_lim), 34);
    second_lim_m_q <= to_ticks(TickFullW'(second_lim), 34);
    off_zero_m_q <= to_ticks(TickFullW'(off_zero_time), 34);
    off_min_m_q <= to_ticks(TickFullW'(off_min_time), 34);
    ramps_low_m_q <= (RampLowW + 1)'(ramp_first[23+:RampLowW]) +
        (RampLowW + 1)'(ramp_second[23+:RampLowW]);
    ramps_high_m_q <= ramp_first[ChargeProdW-1-:NumW-RampLowW] +
        ramp_second[ChargeProdW-1-:NumW-RampLowW];
    q_m_q <= q_l;
  end

  // STAGE 16: CHARGE LEFT FOR THE HOLD
  logic signed [NumW-1:0] hold_charge;
  q_t hold_charge_n_q;

  logic unused_ramp_bits;

  assign unused_ramp_bits = ^{ramp_first[22:0], ramp_second[22:0]};

  // The carry of the low halves is taken with the high ones.
  assign hold_charge = NumW'(q_m_q) - NumW'(ramps_low_m_q) - {ramps_high_m_q, {RampLowW{1'b0}}};

  always_ff @(posedge clk_i) begin
    hold_charge_n_q <= (hold_charge > NumW'(QMax)) ? QMax :
        (hold_charge < NumW'(QMin)) ? QMin : q_t'(hold_charge);
  end

  // STAGES 17 AND 18: HOLD = CHARGE / H
  logic signed [HoldProdW-1:0] hold_time;

  ag_cbs_solver_mul #(
      .AW     (QW),
      .BW     (InvHW),
      .APieces(3)
  ) u_mul_hold (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .a_i   (hold_charge_n_q),
      .b_i   (inv_h_l),
      .p_o   (hold_time)
  );

  // STAGE 19: HOLD IN TICKS
  // A margin of zero or less leaves no window to ramp into, so the hold runs
  // to its maximum and the solution is re-solved after it.
  logic limited_p;
  logic h_nonpos_p;

  ag_cbs_solver_delay #(
      .Width(2),
      .Depth(StHold - 1 - StInverse)
  ) u_delay_limited (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i({limited_j_q, h_nonpos_j_q}),
      .data_o({limited_p, h_nonpos_p})
  );

  logic [TickW:0] hold_t_q;

  always_ff @(posedge clk_i) begin
    hold_t_q <= h_nonpos_p ? {1'b1, TickMax} : to_ticks(TickFullW'(hold_time), 34);
  end

  // STAGE 16: PEAK EXCURSION P AND x + P
  x_t     x_n;
  inv_m_t inv_first_n;
  inv_m_t inv_second_n;

  ag_cbs_solver_delay #(
      .Width(XW),
      .Depth(StRoot - StSide)
  ) u_delay_x (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(x_i),
      .data_o(x_n)
  );

  ag_cbs_solver_delay #(
      .Width(2 * InvSlopeW),
      .Depth(StPeak - StInverse)
  ) u_delay_inv_m (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i({inv_first_j_q, inv_second_j_q}),
      .data_o({inv_first_n, inv_second_n})
  );

  logic [RootW+RW/2+4:0] peak_wide;
  logic [        PW-1:0] peak;

  assign peak_wide = ((RootW + RW / 2 + 5)'(root_i) << (root_shift_i + RootShiftW'(5))) + (RootW + RW / 2 + 5)'(1 << 18);
  assign peak = root_zero_i ? '0 : PW'(peak_wide >> 19);

  z_t peak_n_q;
  z_t reach_n_q;

  always_ff @(posedge clk_i) begin
    peak_n_q  <= $signed({{(ZW - PW) {1'b0}}, peak});
    reach_n_q <= ZW'(x_n) + $signed({{(ZW - PW) {1'b0}}, peak});
  end

  // STAGES 17 AND 18: INSTANTS OF THE UNLIMITED SOLUTION
  logic signed [TimeProdW-1:0] first_free;
  logic signed [TimeProdW-1:0] second_free;

  ag_cbs_solver_mul #(
      .AW(ZW),
      .BW(InvSlopeW)
  ) u_mul_first_free (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .a_i   (reach_n_q),
      .b_i   (inv_first_n),
      .p_o   (first_free)
  );

  ag_cbs_solver_mul #(
      .AW(ZW),
      .BW(InvSlopeW)
  ) u_mul_second_free (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .a_i   (peak_n_q),
      .b_i   (inv_second_n),
      .p_o   (second_free)
  );

  // STAGE 19: UNLIMITED INSTANTS IN TICKS
  logic [TickW:0] first_free_t_q;
  logic [TickW:0] second_free_t_q;

  always_ff @(posedge clk_i) begin
    first_free_t_q  <= to_ticks(TickFullW'(first_free), 34);
    second_free_t_q <= to_ticks(TickFullW'(second_free), 34);
  end

  logic [TickW:0] first_lim_t;
  logic [TickW:0] second_lim_t;
  logic           limited_t;
  logic           high_t;

  ag_cbs_solver_delay #(
      .Width(2 * (TickW + 1)),
      .Depth(StTicks - StLimitTicks)
  ) u_delay_lim_ticks (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i({first_lim_m_q, second_lim_m_q}),
      .data_o({first_lim_t, second_lim_t})
  );

  ag_cbs_solver_delay #(
      .Width(1),
      .Depth(StTicks - StHold + 1)
  ) u_delay_limited_t (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(limited_p),
      .data_o(limited_t)
  );

  ag_cbs_solver_delay #(
      .Width(1),
      .Depth(StTicks - StSide)
  ) u_delay_high (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(high_i),
      .data_o(high_t)
  );

  // SOLUTION AND SEQUENCE ORDER
  // They are left to the clock of the result, whose logic is short.
  logic [TickW:0] first_sel;
  logic [TickW:0] second_sel;

  assign first_sel  = limited_t ? first_lim_t : first_free_t_q;
  assign second_sel = limited_t ? second_lim_t : second_free_t_q;

  logic [TickW:0] off_zero_t;
  logic [TickW:0] off_min_t;

  ag_cbs_solver_delay #(
      .Width(2 * (TickW + 1)),
      .Depth(StTicks - StLimitTicks)
  ) u_delay_off_ticks (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i({off_zero_m_q, off_min_m_q}),
      .data_o({off_zero_t, off_min_t})
  );

  assign on_o       = high_t ? first_sel : second_sel;
  assign off_o      = high_t ? second_sel : first_sel;
  assign hold_o     = limited_t ? hold_t_q : '0;
  assign limited_o  = limited_t;
  assign high_o     = high_t;
  assign off_zero_o = off_zero_t;
  assign off_min_o  = off_min_t;

  // ASSERTIONS
  `AG_ASSERT_NEVER(HoldWithoutLimit_A, !$isunknown(limited_t) && !limited_t && hold_o != '0)

endmodule
