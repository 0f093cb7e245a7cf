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
    // Left open, the carrier inputs take no phase into the bounds or the end condition.
    input  ts_t                         now_i = '0,
    input  phase_mask_t                 cstart_i = '0,    // carrier starts of the DPWM
    input  phase_mask_t                 active_i = '0,
    input  period_t                     period_i = period_t'(333),
    input  logic         [   DeadW-1:0] dead_lh_i = '0,   // low-to-high dead time of the DPWM
    input  isum_val_t    [NumPhases-1:0] deviation_i = '0,  // each phase's mean against the average
    input  cbs_req_t                    req_i,
    output cbs_sol_t                    early_o,     // unlimited instants of the request
    output cbs_sol_t                    sol_o
);

  `include "ag_assert.svh"

  // WIDTHS
  localparam int unsigned DeltaW = 16;  // current LSB
  localparam int unsigned DvW = 13;  // voltage LSB
  localparam int unsigned TauW = 10;  // ticks
  localparam int unsigned MW = 26;  // Q10.16 current LSB per tick
  localparam int unsigned SW = MW + 1;  // signed slope
  localparam int unsigned PartW = 34;
  localparam int unsigned EsrPartW = 5;
  localparam int unsigned EsrParts = EsrGainW / EsrPartW;
  localparam int unsigned GainHalfW = CGainW / 2;
  localparam int unsigned XW = 28;  // Q17.10 current LSB
  localparam int unsigned ZW = 29;  // Q18.10
  localparam int unsigned QW = 34;  // Q29.4 current LSB tick
  localparam int unsigned RW = 40;  // Q30.10 current LSB squared
  localparam int unsigned RecipW = 25;  // Q1.24
  localparam int unsigned MShiftW = $clog2(MW);
  localparam int unsigned InvSlopeW = 30;  // Q6.24
  localparam int unsigned InvTW = 21;  // Q0.28
  localparam int unsigned CycW = 20;
  localparam int unsigned MtW = 24;
  localparam int unsigned CurW = 30;
  localparam int unsigned TqW = 20;  // Q15.4 ticks
  localparam int unsigned RootW = 21;
  localparam int unsigned RootShiftW = $clog2(RW / 2);
  localparam int unsigned DiffW = TsW;
  localparam int unsigned KW = 29;  // Q9.20
  localparam int unsigned DW = 24;  // Q0.24
  localparam int unsigned HeadW = 18;  // half millivolts

  // Stages in which results are registered, counted from the request
  localparam int unsigned StFirst = 1;
  localparam int unsigned StSide = 12;
  localparam int unsigned StRecip = 9;
  localparam int unsigned StTicks = CbsEarlyLatency - 1;
  localparam int unsigned StTerms = 9;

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
  // They trail a refresh of the terms by 14 clocks, and a request in that gap
  // takes them together with the inverse slopes they were made from, so that
  // its phases still take part in the window.
  logic                 fine_valid;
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
      .inv_m1_o    (fine_inv_m1),
      .inv_m2_o    (fine_inv_m2),
      .n_o         (fine_n),
      .m1_o        (fine_m1),
      .m2_o        (fine_m2),
      .m2_neg_o    (fine_m2_neg),
      .k_o         (fine_k),
      .duty_o      (fine_duty)
  );

  assign fine = fine_valid && terms_i.valid && (fine_n == req_i.n_active);

  // A refresh of the terms for a new input voltage leaves the background
  // values behind for a few clocks, often right at a trip. The phases still
  // take part then, at the accuracy of the slope terms, as long as the terms
  // were made for the request's phase count.
  logic counted;

  assign counted = fine_valid && terms_i.valid && (fine_n == req_i.n_active);

  // STAGE 1: STATE AND SLOPES
  logic signed [DiffW-1:0] tau_diff;
  logic        [ TauW-1:0] tau;
  logic signed [HeadW-1:0] headroom;
  logic signed [HeadW-1:0] headroom_min;

  assign tau_diff = $signed(req_i.takeover - req_i.ts);
  assign tau = (tau_diff < 0) ? '0 : (tau_diff > DiffW'(2 ** TauW - 1)) ? '1 : TauW'(tau_diff);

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

  // Carrier positions in the clock of the request
  period_t     [NumPhases-1:0] position;
  phase_mask_t                 take;
  period_t                     period;
  logic        [  InvTW-1:0]   inv_period;
  /* verilator lint_off UNUSEDSIGNAL */
  logic                        inv_period_ok;
  /* verilator lint_on UNUSEDSIGNAL */

  ag_cbs_solver_carrier u_carrier (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .cstart_i    (cstart_i),
      .active_i    (active_i),
      .period_i    (period_i),
      .position_o  (position),
      .take_o      (take),
      .period_o    (period),
      .inv_period_o(inv_period),
      .inv_ok_o    (inv_period_ok)
  );

  // A high side reaches the gates 1 + dead_lh ticks after its carrier start
  // (a dead_lh of 0 acts as 1), so each position is taken from that instant
  // on, modulo T. Only phases that take part are read, and those are below T.
  period_t lead;
  period_t [NumPhases-1:0] position_lead;

  assign lead = period_t'(dead_lh_i == '0 ? 2 : 32'(dead_lh_i) + 1);

  always_comb begin
    for (int p = 0; p < NumPhases; p++) begin
      position_lead[p] = (position[p] >= lead) ? position[p] - lead : position[p] + period - lead;
    end
  end

  logic signed [DeltaW-1:0] delta_q;
  logic signed [DvW-1:0] dv_q;
  logic [TauW-1:0] tau_q;
  logic follow_q;  // the phases run on their carriers until the takeover
  logic signed [SW-1:0] slope_q;
  logic [MW-1:0] m1_q;
  logic [MW-1:0] m2_q;
  phase_cnt_t n_q;
  duty_t duty_q;
  logic [CGainW-1:0] c_gain_q;
  logic [EsrParts-1:0][1:0][GainHalfW+EsrPartW-1:0] ce_parts_q;  // c_gain halves, esr_gain fifths
  logic [PartW-1:0] k_one_q;
  logic [MinTimeW-1:0] min_on_q;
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
  logic [DW-1:0] duty_wide_q;
  period_t [NumPhases-1:0] position_q;
  isum_val_t [NumPhases-1:0] deviation_q;
  phase_mask_t take_q;
  period_t period_q;
  logic [InvTW-1:0] inv_period_q;
  ts_t origin_q;
  ts_t now_q;
  ival_t i_max_q;
  ival_t i_min_q;
  isum_val_t i_load_q;

  always_ff @(posedge clk_i) begin
    inv_m1_q <= fine ? fine_inv_m1 : terms_i.inv_m1;
    inv_m2_q <= fine ? fine_inv_m2 : terms_i.inv_m2;
    fine_q <= fine;
    k_fine_q <= fine_k;
    duty_fine_q <= fine_duty;
    duty_wide_q <= fine ? fine_duty : {terms_i.duty_ff, {(DW - DutyW) {1'b0}}};
    delta_q <= DeltaW'(req_i.i_load) - DeltaW'(req_i.isum);
    dv_q <= $signed({1'b0, req_i.vref}) - $signed({1'b0, req_i.code});
    tau_q <= tau;
    follow_q <= (req_i.seg == CbsSegFree) || (req_i.seg == CbsSegHold);
    slope_q <= slope;
    m1_q <= m1;
    m2_q <= m2;
    n_q <= req_i.n_active;
    duty_q <= terms_i.duty_ff;
    c_gain_q <= terms_i.c_gain;
    for (int part = 0; part < EsrParts; part++) begin
      for (int half = 0; half < 2; half++) begin
        ce_parts_q[part][half] <=
            (GainHalfW + EsrPartW)'(terms_i.c_gain[half*GainHalfW+:GainHalfW]) *
            (GainHalfW + EsrPartW)'(terms_i.esr_gain[part*EsrPartW+:EsrPartW]);
      end
    end
    k_one_q <= PartW'(terms_i.duty_ff) * PartW'(terms_i.slope_up);
    min_on_q <= min_on_i;
    headroom_low_q <= headroom < headroom_min;
    no_solution_q  <= !terms_i.valid || (req_i.n_active == '0) || (terms_i.slope_up == '0) ||
        (terms_i.slope_down == '0);
    second_half_q <= req_i.second_half;
    takeover_q <= req_i.takeover;
    t_on_max_q <= cfg_i.t_on_max;
    t_off_max_q <= cfg_i.t_off_max;
    t_hold_max_q <= cfg_i.t_hold_max;
    position_q <= position_lead;
    deviation_q <= deviation_i;
    take_q <= counted ? take : '0;
    period_q <= period;
    inv_period_q <= inv_period;
    origin_q <= req_i.origin;
    now_q <= now_i;
    i_max_q <= cfg_i.i_max;
    i_min_q <= cfg_i.i_min;
    i_load_q <= req_i.i_load;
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

  // RECIPROCALS OF THE SLOPES, READY IN STAGE 9
  logic [ RecipW-1:0] recip_m1_raw;
  logic [ RecipW-1:0] recip_m2_raw;
  logic [MShiftW-1:0] shift_m1_raw;
  logic [MShiftW-1:0] shift_m2_raw;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [        1:0] recip_valid;
  logic [        1:0] recip_zero;
  /* verilator lint_on UNUSEDSIGNAL */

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

  logic [ RecipW-1:0] recip_m1;
  logic [ RecipW-1:0] recip_m2;
  logic [MShiftW-1:0] shift_m1;
  logic [MShiftW-1:0] shift_m2;

  ag_cbs_solver_delay #(
      .Width(2 * RecipW + 2 * MShiftW),
      .Depth(StSide - StRecip)
  ) u_delay_recip (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i({recip_m1_raw, recip_m2_raw, shift_m1_raw, shift_m2_raw}),
      .data_o({recip_m1, recip_m2, shift_m1, shift_m2})
  );

  // STAGES 2 TO 11: STATE, PROJECTION AND RADICANDS
  x_t                     delta_p;
  x_t                     delta_p_early;
  q_t                     charge_p;
  logic        [  RW-9:0] delta_sq;
  logic signed [    RW:0] rad_high;
  logic signed [    RW:0] rad_low;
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
      .delta_p_c_o(delta_p_early),
      .delta_p_o  (delta_p),
      .charge_p_o (charge_p),
      .delta_sq_o (delta_sq),
      .rad_high_o (rad_high),
      .rad_low_o  (rad_low),
      .off_zero_o (off_zero),
      .off_min_o  (off_min),
      .fine_o     (fine_h)
  );

  // STAGES 2 TO 9: CARRIER PHASES AND PHASE OFFSETS
  logic signed [NumPhases-1:0][CurW-1:0] offset;
  logic signed [CurW-1:0] o_max;
  logic signed [CurW-1:0] o_min;
  logic signed [CurW-1:0] o_mean;
  logic signed [CurW-1:0] carried;
  logic [NumPhases-1:0][CycW-1:0] phase_takeover;
  phase_mask_t take_f;
  logic [MtW-1:0] m1t_f;
  logic [MtW-1:0] m2t_f;
  logic [MtW-1:0] rise_rate_f;
  logic [MtW-1:0] fall_rate_f;
  logic [CycW-1:0] duty_f;
  logic [CycW:0] duty_rest_f;
  logic [CycW-1:0] duty_prod_f;
  period_t period_f;

  ag_cbs_solver_offsets u_offsets (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .position_i  (position_q),
      .take_i      (take_q),
      .period_i    (period_q),
      .inv_period_i(inv_period_q),
      .origin_i    (origin_q),
      .takeover_i  (takeover_q),
      .now_i       (now_q),
      .m1_i        (m1_q),
      .m2_i        (m2_q),
      .duty_i      (duty_wide_q),
      .n_i         (n_q),
      .tau_i       (tau_q),
      .follow_i    (follow_q),
      .deviation_i (deviation_q),
      .offset_o    (offset),
      .o_max_o     (o_max),
      .o_min_o     (o_min),
      .o_mean_o    (o_mean),
      .carried_o   (carried),
      .phase_o     (phase_takeover),
      .take_o      (take_f),
      .m1t_o       (m1t_f),
      .m2t_o       (m2t_f),
      .rise_rate_o (rise_rate_f),
      .fall_rate_o (fall_rate_f),
      .duty_o      (duty_f),
      .duty_rest_o (duty_rest_f),
      .duty_prod_o (duty_prod_f),
      .period_o    (period_f)
  );

  phase_cnt_t n_f;
  ival_t i_max_f;
  ival_t i_min_f;
  isum_val_t i_load_f;

  ag_cbs_solver_delay #(
      .Width(PhaseCntW + 2 * IValW + ISumW),
      .Depth(StTerms - StFirst - 1)
  ) u_delay_window (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i({n_q, i_max_q, i_min_q, i_load_q}),
      .data_o({n_f, i_max_f, i_min_f, i_load_f})
  );

  // STAGES 10 TO 22: RAMP MARGINS, LIMIT TEST AND THE HOLD LEVEL
  // The window takes the side and its radicand straight from the stage 11
  // registers of the state, one clock ahead of the side registers below.
  logic limited_m;
  logic [CycW-1:0] ramp_fraction;
  logic [CycW-1:0] start_fraction;
  logic signed [CurW+3:0] ripple_start;
  logic signed [CurW+3:0] ripple_takeover;
  logic signed [CurW+3:0] hold_level;
  logic signed [TqW-1:0] first_limited;
  /* verilator lint_off UNUSEDSIGNAL */
  logic lowered;
  /* verilator lint_on UNUSEDSIGNAL */
  logic side_high;
  logic signed [RW:0] rad_side;
  logic rad_negative;
  logic high_i_q;

  ag_cbs_solver_window u_window (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .inv_m1_i     (inv_m1_q),
      .inv_m2_i     (inv_m2_q),
      .inv_period_i (inv_period_q),
      .delta_p_i    (delta_p_early),
      .n_i          (n_f),
      .i_max_i      (i_max_f),
      .i_min_i      (i_min_f),
      .i_load_i     (i_load_f),
      .offset_i     (offset),
      .o_max_i      (o_max),
      .o_min_i      (o_min),
      .o_mean_i     (o_mean),
      .carried_i    (carried),
      .phase_i      (phase_takeover),
      .take_i       (take_f),
      .m1t_i        (m1t_f),
      .m2t_i        (m2t_f),
      .duty_i       (duty_f),
      .duty_rest_i  (duty_rest_f),
      .duty_prod_i  (duty_prod_f),
      .period_i     (period_f),
      .high_i       (side_high),
      .rad_i        (rad_negative ? RW'(0) : RW'(rad_side)),
      .limited_o    (limited_m),
      .ramp_fraction_o (ramp_fraction),
      .start_fraction_o(start_fraction),
      .ripple_start_i  (ripple_start),
      .ripple_takeover_i(ripple_takeover),
      .hold_level_o (hold_level),
      .first_o      (first_limited),
      .lowered_o    (lowered)
  );

  // STAGES 10 TO 22: SUMMED RIPPLE WHERE A HOLD STARTS
  ag_cbs_solver_average u_average (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .rise_rate_i      (rise_rate_f),
      .fall_rate_i      (fall_rate_f),
      .phase_i          (phase_takeover),
      .take_i           (take_f),
      .duty_i           (duty_f),
      .duty_prod_i      (duty_prod_f),
      .ramp_fraction_i  (ramp_fraction),
      .start_fraction_i (start_fraction),
      .ripple_start_o   (ripple_start),
      .ripple_takeover_o(ripple_takeover)
  );

  // STAGE 12: SIDE OF THE SWITCHING CURVE
  // With delta_p >= 0 the state is on the high-side-first side when
  // D (delta_p^2 + 2 m1 Q') >= 0, otherwise when (1 - D) (delta_p^2 - 2 m2 Q') <= 0.
  // From here on the first interval is "first" and the other "second", with
  // x = delta_p and q = Q' for high first and both negated for low first.
  assign side_high    = (delta_p >= 0) ? (rad_high >= 0) : (rad_low <= 0);
  assign rad_side     = side_high ? rad_high : rad_low;
  assign rad_negative = rad_side < 0;

  // The side, the radicand and the hold's charge terms are those of the
  // sampled sum. The first interval and the minimum on-time rule start from
  // the sum at the takeover, which carries the ripple of the phases that ran
  // on their carriers.
  logic signed [CurW-1:0] carried_k;

  ag_cbs_solver_delay #(
      .Width(CurW),
      .Depth(StSide - 1 - StTerms)
  ) u_delay_carried (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(carried),
      .data_o(carried_k)
  );

  localparam x_t XMax = {1'b0, {(XW - 1) {1'b1}}};
  localparam z_t ZMax = {1'b0, {(ZW - 1) {1'b1}}};

  logic signed [ZW:0] carried_z;
  logic signed [ZW:0] taken_high;  // delta' at the takeover
  logic signed [ZW:0] taken_low;
  logic signed [ZW:0] off_zero_taken;
  logic signed [ZW:0] off_min_taken;

  function automatic x_t x_sat(logic signed [ZW:0] value);
    return (value > (ZW + 1)'(XMax)) ? XMax : (value < -(ZW + 1)'(XMax)) ? -XMax : x_t'(value);
  endfunction

  function automatic z_t z_sat(logic signed [ZW:0] value);
    return (value > (ZW + 1)'(ZMax)) ? ZMax : (value < -(ZW + 1)'(ZMax)) ? -ZMax : z_t'(value);
  endfunction

  assign carried_z      = carried_k >>> 2;
  assign taken_high     = (ZW + 1)'(delta_p) - carried_z;
  assign taken_low      = carried_z - (ZW + 1)'(delta_p);
  assign off_zero_taken = (ZW + 1)'(off_zero) + carried_z;
  assign off_min_taken  = (ZW + 1)'(off_min) + carried_z;

  x_t              x_i_q;
  q_t              q_i_q;
  logic [  RW-9:0] xsq_i_q;  // Q30.2
  logic            rad_negative_i_q;
  z_t              off_zero_i_q;
  z_t              off_min_i_q;
  logic            fine_i_q;

  always_ff @(posedge clk_i) begin
    fine_i_q         <= fine_h;
    high_i_q         <= side_high;
    x_i_q            <= x_sat(side_high ? taken_high : taken_low);
    q_i_q            <= side_high ? charge_p : (charge_p == QMin) ? QMax : -charge_p;
    xsq_i_q          <= delta_sq;
    rad_negative_i_q <= rad_negative;
    off_zero_i_q     <= z_sat(off_zero_taken);
    off_min_i_q      <= z_sat(off_min_taken);
  end

  // SQUARE ROOT, READY IN STAGE 17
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

  // PLANT INVERSE SLOPES FOR STAGE 13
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

  // STAGES 13 TO 23: UNLIMITED INSTANTS
  logic [InvSlopeW-1:0] inv_first;
  logic [InvSlopeW-1:0] inv_second;
  logic signed [TqW-1:0] first_free;
  logic signed [TqW-1:0] second_free;
  logic signed [TqW-1:0] off_zero_s;
  logic signed [TqW-1:0] off_min_s;

  ag_cbs_solver_instants u_instants (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .high_i      (high_i_q),
      .x_i         (x_i_q),
      .off_zero_i  (off_zero_i_q),
      .off_min_i   (off_min_i_q),
      .fine_i      (fine_i_q),
      .inv_m1_i    (inv_m1_i),
      .inv_m2_i    (inv_m2_i),
      .recip_m1_i  (recip_m1),
      .shift_m1_i  (shift_m1),
      .recip_m2_i  (recip_m2),
      .shift_m2_i  (shift_m2),
      .root_i      (root),
      .root_shift_i(root_shift),
      .root_zero_i (root_zero),
      .inv_first_o (inv_first),
      .inv_second_o(inv_second),
      .first_o     (first_free),
      .second_o    (second_free),
      .off_zero_o  (off_zero_s),
      .off_min_o   (off_min_s)
  );

  // STAGES 13 TO 37: HOLD AND LAST RAMP OF THE LIMITED SOLUTION
  logic signed [TqW-1:0] first_lim;
  logic signed [TqW-1:0] hold_lim;
  logic signed [TqW-1:0] second_lim;

  ag_cbs_solver_hold u_hold (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .q_i         (q_i_q),
      .xsq_i       (xsq_i_q),
      .inv_first_i (inv_first),
      .inv_second_i(inv_second),
      .valid_i     (valid_q[StTicks]),
      .hold_level_i(hold_level),
      .first_i     (first_limited),
      .first_o     (first_lim),
      .hold_o      (hold_lim),
      .second_o    (second_lim)
  );

  // STAGES 24 TO 39 AND 47: EARLY RESULT, LIMITS AND RESULT
  logic signed [TqW-1:0] end_extra;
  logic [CycW-1:0] one_end_pos;
  logic [CycW-1:0] one_held_pos;
  logic one_held;
  logic one_single;
  logic one_high;
  logic [CycW-1:0] one_duty;
  logic [CycW:0] one_duty_rest;
  period_t one_period;
  logic high_sol;
  logic limited_sol;
  logic signed [TqW-1:0] on_sol;
  logic signed [TqW-1:0] hold_sol;
  logic signed [TqW-1:0] off_sol;
  logic signed [TqW-1:0] on_change;
  logic signed [TqW-1:0] off_change;

  ag_cbs_solver_result u_result (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .second_half_i (second_half_q),
      .min_on_i      (min_on_q),
      .no_solution_i (no_solution_q),
      .headroom_low_i(headroom_low_q),
      .duty_i        (duty_q),
      .takeover_i    (takeover_q),
      .t_on_max_i    (t_on_max_q),
      .t_off_max_i   (t_off_max_q),
      .t_hold_max_i  (t_hold_max_q),
      .high_i        (high_i_q),
      .rad_negative_i(rad_negative_i_q),
      .limited_i     (limited_m),
      .valid_early_i (valid_q[StTicks]),
      .first_free_i  (first_free),
      .second_free_i (second_free),
      .off_zero_i    (off_zero_s),
      .off_min_i     (off_min_s),
      .first_window_i(first_limited),
      .first_lim_i   (first_lim),
      .hold_lim_i    (hold_lim),
      .second_lim_i  (second_lim),
      .on_sol_o      (on_sol),
      .hold_sol_o    (hold_sol),
      .off_sol_o     (off_sol),
      .high_sol_o    (high_sol),
      .limited_sol_o (limited_sol),
      .valid_last_i  (valid_q[CbsLatency-1]),
      .on_change_i   (on_change),
      .off_change_i  (off_change),
      .extra_i       (end_extra),
      .early_o       (early_o),
      .sol_o         (sol_o)
  );

  // STAGES 40 TO 46: END CONDITION
  ag_cbs_solver_end u_end (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .inv_period_i(inv_period_q),
      .n_i         (n_q),
      .m1_i        (m1_q),
      .m2_i        (m2_q),
      .inv_m1_i    (inv_m1_q),
      .inv_m2_i    (inv_m2_q),
      .phase_i     (phase_takeover),
      .take_i      (take_f),
      .duty_i      (duty_f),
      .duty_rest_i (duty_rest_f),
      .period_i    (period_f),
      .t_on_i      (on_sol),
      .t_hold_i    (hold_sol),
      .t_off_i     (off_sol),
      .high_i      (high_sol),
      .limited_i   (limited_sol),
      .on_change_o (on_change),
      .off_change_o(off_change),
      .end_pos_o   (one_end_pos),
      .held_pos_o  (one_held_pos),
      .held_o      (one_held),
      .single_o    (one_single),
      .high_o      (one_high),
      .duty_o      (one_duty),
      .duty_rest_o (one_duty_rest),
      .period_o    (one_period)
  );

  // STAGES 43 TO 46: TICKS A ONE-PHASE END CROSSES
  ag_cbs_solver_crossing u_crossing (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .end_pos_i  (one_end_pos),
      .held_pos_i (one_held_pos),
      .held_i     (one_held),
      .single_i   (one_single),
      .high_i     (one_high),
      .duty_i     (one_duty),
      .duty_rest_i(one_duty_rest),
      .period_i   (one_period),
      .extra_o    (end_extra)
  );

  // ASSERTIONS
  // The latency check starts from the first valid register rather than from
  // req_i, because simulators differ in when they sample a port against a
  // register in a multi-clock property.
  `AG_ASSERT(Latency_A, valid_q[StFirst] |-> ##(CbsLatency-StFirst) sol_o.valid)
  `AG_ASSERT_KNOWN(ValidKnown_A, sol_o.valid)
  `AG_ASSERT(EarlyLatency_A, valid_q[StFirst] |-> ##(CbsEarlyLatency-StFirst) early_o.valid)
  `AG_ASSERT(EarlyFollowed_A, early_o.valid |-> ##(CbsLatency-CbsEarlyLatency) sol_o.valid)
  `AG_ASSERT(EarlyKnown_A, early_o.valid |-> !$isunknown(early_o))
  `AG_ASSERT(ResultKnown_A, sol_o.valid |-> !$isunknown(sol_o))
  `AG_ASSERT(RecipAligned_A, valid_q[StRecip] |-> &recip_valid)

endmodule
