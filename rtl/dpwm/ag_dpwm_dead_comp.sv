// Dead time that each phase's current hands to the high side, taken from its on-time.
module ag_dpwm_dead_comp
  import ag_pkg::*;
#(
    parameter int unsigned PartialW = DeadW + 3  // signed ticks
) (
    input logic clk_i,
    input logic rst_ni,
    input logic dt_comp_en_i,
    input logic [DeadW-1:0] dead_hl_i,
    input logic [DeadW-1:0] dead_lh_i,
    input period_t period_i,
    input duty_t duty_ff_i,
    input slope_t slope_up_i,
    input slope_t slope_down_i,
    input phase_mask_t enable_i,
    input ival_t [NumPhases-1:0] iph_avg_i,
    input isample_t [NumPhases-1:0] iph_i,
    input ts_t now_i,
    input phase_mask_t high_i,  // high-side pins
    input logic [NumPhases-1:0][PeriodW:0] carrier_i,
    input logic hold_i,  // the override runs its hold
    input logic hold_next_i,  // a hold follows the running low interval
    input tick_t remain_i,
    output logic [NumPhases-1:0][DeadW:0] comp_o,
    output logic [NumPhases-1:0][PartialW-1:0] partial_o  // for a hold that starts mid-pulse
);

  `include "ag_assert.svh"

  localparam int unsigned OnProductW = DutyW + PeriodW;
  localparam int unsigned RippleW = SlopeW + PeriodW;

  // Reciprocal of the up slope in ticks per current LSB, Q6.11
  localparam int unsigned TableW = 5;
  localparam int unsigned EntryW = 10;  // Q0.9
  localparam int unsigned RecipFracW = 11;
  localparam int unsigned RecipW = 17;
  localparam int unsigned RecipShift = SlopeFracW + RecipFracW - (EntryW - 1);
  localparam int unsigned WideW = EntryW + RecipShift;
  localparam int unsigned ExpW = $clog2(SlopeW);
  localparam int unsigned HalfProdW = IValW - 1 + RecipW;
  localparam int unsigned AmpsProdW = IValW + RecipW;
  localparam int unsigned EdgeW = AmpsProdW + 2;

  // Latest sample moved to its edge
  localparam int unsigned AgeW = PeriodW;
  localparam int unsigned ReachW = TickW + 1;
  localparam int unsigned RatioW = 18;  // Q2.16
  localparam int unsigned RatioFracW = 16;
  localparam int unsigned RatioProdW = SlopeW + RecipW;
  localparam int unsigned RatioShift = SlopeFracW + RecipFracW - RatioFracW;
  localparam int unsigned RecipHalfW = RecipW / 2 + 1;
  localparam int unsigned RatioPartW = SlopeW + RecipHalfW;
  localparam int unsigned DropProdW = AgeW + RatioW;
  localparam int unsigned DropShift = RatioFracW - RecipFracW;
  localparam int unsigned DropW = DropProdW - DropShift;

  typedef logic [RippleW-1:0] ripple_t;
  typedef logic [RecipW-1:0] recip_t;
  typedef logic [EntryW-1:0] entry_t;
  typedef logic [WideW-1:0] wide_t;
  typedef logic [ExpW-1:0] exp_t;
  typedef logic signed [AmpsProdW-1:0] amps_prod_t;
  typedef logic signed [EdgeW-1:0] edge_t;
  typedef logic [AgeW-1:0] age_t;
  typedef logic [ReachW-1:0] reach_t;
  typedef logic [RatioW-1:0] ratio_t;
  typedef logic [DropW-1:0] drop_t;
  typedef logic signed [PartialW-1:0] partial_t;

  localparam ripple_t HalfMax = ripple_t'((1 << (IValW - 1)) - 1);
  localparam recip_t RecipMax = '1;
  localparam edge_t RoundHalf = edge_t'(1 << (RecipFracW - 1));
  localparam age_t AgeMax = '1;
  localparam ratio_t RatioMax = '1;

  // The guard holds a dead time of 0 for one cycle
  function automatic logic [DeadW:0] at_least_one(input logic [DeadW-1:0] ticks);
    return (ticks == '0) ? (DeadW + 1)'(1) : {1'b0, ticks};
  endfunction

  // 1/m on [1, 2) at the middle of each 1/32, Q0.9
  function automatic entry_t recip_entry(input logic [TableW-1:0] index);
    case (index)
      5'd0:    return 10'd504;
      5'd1:    return 10'd489;
      5'd2:    return 10'd475;
      5'd3:    return 10'd462;
      5'd4:    return 10'd449;
      5'd5:    return 10'd437;
      5'd6:    return 10'd426;
      5'd7:    return 10'd415;
      5'd8:    return 10'd405;
      5'd9:    return 10'd395;
      5'd10:   return 10'd386;
      5'd11:   return 10'd377;
      5'd12:   return 10'd368;
      5'd13:   return 10'd360;
      5'd14:   return 10'd352;
      5'd15:   return 10'd345;
      5'd16:   return 10'd338;
      5'd17:   return 10'd331;
      5'd18:   return 10'd324;
      5'd19:   return 10'd318;
      5'd20:   return 10'd312;
      5'd21:   return 10'd306;
      5'd22:   return 10'd301;
      5'd23:   return 10'd295;
      5'd24:   return 10'd290;
      5'd25:   return 10'd285;
      5'd26:   return 10'd280;
      5'd27:   return 10'd275;
      5'd28:   return 10'd271;
      5'd29:   return 10'd266;
      5'd30:   return 10'd262;
      default: return 10'd258;
    endcase
  endfunction

  // Ticks of one dead time that see a negative current
  function automatic logic [DeadW:0] edge_ticks(input edge_t scaled, input logic [DeadW-1:0] dead);
    edge_t           whole;
    logic  [DeadW:0] limit;
    whole = scaled >>> RecipFracW;
    limit = at_least_one(dead);
    if (scaled < 0) begin
      return '0;
    end else if (whole > edge_t'(limit)) begin
      return limit;
    end else begin
      return (DeadW + 1)'(whole);
    end
  endfunction

  // HALF RIPPLE
  // The ripple is the down slope times the off-time, (1 - D) P. The terms move
  // only with Vin, the reference and the period, so registered stages are in
  // time for every carrier start. D is registered before its multiply to keep
  // the load on the plant terms, which the solver's own multiply also reads,
  // to one flop.
  logic    [OnProductW-1:0] on_product;
  duty_t                    duty_q;
  period_t                  period_q;
  period_t                  on_q;
  period_t                  off_q;
  slope_t                   slope_q;
  ripple_t                  ripple;
  ripple_t                  half;
  ival_t                    half_q;

  assign on_product = OnProductW'(duty_q) * OnProductW'(period_i);
  assign ripple     = ripple_t'(slope_q) * ripple_t'(off_q);
  assign half       = ripple >> (SlopeFracW + 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      duty_q   <= '0;
      period_q <= '0;
      on_q     <= '0;
      off_q    <= '0;
      slope_q  <= '0;
      half_q   <= '0;
    end else begin
      duty_q   <= duty_ff_i;
      period_q <= period_i;
      on_q     <= period_t'(on_product >> DutyW);
      off_q    <= period_q - on_q;
      slope_q  <= slope_down_i;
      half_q   <= (half > HalfMax) ? ival_t'(HalfMax) : ival_t'(half);
    end
  end

  // TICKS PER CURRENT LSB
  // A negative current rises through the high side's diode at about the up
  // slope, so 1 / slope_up converts the current below zero into dead-time
  // ticks. The slope is normalized and its reciprocal read from a table.
  slope_t              slope_up_q;
  exp_t                up_exp;
  logic   [TableW-1:0] up_index;
  exp_t                up_exp_q;
  entry_t              up_entry_q;
  logic                up_zero_q;
  wide_t               recip_wide;
  recip_t              recip_q;

  always_comb begin
    up_exp = '0;
    for (int i = 0; i < SlopeW; i++) begin
      if (slope_up_q[i]) begin
        up_exp = exp_t'(i);
      end
    end
  end

  assign up_index = TableW'((slope_up_q << (SlopeW - 1 - int'(up_exp))) >> (SlopeW - 1 - TableW));

  always_comb begin
    if (int'(up_exp_q) <= RecipShift) begin
      recip_wide = wide_t'(up_entry_q) << (RecipShift - int'(up_exp_q));
    end else begin
      recip_wide = wide_t'(up_entry_q) >> (int'(up_exp_q) - RecipShift);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slope_up_q <= '0;
      up_exp_q   <= '0;
      up_entry_q <= '0;
      up_zero_q  <= 1'b1;
      recip_q    <= '0;
    end else begin
      slope_up_q <= slope_up_i;
      up_exp_q   <= up_exp;
      up_entry_q <= recip_entry(up_index);
      up_zero_q  <= (slope_up_q == '0);
      recip_q    <= (up_zero_q || recip_wide > wide_t'(RecipMax)) ? RecipMax : recip_t'(recip_wide);
    end
  end

  // HALF RIPPLE IN TICKS
  logic  [HalfProdW-1:0] half_ticks_q;
  edge_t                 valley_base_q;
  edge_t                 peak_base_q;
  edge_t                 sample_peak_base_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      half_ticks_q       <= '0;
      valley_base_q      <= '0;
      peak_base_q        <= '0;
      sample_peak_base_q <= '0;
    end else begin
      half_ticks_q       <= HalfProdW'(half_q) * HalfProdW'(recip_q);
      valley_base_q      <= edge_t'(half_ticks_q) + RoundHalf;
      peak_base_q        <= RoundHalf - edge_t'(half_ticks_q);
      sample_peak_base_q <= RoundHalf - (edge_t'(half_ticks_q) <<< 1);
    end
  end

  // DOWN SLOPE IN UP-SLOPE TICKS
  // One tick on the low side lowers the current by slope_down / slope_up ticks
  // of the high side, Q2.16. The product is registered in two parts, one for
  // each half of the reciprocal, and added ahead of its shift, because the
  // whole product missed the clock.
  logic   [RatioPartW-1:0] ratio_part_q [2];
  logic   [RatioProdW-1:0] ratio_product;
  ratio_t                  ratio_q;

  assign ratio_product = RatioProdW'(ratio_part_q[0]) +
                         (RatioProdW'(ratio_part_q[1]) << RecipHalfW);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ratio_part_q <= '{default: '0};
      ratio_q      <= '0;
    end else begin
      ratio_part_q[0] <= RatioPartW'(slope_q) * RatioPartW'(recip_q[RecipHalfW-1:0]);
      ratio_part_q[1] <= RatioPartW'(slope_q) * RatioPartW'(recip_q[RecipW-1:RecipHalfW]);
      ratio_q <= ((ratio_product >> RatioShift) > RatioProdW'(RatioMax)) ? RatioMax :
                 ratio_t'(ratio_product >> RatioShift);
    end
  end

  // LATEST SAMPLE PER PHASE
  // A beat arrives about a dozen clocks after its strobe, so the age starts
  // from the strobe time and counts on. The fall count gives the clocks since
  // the high side was last on.
  ival_t [NumPhases-1:0] sample_q;
  age_t  [NumPhases-1:0] age_q;
  age_t  [NumPhases-1:0] fall_q;
  logic  [NumPhases-1:0] known_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sample_q <= '0;
      age_q    <= '1;
      fall_q   <= '1;
      known_q  <= '0;
    end else begin
      for (int p = 0; p < NumPhases; p++) begin
        ts_t strobe_age;
        strobe_age = now_i - iph_i[p].ts;
        if (!enable_i[p]) begin
          known_q[p] <= 1'b0;
          age_q[p]   <= '1;
        end else if (iph_i[p].beat && iph_i[p].ok) begin
          sample_q[p] <= iph_i[p].amps;
          known_q[p]  <= 1'b1;
          age_q[p]    <= (strobe_age > ts_t'(AgeMax)) ? AgeMax : age_t'(strobe_age);
        end else if (age_q[p] != AgeMax) begin
          age_q[p] <= age_q[p] + age_t'(1);
        end
        if (high_i[p]) begin
          fall_q[p] <= '0;
        end else if (fall_q[p] != AgeMax) begin
          fall_q[p] <= fall_q[p] + age_t'(1);
        end
      end
    end
  end

  // EDGES PER PHASE
  // With the cycle average the valley lies h below the phase current and the
  // peak h above it. From the latest sample the valley is the sample moved
  // along the up slope from its strobe to the high side's last fall and along
  // the down slope from there to the edge. The edge is the next carrier start,
  // or the start of a hold that comes first after a low interval. Each edge
  // takes the ticks in which its current is still below zero, rounded, up to
  // its whole dead time. The compensation for a hold that starts part-way
  // through a pulse comes one stage later, because it is needed only at the
  // hold's start, which its own edge distance already points to.
  logic       [NumPhases-1:0]          mode_q;
  ival_t      [NumPhases-1:0]          amps_q;
  age_t       [NumPhases-1:0]          span_q;
  age_t       [NumPhases-1:0]          up_q;
  age_t       [NumPhases-1:0]          start_q;
  logic       [NumPhases-1:0]          mode_2q;
  amps_prod_t [NumPhases-1:0]          amps_ticks_q;
  drop_t      [NumPhases-1:0]          drop_q;
  age_t       [NumPhases-1:0]          up_2q;
  age_t       [NumPhases-1:0]          start_2q;
  edge_t      [NumPhases-1:0]          valley_q;
  edge_t      [NumPhases-1:0]          peak_q;
  age_t       [NumPhases-1:0]          start_3q;
  logic       [NumPhases-1:0][DeadW:0] comp_q;
  logic       [NumPhases-1:0][DeadW:0] valley_ticks_q;
  edge_t      [NumPhases-1:0]          start_valley_q;
  edge_t      [NumPhases-1:0]          start_peak_q;
  age_t       [NumPhases-1:0]          start_4q;
  partial_t   [NumPhases-1:0]          partial_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mode_q         <= '0;
      amps_q         <= '0;
      span_q         <= '0;
      up_q           <= '0;
      start_q        <= '0;
      mode_2q        <= '0;
      amps_ticks_q   <= '0;
      drop_q         <= '0;
      up_2q          <= '0;
      start_2q       <= '0;
      valley_q       <= '0;
      peak_q         <= '0;
      start_3q       <= '0;
      comp_q         <= '0;
      valley_ticks_q <= '0;
      start_valley_q <= '0;
      start_peak_q   <= '0;
      start_4q       <= '0;
      partial_q      <= '0;
    end else begin
      for (int p = 0; p < NumPhases; p++) begin
        logic             sample_mode;
        reach_t           to_start;
        logic             hold_first;
        age_t             low_part;
        reach_t           span;
        edge_t            valley_base;
        edge_t            peak_base;
        edge_t            start_shift;
        logic   [DeadW:0] valley_ticks;
        logic   [DeadW:0] peak_ticks;
        logic   [DeadW:0] start_valley_ticks;
        logic   [DeadW:0] start_peak_ticks;
        logic   [DeadW:0] lead_ticks;
        reach_t           lead;

        // stage 1: source and edge distance
        sample_mode = (hold_i || hold_next_i) && known_q[p] && age_q[p] != AgeMax;
        to_start    = (reach_t'(carrier_i[p]) < reach_t'(period_i)) ?
                      reach_t'(period_i) - reach_t'(carrier_i[p]) : '0;
        hold_first = hold_next_i && reach_t'(remain_i) < to_start;
        low_part = (age_q[p] < fall_q[p]) ? age_q[p] : fall_q[p];
        span = reach_t'(low_part) + (hold_first ? reach_t'(remain_i) : to_start);
        mode_q[p]       <= sample_mode;
        amps_q[p]       <= sample_mode ? sample_q[p] : iph_avg_i[p];
        span_q[p]       <= !sample_mode ? '0 : (span > reach_t'(AgeMax)) ? AgeMax : age_t'(span);
        up_q[p]         <= sample_mode ? age_q[p] - low_part : '0;
        start_q[p]      <= hold_first ? age_t'(reach_t'(carrier_i[p]) + reach_t'(remain_i)) : '0;

        // stage 2: products
        mode_2q[p]      <= mode_q[p];
        amps_ticks_q[p] <= amps_prod_t'(amps_q[p]) * amps_prod_t'({1'b0, recip_q});
        drop_q[p]       <= drop_t'((DropProdW'(span_q[p]) * DropProdW'(ratio_q)) >> DropShift);
        up_2q[p]        <= up_q[p];
        start_2q[p]     <= start_q[p];

        // stage 3: valley and peak
        valley_base = mode_2q[p] ? RoundHalf : valley_base_q;
        peak_base   = mode_2q[p] ? sample_peak_base_q : peak_base_q;
        valley_q[p] <= valley_base + edge_t'(drop_q[p]) - (edge_t'(up_2q[p]) <<< RecipFracW) -
                       edge_t'(amps_ticks_q[p]);
        peak_q[p]   <= peak_base + edge_t'(drop_q[p]) - (edge_t'(up_2q[p]) <<< RecipFracW) -
                       edge_t'(amps_ticks_q[p]);
        start_3q[p] <= start_2q[p];

        // stage 4: ticks, and the model's valley of a pulse that the hold
        // starts part-way through
        valley_ticks = edge_ticks(valley_q[p], dead_lh_i);
        peak_ticks   = edge_ticks(peak_q[p], dead_hl_i);
        start_shift  = edge_t'(start_3q[p]) <<< RecipFracW;
        comp_q[p]         <= dt_comp_en_i ? valley_ticks + peak_ticks : '0;
        valley_ticks_q[p] <= valley_ticks;
        start_valley_q[p] <= valley_q[p] + start_shift;
        start_peak_q[p]   <= peak_q[p] + start_shift;
        start_4q[p]       <= start_3q[p];

        // stage 5: the part-way pulse
        start_valley_ticks = edge_ticks(start_valley_q[p], dead_lh_i);
        start_peak_ticks = edge_ticks(start_peak_q[p], dead_hl_i);
        lead = reach_t'(start_4q[p]) + reach_t'(start_valley_ticks);
        lead_ticks = (lead < reach_t'(at_least_one(dead_lh_i))) ? (DeadW + 1)'(lead) :
            at_least_one(dead_lh_i);
        partial_q[p]       <= !dt_comp_en_i ? '0 :
                              partial_t'(start_valley_ticks) + partial_t'(start_peak_ticks) +
                              partial_t'(valley_ticks_q[p]) - partial_t'(lead_ticks);
      end
    end
  end

  assign comp_o    = comp_q;
  assign partial_o = partial_q;

  // CHECKS
  `AG_ASSERT_KNOWN(CompKnown, comp_q)
  `AG_ASSERT_NEVER(CompPastBothEdges, comp_q[0] > (DeadW + 1)'(2 * ((1 << DeadW) - 1)))
  `AG_COVER(CoverValleyNegative, comp_q[0] != '0)
  `AG_COVER(CoverValleyPart, comp_q[0] != '0 && comp_q[0] < at_least_one(dead_lh_i))
  `AG_COVER(CoverSampleMode, mode_2q[0])
  `AG_COVER(CoverPartialLonger, partial_q[0][PartialW-1])

endmodule
