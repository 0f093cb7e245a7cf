// Pre-event duty, learned conduction slope, handback preset and the mean of the observed load.
module ag_cbs_seq_load
  import ag_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input duty_t duty_i,
    input logic beat_ok_i,  // detector beat of a valid voltage sample
    input logic sample_ok_i,  // the same with a valid sum
    input isum_val_t i_load_i,
    input logic run_i,
    input logic learn_i,  // steady sample outside any event
    input logic vref_moved_i,  // a settled point holds for one output voltage only
    input phase_cnt_t n_active_i,
    input isum_val_t i_from_i,  // load before the event, next value
    input isum_val_t i_to_i,  // working load of the event, next value
    input duty_t pre_hold_i,  // duty held at the trip, next value
    input logic low_side_i,  // a low-side interval of the override runs
    input logic low_sample_i,  // usable sample strobed inside it
    input logic second_i,
    output logic refresh_o,  // take the working load again from the mean
    output duty_t pre_duty_o,  // mean duty before the compensator took the last eight samples
    output duty_t preset_o,  // held duty moved by the conduction slope from i_from to i_to
    output isum_val_t load_mean_o  // mean observed load of the last eight usable samples
);

  `include "ag_assert.svh"

  // CONSTANTS
  localparam int unsigned DutyLag = 3;  // detector beat after the sense front end's beat
  localparam int unsigned TapsLog2 = 3;
  localparam int unsigned Taps = 1 << TapsLog2;
  localparam int unsigned SumW = ISumW + TapsLog2;

  localparam int unsigned StepW = DutyW + 2;
  localparam int unsigned RecipW = 17;
  localparam int unsigned RecipFracW = 16;
  localparam int unsigned ShareW = ISumW + RecipW + 1;
  localparam int unsigned AmpsW = ISumW + 1;
  localparam int unsigned CondW = 8;  // duty LSB per phase current LSB, Q0.8
  localparam int unsigned CondFracW = 8;
  localparam int unsigned MoveW = CondW + AmpsW + 1;
  localparam int unsigned CandShift = 6;
  localparam int unsigned CountW = 11;

  typedef logic signed [SumW-1:0] sum_t;
  typedef logic [DutyW+TapsLog2-1:0] duty_sum_t;
  typedef logic signed [StepW-1:0] step_t;
  typedef logic [RecipW-1:0] recip_t;
  typedef logic signed [ShareW-1:0] share_t;
  typedef logic signed [AmpsW-1:0] amps_t;
  typedef logic [CondW-1:0] cond_t;
  typedef logic signed [MoveW-1:0] move_t;
  typedef logic [CountW-1:0] count_t;

  // A point settles after about 25 us of steady samples on a load within 1 A a
  // phase
  localparam count_t SettleSamples = count_t'(1024);
  localparam amps_t NearSpan = amps_t'(11);

  // 4 A a phase, about 40 LSB of conduction drop at the largest slope
  localparam amps_t LearnSpan = amps_t'(43);
  // 0.2 mOhm at 12 V is 0.1 LSB per LSB; the bound allows ten times that at 5 V
  localparam cond_t CondMax = cond_t'(160);

  function automatic step_t slope_step(input cond_t slope, input amps_t span);
    move_t product;
    product    = move_t'(signed'({1'b0, slope})) * move_t'(span);
    slope_step = step_t'(product >>> CondFracW);
  endfunction

  duty_t                   pre_duty;

  // PRE-EVENT DUTY
  // The compensator takes a sample in the clock of the sense front end's beat
  // and updates its duty later, so the duty of that clock never contains the
  // sample. The detector's beat comes DutyLag clocks after it. The duty is
  // averaged over eight samples, because the sample noise moves it by several
  // hundred LSB from one update to the next.
  duty_t     [DutyLag-1:0] duty_delay_q;
  duty_t     [   Taps-1:0] duty_taps_q;
  duty_sum_t               duty_sum_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      duty_delay_q <= '0;
      duty_taps_q  <= '0;
      duty_sum_q   <= '0;
    end else begin
      duty_delay_q <= {duty_delay_q[DutyLag-2:0], duty_i};
      if (beat_ok_i) begin
        duty_taps_q <= {duty_taps_q[Taps-2:0], duty_delay_q[DutyLag-1]};
        duty_sum_q  <= duty_sum_q + duty_sum_t'(duty_delay_q[DutyLag-1])
            - duty_sum_t'(duty_taps_q[Taps-1]);
      end
    end
  end

  assign pre_duty = duty_t'(duty_sum_q >> TapsLog2);

  // OBSERVED LOAD MEAN
  isum_val_t [Taps-1:0] taps_q;
  sum_t                 sum_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taps_q <= '0;
      sum_q  <= '0;
    end else if (sample_ok_i) begin
      taps_q <= {taps_q[Taps-2:0], i_load_i};
      sum_q  <= sum_q + sum_t'(signed'(i_load_i)) - sum_t'(signed'(taps_q[Taps-1]));
    end
  end

  // PER-PHASE CURRENT
  // The conduction drop follows each phase's share of the load, so loads are
  // compared per phase. A change of the active count inside an event then moves
  // the preset by the change of that share alone.
  function automatic recip_t recip_of(input phase_cnt_t phases);
    case (phases)
      phase_cnt_t'(1): recip_of = recip_t'(65536);
      phase_cnt_t'(2): recip_of = recip_t'(32768);
      phase_cnt_t'(3): recip_of = recip_t'(21845);
      phase_cnt_t'(4): recip_of = recip_t'(16384);
      phase_cnt_t'(5): recip_of = recip_t'(13107);
      phase_cnt_t'(6): recip_of = recip_t'(10923);
      phase_cnt_t'(7): recip_of = recip_t'(9362);
      phase_cnt_t'(8): recip_of = recip_t'(8192);
      default:         recip_of = '0;
    endcase
  endfunction

  function automatic amps_t share_by(input isum_val_t amps, input recip_t recip);
    share_t product;
    product  = share_t'(signed'(amps)) * share_t'(signed'({1'b0, recip}));
    share_by = amps_t'(product >>> RecipFracW);
  endfunction

  function automatic amps_t share_of(input isum_val_t amps, input phase_cnt_t phases);
    return share_by(amps, recip_of(phases));
  endfunction

  // CONDUCTION SLOPE
  // With the dead times compensated in the DPWM the steady duty moves with the
  // load by the conduction drop alone. The slope, in duty LSB per phase current
  // LSB, starts at zero, which is within a few tenths of a millivolt on the
  // default plant, so the first event after a start needs nothing learned.
  // It is learned by a sign-sign update between two settled points, each a load
  // held for SettleSamples steady samples and the filtered duty there. Points
  // taken on a moving load are avoided, because while the load ramps the loop
  // adds the volt-seconds that move the inductor current, which reads as a
  // slope many times the conduction drop.
  amps_t      sample_share;
  amps_t      near_span;
  amps_t      learn_span;
  amps_t      learn_span_abs;
  logic       near;
  amps_t      cand_amps_q;
  duty_t      cand_duty_q;
  count_t     cand_count_q;
  logic       point_valid_q;
  amps_t      point_amps_q;
  duty_t      point_duty_q;
  cond_t      slope_q;
  (* keep *) cond_t slope_preset_q;  // copy of slope_q for the preset
  phase_cnt_t n_pre_q;  // active count of the pre-event duty
  step_t      cand_error;
  step_t      learn_moved;
  step_t      learn_error;
  logic       learn_q;
  amps_t      share_q;
  duty_t      pre_q;
  phase_cnt_t n_learn_q;
  logic       judge_a_q;
  logic       judge_q;
  step_t      learn_step_q;  // slope times the span, registered ahead of the verdict
  logic       span_up_q;
  logic       step_up_q;
  logic       step_down_q;

  function automatic amps_t abs_of(input amps_t value);
    return value[AmpsW-1] ? -value : value;
  endfunction

  // The sample's share and duty are registered first, and the slope's verdict
  // is formed from the registered points in two stages ahead of its use.
  // Steady samples are at least eight clocks apart and the points change only
  // with them, so the verdict is that of the points in use.
  assign sample_share = share_of(load_mean_o, n_active_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      learn_q     <= 1'b0;
      share_q     <= '0;
      pre_q       <= '0;
      n_learn_q   <= '0;
      judge_a_q   <= 1'b0;
      judge_q     <= 1'b0;
      learn_step_q <= '0;
      span_up_q   <= 1'b0;
      step_up_q   <= 1'b0;
      step_down_q <= 1'b0;
    end else begin
      learn_q     <= learn_i;
      share_q     <= sample_share;
      pre_q       <= pre_duty;
      n_learn_q   <= n_active_i;
      judge_a_q   <= point_valid_q && learn_span_abs >= LearnSpan;
      judge_q     <= judge_a_q;
      learn_step_q <= slope_step(slope_q, learn_span);
      span_up_q   <= learn_span > 0;
      step_up_q   <= learn_error != 0 && (learn_error > 0) == span_up_q;
      step_down_q <= learn_error != 0 && (learn_error > 0) != span_up_q;
    end
  end

  assign near_span      = share_q - cand_amps_q;
  assign near           = abs_of(near_span) < NearSpan;
  assign cand_error     = step_t'({2'b00, pre_q}) - step_t'({2'b00, cand_duty_q});
  assign learn_span     = cand_amps_q - point_amps_q;
  assign learn_span_abs = abs_of(learn_span);
  assign learn_moved    = step_t'({2'b00, point_duty_q}) + learn_step_q;
  assign learn_error    = step_t'({2'b00, cand_duty_q}) - learn_moved;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cand_amps_q    <= '0;
      cand_duty_q    <= '0;
      cand_count_q   <= '0;
      point_valid_q  <= 1'b0;
      point_amps_q   <= '0;
      point_duty_q   <= '0;
      slope_q        <= '0;
      slope_preset_q <= '0;
      n_pre_q        <= '0;
    end else if (!run_i || vref_moved_i) begin
      cand_count_q  <= '0;
      point_valid_q <= 1'b0;
    end else if (learn_q) begin
      n_pre_q <= n_learn_q;
      if (cand_count_q == '0 || !near) begin
        cand_amps_q  <= share_q;
        cand_duty_q  <= pre_q;
        cand_count_q <= count_t'(1);
      end else if (cand_count_q != SettleSamples) begin
        cand_duty_q  <= duty_t'(step_t'({2'b00, cand_duty_q}) + (cand_error >>> CandShift));
        cand_count_q <= cand_count_q + count_t'(1);
      end else begin
        // settled: compare with the last settled point once, then follow it
        cand_duty_q <= duty_t'(step_t'({2'b00, cand_duty_q}) + (cand_error >>> CandShift));
        if (judge_q) begin
          if (step_up_q && slope_q != CondMax) begin
            slope_q        <= slope_q + cond_t'(1);
            slope_preset_q <= slope_q + cond_t'(1);
          end else if (step_down_q && slope_q != '0) begin
            slope_q        <= slope_q - cond_t'(1);
            slope_preset_q <= slope_q - cond_t'(1);
          end
        end
        point_valid_q <= 1'b1;
        point_amps_q  <= cand_amps_q;
        point_duty_q  <= cand_duty_q;
      end
    end
  end

  // PRESET
  // The loads and the held duty are registered from the sequencer's next
  // values, and the shares a clock later. In the clock after a change of the
  // loads the shares are stale, which happens only in a handback that follows
  // the trip beat at once, before the event has acted. The preset is then the
  // held duty alone.
  isum_val_t  from_q;
  isum_val_t  to_q;
  phase_cnt_t n_from_q;
  phase_cnt_t n_to_q;
  recip_t     recip_from_q;  // 1 / n_from_q, taken from the table with it
  recip_t     recip_to_q;
  amps_t      from_share_q;
  amps_t      to_share_q;
  logic       fresh_q;
  duty_t      hold_q;
  step_t      moved;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      from_q       <= '0;
      to_q         <= '0;
      n_from_q     <= '0;
      n_to_q       <= '0;
      recip_from_q <= '0;
      recip_to_q   <= '0;
      from_share_q <= '0;
      to_share_q   <= '0;
      fresh_q      <= 1'b0;
      hold_q       <= '0;
    end else begin
      from_q <= i_from_i;
      to_q <= i_to_i;
      n_from_q <= n_pre_q;
      n_to_q <= n_active_i;
      recip_from_q <= recip_of(n_pre_q);
      recip_to_q <= recip_of(n_active_i);
      from_share_q <= share_by(from_q, recip_from_q);
      to_share_q <= share_by(to_q, recip_to_q);
      fresh_q      <= i_from_i == from_q && i_to_i == to_q && n_pre_q == n_from_q
          && n_active_i == n_to_q;
      hold_q <= pre_hold_i;
    end
  end

  assign moved = step_t'({2'b00, hold_q}) + (fresh_q ? slope_step(
      slope_preset_q, to_share_q - from_share_q
  ) : '0);

  always_comb begin
    if (moved < 0) begin
      preset_o = '0;
    end else if (moved > step_t'({2'b00, {DutyW{1'b1}}})) begin
      preset_o = '1;
    end else begin
      preset_o = duty_t'(moved);
    end
  end

  // LOW-SIDE REFRESH
  // The observed load is biased by the slope of the summed current, and the
  // bias is smallest on the low side, where the slope is Vo / L. The working
  // load is therefore taken again from the mean of eight observed samples of
  // a running low-side interval, first once sixteen are in, then every eight.
  localparam int unsigned LowCountW = 5;
  localparam logic [LowCountW-1:0] RefreshFirst = LowCountW'(16);
  localparam logic [LowCountW-1:0] RefreshAgain = LowCountW'(9);

  logic [LowCountW-1:0] low_count_q;
  logic [LowCountW-1:0] low_count_d;

  always_comb begin
    if (!low_side_i) begin
      low_count_d = '0;
    end else if (low_sample_i) begin
      low_count_d = (low_count_q == RefreshFirst) ? RefreshAgain : low_count_q + LowCountW'(1);
    end else begin
      low_count_d = low_count_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      low_count_q <= '0;
    end else begin
      low_count_q <= low_count_d;
    end
  end

  assign refresh_o   = low_sample_i && low_count_q == RefreshFirst && !second_i;

  // OUTPUTS
  assign pre_duty_o  = pre_duty;
  assign load_mean_o = isum_val_t'(sum_q >>> TapsLog2);

  // CHECKS
  `AG_ASSERT_KNOWN(MeanKnown, sum_q)
  `AG_ASSERT(UsableIsValidBeat, sample_ok_i |-> beat_ok_i)
  `AG_ASSERT(LearnFromUsable, learn_i |-> sample_ok_i)
  `AG_ASSERT(LowSampleUsable, low_sample_i |-> sample_ok_i)
  `AG_ASSERT(RefreshOnLowSide, refresh_o |-> low_side_i)
  `AG_ASSERT_NEVER(CountPastFirst, low_count_q > RefreshFirst)
  `AG_COVER(CoverRefresh, refresh_o)

endmodule
