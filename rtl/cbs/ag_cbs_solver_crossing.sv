// Ticks that a one-phase end crosses on the part of its carrier that holds the average.
module ag_cbs_solver_crossing
  import ag_pkg::*;
#(
    localparam int unsigned CycW = 20,  // Q0.20 cycle
    localparam int unsigned TqW = 20  // signed Q15.4 ticks
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    // Stage 42
    input  logic        [    CycW-1:0]   end_pos_i,   // carrier phase at the end
    input  logic        [    CycW-1:0]   held_pos_i,  // and at the hold's end
    input  logic                         held_i,      // a limited result
    input  logic                         single_i,    // one phase takes part of one
    input  logic                         high_i,      // high side first
    input  logic        [    CycW-1:0]   duty_i,
    input  logic        [      CycW:0]   duty_rest_i, // 1 - D
    input  period_t                      period_i,
    // Stage 46
    output logic signed [     TqW-1:0]   extra_o
);

  `include "ag_assert.svh"

  // With w the phase's position at the end, the average falls short of the
  // load by e = (m1 + m2) T (min(w, D) - D w - D (1 - D) / 2), less the same at
  // the hold's end for a limited result, in cycles e_n. The end condition's
  // move covers e_n within the part where the average moves. When the end lies on the
  // other part, or e_n does not fit before the part ends, the end also crosses
  // the rest of the part it stands on, which adds ticks but no change.
  localparam int unsigned ExtraW = TqW;  // signed Q.4 ticks
  localparam int unsigned CycProdW = 2 * CycW + 2;  // Q.40
  localparam int unsigned TickProdW = CycW + 1 + PeriodW;  // Q.20 ticks
  localparam int unsigned EnW = CycW + 3;  // signed Q2.20 cycles

  typedef logic signed [ExtraW-1:0] extra_t;
  typedef logic signed [EnW-1:0] en_t;

  // Stages 43 and 44: D w at both instants, w T, D T and D (1 - D)
  logic signed [CycProdW-1:0] end_duty_prod;
  logic signed [CycProdW-1:0] held_duty_prod;
  logic signed [CycProdW-1:0] duty_rest_prod;
  logic signed [TickProdW-1:0] end_ticks_prod;
  logic signed [TickProdW-1:0] duty_ticks_prod;

  ag_cbs_solver_mul #(
      .AW(CycW + 1),
      .BW(CycW + 1)
  ) u_mul_end_duty (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .a_i   ($signed({1'b0, end_pos_i})),
      .b_i   ({1'b0, duty_i}),
      .p_o   (end_duty_prod)
  );

  ag_cbs_solver_mul #(
      .AW(CycW + 1),
      .BW(CycW + 1)
  ) u_mul_held_duty (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .a_i   ($signed({1'b0, held_pos_i})),
      .b_i   ({1'b0, duty_i}),
      .p_o   (held_duty_prod)
  );

  ag_cbs_solver_mul #(
      .AW(CycW + 1),
      .BW(CycW + 1)
  ) u_mul_duty_rest (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .a_i   ($signed({1'b0, duty_i})),
      .b_i   (duty_rest_i),
      .p_o   (duty_rest_prod)
  );

  ag_cbs_solver_mul #(
      .AW(CycW + 1),
      .BW(PeriodW)
  ) u_mul_end_ticks (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .a_i   ($signed({1'b0, end_pos_i})),
      .b_i   (period_i),
      .p_o   (end_ticks_prod)
  );

  ag_cbs_solver_mul #(
      .AW(CycW + 1),
      .BW(PeriodW)
  ) u_mul_duty_ticks (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .a_i   ($signed({1'b0, duty_i})),
      .b_i   (period_i),
      .p_o   (duty_ticks_prod)
  );

  logic [CycW-1:0] end_pos_d;
  logic held_pos_valid_d;
  logic single_d;
  logic high_d;
  logic [CycW-1:0] duty_d;
  logic [PeriodW-1:0] period_d;

  ag_cbs_solver_delay #(
      .Width(2 * CycW + 3 + PeriodW),
      .Depth(2)
  ) u_delay_end_pos (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i({end_pos_i, held_i, single_i, high_i, duty_i, period_i}),
      .data_o({end_pos_d, held_pos_valid_d, single_d, high_d, duty_d, period_d})
  );

  // Stage 43: min(w, D) at both instants
  logic [CycW-1:0] end_min_q;
  logic [CycW-1:0] held_min_q;
  logic [CycW-1:0] end_min_d;
  logic [CycW-1:0] held_min_d;

  always_ff @(posedge clk_i) begin
    end_min_q  <= (end_pos_i < duty_i) ? end_pos_i : duty_i;
    held_min_q <= (held_pos_i < duty_i) ? held_pos_i : duty_i;
  end

  ag_cbs_solver_delay #(
      .Width(2 * CycW),
      .Depth(1)
  ) u_delay_min (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i({end_min_q, held_min_q}),
      .data_o({end_min_d, held_min_d})
  );

  // Stage 45: e_n, the room left in the part at the end either way, and the
  // ticks to cross a part
  en_t held_min_sel;
  en_t held_duty_sel;

  assign held_min_sel  = held_pos_valid_d ? en_t'(held_min_d) : '0;
  assign held_duty_sel = held_pos_valid_d ? en_t'(held_duty_prod >>> CycW) :
      -en_t'(duty_rest_prod >>> (CycW + 1));

  en_t short_q;
  en_t room_ahead_q;  // room in the running direction of the average's part
  en_t room_back_q;
  logic active_q;  // the end lies on the part where the average moves
  extra_t cross_part_q;  // the whole part where the average moves
  extra_t ahead_q;  // to the next part where it moves, forward
  extra_t back_q;  // to the last such part, backward
  logic single_f_q;
  logic high_f_q;

  extra_t end_ticks;
  extra_t duty_ticks;
  extra_t period_ticks;

  assign end_ticks    = extra_t'(end_ticks_prod >>> (CycW - 4));
  assign duty_ticks   = extra_t'(duty_ticks_prod >>> (CycW - 4));
  assign period_ticks = extra_t'({period_d, 4'b0000});

  always_ff @(posedge clk_i) begin
    short_q <= en_t'(end_min_d) - en_t'(end_duty_prod >>> CycW) - held_min_sel + held_duty_sel;
    if (high_d) begin
      active_q     <= end_pos_d < duty_d;
      room_ahead_q <= en_t'(duty_d) - en_t'(end_pos_d);
      room_back_q  <= en_t'(end_pos_d);
      cross_part_q <= period_ticks - duty_ticks;
      ahead_q      <= period_ticks - end_ticks;
      back_q       <= end_ticks - duty_ticks;
    end else begin
      active_q     <= !(end_pos_d < duty_d);
      room_ahead_q <= en_t'(1 << CycW) - en_t'(end_pos_d);
      room_back_q  <= en_t'(end_pos_d) - en_t'(duty_d);
      cross_part_q <= duty_ticks;
      ahead_q      <= duty_ticks - end_ticks;
      back_q       <= end_ticks;
    end
    single_f_q <= single_d;
    high_f_q   <= high_d;
  end

  logic unused_one;

  assign unused_one = ^{end_duty_prod[CycProdW-1:2*CycW], end_duty_prod[CycW-1:0],
                        held_duty_prod[CycProdW-1:2*CycW], held_duty_prod[CycW-1:0],
                        duty_rest_prod[CycProdW-1:2*CycW], duty_rest_prod[CycW:0],
                        end_ticks_prod[CycW-5:0], duty_ticks_prod[CycW-5:0]};

  // Stage 46: direction and the ticks added. Under a low-side ramp the
  // average falls, so a sum that ends short moves the end back.
  logic forward;
  logic fits;
  extra_t extra;
  extra_t extra_q;

  assign forward = high_f_q ? (short_q < 0) : (short_q > 0);
  assign fits    = forward ? (high_f_q ? (short_q >= -room_ahead_q) : (short_q <= room_ahead_q)) :
      (high_f_q ? (short_q <= room_back_q) : (short_q >= -room_back_q));
  assign extra   = active_q ? (fits ? '0 : cross_part_q) : (forward ? ahead_q : back_q);

  always_ff @(posedge clk_i) begin
    extra_q <= !single_f_q ? '0 : forward ? extra : -extra;
  end

  assign extra_o = extra_q;

  // ASSERTIONS
  // The shortfall is at most D (1 - D), well within a cycle.
  `AG_ASSERT_NEVER(ShortRange_A, !$isunknown(short_q) &&
                   (short_q > en_t'(1 << CycW) || short_q < -en_t'(1 << CycW)))

endmodule
