// Current the override has added to the event, in ticks of the side that removes it.
module ag_cbs_seq_excess
  import ag_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input plant_terms_t terms_i,
    input phase_cnt_t n_active_i,
    input logic clear_i,  // count from zero again
    input logic rebase_i,  // drop the distance counts of earlier beats, load_i changes here
    input logic dir_up_i,  // direction of the open event
    input override_state_t override_state_i,
    input logic sample_i,  // usable detector beat
    input isum_val_t isum_i,  // its summed current
    input ts_t age_i,  // clocks since its strobe
    input excess_pick_e pick_i,  // load the surplus is taken against
    input isum_val_t mean_i,  // observed load mean before this beat
    input isum_val_t base_i,
    input isum_val_t ref_i,
    input isum_val_t land_mean_i,
    input isum_val_t pre_mean_i,
    input isum_val_t fit_step_i,  // fit's step from base_i
    output tick_t ticks_o,  // low-side ticks after a step up, high-side after a release
    output logic fresh_o,  // ticks_o has taken a new beat
    output tick_t added_ticks_o  // the added count alone, in the same ticks
);

  `include "ag_assert.svh"

  // CONSTANTS
  localparam int unsigned InvMFracW = 20;
  localparam int unsigned InvPartW = 16;  // top bits of the inverse slopes
  localparam int unsigned PartW = SlopeW + InvPartW;
  localparam int unsigned ScaledW = PartW + PhaseCntW;
  localparam int unsigned RatioFracW = 12;
  localparam int unsigned RatioW = 8 + RatioFracW;  // unsigned slope ratio, Q8.12
  localparam int unsigned RatioShift = SlopeFracW + InvMFracW - (InvMW - InvPartW) - RatioFracW;
  localparam int unsigned ExcessW = TickW + 2 + RatioFracW;  // signed ticks, Q(TickW+1).12
  localparam int unsigned WholeW = ExcessW - RatioFracW;
  localparam int unsigned OverW = ISumW + 1;
  localparam int unsigned OverProdW = OverW + InvPartW + 1;
  localparam int unsigned InvHalfW = InvPartW / 2;
  localparam int unsigned HalfProdW = OverW + InvHalfW + 1;
  localparam int unsigned AgeW = 8;
  localparam int unsigned DriftW = ExcessW + AgeW;

  // The removal time is registered two clocks after the counts it is made
  // from, and the load it sets takes the DPWM two clocks after that, so the
  // running interval is counted four clocks ahead.
  localparam int unsigned LeadShift = 2;

  typedef logic [RatioW-1:0] ratio_t;
  typedef logic signed [ExcessW-1:0] excess_t;
  typedef logic signed [OverW-1:0] over_t;
  typedef logic [AgeW-1:0] short_age_t;
  typedef logic [InvPartW-1:0] inv_part_t;

  localparam excess_t ExcessMax = {1'b0, {(ExcessW - 1) {1'b1}}};
  localparam excess_t ExcessMin = {1'b1, {(ExcessW - 1) {1'b0}}};
  localparam excess_t OneTick = excess_t'(1) <<< RatioFracW;
  localparam short_age_t AgeMax = short_age_t'(240);
  localparam short_age_t AgeLead = short_age_t'(3);  // beat to the count it sets

  function automatic ratio_t ratio_sat(input logic [ScaledW-1:0] scaled);
    logic [ScaledW-1:0] shifted;
    shifted = scaled >> RatioShift;
    if (shifted[ScaledW-1:RatioW] != '0) begin
      return '1;
    end
    return shifted[RatioW-1:0];
  endfunction

  function automatic excess_t excess_sat(input logic signed [DriftW-1:0] value);
    if (value > DriftW'(ExcessMax)) return ExcessMax;
    if (value < DriftW'(ExcessMin)) return ExcessMin;
    return excess_t'(value);
  endfunction

  // SLOPE RATIOS
  // m1 / m2 is N slope_up times 1 / m2, and m2 / m1 likewise. The terms stay
  // put through an event, so the products take six registered stages. Each
  // product is split in two and added a clock later to keep it off the clock's
  // limit.
  slope_t                   slope_up_q;
  slope_t                   slope_down_q;
  inv_part_t                inv_m1_q;
  inv_part_t                inv_m2_q;
  phase_cnt_t               n_active_q;
  logic       [  PartW-1:0] up_inv_low_q;
  logic       [  PartW-1:0] up_inv_high_q;
  logic       [  PartW-1:0] down_inv_low_q;
  logic       [  PartW-1:0] down_inv_high_q;
  logic       [  PartW-1:0] up_part_q;
  logic       [  PartW-1:0] down_part_q;
  logic       [ScaledW-1:0] up_low_q;
  logic       [ScaledW-1:0] up_high_q;
  logic       [ScaledW-1:0] down_low_q;
  logic       [ScaledW-1:0] down_high_q;
  logic       [ScaledW-1:0] up_scaled_q;
  logic       [ScaledW-1:0] down_scaled_q;
  ratio_t                   ratio_up_q;
  ratio_t                   ratio_down_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slope_up_q      <= '0;
      slope_down_q    <= '0;
      inv_m1_q        <= '0;
      inv_m2_q        <= '0;
      n_active_q      <= '0;
      up_inv_low_q    <= '0;
      up_inv_high_q   <= '0;
      down_inv_low_q  <= '0;
      down_inv_high_q <= '0;
      up_part_q       <= '0;
      down_part_q     <= '0;
      up_low_q        <= '0;
      up_high_q       <= '0;
      down_low_q      <= '0;
      down_high_q     <= '0;
      up_scaled_q     <= '0;
      down_scaled_q   <= '0;
      ratio_up_q      <= '0;
      ratio_down_q    <= '0;
    end else begin
      slope_up_q      <= terms_i.slope_up;
      slope_down_q    <= terms_i.slope_down;
      inv_m1_q        <= terms_i.inv_m1[InvMW-1-:InvPartW];
      inv_m2_q        <= terms_i.inv_m2[InvMW-1-:InvPartW];
      n_active_q      <= n_active_i;
      up_inv_low_q    <= PartW'(slope_up_q) * PartW'(inv_m2_q[InvPartW/2-1:0]);
      up_inv_high_q   <= PartW'(slope_up_q) * PartW'(inv_m2_q[InvPartW-1:InvPartW/2]);
      down_inv_low_q  <= PartW'(slope_down_q) * PartW'(inv_m1_q[InvPartW/2-1:0]);
      down_inv_high_q <= PartW'(slope_down_q) * PartW'(inv_m1_q[InvPartW-1:InvPartW/2]);
      up_part_q       <= up_inv_low_q + (up_inv_high_q << (InvPartW / 2));
      down_part_q     <= down_inv_low_q + (down_inv_high_q << (InvPartW / 2));
      up_low_q        <= ScaledW'(up_part_q) * ScaledW'(n_active_q[1:0]);
      up_high_q       <= ScaledW'(up_part_q) * ScaledW'(n_active_q[PhaseCntW-1:2]);
      down_low_q      <= ScaledW'(down_part_q) * ScaledW'(n_active_q[1:0]);
      down_high_q     <= ScaledW'(down_part_q) * ScaledW'(n_active_q[PhaseCntW-1:2]);
      up_scaled_q     <= up_low_q + (up_high_q << 2);
      down_scaled_q   <= down_low_q + (down_high_q << 2);
      ratio_up_q      <= ratio_sat(up_scaled_q);
      ratio_down_q    <= ratio_sat(down_scaled_q);
    end
  end

  // NET ADDED CURRENT
  // Kept in ticks of the removing side: a step up adds m1 / m2 of them for each
  // high-side clock and takes one back for each low-side clock, a release the
  // other way round. The hold keeps the current constant and counts nothing.
  logic    run_high;
  logic    run_low;
  excess_t step;
  excess_t step_q;
  excess_t added_q;
  excess_t added_d;

  assign run_high = override_state_i.busy && override_state_i.seg == CbsSegHigh;
  assign run_low  = override_state_i.busy && override_state_i.seg == CbsSegLow;

  always_comb begin
    step = '0;
    if (dir_up_i) begin
      if (run_high) step = excess_t'({1'b0, ratio_up_q});
      if (run_low) step = -OneTick;
    end else begin
      if (run_low) step = excess_t'({1'b0, ratio_down_q});
      if (run_high) step = -OneTick;
    end
  end

  // The three nonzero steps are added in parallel and picked afterwards, to
  // keep the direction's wide fan-out off the front of the adders.
  function automatic excess_t stepped(input excess_t count, input logic up, input logic high,
                                      input logic low, input ratio_t ratio_up,
                                      input ratio_t ratio_down);
    excess_t count_up;
    excess_t count_down;
    excess_t count_less;
    count_up   = sat_math#(ExcessW)::add(count, excess_t'({1'b0, ratio_up}));
    count_down = sat_math#(ExcessW)::add(count, excess_t'({1'b0, ratio_down}));
    count_less = sat_math#(ExcessW)::add(count, -OneTick);
    if (up) begin
      if (low) return count_less;
      if (high) return count_up;
    end else begin
      if (high) return count_less;
      if (low) return count_down;
    end
    return count;
  endfunction

  assign added_d = clear_i ? '0 : stepped(added_q, dir_up_i, run_high, run_low, ratio_up_q,
                                          ratio_down_q);

  // RATE SINCE THE STROBE
  // A beat's clocks since its strobe are counted at the present rate, which
  // holds only where the override has run the same side since that strobe.
  // A beat strobed before the last change still sets the distance, but it is
  // not reported fresh, so a running removal is not loaded again from it. A
  // sample taken under a provisional's high side would otherwise read the
  // provisional's current as already gone.
  short_age_t       steady_q;  // clocks the count has kept its present rate
  short_age_t       steady_d;
  short_age_t       age_short;
  logic       [1:0] run_q;
  logic             steady_a_q;
  logic             steady_b_q;
  logic             steady_c_q;

  assign age_short = (age_i > ts_t'(AgeMax)) ? AgeMax : short_age_t'(age_i);
  assign steady_d = ({run_high, run_low} != run_q) ? '0 : steady_q + short_age_t'(steady_q != AgeMax);

  // CURRENT ABOVE THE OBSERVED LOAD
  // After a real step the load has moved as well, and only the current above
  // the observed load is surplus. Each usable beat gives it from its own sum,
  // and the clocks since that sample's strobe are counted at the present rate.
  // The products are registered before they are saturated.
  over_t                        over_mean_a_q;
  over_t                        over_base_a_q;
  over_t                        over_ref_a_q;
  over_t                        over_land_a_q;
  over_t                        over_pre_a_q;
  over_t                        over_max_a_q;
  over_t                        over_min_a_q;
  over_t                        over_fit_a_q;
  excess_pick_e                 pick_a_q;
  over_t                        over_a;
  short_age_t                   age_a_q;
  logic                         beat_a_q;
  logic signed  [HalfProdW-1:0] over_low_b_q;
  logic signed  [HalfProdW-1:0] over_high_b_q;
  logic signed  [OverProdW-1:0] over_b;
  logic signed  [   DriftW-1:0] drift_b_q;
  logic                         beat_b_q;
  excess_t                      over_c_q;
  excess_t                      drift_c_q;
  logic                         beat_c_q;
  excess_t                      above_q;
  excess_t                      above_d;
  inv_part_t                    inv_removing;

  // The sum is taken against every load the count can pick, and the pick
  // joins the registered differences a clock later, ahead of the product.
  // The pick follows the landing's comparisons, and a subtraction after
  // them would not meet the clock. An unsaturated fit lies inside the load's
  // range, so its difference comes out exact from the wrapped three-term sum.
  function automatic over_t surplus(input logic up, input isum_val_t sum, input isum_val_t load);
    return up ? over_t'(sum) - over_t'(load) : over_t'(load) - over_t'(sum);
  endfunction

  function automatic over_t fit_surplus(input logic up, input isum_val_t sum, input isum_val_t base,
                                        input isum_val_t fit_step);
    return up ? over_t'(sum) - over_t'(base) - over_t'(fit_step)
        : over_t'(base) + over_t'(fit_step) - over_t'(sum);
  endfunction

  always_comb begin
    case (pick_a_q)
      ExcessAtBase:     over_a = over_base_a_q;
      ExcessAtRef:      over_a = over_ref_a_q;
      ExcessAtLandMean: over_a = over_land_a_q;
      ExcessAtPre:      over_a = over_pre_a_q;
      ExcessAtMax:      over_a = over_max_a_q;
      ExcessAtMin:      over_a = over_min_a_q;
      ExcessAtFit:      over_a = over_fit_a_q;
      default:          over_a = over_mean_a_q;
    endcase
  end
  assign inv_removing = dir_up_i ? inv_m2_q : inv_m1_q;

  // The product is registered in two halves of the inverse slope and joined
  // ahead of the saturation, to keep the pick and the select of the slope
  // off a full-width multiply.
  assign over_b = (OverProdW'(over_high_b_q) <<< InvHalfW) + OverProdW'(over_low_b_q);

  // A rebase drops the beats still in the pipe, which were taken against the
  // old load. Until the rebasing beat comes through, the added count alone
  // sets the removal.
  always_comb begin
    if (clear_i || rebase_i) begin
      above_d = ExcessMax;
    end else if (beat_c_q) begin
      above_d = sat_math#(ExcessW)::add(over_c_q, drift_c_q);
    end else begin
      above_d = stepped(above_q, dir_up_i, run_high, run_low, ratio_up_q, ratio_down_q);
    end
  end

  // REMOVAL TIME
  // The removal takes the smaller of the two counts, so it never takes away
  // more than the override added nor leaves less than the observed load.
  excess_t                  smaller_q;
  excess_t                  ahead;
  excess_t                  added_ahead;
  logic signed [WholeW-1:0] whole;
  logic signed [WholeW-1:0] added_whole;
  tick_t                    ticks_q;
  tick_t                    added_ticks_q;
  logic        [       2:0] fresh_q;  // a beat's count on its way to ticks_q

  assign ahead = sat_math#(ExcessW)::add(smaller_q, step_q <<< LeadShift);
  assign whole = ahead[ExcessW-1:RatioFracW];
  assign added_ahead = sat_math#(ExcessW)::add(added_q, step_q <<< LeadShift);
  assign added_whole = added_ahead[ExcessW-1:RatioFracW];

  function automatic tick_t ticks_sat(input logic signed [WholeW-1:0] value);
    if (value <= 0) return '0;
    if (value[WholeW-1:TickW] != '0) return '1;
    return value[TickW-1:0];
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q        <= '0;
      added_q       <= '0;
      over_mean_a_q <= '0;
      over_base_a_q <= '0;
      over_ref_a_q  <= '0;
      over_land_a_q <= '0;
      over_pre_a_q  <= '0;
      over_max_a_q  <= '0;
      over_min_a_q  <= '0;
      over_fit_a_q  <= '0;
      pick_a_q      <= ExcessAtMean;
      age_a_q       <= '0;
      beat_a_q      <= 1'b0;
      over_low_b_q  <= '0;
      over_high_b_q <= '0;
      drift_b_q     <= '0;
      beat_b_q      <= 1'b0;
      over_c_q      <= '0;
      drift_c_q     <= '0;
      beat_c_q      <= 1'b0;
      above_q       <= ExcessMax;
      smaller_q     <= '0;
      ticks_q       <= '0;
      added_ticks_q <= '0;
      fresh_q       <= '0;
      run_q         <= '0;
      steady_q      <= '0;
      steady_a_q    <= 1'b0;
      steady_b_q    <= 1'b0;
      steady_c_q    <= 1'b0;
    end else begin
      step_q        <= step;
      added_q       <= added_d;
      over_mean_a_q <= surplus(dir_up_i, isum_i, mean_i);
      over_base_a_q <= surplus(dir_up_i, isum_i, base_i);
      over_ref_a_q  <= surplus(dir_up_i, isum_i, ref_i);
      over_land_a_q <= surplus(dir_up_i, isum_i, land_mean_i);
      over_pre_a_q  <= surplus(dir_up_i, isum_i, pre_mean_i);
      over_max_a_q  <= surplus(dir_up_i, isum_i, ISumMax);
      over_min_a_q  <= surplus(dir_up_i, isum_i, ISumMin);
      over_fit_a_q  <= fit_surplus(dir_up_i, isum_i, base_i, fit_step_i);
      pick_a_q      <= pick_i;
      age_a_q       <= age_short + AgeLead;
      beat_a_q      <= sample_i && !clear_i;
      over_low_b_q  <= HalfProdW'(over_a) * $signed({1'b0, inv_removing[InvHalfW-1:0]});
      over_high_b_q <= HalfProdW'(over_a) * $signed({1'b0, inv_removing[InvPartW-1:InvHalfW]});
      drift_b_q     <= DriftW'(step_q) * $signed({1'b0, age_a_q});
      beat_b_q      <= beat_a_q && !clear_i && !rebase_i;
      over_c_q      <= excess_sat(DriftW'(over_b));
      drift_c_q     <= excess_sat(drift_b_q);
      beat_c_q      <= beat_b_q && !clear_i && !rebase_i;
      above_q       <= above_d;
      smaller_q     <= (above_q < added_q) ? above_q : added_q;
      ticks_q       <= clear_i ? '0 : ticks_sat(whole);
      added_ticks_q <= clear_i ? '0 : ticks_sat(added_whole);
      fresh_q       <= (clear_i || rebase_i) ? '0 : {fresh_q[1:0], beat_c_q && steady_c_q};
      run_q         <= {run_high, run_low};
      steady_q      <= steady_d;
      steady_a_q    <= age_short <= steady_q;
      steady_b_q    <= steady_a_q;
      steady_c_q    <= steady_b_q;
    end
  end

  assign ticks_o = ticks_q;
  assign fresh_o = fresh_q[2];
  assign added_ticks_o = added_ticks_q;

  // Fields the removal does not use, and the fraction it truncates
  logic unused_terms;
  assign unused_terms = ^{terms_i.valid, terms_i.inv_vin, terms_i.duty_ff, terms_i.inv_esr,
                          terms_i.c_gain, terms_i.inv_c, terms_i.esr_gain, terms_i.inv_tau,
                          terms_i.inv_m1[InvMW-InvPartW-1:0], terms_i.inv_m2[InvMW-InvPartW-1:0],
                          override_state_i.high, override_state_i.hold,
                          override_state_i.release_edge, override_state_i.first,
                          override_state_i.last, override_state_i.remain,
                          ahead[RatioFracW-1:0], added_ahead[RatioFracW-1:0]};

  // CHECKS
  `AG_ASSERT_NEVER(HighAndLow, run_high && run_low)
  `AG_ASSERT(ClearedAtEvent, clear_i |=> added_q == '0 && ticks_o == '0)
  `AG_ASSERT(RebaseDropsOld, rebase_i |=> above_q == ExcessMax && !beat_c_q)
  `AG_ASSERT(NeverAboveAdded, smaller_q <= $past(added_q))
  `AG_ASSERT_KNOWN(TicksKnown, ticks_o)

endmodule
