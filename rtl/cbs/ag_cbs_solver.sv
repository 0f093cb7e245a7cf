// Pipelined charge-balance solver: one request a clock, fixed latency.
module ag_cbs_solver
  import ag_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  cfg_cbs_t                    cfg_i,
    input  logic         [MinTimeW-1:0] min_on_i,
    input  plant_terms_t                terms_i,
    input  vincode_t                    vin_code_i,  // latest valid input voltage
    input  cbs_req_t                    req_i,
    output cbs_sol_t                    sol_o
);

  `include "ag_assert.svh"

  // WIDTHS
  localparam int unsigned DeltaW = 16;  // current LSB
  localparam int unsigned DvW = 13;  // voltage LSB
  localparam int unsigned TauW = 10;  // ticks
  localparam int unsigned MW = 26;  // Q10.16 current LSB per tick
  localparam int unsigned SW = MW + 1;  // signed slope
  localparam int unsigned HW = 16;  // current LSB
  localparam int unsigned PartW = 34;
  localparam int unsigned EsrPartW = 5;
  localparam int unsigned EsrParts = EsrGainW / EsrPartW;
  localparam int unsigned XW = 28;  // Q17.10 current LSB
  localparam int unsigned ZW = 29;  // Q18.10
  localparam int unsigned QW = 34;  // Q29.4 current LSB tick
  localparam int unsigned RW = 40;  // Q30.10 current LSB squared
  localparam int unsigned HsqW = 31;
  localparam int unsigned RecipW = 25;  // Q1.24
  localparam int unsigned MShiftW = $clog2(MW);
  localparam int unsigned HShiftW = $clog2(HW);
  localparam int unsigned RootW = 21;
  localparam int unsigned RootShiftW = $clog2(RW / 2);
  localparam int unsigned DiffW = TsW;
  localparam int unsigned KW = 29;  // Q9.20
  localparam int unsigned DW = 24;  // Q0.24
  localparam int unsigned HeadW = 18;  // half millivolts

  // Stages in which results are registered, counted from the request
  localparam int unsigned StFirst = 1;
  localparam int unsigned StRadicand = 10;
  localparam int unsigned StSide = 11;
  localparam int unsigned StRecip = 9;
  localparam int unsigned StTicks = 19;

  typedef logic signed [XW-1:0] x_t;
  typedef logic signed [ZW-1:0] z_t;
  typedef logic signed [QW-1:0] q_t;
  typedef logic [InvMW-1:0] inv_plant_t;

  localparam q_t QMax = {1'b0, {(QW - 1) {1'b1}}};
  localparam q_t QMin = {1'b1, {(QW - 1) {1'b0}}};

  // VALID PIPE
  logic [CbsLatency:1] valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[CbsLatency-1:1], req_i.valid};
    end
  end

  // BACKGROUND TERMS
  // The plant's inverse slopes are exact to 24 bits, while N times the slope
  // terms is only as good as those, so the slopes, k and D derived from the
  // former are used whenever they were made for the request's phase count.
  logic                 fine_valid;
  slope_t               fine_slope_down;
  inv_plant_t           fine_inv_m1;
  inv_plant_t           fine_inv_m2;
  phase_cnt_t           fine_n;
  logic        [MW-1:0] fine_m1;
  logic        [MW-1:0] fine_m2;
  logic signed [  MW:0] fine_m2_neg;
  logic        [KW-1:0] fine_k;
  logic        [DW-1:0] fine_duty;
  logic                 fine;

  ag_cbs_solver_terms u_terms (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .terms_i     (terms_i),
      .valid_o     (fine_valid),
      .slope_down_o(fine_slope_down),
      .inv_m1_o    (fine_inv_m1),
      .inv_m2_o    (fine_inv_m2),
      .n_o         (fine_n),
      .m1_o        (fine_m1),
      .m2_o        (fine_m2),
      .m2_neg_o    (fine_m2_neg),
      .k_o         (fine_k),
      .duty_o      (fine_duty)
  );

  assign fine = fine_valid && terms_i.valid && (fine_inv_m1 == terms_i.inv_m1) &&
      (fine_inv_m2 == terms_i.inv_m2) && (fine_slope_down == terms_i.slope_down) &&
      (fine_n == req_i.n_active);

  // STAGE 1: STATE AND SLOPES
  logic signed [DiffW-1:0] tau_diff;
  logic        [ TauW-1:0] tau;
  logic signed [   HW-1:0] n_max;
  logic signed [   HW-1:0] n_min;
  logic signed [HeadW-1:0] headroom;
  logic signed [HeadW-1:0] headroom_min;

  assign tau_diff = $signed(req_i.takeover - req_i.ts);
  assign tau = (tau_diff < 0) ? '0 : (tau_diff > DiffW'(2 ** TauW - 1)) ? '1 : TauW'(tau_diff);
  assign n_max = HW'($signed({1'b0, req_i.n_active})) * HW'(cfg_i.i_max);
  assign n_min = HW'($signed({1'b0, req_i.n_active})) * HW'(cfg_i.i_min);

  // Headroom in half millivolts, 8 Vin code - vref against 2 CBS_HEADROOM
  assign headroom = $signed({2'b00, vin_code_i, 3'b000}) - HeadW'($signed({1'b0, req_i.vref}));
  assign headroom_min = $signed({1'b0, cfg_i.headroom_mv, 1'b0});

  // Slopes of both sides and of the running interval, which is 0 with no
  // override and in a hold. The low side's slope is negated ahead of the
  // product with N, so that no carry chain follows it.
  logic        [MW-1:0] m1;
  logic        [MW-1:0] m2;
  logic signed [SW-1:0] m2_neg;
  logic signed [SW-1:0] slope;

  assign m1 = fine ? fine_m1 : MW'(req_i.n_active) * MW'({terms_i.slope_up, 4'b0000});
  assign m2 = fine ? fine_m2 : MW'(req_i.n_active) * MW'({terms_i.slope_down, 4'b0000});
  logic signed [SW-1:0] n_signed;
  logic signed [SW-1:0] down_neg;

  assign n_signed = SW'($signed({1'b0, req_i.n_active}));
  assign down_neg = -SW'($signed({1'b0, terms_i.slope_down, 4'b0000}));
  assign m2_neg   = fine ? fine_m2_neg : n_signed * down_neg;

  always_comb begin
    case (req_i.seg)
      CbsSegHigh: slope = $signed({1'b0, m1});
      CbsSegLow:  slope = m2_neg;
      default:    slope = '0;
    endcase
  end

  logic signed [DeltaW-1:0] delta_q;
  logic signed [DvW-1:0] dv_q;
  logic [TauW-1:0] tau_q;
  logic signed [SW-1:0] slope_q;
  logic [MW-1:0] m1_q;
  logic [MW-1:0] m2_q;
  phase_cnt_t n_q;
  duty_t duty_q;
  logic [CGainW-1:0] c_gain_q;
  logic [EsrParts-1:0][CGainW+EsrPartW-1:0] ce_parts_q;  // c_gain times five bits of esr_gain
  logic [PartW-1:0] k_one_q;
  logic [MinTimeW-1:0] min_on_q;
  logic signed [HW-1:0] h_high_q;
  logic signed [HW-1:0] h_low_q;
  logic headroom_low_q;
  logic no_solution_q;
  logic second_half_q;
  ts_t takeover_q;
  tick_t t_on_max_q;
  tick_t t_off_max_q;
  tick_t t_hold_max_q;
  inv_plant_t inv_m1_q;
  inv_plant_t inv_m2_q;
  logic fine_q;
  logic [KW-1:0] k_fine_q;
  logic [DW-1:0] duty_fine_q;

  always_ff @(posedge clk_i) begin
    inv_m1_q <= terms_i.inv_m1;
    inv_m2_q <= terms_i.inv_m2;
    fine_q <= fine;
    k_fine_q <= fine_k;
    duty_fine_q <= fine_duty;
    delta_q <= DeltaW'(req_i.i_load) - DeltaW'(req_i.isum);
    dv_q <= $signed({1'b0, req_i.vref}) - $signed({1'b0, req_i.code});
    tau_q <= tau;
    slope_q <= slope;
    m1_q <= m1;
    m2_q <= m2;
    n_q <= req_i.n_active;
    duty_q <= terms_i.duty_ff;
    c_gain_q <= terms_i.c_gain;
    for (int part = 0; part < EsrParts; part++) begin
      ce_parts_q[part] <= (CGainW + EsrPartW)'(terms_i.c_gain) *
          (CGainW + EsrPartW)'(terms_i.esr_gain[part*EsrPartW+:EsrPartW]);
    end
    k_one_q <= PartW'(terms_i.duty_ff) * PartW'(terms_i.slope_up);
    min_on_q <= min_on_i;
    h_high_q <= n_max - HW'(req_i.i_load);
    h_low_q <= HW'(req_i.i_load) - n_min;
    headroom_low_q <= headroom < headroom_min;
    no_solution_q  <= !terms_i.valid || (req_i.n_active == '0) || (terms_i.slope_up == '0) ||
        (terms_i.slope_down == '0);
    second_half_q <= req_i.second_half;
    takeover_q <= req_i.takeover;
    t_on_max_q <= cfg_i.t_on_max;
    t_off_max_q <= cfg_i.t_off_max;
    t_hold_max_q <= cfg_i.t_hold_max;
  end

  // Only the working fields of the request and the terms are used.
  logic unused_inputs;

  assign unused_inputs = ^{
    terms_i.inv_vin,
    terms_i.inv_esr,
    terms_i.inv_c,
    terms_i.inv_tau,
    cfg_i.settle_band,
    cfg_i.settle_count,
    cfg_i.settle_timeout
  };

  // RECIPROCALS OF THE SLOPES AND WINDOW MARGINS, READY IN STAGE 9
  // Both margins are inverted, because the side is known only in stage 11.
  logic [ RecipW-1:0] recip_m1_raw;
  logic [ RecipW-1:0] recip_m2_raw;
  logic [ RecipW-1:0] recip_h_high_raw;
  logic [ RecipW-1:0] recip_h_low_raw;
  logic [MShiftW-1:0] shift_m1_raw;
  logic [MShiftW-1:0] shift_m2_raw;
  logic [HShiftW-1:0] shift_h_high_raw;
  logic [HShiftW-1:0] shift_h_low_raw;
  logic [     HW-1:0] h_high_recip_in;
  logic [     HW-1:0] h_low_recip_in;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [        3:0] recip_valid;
  logic [        3:0] recip_zero;
  /* verilator lint_on UNUSEDSIGNAL */

  assign h_high_recip_in = (h_high_q > 0) ? h_high_q : HW'(1);
  assign h_low_recip_in  = (h_low_q > 0) ? h_low_q : HW'(1);

  ag_newton_recip #(
      .InW  (MW),
      .FracW(RecipW - 1)
  ) u_recip_m1 (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(valid_q[StFirst]),
      .x_i    (m1_q),
      .valid_o(recip_valid[0]),
      .recip_o(recip_m1_raw),
      .shift_o(shift_m1_raw),
      .zero_o (recip_zero[0])
  );

  ag_newton_recip #(
      .InW  (MW),
      .FracW(RecipW - 1)
  ) u_recip_m2 (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(valid_q[StFirst]),
      .x_i    (m2_q),
      .valid_o(recip_valid[1]),
      .recip_o(recip_m2_raw),
      .shift_o(shift_m2_raw),
      .zero_o (recip_zero[1])
  );

  ag_newton_recip #(
      .InW  (HW),
      .FracW(RecipW - 1)
  ) u_recip_h_high (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(valid_q[StFirst]),
      .x_i    (h_high_recip_in),
      .valid_o(recip_valid[2]),
      .recip_o(recip_h_high_raw),
      .shift_o(shift_h_high_raw),
      .zero_o (recip_zero[2])
  );

  ag_newton_recip #(
      .InW  (HW),
      .FracW(RecipW - 1)
  ) u_recip_h_low (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(valid_q[StFirst]),
      .x_i    (h_low_recip_in),
      .valid_o(recip_valid[3]),
      .recip_o(recip_h_low_raw),
      .shift_o(shift_h_low_raw),
      .zero_o (recip_zero[3])
  );

  // RECIPROCALS ALIGNED TO THE SIDE
  logic [ RecipW-1:0] recip_m1;
  logic [ RecipW-1:0] recip_m2;
  logic [ RecipW-1:0] recip_h_high;
  logic [ RecipW-1:0] recip_h_low;
  logic [MShiftW-1:0] shift_m1;
  logic [MShiftW-1:0] shift_m2;
  logic [HShiftW-1:0] shift_h_high;
  logic [HShiftW-1:0] shift_h_low;

  ag_cbs_solver_delay #(
      .Width(4 * RecipW + 2 * MShiftW + 2 * HShiftW),
      .Depth(StSide - StRecip)
  ) u_delay_recip (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .data_i({
        recip_m1_raw,
        recip_m2_raw,
        recip_h_high_raw,
        recip_h_low_raw,
        shift_m1_raw,
        shift_m2_raw,
        shift_h_high_raw,
        shift_h_low_raw
      }),
      .data_o({
        recip_m1, recip_m2, recip_h_high, recip_h_low, shift_m1, shift_m2, shift_h_high, shift_h_low
      })
  );

  // STAGES 2 TO 10: STATE, PROJECTION AND RADICANDS
  x_t                     delta_p;
  q_t                     charge_p;
  logic        [  RW-9:0] delta_sq;
  logic signed [    RW:0] rad_high;
  logic signed [    RW:0] rad_low;
  logic        [HsqW-1:0] h_high_sq;
  logic        [HsqW-1:0] h_low_sq;
  z_t                     off_zero;
  z_t                     off_min;
  logic                   fine_h;

  ag_cbs_solver_state u_state (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .delta_i    (delta_q),
      .dv_i       (dv_q),
      .tau_i      (tau_q),
      .slope_i    (slope_q),
      .m1_i       (m1_q),
      .n_i        (n_q),
      .duty_i     (duty_q),
      .c_gain_i   (c_gain_q),
      .ce_parts_i (ce_parts_q),
      .k_one_i    (k_one_q),
      .fine_i     (fine_q),
      .k_fine_i   (k_fine_q),
      .duty_fine_i(duty_fine_q),
      .min_on_i   (min_on_q),
      .h_high_i   (h_high_q),
      .h_low_i    (h_low_q),
      .delta_p_o  (delta_p),
      .charge_p_o (charge_p),
      .delta_sq_o (delta_sq),
      .rad_high_o (rad_high),
      .rad_low_o  (rad_low),
      .h_high_sq_o(h_high_sq),
      .h_low_sq_o (h_low_sq),
      .off_zero_o (off_zero),
      .off_min_o  (off_min),
      .fine_o     (fine_h)
  );

  logic signed [HW-1:0] h_high_h;
  logic signed [HW-1:0] h_low_h;

  ag_cbs_solver_delay #(
      .Width(2 * HW),
      .Depth(StRadicand - StFirst)
  ) u_delay_h (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i({h_high_q, h_low_q}),
      .data_o({h_high_h, h_low_h})
  );

  // STAGE 11: SIDE OF THE SWITCHING CURVE
  // With delta_p >= 0 the state is on the high-side-first side when
  // D (delta_p^2 + 2 m1 Q') >= 0, otherwise when (1 - D) (delta_p^2 - 2 m2 Q') <= 0.
  // From here on the first interval is "first" and the other "second", with
  // x = delta_p and q = Q' for high first and both negated for low first.
  logic               side_high;
  logic signed [RW:0] rad_side;
  logic               rad_negative;

  assign side_high    = (delta_p >= 0) ? (rad_high >= 0) : (rad_low <= 0);
  assign rad_side     = side_high ? rad_high : rad_low;
  assign rad_negative = rad_side < 0;

  logic                   high_i_q;
  x_t                     x_i_q;
  q_t                     q_i_q;
  logic signed [  HW-1:0] h_i_q;
  logic        [HsqW-1:0] hsq_i_q;
  logic        [  RW-1:0] rad_i_q;
  logic        [  RW-9:0] xsq_i_q;  // Q30.2
  logic                   rad_negative_i_q;
  z_t                     off_zero_i_q;
  z_t                     off_min_i_q;
  logic                   fine_i_q;

  always_ff @(posedge clk_i) begin
    fine_i_q         <= fine_h;
    high_i_q         <= side_high;
    x_i_q            <= side_high ? delta_p : -delta_p;
    q_i_q            <= side_high ? charge_p : (charge_p == QMin) ? QMax : -charge_p;
    h_i_q            <= side_high ? h_high_h : h_low_h;
    hsq_i_q          <= side_high ? h_high_sq : h_low_sq;
    rad_i_q          <= rad_negative ? '0 : RW'(rad_side);
    xsq_i_q          <= delta_sq;
    rad_negative_i_q <= rad_negative;
    off_zero_i_q     <= off_zero;
    off_min_i_q      <= off_min;
  end

  // SQUARE ROOT, READY IN STAGE 15
  logic [     RootW-1:0] root;
  logic [RootShiftW-1:0] root_shift;
  logic                  root_zero;

  ag_cbs_solver_sqrt #(
      .InW(RW)
  ) u_sqrt (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .x_i    (rad_negative ? RW'(0) : RW'(rad_side)),
      .root_o (root),
      .shift_o(root_shift),
      .zero_o (root_zero)
  );

  // PLANT INVERSE SLOPES FOR STAGE 12
  inv_plant_t inv_m1_i;
  inv_plant_t inv_m2_i;

  ag_cbs_solver_delay #(
      .Width(2 * InvMW),
      .Depth(StSide - StFirst)
  ) u_delay_inv_plant (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i({inv_m1_q, inv_m2_q}),
      .data_o({inv_m1_i, inv_m2_i})
  );

  // STAGES 12 TO 19: INSTANTS, ORDERED IN STAGE 20
  logic [TickW:0] on_s;
  logic [TickW:0] off_s;
  logic [TickW:0] hold_s;
  logic           limited_s;
  logic           high_s;
  logic [TickW:0] off_zero_s;
  logic [TickW:0] off_min_s;

  ag_cbs_solver_instants u_instants (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .high_i      (high_i_q),
      .x_i         (x_i_q),
      .q_i         (q_i_q),
      .h_i         (h_i_q),
      .hsq_i       (hsq_i_q),
      .rad_i       (rad_i_q),
      .xsq_i       (xsq_i_q),
      .off_zero_i  (off_zero_i_q),
      .off_min_i   (off_min_i_q),
      .fine_i      (fine_i_q),
      .inv_m1_i    (inv_m1_i),
      .inv_m2_i    (inv_m2_i),
      .recip_m1_i  (recip_m1),
      .shift_m1_i  (shift_m1),
      .recip_m2_i  (recip_m2),
      .shift_m2_i  (shift_m2),
      .recip_high_i(recip_h_high),
      .shift_high_i(shift_h_high),
      .recip_low_i (recip_h_low),
      .shift_low_i (shift_h_low),
      .root_i      (root),
      .root_shift_i(root_shift),
      .root_zero_i (root_zero),
      .on_o        (on_s),
      .off_o       (off_s),
      .hold_o      (hold_s),
      .limited_o   (limited_s),
      .high_o      (high_s),
      .off_zero_o  (off_zero_s),
      .off_min_o   (off_min_s)
  );

  // STAGE 20: MINIMUM ON-TIME IN THE SECOND INTERVAL
  // A short high-side pulse is rounded to zero or to the minimum, and the
  // low-side time is taken from the rounded pulse so that the current still
  // ends at the load.
  logic                second_half_s;
  logic [MinTimeW-1:0] min_on_s;

  ag_cbs_solver_delay #(
      .Width(1 + MinTimeW),
      .Depth(StTicks - StFirst)
  ) u_delay_min_on (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i({second_half_q, min_on_q}),
      .data_o({second_half_s, min_on_s})
  );

  logic short_on;
  logic round_down;

  assign short_on   = second_half_s && (on_s < (TickW + 1)'(min_on_s));
  assign round_down = ({on_s, 1'b0} < (TickW + 2)'(min_on_s));

  logic [TickW:0] on_r;
  logic [TickW:0] off_r;

  assign on_r  = !short_on ? on_s : round_down ? '0 : (TickW + 1)'(min_on_s);
  assign off_r = !short_on ? off_s : round_down ? off_zero_s : off_min_s;

  // STAGE 20: LIMITS AND FLAGS
  logic  rad_negative_r;
  logic  no_solution_r;
  logic  headroom_low_r;
  duty_t duty_r;
  ts_t   takeover_r;
  tick_t t_on_max_r;
  tick_t t_off_max_r;
  tick_t t_hold_max_r;

  ag_cbs_solver_delay #(
      .Width(1),
      .Depth(StTicks - StSide)
  ) u_delay_radicand (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(rad_negative_i_q),
      .data_o(rad_negative_r)
  );

  ag_cbs_solver_delay #(
      .Width(2 + DutyW + TsW + 3 * TickW),
      .Depth(StTicks - StFirst)
  ) u_delay_request (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .data_i({
        no_solution_q, headroom_low_q, duty_q, takeover_q, t_on_max_q, t_off_max_q, t_hold_max_q
      }),
      .data_o({
        no_solution_r, headroom_low_r, duty_r, takeover_r, t_on_max_r, t_off_max_r, t_hold_max_r
      })
  );

  logic over_on;
  logic over_off;
  logic over_hold;
  logic none;

  assign over_on   = on_r[TickW] || (on_r[TickW-1:0] > t_on_max_r);
  assign over_off  = off_r[TickW] || (off_r[TickW-1:0] > t_off_max_r);
  assign over_hold = hold_s[TickW] || (hold_s[TickW-1:0] > t_hold_max_r);
  assign none      = rad_negative_r || no_solution_r;

  cbs_sol_t sol_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sol_q <= '0;
    end else begin
      sol_q.valid        <= valid_q[CbsLatency-1];
      sol_q.high_first   <= high_s;
      sol_q.t_on         <= none ? '0 : over_on ? t_on_max_r : on_r[TickW-1:0];
      sol_q.t_off        <= none ? '0 : over_off ? t_off_max_r : off_r[TickW-1:0];
      sol_q.t_hold       <= none ? '0 : over_hold ? t_hold_max_r : hold_s[TickW-1:0];
      sol_q.hold_duty    <= duty_r;
      sol_q.limited      <= !none && limited_s;
      sol_q.cut          <= !none && (over_on || over_off || over_hold);
      sol_q.radicand_neg <= none;
      sol_q.headroom_low <= headroom_low_r;
      sol_q.takeover     <= takeover_r;
    end
  end

  assign sol_o = sol_q;

  // ASSERTIONS
  tick_t t_on_max_o_q;
  tick_t t_off_max_o_q;
  tick_t t_hold_max_o_q;

  always_ff @(posedge clk_i) begin
    t_on_max_o_q   <= t_on_max_r;
    t_off_max_o_q  <= t_off_max_r;
    t_hold_max_o_q <= t_hold_max_r;
  end

  // The latency check starts from the first valid register rather than from
  // req_i, because simulators differ in when they sample a port against a
  // register in a multi-clock property.
  `AG_ASSERT(Latency_A, valid_q[StFirst] |-> ##(CbsLatency-StFirst) sol_o.valid)
  `AG_ASSERT_KNOWN(ValidKnown_A, sol_o.valid)
  `AG_ASSERT(ResultKnown_A, sol_o.valid |-> !$isunknown(sol_o))
  `AG_ASSERT(RecipAligned_A, valid_q[StRecip] |-> &recip_valid)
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
