// Solution stages: early result, minimum on-time rule, maxima and the result after the end condition.
module ag_cbs_solver_result
  import ag_pkg::*;
#(
    localparam int unsigned TqW = 20  // signed Q15.4 ticks
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    // Stage 1
    input  logic                                  second_half_i,
    input  logic        [    MinTimeW-1:0]        min_on_i,
    input  logic                                  no_solution_i,
    input  logic                                  headroom_low_i,
    input  duty_t                                 duty_i,          // hold duty
    input  ts_t                                   takeover_i,
    input  tick_t                                 t_on_max_i,
    input  tick_t                                 t_off_max_i,
    input  tick_t                                 t_hold_max_i,
    // Stage 12
    input  logic                                  high_i,          // side of the switching curve
    input  logic                                  rad_negative_i,
    // Stage 13
    input  logic                                  limited_i,
    // Stage 23
    input  logic                                  valid_early_i,
    input  logic signed [         TqW-1:0]        first_free_i,
    input  logic signed [         TqW-1:0]        second_free_i,
    input  logic signed [         TqW-1:0]        off_zero_i,
    input  logic signed [         TqW-1:0]        off_min_i,
    input  logic signed [         TqW-1:0]        first_window_i,  // first ramp of the limited solution
    // Stage 37
    input  logic signed [         TqW-1:0]        first_lim_i,
    input  logic signed [         TqW-1:0]        hold_lim_i,
    input  logic signed [         TqW-1:0]        second_lim_i,
    // Stage 39, instants in Q.4 ticks, limited and not negative
    output logic signed [         TqW-1:0]        on_sol_o,
    output logic signed [         TqW-1:0]        hold_sol_o,
    output logic signed [         TqW-1:0]        off_sol_o,
    output logic                                  high_sol_o,
    output logic                                  limited_sol_o,
    // Stage 46
    input  logic                                  valid_last_i,
    input  logic signed [         TqW-1:0]        on_change_i,     // r_end / m1
    input  logic signed [         TqW-1:0]        off_change_i,    // -r_end / m2
    input  logic signed [         TqW-1:0]        extra_i,         // ticks across a carrier part
    // Stage 24
    output cbs_sol_t                              early_o,
    // Stage 47
    output cbs_sol_t                              sol_o
);

  `include "ag_assert.svh"

  // Stages in which results are registered, counted from the request
  localparam int unsigned StFirst = 1;
  localparam int unsigned StSide = 12;
  localparam int unsigned StTest = 13;
  localparam int unsigned StTicks = CbsEarlyLatency - 1;
  localparam int unsigned StLimited = 37;
  localparam int unsigned StSolution = 39;
  localparam int unsigned StChange = CbsLatency - 1;

  // INPUTS OF THE SOLUTION STAGES
  logic signed [TqW-1:0] first_free_e;
  logic signed [TqW-1:0] second_free_e;
  logic signed [TqW-1:0] off_zero_e;
  logic signed [TqW-1:0] off_min_e;
  logic limited_e;
  logic high_e;
  logic rad_negative_e;

  ag_cbs_solver_delay #(
      .Width(4 * TqW),
      .Depth(StLimited - StTicks)
  ) u_delay_free (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i({first_free_i, second_free_i, off_zero_i, off_min_i}),
      .data_o({first_free_e, second_free_e, off_zero_e, off_min_e})
  );

  ag_cbs_solver_delay #(
      .Width(1),
      .Depth(StLimited - StTest)
  ) u_delay_limited (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(limited_i),
      .data_o(limited_e)
  );

  logic high_u;
  logic rad_negative_u;
  logic limited_u;

  ag_cbs_solver_delay #(
      .Width(1),
      .Depth(StTicks - StTest)
  ) u_delay_limited_early (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(limited_i),
      .data_o(limited_u)
  );

  ag_cbs_solver_delay #(
      .Width(2),
      .Depth(StTicks - StSide)
  ) u_delay_side (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i({high_i, rad_negative_i}),
      .data_o({high_u, rad_negative_u})
  );

  ag_cbs_solver_delay #(
      .Width(2),
      .Depth(StLimited - StTicks)
  ) u_delay_side_late (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i({high_u, rad_negative_u}),
      .data_o({high_e, rad_negative_e})
  );

  logic second_half_e;
  logic [MinTimeW-1:0] min_on_e;
  logic no_solution_e;
  logic headroom_low_e;
  duty_t duty_e;
  ts_t takeover_e;
  tick_t t_on_max_e;
  tick_t t_off_max_e;
  tick_t t_hold_max_e;

  logic second_half_u;
  logic [MinTimeW-1:0] min_on_u;
  logic no_solution_u;
  logic headroom_low_u;
  duty_t duty_u;
  ts_t takeover_u;
  tick_t t_on_max_u;
  tick_t t_off_max_u;
  tick_t t_hold_max_u;

  ag_cbs_solver_delay #(
      .Width(1 + MinTimeW + 2 + DutyW + TsW + 3 * TickW),
      .Depth(StTicks - StFirst)
  ) u_delay_request (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .data_i({
        second_half_i,
        min_on_i,
        no_solution_i,
        headroom_low_i,
        duty_i,
        takeover_i,
        t_on_max_i,
        t_off_max_i,
        t_hold_max_i
      }),
      .data_o({
        second_half_u,
        min_on_u,
        no_solution_u,
        headroom_low_u,
        duty_u,
        takeover_u,
        t_on_max_u,
        t_off_max_u,
        t_hold_max_u
      })
  );

  ag_cbs_solver_delay #(
      .Width(1 + MinTimeW + 2 + DutyW + TsW + 3 * TickW),
      .Depth(StLimited - StTicks)
  ) u_delay_request_late (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .data_i({
        second_half_u,
        min_on_u,
        no_solution_u,
        headroom_low_u,
        duty_u,
        takeover_u,
        t_on_max_u,
        t_off_max_u,
        t_hold_max_u
      }),
      .data_o({
        second_half_e,
        min_on_e,
        no_solution_e,
        headroom_low_e,
        duty_e,
        takeover_e,
        t_on_max_e,
        t_off_max_e,
        t_hold_max_e
      })
  );

  // Rounded to whole ticks, with bit TickW set above the tick range
  function automatic logic [TickW:0] to_ticks(logic signed [TqW:0] value);
    return half_up_to_ticks(value + (TqW + 1)'(8));
  endfunction

  // The same from a value that already holds the half tick
  function automatic logic [TickW:0] half_up_to_ticks(logic signed [TqW:0] value);
    logic signed [TqW:0] rounded;
    rounded = value >>> 4;
    if (rounded < 0) begin
      return '0;
    end else if (rounded > (TqW + 1)'({TickW{1'b1}})) begin
      return {1'b1, {TickW{1'b1}}};
    end
    return {1'b0, tick_t'(rounded)};
  endfunction

  // EARLY RESULT
  // The unlimited instants go out as soon as they exist, so that a short
  // first interval can end before the full result arrives. They skip the
  // minimum on-time rule, the hold's length and the end condition. A limited
  // solution's first ramp is already known, so its early result ends the
  // first interval there and holds until the full result replaces it.
  logic signed [TqW-1:0] first_early;
  logic [TickW:0] on_early;
  logic [TickW:0] off_early;
  logic none_early;
  logic over_on_early;
  logic over_off_early;

  assign first_early = limited_u ? first_window_i : first_free_i;
  assign on_early = to_ticks((TqW + 1)'(high_u ? first_early : second_free_i));
  assign off_early = to_ticks((TqW + 1)'(high_u ? second_free_i : first_early));
  assign none_early = rad_negative_u || no_solution_u;
  assign over_on_early = on_early[TickW] || (on_early[TickW-1:0] > t_on_max_u);
  assign over_off_early = off_early[TickW] || (off_early[TickW-1:0] > t_off_max_u);

  cbs_sol_t early_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      early_q <= '0;
    end else begin
      early_q.valid        <= valid_early_i;
      early_q.high_first   <= high_u;
      early_q.t_on         <= none_early ? '0 : over_on_early ? t_on_max_u : on_early[TickW-1:0];
      early_q.t_off        <= none_early ? '0 : over_off_early ? t_off_max_u : off_early[TickW-1:0];
      early_q.t_hold       <= (limited_u && !none_early) ? t_hold_max_u : '0;
      early_q.hold_duty    <= duty_u;
      early_q.limited      <= limited_u && !none_early;
      early_q.cut          <= !none_early && (over_on_early || over_off_early);
      early_q.radicand_neg <= none_early;
      early_q.headroom_low <= headroom_low_u;
      early_q.takeover     <= takeover_u;
    end
  end

  assign early_o = early_q;

  // STAGE 38: SOLUTION ORDERED AS HIGH AND LOW SIDE, IN TICKS
  logic signed [TqW-1:0] first_sel;
  logic signed [TqW-1:0] second_sel;

  assign first_sel  = limited_e ? first_lim_i : first_free_e;
  assign second_sel = limited_e ? second_lim_i : second_free_e;

  logic signed [TqW-1:0] on_x_q;
  logic signed [TqW-1:0] off_x_q;
  logic signed [TqW-1:0] hold_x_q;
  logic signed [TqW-1:0] off_zero_x_q;
  logic signed [TqW-1:0] off_min_x_q;
  logic [TickW:0] on_ticks_x_q;
  logic [TickW:0] off_ticks_x_q;
  logic [TickW:0] hold_ticks_x_q;
  logic [TickW:0] off_zero_ticks_x_q;
  logic [TickW:0] off_min_ticks_x_q;
  logic limited_x_q;
  logic high_x_q;
  logic none_x_q;
  logic second_half_x_q;
  logic [MinTimeW-1:0] min_on_x_q;
  tick_t t_on_max_x_q;
  tick_t t_off_max_x_q;
  tick_t t_hold_max_x_q;

  always_ff @(posedge clk_i) begin
    on_x_q             <= high_e ? first_sel : second_sel;
    off_x_q            <= high_e ? second_sel : first_sel;
    hold_x_q           <= limited_e ? hold_lim_i : '0;
    off_zero_x_q       <= off_zero_e;
    off_min_x_q        <= off_min_e;
    on_ticks_x_q       <= to_ticks((TqW + 1)'(high_e ? first_sel : second_sel));
    off_ticks_x_q      <= to_ticks((TqW + 1)'(high_e ? second_sel : first_sel));
    hold_ticks_x_q     <= !limited_e ? '0 : to_ticks((TqW + 1)'(hold_lim_i));
    off_zero_ticks_x_q <= to_ticks((TqW + 1)'(off_zero_e));
    off_min_ticks_x_q  <= to_ticks((TqW + 1)'(off_min_e));
    limited_x_q        <= limited_e;
    high_x_q           <= high_e;
    none_x_q           <= rad_negative_e || no_solution_e;
    second_half_x_q    <= second_half_e;
    min_on_x_q         <= min_on_e;
    t_on_max_x_q       <= t_on_max_e;
    t_off_max_x_q      <= t_off_max_e;
    t_hold_max_x_q     <= t_hold_max_e;
  end

  // STAGE 39: MINIMUM ON-TIME IN THE SECOND INTERVAL AND THE MAXIMA
  // A short high-side pulse is rounded to zero or to the minimum, and the
  // low-side time is taken from the rounded pulse so that the current still
  // ends at the load.
  logic short_on;
  logic round_down;
  logic [TickW:0] on_rule;
  logic [TickW:0] off_rule;
  logic signed [TqW-1:0] on_rule_exact;
  logic signed [TqW-1:0] off_rule_exact;

  assign short_on       = second_half_x_q && (on_ticks_x_q < (TickW + 1)'(min_on_x_q));
  assign round_down     = ({on_ticks_x_q, 1'b0} < (TickW + 2)'(min_on_x_q));
  assign on_rule        = !short_on ? on_ticks_x_q : round_down ? '0 : (TickW + 1)'(min_on_x_q);
  assign off_rule       = !short_on ? off_ticks_x_q :
      round_down ? off_zero_ticks_x_q : off_min_ticks_x_q;
  assign on_rule_exact  = !short_on ? on_x_q : round_down ? '0 : TqW'({min_on_x_q, 4'b0000});
  assign off_rule_exact = !short_on ? off_x_q : round_down ? off_zero_x_q : off_min_x_q;

  logic over_on_sol;
  logic over_off_sol;
  logic over_hold_sol;

  assign over_on_sol   = on_rule[TickW] || (on_rule[TickW-1:0] > t_on_max_x_q);
  assign over_off_sol  = off_rule[TickW] || (off_rule[TickW-1:0] > t_off_max_x_q);
  assign over_hold_sol = hold_ticks_x_q[TickW] || (hold_ticks_x_q[TickW-1:0] > t_hold_max_x_q);

  // The end condition works on the instants limited but not yet rounded, so
  // that a rounding step does not move the end instant.
  function automatic logic signed [TqW-1:0] to_range(logic signed [TqW-1:0] value, logic over,
                                                     tick_t maximum);
    if (over) begin
      return TqW'({maximum, 4'b0000});
    end else if (value < 0) begin
      return '0;
    end
    return value;
  endfunction

  logic signed [TqW-1:0] on_sol_q;
  logic signed [TqW-1:0] off_sol_q;
  logic signed [TqW-1:0] hold_sol_q;
  logic cut_sol_q;
  logic none_sol_q;
  logic limited_sol_q;
  logic high_sol_q;

  always_ff @(posedge clk_i) begin
    on_sol_q      <= to_range(on_rule_exact, over_on_sol, t_on_max_x_q);
    off_sol_q     <= to_range(off_rule_exact, over_off_sol, t_off_max_x_q);
    hold_sol_q    <= to_range(hold_x_q, over_hold_sol, t_hold_max_x_q);
    cut_sol_q     <= over_on_sol || over_off_sol || over_hold_sol;
    none_sol_q    <= none_x_q;
    limited_sol_q <= limited_x_q;
    high_sol_q    <= high_x_q;
  end

  assign on_sol_o   = on_sol_q;
  assign off_sol_o  = off_sol_q;
  assign hold_sol_o = hold_sol_q;
  assign high_sol_o = high_sol_q;
  assign limited_sol_o = limited_sol_q;

  // STAGE 47: LAST INTERVAL MOVED BY THE TOTAL RIPPLE, RESULT
  // The half tick that rounds the intervals is added ahead of the delay, to
  // keep its adder off the move. The sums wrap in the same width, so the
  // result is that of adding it last.
  logic signed [TqW:0] on_end;
  logic signed [TqW:0] off_end;
  logic signed [TqW:0] hold_end;
  logic cut_end;
  logic none_end;
  logic limited_end;
  logic high_end;

  ag_cbs_solver_delay #(
      .Width(3 * TqW + 7),
      .Depth(StChange - StSolution)
  ) u_delay_end (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .data_i({
        (TqW + 1)'(on_sol_q) + (TqW + 1)'(8),
        (TqW + 1)'(off_sol_q) + (TqW + 1)'(8),
        (TqW + 1)'(hold_sol_q) + (TqW + 1)'(8),
        cut_sol_q,
        none_sol_q,
        limited_sol_q,
        high_sol_q
      }),
      .data_o({on_end, off_end, hold_end, cut_end, none_end, limited_end, high_end})
  );

  logic headroom_low_end;
  duty_t duty_end;
  ts_t takeover_end;
  tick_t t_on_max_end;
  tick_t t_off_max_end;
  tick_t t_hold_max_end;

  ag_cbs_solver_delay #(
      .Width(1 + DutyW + TsW + 3 * TickW),
      .Depth(StChange - StLimited)
  ) u_delay_request_end (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i({headroom_low_e, duty_e, takeover_e, t_on_max_e, t_off_max_e, t_hold_max_e}),
      .data_o({headroom_low_end, duty_end, takeover_end, t_on_max_end, t_off_max_end, t_hold_max_end})
  );

  logic [TickW:0] on_moved;
  logic [TickW:0] off_moved;
  logic [TickW:0] hold_rounded;
  logic over_on;
  logic over_off;

  assign on_moved     = half_up_to_ticks(on_end +
                                 (high_end ? '0 : (TqW + 1)'(on_change_i) + (TqW + 1)'(extra_i)));
  assign off_moved    = half_up_to_ticks(off_end +
                                 (high_end ? (TqW + 1)'(off_change_i) + (TqW + 1)'(extra_i) : '0));
  assign hold_rounded = half_up_to_ticks(hold_end);

  // The hold was limited before, so it cannot round above the tick range.
  logic unused_hold;

  assign unused_hold = hold_rounded[TickW];
  assign over_on   = on_moved[TickW] || (on_moved[TickW-1:0] > t_on_max_end);
  assign over_off  = off_moved[TickW] || (off_moved[TickW-1:0] > t_off_max_end);

  cbs_sol_t sol_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sol_q <= '0;
    end else begin
      sol_q.valid        <= valid_last_i;
      sol_q.high_first   <= high_end;
      sol_q.t_on         <= none_end ? '0 : over_on ? t_on_max_end : on_moved[TickW-1:0];
      sol_q.t_off        <= none_end ? '0 : over_off ? t_off_max_end : off_moved[TickW-1:0];
      sol_q.t_hold       <= none_end ? '0 : hold_rounded[TickW-1:0];
      sol_q.hold_duty    <= duty_end;
      sol_q.limited      <= !none_end && limited_end;
      sol_q.cut          <= !none_end && (cut_end || over_on || over_off);
      sol_q.radicand_neg <= none_end;
      sol_q.headroom_low <= headroom_low_end;
      sol_q.takeover     <= takeover_end;
    end
  end

  assign sol_o = sol_q;

  // ASSERTIONS
  tick_t t_on_max_o_q;
  tick_t t_off_max_o_q;
  tick_t t_hold_max_o_q;

  always_ff @(posedge clk_i) begin
    t_on_max_o_q   <= t_on_max_end;
    t_off_max_o_q  <= t_off_max_end;
    t_hold_max_o_q <= t_hold_max_end;
  end

  `AG_ASSERT(
      SolutionBounds_A,
      sol_o.valid |-> sol_o.t_on <= t_on_max_o_q && sol_o.t_off <= t_off_max_o_q && sol_o.t_hold <= t_hold_max_o_q)
  `AG_ASSERT(
      NoneZero_A,
      sol_o.valid && sol_o.radicand_neg |-> sol_o.t_on == '0 && sol_o.t_off == '0 && sol_o.t_hold == '0 && !sol_o.limited && !sol_o.cut)
  `AG_COVER(Limited_C, sol_o.valid && sol_o.limited)
  `AG_COVER(LowFirst_C, sol_o.valid && !sol_o.high_first)
  `AG_COVER(Cut_C, sol_o.valid && sol_o.cut)

endmodule
