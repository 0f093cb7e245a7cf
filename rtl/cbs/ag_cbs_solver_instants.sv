// Instants of the unlimited charge-balance solution, in Q.4 ticks.
module ag_cbs_solver_instants
  import ag_pkg::*;
#(
    localparam int unsigned XW = 28,  // Q17.10 current LSB
    localparam int unsigned ZW = 29,  // Q18.10
    localparam int unsigned RW = 40,  // Q30.10 current LSB squared
    localparam int unsigned RecipW = 25,  // Q1.24
    localparam int unsigned MShiftW = 5,
    localparam int unsigned RootW = 21,  // Q2.19
    localparam int unsigned RootShiftW = 5,
    localparam int unsigned InvSlopeW = 30,  // Q6.24 ticks per current LSB
    localparam int unsigned TqW = 20  // signed Q15.4 ticks
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    // Stage 12, with x of the first interval's side
    input  logic                         high_i,
    input  logic signed [        XW-1:0] x_i,
    input  logic signed [        ZW-1:0] off_zero_i,    // m1 0 - delta_p
    input  logic signed [        ZW-1:0] off_min_i,     // m1 min_on - delta_p
    input  logic                         fine_i,        // the plant's inverse slopes apply
    input  logic        [     InvMW-1:0] inv_m1_i,
    input  logic        [     InvMW-1:0] inv_m2_i,
    input  logic        [    RecipW-1:0] recip_m1_i,
    input  logic        [   MShiftW-1:0] shift_m1_i,
    input  logic        [    RecipW-1:0] recip_m2_i,
    input  logic        [   MShiftW-1:0] shift_m2_i,
    // Stage 17
    input  logic        [     RootW-1:0] root_i,
    input  logic        [RootShiftW-1:0] root_shift_i,
    input  logic                         root_zero_i,
    // Stage 13
    output logic        [ InvSlopeW-1:0] inv_first_o,
    output logic        [ InvSlopeW-1:0] inv_second_o,
    // Stage 20
    output logic signed [       TqW-1:0] first_o,
    output logic signed [       TqW-1:0] second_o,
    output logic signed [       TqW-1:0] off_zero_o,
    output logic signed [       TqW-1:0] off_min_o
);

  `include "ag_assert.svh"

  // WIDTHS
  localparam int unsigned InvW = 32;
  localparam int unsigned PW = 26;  // Q16.10 peak excursion
  localparam int unsigned TimeProdW = ZW + InvSlopeW;  // Q.34 ticks
  localparam int unsigned TickFullW = TimeProdW + 1;

  // Stages in which results are registered, counted from the request
  localparam int unsigned StSide = 12;
  localparam int unsigned StInverse = 13;
  localparam int unsigned StOffTicks = 16;
  localparam int unsigned StRoot = 17;
  localparam int unsigned StPeak = 18;
  localparam int unsigned StTicks = 23;

  typedef logic signed [XW-1:0] x_t;
  typedef logic signed [ZW-1:0] z_t;
  typedef logic [InvSlopeW-1:0] inv_m_t;
  typedef logic signed [TqW-1:0] tq_t;
  typedef logic signed [TickFullW-1:0] tick_full_t;

  localparam tq_t TqMax = {1'b0, {(TqW - 1) {1'b1}}};
  localparam tq_t TqMin = {1'b1, {(TqW - 1) {1'b0}}};

  // A Q.34 product rounded to Q.4 ticks and saturated
  function automatic tq_t to_tq(tick_full_t value);
    tick_full_t rounded;
    rounded = (value + (tick_full_t'(1) <<< 29)) >>> 30;
    return (rounded > tick_full_t'(TqMax)) ? TqMax : (rounded < tick_full_t'(TqMin)) ? TqMin :
        tq_t'(rounded);
  endfunction

  // A reciprocal r 2^(shift - 9) in the fixed format of the width given.
  function automatic logic [InvW-1:0] to_fixed(logic [RecipW-1:0] recip, logic [MShiftW-1:0] shift,
                                               int unsigned width);
    logic [RecipW+2**MShiftW-1:0] wide;
    wide = ((RecipW + 2 ** MShiftW)'(recip) << shift) >> 9;
    if (wide >= (RecipW + 2 ** MShiftW)'(1) << width) begin
      return InvW'((longint'(1) << width) - 1);
    end
    return InvW'(wide);
  endfunction

  // STAGE 13: INVERSES
  inv_m_t fix_m1;
  inv_m_t fix_m2;

  assign fix_m1 = fine_i ? InvSlopeW'({inv_m1_i, 4'b0000}) : InvSlopeW'(to_fixed(
      recip_m1_i, shift_m1_i, InvSlopeW
  ));
  assign fix_m2 = fine_i ? InvSlopeW'({inv_m2_i, 4'b0000}) : InvSlopeW'(to_fixed(
      recip_m2_i, shift_m2_i, InvSlopeW
  ));

  inv_m_t inv_first_l_q;
  inv_m_t inv_second_l_q;
  inv_m_t inv_m2_l_q;
  z_t     off_zero_l_q;
  z_t     off_min_l_q;

  always_ff @(posedge clk_i) begin
    inv_first_l_q  <= high_i ? fix_m1 : fix_m2;
    inv_second_l_q <= high_i ? fix_m2 : fix_m1;
    inv_m2_l_q     <= fix_m2;
    off_zero_l_q   <= off_zero_i;
    off_min_l_q    <= off_min_i;
  end

  // STAGES 14 AND 15: LOW-SIDE TIMES OF THE MINIMUM ON-TIME RULE
  logic signed [TimeProdW-1:0] off_zero_time;
  logic signed [TimeProdW-1:0] off_min_time;

  ag_cbs_solver_mul #(
      .AW     (ZW),
      .BW     (InvSlopeW),
      .APieces(3)
  ) u_mul_off_zero (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .a_i   (off_zero_l_q),
      .b_i   (inv_m2_l_q),
      .p_o   (off_zero_time)
  );

  ag_cbs_solver_mul #(
      .AW     (ZW),
      .BW     (InvSlopeW),
      .APieces(3)
  ) u_mul_off_min (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .a_i   (off_min_l_q),
      .b_i   (inv_m2_l_q),
      .p_o   (off_min_time)
  );

  tq_t off_zero_o_q;
  tq_t off_min_o_q;

  always_ff @(posedge clk_i) begin
    off_zero_o_q <= to_tq(TickFullW'(off_zero_time));
    off_min_o_q  <= to_tq(TickFullW'(off_min_time));
  end

  // STAGE 18: PEAK EXCURSION P, AND x + P IN STAGE 19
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
      .data_i({inv_first_l_q, inv_second_l_q}),
      .data_o({inv_first_n, inv_second_n})
  );

  logic [RootW+RW/2+4:0] peak_wide;
  logic [        PW-1:0] peak;

  assign peak_wide = ((RootW + RW / 2 + 5)'(root_i) << (root_shift_i + RootShiftW'(5))) + (RootW + RW / 2 + 5)'(1 << 18);
  assign peak = root_zero_i ? '0 : PW'(peak_wide >> 19);

  z_t peak_p_q;
  x_t x_p_q;

  always_ff @(posedge clk_i) begin
    peak_p_q <= $signed({{(ZW - PW) {1'b0}}, peak});
    x_p_q    <= x_n;
  end

  z_t peak_q_q;
  z_t reach_q_q;
  inv_m_t inv_first_q_q;
  inv_m_t inv_second_q_q;

  always_ff @(posedge clk_i) begin
    peak_q_q       <= peak_p_q;
    reach_q_q      <= ZW'(x_p_q) + peak_p_q;
    inv_first_q_q  <= inv_first_n;
    inv_second_q_q <= inv_second_n;
  end

  // STAGES 20 TO 22: INSTANTS OF THE UNLIMITED SOLUTION
  logic signed [TimeProdW-1:0] first_free;
  logic signed [TimeProdW-1:0] second_free;

  // A is cut in three pieces in both, because the part products of two halves
  // left these multipliers the least setup margin of the solver.
  ag_cbs_solver_mul #(
      .AW     (ZW),
      .BW     (InvSlopeW),
      .APieces(3),
      .Latency(3)
  ) u_mul_first_free (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .a_i   (reach_q_q),
      .b_i   (inv_first_q_q),
      .p_o   (first_free)
  );

  ag_cbs_solver_mul #(
      .AW     (ZW),
      .BW     (InvSlopeW),
      .APieces(3),
      .Latency(3)
  ) u_mul_second_free (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .a_i   (peak_q_q),
      .b_i   (inv_second_q_q),
      .p_o   (second_free)
  );

  // STAGE 23: UNLIMITED INSTANTS IN Q.4 TICKS
  tq_t first_s_q;
  tq_t second_s_q;

  always_ff @(posedge clk_i) begin
    first_s_q  <= to_tq(TickFullW'(first_free));
    second_s_q <= to_tq(TickFullW'(second_free));
  end

  tq_t off_zero_s;
  tq_t off_min_s;

  ag_cbs_solver_delay #(
      .Width(2 * TqW),
      .Depth(StTicks - StOffTicks)
  ) u_delay_off_ticks (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i({off_zero_o_q, off_min_o_q}),
      .data_o({off_zero_s, off_min_s})
  );

  assign inv_first_o  = inv_first_l_q;
  assign inv_second_o = inv_second_l_q;
  assign first_o      = first_s_q;
  assign second_o     = second_s_q;
  assign off_zero_o   = off_zero_s;
  assign off_min_o    = off_min_s;

endmodule
