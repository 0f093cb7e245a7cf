// Pre-event duty, learned duty by load, and the mean of the recently observed load current.
module ag_cbs_seq_load
  import ag_pkg::*;
(
    input  logic      clk_i,
    input  logic      rst_ni,
    input  duty_t     duty_i,
    input  logic      beat_ok_i,     // detector beat of a valid voltage sample
    input  logic      sample_ok_i,   // the same with a valid sum
    input  isum_val_t i_load_i,
    input  logic      run_i,
    input  logic      learn_i,       // steady sample outside any event
    input  logic      vref_moved_i,  // the table holds for one output voltage only
    input  isum_val_t i_from_i,      // load before the event, next value
    input  isum_val_t i_to_i,        // working load of the event, next value
    input  duty_t     pre_hold_i,    // duty held at the trip, next value
    input  logic      low_side_i,    // a low-side interval of the override runs
    input  logic      low_sample_i,  // usable sample strobed inside it
    input  logic      second_i,
    output logic      refresh_o,     // take the working load again from the mean
    output duty_t     pre_duty_o,    // mean duty before the compensator took the last eight samples
    output duty_t     preset_o,      // held duty moved by the learned change from i_from to i_to
    output isum_val_t load_mean_o    // mean observed load of the last eight usable samples
);

  `include "ag_assert.svh"

  // CONSTANTS
  localparam int unsigned DutyLag = 3;  // detector beat after the sense front end's beat
  localparam int unsigned TapsLog2 = 3;
  localparam int unsigned Taps = 1 << TapsLog2;
  localparam int unsigned SumW = ISumW + TapsLog2;

  localparam int unsigned BinW = 5;
  localparam int unsigned Bins = 1 << BinW;
  localparam int unsigned BinShift = 7;  // 12 A a bin
  localparam int unsigned LearnShift = 4;
  localparam int unsigned StepW = DutyW + 2;

  typedef logic signed [SumW-1:0] sum_t;
  typedef logic [DutyW+TapsLog2-1:0] duty_sum_t;
  typedef logic [BinW-1:0] bin_t;
  typedef logic signed [StepW-1:0] step_t;

  // Nearest bin, negative loads in the first and large ones in the last
  function automatic bin_t bin_of(input isum_val_t amps);
    logic [ISumW-BinShift:0] index;
    index = (ISumW - BinShift + 1)'(({1'b0, amps} + (ISumW + 1)'(1 << (BinShift - 1))) >> BinShift);
    if (amps[ISumW-1]) begin
      bin_of = '0;
    end else if (index >= (ISumW - BinShift + 1)'(Bins)) begin
      bin_of = bin_t'(Bins - 1);
    end else begin
      bin_of = bin_t'(index);
    end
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

  // DUTY BY LOAD
  // The steady duty moves with the load by far more than the conduction drop,
  // because the current's sign in the dead times flips with the valley
  // current. Each bin keeps the mean duty seen at its load between events.
  duty_t [Bins-1:0] table_q;
  logic  [Bins-1:0] known_q;
  bin_t             learn_bin;
  step_t            learn_error;

  assign learn_bin   = bin_of(load_mean_o);
  assign learn_error = step_t'({2'b00, pre_duty}) - step_t'({2'b00, table_q[learn_bin]});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      table_q <= '0;
      known_q <= '0;
    end else if (!run_i || vref_moved_i) begin
      known_q <= '0;
    end else if (learn_i) begin
      known_q[learn_bin] <= 1'b1;
      if (known_q[learn_bin]) begin
        table_q[learn_bin] <= duty_t'(step_t'({2'b00, table_q[learn_bin]}) + (learn_error >>> LearnShift));
      end else begin
        table_q[learn_bin] <= pre_duty;
      end
    end
  end

  // PRESET
  // The bins and the held duty are registered from the sequencer's next
  // values, so the preset is right in the first clock of a handback that
  // follows the trip beat at once.
  bin_t  from_bin_q;
  bin_t  to_bin_q;
  duty_t hold_q;
  step_t step;
  step_t moved;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      from_bin_q <= '0;
      to_bin_q   <= '0;
      hold_q     <= '0;
    end else begin
      from_bin_q <= bin_of(i_from_i);
      to_bin_q   <= bin_of(i_to_i);
      hold_q     <= pre_hold_i;
    end
  end

  assign step = (known_q[from_bin_q] && known_q[to_bin_q])
      ? step_t'({2'b00, table_q[to_bin_q]}) - step_t'({2'b00, table_q[from_bin_q]}) : '0;
  assign moved = step_t'({2'b00, hold_q}) + step;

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
