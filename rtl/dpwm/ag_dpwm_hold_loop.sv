// Common trim of the override's hold on-time that keeps the summed current at its hold level.
module ag_dpwm_hold_loop
  import ag_pkg::*;
#(
    parameter int unsigned HoldTrimW = 9
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        hold_i,        // the override runs its hold
    input  logic                        after_low_i,   // first cycle of a hold after a low interval
    input  period_t                     period_i,
    input  phase_cnt_t                  phases_i,      // enabled phases
    input  phase_cnt_t                  slots_i,       // interleave slot count
    input  isum_t                       isum_i,
    input  ts_t                         now_i,
    input  slope_t                      slope_up_i,
    input  slope_t                      slope_down_i,
    output logic signed [HoldTrimW-1:0] trim_o         // ticks, 4 fraction bits
);

  `include "ag_assert.svh"

  // WIDTHS
  localparam int unsigned CountW = 7;
  localparam int unsigned AccW = ISumW + CountW;
  localparam int unsigned MantW = 5;  // bits below the leading one
  localparam int unsigned EntryW = 10;  // 1 / (1 + m / 32), Q1.9
  localparam int unsigned EntryFracW = 9;
  localparam int unsigned CountExpW = $clog2(CountW);
  localparam int unsigned SlopeSumW = SlopeW + 1;
  localparam int unsigned GainSumW = SlopeSumW + PhaseCntW;
  localparam int unsigned GainExpW = $clog2(GainSumW);
  localparam int unsigned MeanProdW = AccW + EntryW + 1;
  localparam int unsigned AccHalfW = AccW / 2;
  localparam int unsigned MeanPartW = AccW - AccHalfW + EntryW + 1;
  localparam int unsigned ErrW = ISumW + 1;
  // A trim of u ticks on N phases moves the summed current by
  // u N (slope_up + slope_down) a period. The error in current LSB times
  // 2^(4 + SlopeFracW) / (N slope sum) is therefore the trim in Q.4 ticks that
  // cancels it in one period.
  localparam int unsigned TickShift = OnTimeFracW + SlopeFracW - EntryFracW;
  localparam int unsigned PropShift = 1;  // proportional gain 1/2
  localparam int unsigned IntegShift = 3;  // integral gain 1/8
  localparam int unsigned RateW = ErrW + PhaseCntW;
  localparam int unsigned RateProdW = RateW + EntryW + 1;
  localparam int unsigned RateHalfW = RateW / 2;
  localparam int unsigned GainPartW = RateW - RateHalfW + EntryW + 1;
  localparam int unsigned RateWideW = RateProdW + TickShift;
  localparam int unsigned SlotRecipW = 17;
  localparam int unsigned SpanProdW = PeriodW + SlotRecipW;
  localparam int unsigned SlotMinPhases = 3;

  typedef logic [CountW-1:0] count_t;
  typedef logic signed [AccW-1:0] acc_t;
  typedef logic [EntryW-1:0] entry_t;
  typedef logic signed [MeanProdW-1:0] mean_prod_t;
  typedef logic signed [MeanPartW-1:0] mean_part_t;
  typedef logic signed [ErrW-1:0] err_t;
  typedef logic signed [HoldTrimW-1:0] trim_t;
  typedef logic signed [HoldTrimW:0] trim_sum_t;
  typedef logic [GainSumW-1:0] gain_sum_t;
  typedef logic signed [RateW-1:0] rate_t;
  typedef logic signed [RateProdW-1:0] rate_prod_t;
  typedef logic signed [GainPartW-1:0] gain_part_t;
  typedef logic signed [RateWideW-1:0] rate_wide_t;
  typedef logic [SlotRecipW-1:0] slot_recip_t;

  localparam trim_t TrimMax = trim_t'((1 << (HoldTrimW - 1)) - 1);
  localparam trim_t TrimMin = -TrimMax;

  // 1 / (1 + m / 32) in Q1.9, so a count below 64 is inverted to within the
  // rounding of the entry
  function automatic entry_t recip_entry(input logic [MantW-1:0] mant);
    case (mant)
      5'd0: return 10'd512;
      5'd1: return 10'd496;
      5'd2: return 10'd482;
      5'd3: return 10'd468;
      5'd4: return 10'd455;
      5'd5: return 10'd443;
      5'd6: return 10'd431;
      5'd7: return 10'd420;
      5'd8: return 10'd410;
      5'd9: return 10'd400;
      5'd10: return 10'd390;
      5'd11: return 10'd381;
      5'd12: return 10'd372;
      5'd13: return 10'd364;
      5'd14: return 10'd356;
      5'd15: return 10'd349;
      5'd16: return 10'd341;
      5'd17: return 10'd334;
      5'd18: return 10'd328;
      5'd19: return 10'd321;
      5'd20: return 10'd315;
      5'd21: return 10'd309;
      5'd22: return 10'd303;
      5'd23: return 10'd298;
      5'd24: return 10'd293;
      5'd25: return 10'd287;
      5'd26: return 10'd282;
      5'd27: return 10'd278;
      5'd28: return 10'd273;
      5'd29: return 10'd269;
      5'd30: return 10'd264;
      default: return 10'd260;
    endcase
  endfunction

  function automatic trim_t trim_sat_wide(input rate_wide_t value);
    if (value > rate_wide_t'(TrimMax)) begin
      return TrimMax;
    end else if (value < rate_wide_t'(TrimMin)) begin
      return TrimMin;
    end else begin
      return trim_t'(value);
    end
  endfunction

  // ceil(2^16 / N), exact for floor(P / N) at every period
  function automatic slot_recip_t slot_recip(input phase_cnt_t count);
    case (count)
      phase_cnt_t'(3): return slot_recip_t'(21846);
      phase_cnt_t'(4): return slot_recip_t'(16384);
      phase_cnt_t'(5): return slot_recip_t'(13108);
      phase_cnt_t'(6): return slot_recip_t'(10923);
      phase_cnt_t'(7): return slot_recip_t'(9363);
      default: return slot_recip_t'(8192);
    endcase
  endfunction

  function automatic trim_t trim_sat(input trim_sum_t value);
    if (value > trim_sum_t'(TrimMax)) begin
      return TrimMax;
    end else if (value < trim_sum_t'(TrimMin)) begin
      return TrimMin;
    end else begin
      return trim_t'(value);
    end
  endfunction

  // LOOP GAIN
  // The slope sum moves with Vin and the phase count alone, so its reciprocal
  // is formed in the background: the leading one and the five bits below it,
  // then a table.
  logic       [SlopeSumW-1:0] slope_sum_q;
  phase_cnt_t                 phases_q;
  gain_sum_t                  gain_sum_q;
  logic       [ GainExpW-1:0] gain_exp;
  logic       [    MantW-1:0] gain_mant;
  logic       [ GainExpW-1:0] gain_exp_q;
  entry_t                     gain_entry_q;

  always_comb begin
    gain_exp = '0;
    for (int i = 0; i < GainSumW; i++) begin
      if (gain_sum_q[i]) begin
        gain_exp = GainExpW'(i);
      end
    end
  end

  assign gain_mant = MantW'((gain_sum_q << (GainSumW - 1 - int'(gain_exp))) >> (GainSumW - 1 - MantW));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slope_sum_q  <= '0;
      phases_q     <= '0;
      gain_sum_q   <= '0;
      gain_exp_q   <= '0;
      gain_entry_q <= '0;
    end else begin
      slope_sum_q  <= SlopeSumW'(slope_up_i) + SlopeSumW'(slope_down_i);
      phases_q     <= phases_i;
      gain_sum_q   <= gain_sum_t'(slope_sum_q) * gain_sum_t'(phases_q);
      gain_exp_q   <= gain_exp;
      gain_entry_q <= (gain_sum_q == '0) ? '0 : recip_entry(gain_mant);
    end
  end

  // SLOT WINDOWS
  // With three phases or more, spread evenly over as many slots, the summed
  // ripple repeats every slot, so a window of one slot, floor(P / N), cancels
  // it as well.
  logic                        slot_windows_q;
  slot_recip_t                 slot_recip_q;
  period_t                     period_q;
  period_t                     slot_len_q;
  logic        [SpanProdW-1:0] span_product;

  assign span_product = SpanProdW'(period_q) * SpanProdW'(slot_recip_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_windows_q <= 1'b0;
      slot_recip_q   <= '0;
      period_q       <= '0;
      slot_len_q     <= '0;
    end else begin
      slot_windows_q <= phases_q == slots_i && phases_q >= phase_cnt_t'(SlotMinPhases);
      slot_recip_q   <= slot_recip(phases_q);
      period_q       <= period_i;
      slot_len_q     <= period_t'(span_product >> 16);
    end
  end

  // WINDOWS
  // The first valid sum of the hold is the level the hold keeps. Windows of
  // one period follow it back to back, so every phase's ripple cancels in a
  // window's mean and a difference between the phases does not reach the
  // trim.
  logic    take;
  logic    target_valid_q;
  err_t    target_q;
  period_t clocks_q;
  logic    window_end;
  acc_t    acc_q;
  count_t  count_q;

  assign take = isum_i.beat && isum_i.ok;

  // The window is timed by its own count, not by the beat's timestamp
  logic unused_ts;
  assign unused_ts  = ^isum_i.ts;
  assign window_end = target_valid_q && clocks_q == period_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      target_valid_q <= 1'b0;
      target_q       <= '0;
      clocks_q       <= '0;
      acc_q          <= '0;
      count_q        <= '0;
    end else if (!hold_i) begin
      target_valid_q <= 1'b0;
      target_q       <= '0;
      clocks_q       <= '0;
      acc_q          <= '0;
      count_q        <= '0;
    end else if (!target_valid_q) begin
      if (take) begin
        target_valid_q <= 1'b1;
        target_q       <= err_t'(isum_i.amps);
        clocks_q       <= period_t'(1);
      end
    end else if (window_end) begin
      clocks_q <= period_t'(1);
      acc_q    <= take ? acc_t'(isum_i.amps) : '0;
      count_q  <= take ? count_t'(1) : '0;
    end else begin
      clocks_q <= clocks_q + period_t'(1);
      if (take && count_q != '1) begin
        acc_q   <= acc_q + acc_t'(isum_i.amps);
        count_q <= count_q + count_t'(1);
      end
    end
  end

  // EARLY SLOPE
  // Two windows of one slot each follow the target beat. The change between
  // their means is the summed current's slope, which an on-time a few ticks
  // off gives from the start, so the integral takes most of it at once
  // instead of over several periods. A beat arrives about a dozen clocks
  // after its strobe, and the first beats of a hold still carry the ramp
  // before it, so these windows take only beats strobed in the hold.
  logic    [1:0] early_q;  // the first or second early window runs
  period_t       early_clocks_q;
  acc_t          early_acc_q;
  count_t        early_count_q;
  logic          early_end;
  logic          early_take;
  logic          hold_q;
  ts_t           start_ts_q;
  ts_t           since_start;
  logic          after_low_q;

  assign early_end   = early_q != 2'd0 && early_clocks_q == slot_len_q;
  assign since_start = isum_i.ts - start_ts_q;
  assign early_take  = take && !since_start[TsW-1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q      <= 1'b0;
      start_ts_q  <= '0;
      after_low_q <= 1'b0;
    end else begin
      hold_q <= hold_i;
      if (hold_i && !hold_q) begin
        start_ts_q  <= now_i;
        after_low_q <= after_low_i;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      early_q        <= '0;
      early_clocks_q <= '0;
      early_acc_q    <= '0;
      early_count_q  <= '0;
    end else if (!hold_i) begin
      early_q        <= '0;
      early_clocks_q <= '0;
      early_acc_q    <= '0;
      early_count_q  <= '0;
    end else if (!target_valid_q) begin
      if (take && slot_windows_q && after_low_q) begin
        early_q        <= 2'd1;
        early_clocks_q <= period_t'(1);
      end
    end else if (early_end) begin
      early_q        <= (early_q == 2'd1) ? 2'd2 : 2'd0;
      early_clocks_q <= period_t'(1);
      early_acc_q    <= early_take ? acc_t'(isum_i.amps) : '0;
      early_count_q  <= early_take ? count_t'(1) : '0;
    end else if (early_q != 2'd0) begin
      early_clocks_q <= early_clocks_q + period_t'(1);
      if (early_take && early_count_q != '1) begin
        early_acc_q   <= early_acc_q + acc_t'(isum_i.amps);
        early_count_q <= early_count_q + count_t'(1);
      end
    end
  end

  // WINDOW MEAN
  // A period's window and an early one never close together with three
  // phases or more, because two slots end before the period does. The
  // product by the count's reciprocal is registered in two parts, one for
  // each half of the sum, and added ahead of its shift, because the whole
  // product missed the clock.
  logic                       closed;
  logic                       closed_early;
  logic                       closed_early_q;
  acc_t                       closed_acc;
  count_t                     closed_count;
  logic                       mean_early_q;
  logic                       closed_q;
  acc_t                       closed_sum_q;
  logic       [CountExpW-1:0] count_exp;
  logic       [CountExpW-1:0] count_exp_q;
  entry_t                     count_entry_q;
  logic                       prod_valid_q;
  logic                       prod_early_q;
  mean_part_t                 mean_part_q    [2];
  logic       [CountExpW-1:0] mean_exp_q;
  logic                       mean_valid_q;
  err_t                       mean_q;
  mean_prod_t                 mean_prod;

  assign closed_early = hold_i && early_end && early_count_q != '0 && !window_end;
  assign closed       = (hold_i && window_end && count_q != '0) || closed_early;
  assign closed_acc   = closed_early ? early_acc_q : acc_q;
  assign closed_count = closed_early ? early_count_q : count_q;

  always_comb begin
    count_exp = '0;
    for (int i = 0; i < CountW; i++) begin
      if (closed_count[i]) begin
        count_exp = CountExpW'(i);
      end
    end
  end

  assign mean_prod = mean_prod_t'(mean_part_q[0]) + (mean_prod_t'(mean_part_q[1]) <<< AccHalfW);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      closed_q       <= 1'b0;
      closed_early_q <= 1'b0;
      prod_valid_q   <= 1'b0;
      prod_early_q   <= 1'b0;
      mean_early_q   <= 1'b0;
      closed_sum_q   <= '0;
      count_exp_q    <= '0;
      count_entry_q  <= '0;
      mean_part_q    <= '{default: '0};
      mean_exp_q     <= '0;
      mean_valid_q   <= 1'b0;
      mean_q         <= '0;
    end else begin
      closed_q       <= closed;
      closed_early_q <= closed_early;
      prod_valid_q   <= closed_q && hold_i;
      prod_early_q   <= closed_early_q;
      mean_valid_q   <= prod_valid_q && hold_i;
      mean_early_q   <= prod_early_q;
      if (closed) begin
        closed_sum_q <= closed_acc;
        count_exp_q <= count_exp;
        count_entry_q <= recip_entry(
            MantW'((closed_count << (CountW - 1 - int'(count_exp))) >> (CountW - 1 - MantW))
        );
      end
      if (closed_q) begin
        mean_part_q[0] <= mean_part_t'(signed'({1'b0, closed_sum_q[AccHalfW-1:0]})) *
            mean_part_t'(signed'({1'b0, count_entry_q}));
        mean_part_q[1] <= mean_part_t'(signed'(closed_sum_q[AccW-1:AccHalfW])) *
            mean_part_t'(signed'({1'b0, count_entry_q}));
        mean_exp_q <= count_exp_q;
      end
      if (prod_valid_q) begin
        mean_q <= err_t'(mean_prod >>> (EntryFracW + int'(mean_exp_q)));
      end
    end
  end

  // ERROR
  // N times the change between the early means is the slope over a period.
  logic  err_valid_q;
  err_t  err_q;
  logic  early_seen_q;
  err_t  early_mean_q;
  logic  rate_valid_q;
  rate_t rate_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_q  <= 1'b0;
      err_q        <= '0;
      early_seen_q <= 1'b0;
      early_mean_q <= '0;
      rate_valid_q <= 1'b0;
      rate_q       <= '0;
    end else if (!hold_i) begin
      err_valid_q  <= 1'b0;
      err_q        <= '0;
      early_seen_q <= 1'b0;
      early_mean_q <= '0;
      rate_valid_q <= 1'b0;
      rate_q       <= '0;
    end else begin
      err_valid_q  <= mean_valid_q && !mean_early_q;
      rate_valid_q <= mean_valid_q && mean_early_q && early_seen_q;
      if (mean_valid_q && !mean_early_q) begin
        err_q <= mean_q - target_q;
      end
      if (mean_valid_q && mean_early_q) begin
        early_seen_q <= 1'b1;
        early_mean_q <= mean_q;
        rate_q <= (rate_t'(mean_q) - rate_t'(early_mean_q)) * rate_t'(signed'({1'b0, phases_q}));
      end
    end
  end

  // TRIM
  // A proportional and an integral term, both in ticks, applied at each
  // phase's next carrier start. The window's mean lags the trim by about a
  // period, and these gains keep the loop damped for gain errors from 0.7 to
  // 1.5 at every phase count. The early slope enters the integral once, at
  // three quarters, which keeps it from overshooting when the gain is high.
  // The error and the slope never arrive together, so they share one product
  // by the gain. It is registered in two parts, one for each half of the
  // operand, and summed ahead of its shift, because the whole product missed
  // the clock. The shifter takes the error's product down by the
  // proportional gain, and the integral term is a further shift by two.
  logic                      gain_prod_valid_q;
  logic                      gain_prod_err_q;
  gain_part_t                gain_part_q       [2];
  rate_t                     gain_in;
  rate_prod_t                gain_prod;
  logic       [GainExpW-1:0] gain_prod_shift_q;
  rate_wide_t                step_wide;
  trim_t                     step_ticks;
  trim_t                     step_integ;
  trim_t                     step_quarter;
  logic                      step_valid_q;
  trim_t                     prop_q;
  trim_t                     integ_step_q;
  trim_t                     integ_q;
  trim_t                     integ_next;
  trim_t                     trim_q;

  assign gain_in      = err_valid_q ? rate_t'(err_q) : rate_q;
  assign gain_prod    = rate_prod_t'(gain_part_q[0]) + (rate_prod_t'(gain_part_q[1]) <<< RateHalfW);
  assign step_wide    = (rate_wide_t'(gain_prod) <<< TickShift) >>> int'(gain_prod_shift_q);
  assign step_ticks   = trim_sat_wide(step_wide);
  assign step_integ   = trim_sat_wide(step_wide >>> (IntegShift - PropShift));
  assign step_quarter = step_ticks >>> 2;
  assign integ_next   = trim_sat(trim_sum_t'(integ_q) - trim_sum_t'(integ_step_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gain_prod_valid_q <= 1'b0;
      gain_prod_err_q   <= 1'b0;
      gain_part_q       <= '{default: '0};
      gain_prod_shift_q <= '0;
      step_valid_q      <= 1'b0;
      prop_q            <= '0;
      integ_step_q      <= '0;
      integ_q           <= '0;
      trim_q            <= '0;
    end else if (!hold_i) begin
      gain_prod_valid_q <= 1'b0;
      gain_prod_err_q   <= 1'b0;
      gain_part_q       <= '{default: '0};
      gain_prod_shift_q <= '0;
      step_valid_q      <= 1'b0;
      prop_q            <= '0;
      integ_step_q      <= '0;
      integ_q           <= '0;
      trim_q            <= '0;
    end else begin
      gain_prod_valid_q <= err_valid_q || rate_valid_q;
      step_valid_q      <= gain_prod_valid_q;
      if (err_valid_q || rate_valid_q) begin
        gain_prod_err_q <= err_valid_q;
        gain_part_q[0] <= gain_part_t'(signed'({1'b0, gain_in[RateHalfW-1:0]})) *
            gain_part_t'(signed'({1'b0, gain_entry_q}));
        gain_part_q[1] <= gain_part_t'(signed'(gain_in[RateW-1:RateHalfW])) *
            gain_part_t'(signed'({1'b0, gain_entry_q}));
        gain_prod_shift_q <= err_valid_q ? gain_exp_q + GainExpW'(PropShift) : gain_exp_q;
      end
      if (gain_prod_valid_q && gain_prod_err_q) begin
        prop_q       <= step_ticks;
        integ_step_q <= step_integ;
      end else if (gain_prod_valid_q) begin
        integ_step_q <= step_ticks - step_quarter;
      end
      if (step_valid_q) begin
        integ_q <= integ_next;
        trim_q  <= trim_sat(trim_sum_t'(integ_next) - trim_sum_t'(prop_q));
      end
    end
  end

  assign trim_o = trim_q;

  // CHECKS
  `AG_ASSERT(NoTrimOutsideHold, !hold_i |=> trim_q == '0)
  `AG_ASSERT_NEVER(TrimPastLimit, trim_q > TrimMax || trim_q < TrimMin)
  `AG_COVER(CoverTrimmed, hold_i && trim_q != '0)

endmodule
