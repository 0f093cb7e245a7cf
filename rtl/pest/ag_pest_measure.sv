// Estimator measurements of one event: first-interval current ramp and capacitor deviations.
module ag_pest_measure
  import ag_pkg::*;
  import ag_pest_pkg::*;
(
    input  logic            clk_i,
    input  logic            rst_ni,
    input  logic            event_open_i,
    input  override_state_t override_state_i,
    input  tdet_t           tdet_i,
    output pest_meas_t      meas_o
);

  `include "ag_assert.svh"

  localparam int unsigned TrapW = DevW + 1 + TsW + 1;
  localparam int unsigned ChargeTrapW = ISumW + 1 + TsW + 1;
  localparam logic signed [ChargeW-1:0] ChargeHi = {1'b0, {(ChargeW - 1) {1'b1}}};
  localparam logic signed [ChargeW-1:0] ChargeLo = -ChargeHi - 1;
  localparam logic signed [SdevW-1:0] SdevHi = {1'b0, {(SdevW - 1) {1'b1}}};
  localparam logic signed [SdevW-1:0] SdevLo = -SdevHi - 1;

  typedef enum logic [1:0] {
    IntervalWait  = 2'd0,
    IntervalFirst = 2'd1,
    IntervalAfter = 2'd2
  } interval_e;

  // CLOCK
  // Counts with the sense front end's timestamp, which starts at zero with the
  // same reset, so strobe times and this count can be compared directly.
  ts_t now_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      now_q <= '0;
    end else begin
      now_q <= now_q + 1'b1;
    end
  end

  // EVENT START
  logic open_q;
  logic open_rise;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
    end else begin
      open_q <= event_open_i;
    end
  end

  assign open_rise = event_open_i && !open_q;

  // FIRST INTERVAL
  interval_e                 interval_q;
  logic                      first_high_q;
  ts_t                       first_start_q;
  logic      [FirstLenW-1:0] first_len_q;
  logic                      side_run;
  ts_t                       first_end_q;  // first clock after the first interval
  logic      [FirstAgeW-1:0] first_age_q;  // clocks after that one, saturating
  logic                      busy_q;
  logic                      ended_q;
  ts_t                       end_ts_q;

  assign side_run = override_state_i.busy && !override_state_i.hold &&
      (override_state_i.high == first_high_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      interval_q    <= IntervalWait;
      first_high_q  <= 1'b0;
      first_start_q <= '0;
      first_len_q   <= '0;
      first_end_q   <= '0;
      first_age_q   <= '0;
    end else if (open_rise) begin
      interval_q  <= IntervalWait;
      first_len_q <= '0;
    end else if (event_open_i) begin
      case (interval_q)
        IntervalWait: begin
          if (override_state_i.busy) begin
            first_high_q  <= override_state_i.high;
            first_start_q <= now_q;
            if (override_state_i.hold) begin
              interval_q <= IntervalAfter;
            end else begin
              first_len_q <= FirstLenW'(1);
              interval_q  <= IntervalFirst;
            end
          end
        end
        IntervalFirst: begin
          if (!side_run) begin
            interval_q  <= IntervalAfter;
            first_end_q <= now_q;
            first_age_q <= '0;
          end else if (first_len_q != '1) begin
            first_len_q <= first_len_q + 1'b1;
          end
        end
        default: begin
          if (first_age_q != '1) begin
            first_age_q <= first_age_q + 1'b1;
          end
        end
      endcase
    end
  end

  // SEQUENCE END
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q   <= 1'b0;
      ended_q  <= 1'b0;
      end_ts_q <= '0;
    end else begin
      busy_q <= override_state_i.busy;
      if (open_rise || override_state_i.busy) begin
        ended_q <= 1'b0;
      end else if (busy_q) begin
        ended_q  <= 1'b1;
        end_ts_q <= now_q;
      end
    end
  end

  // FALSE TRIP
  // The event of a false trip saw no load change, so its beats are not
  // measured from that beat on.
  logic false_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      false_q <= 1'b0;
    end else if (open_rise) begin
      false_q <= 1'b0;
    end else if (tdet_i.beat && tdet_i.false_trip && event_open_i) begin
      false_q <= 1'b1;
    end
  end

  // BEAT CLASSIFICATION
  // A ramp sample must be strobed late enough that every phase current in its
  // sum was sampled on the new side, and strobed inside the interval. Its beat
  // may come up to RampBeatLate clocks after the interval, because no phase
  // sample in the sum can then have been strobed after it. A short first
  // interval still gets two samples that way.
  logic                  usable;
  logic                  full;
  logic signed [TsW-1:0] since_start;
  logic signed [TsW-1:0] since_end;
  logic signed [TsW-1:0] since_first_end;
  logic                  in_first;
  logic                  ramp_sample;
  logic                  crossed;

  assign usable = tdet_i.beat && tdet_i.isum_ok && event_open_i && !open_rise && !false_q
      && !tdet_i.false_trip;
  assign full = usable && tdet_i.ok;
  assign since_start = $signed(tdet_i.ts - first_start_q);
  assign since_end = $signed(tdet_i.ts - end_ts_q);
  assign since_first_end = $signed(tdet_i.ts - first_end_q);
  assign in_first = interval_q == IntervalFirst ||
      (interval_q == IntervalAfter && first_len_q != '0 && since_first_end < 0 &&
       first_age_q < FirstAgeW'(RampBeatLate));
  assign ramp_sample = usable && in_first && since_start >= $signed(TsW'(RampLeadIn));
  assign crossed = first_high_q ? tdet_i.isum >= tdet_i.i_load : tdet_i.isum <= tdet_i.i_load;

  // BEAT REGISTER
  // A suspect voltage sample still carries a valid sum, which counts in the
  // ramp and the charge. Its deviation is that of the last valid sample.
  logic      ramp_q;
  logic      beat_q;
  logic      full_q;
  dev_t      dev_valid_q;
  logic      window_open_q;
  logic      window_end_q;
  isum_val_t isum_q;
  isum_val_t i_load_q;
  dev_t      dev_q;
  ts_t       ts_q;

  typedef enum logic [1:0] {
    WindowWait = 2'd0,
    WindowRun  = 2'd1,
    WindowEnd  = 2'd2,
    WindowDone = 2'd3
  } window_e;

  window_e window_q;

  // The charge window opens on the first ramp sample with a valid voltage at
  // which the sum has crossed the observed load current, and it closes with
  // samples strobed a lead-in after the override ended, for the same reason
  // as the ramp's lead-in.
  logic window_open;
  logic window_end;

  assign window_open = ramp_sample && tdet_i.ok && window_q == WindowWait && crossed;
  assign window_end = full && window_q == WindowRun && ended_q && since_end >= $signed(
      TsW'(RampLeadIn)
  );

  dev_t dev_next;

  assign dev_next = tdet_i.ok ? tdet_i.dev : dev_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ramp_q        <= 1'b0;
      beat_q        <= 1'b0;
      full_q        <= 1'b0;
      dev_valid_q   <= '0;
      window_open_q <= 1'b0;
      window_end_q  <= 1'b0;
      isum_q        <= '0;
      i_load_q      <= '0;
      dev_q         <= '0;
      ts_q          <= '0;
    end else begin
      ramp_q <= ramp_sample;
      beat_q <= usable;
      full_q <= full;
      if (tdet_i.beat && tdet_i.ok) begin
        dev_valid_q <= tdet_i.dev;
      end
      window_open_q <= window_open;
      window_end_q  <= window_end;
      if (usable) begin
        isum_q   <= tdet_i.isum;
        i_load_q <= tdet_i.i_load;
        dev_q    <= dev_next;
        ts_q   <= tdet_i.ts;
      end
    end
  end

  // RAMP SAMPLES
  logic                         ramp_seen_q;
  logic        [RampCountW-1:0] ramp_count_q;
  isum_val_t                    i_first_q;
  ts_t                          t_first_q;
  isum_val_t                    i_last_q;
  ts_t                          t_last_q;
  dev_t                         dev_last_q;
  logic signed [     SdevW-1:0] sdev_q;

  // Sums and distances against the previous sample, formed with the input beat
  // so that the products of the next clock start from registers. The previous
  // sample is still in isum_q, ts_q and the last ramp sample registers then.
  localparam int unsigned DevPairW = DevW + 1;
  localparam int unsigned ISumPairW = ISumW + 1;

  logic signed [ DevPairW-1:0] dev_pair_q;
  ts_t                         ramp_gap_q;
  logic signed [ISumPairW-1:0] isum_pair_q;
  ts_t                         isum_gap_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dev_pair_q  <= '0;
      ramp_gap_q  <= '0;
      isum_pair_q <= '0;
      isum_gap_q  <= '0;
    end else if (usable) begin
      dev_pair_q  <= DevPairW'(dev_next) + DevPairW'(dev_last_q);
      ramp_gap_q  <= tdet_i.ts - t_last_q;
      isum_pair_q <= ISumPairW'(tdet_i.isum) + ISumPairW'(isum_q);
      isum_gap_q  <= tdet_i.ts - ts_q;
    end
  end

  // Trapezoid term of the deviation, formed with the sample and added a clock later
  logic signed [TrapW-1:0] trap;
  logic signed [TrapW-1:0] trap_q;
  logic                    trap_add_q;
  logic signed [  SdevW:0] sdev_sum;

  assign trap = TrapW'(dev_pair_q) * $signed({1'b0, ramp_gap_q});
  assign sdev_sum = (SdevW + 1)'(sdev_q) + (SdevW + 1)'(trap_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ramp_seen_q  <= 1'b0;
      ramp_count_q <= '0;
      i_first_q    <= '0;
      t_first_q    <= '0;
      i_last_q     <= '0;
      t_last_q     <= '0;
      dev_last_q   <= '0;
      sdev_q       <= '0;
      trap_q       <= '0;
      trap_add_q   <= 1'b0;
    end else if (open_rise) begin
      ramp_seen_q  <= 1'b0;
      ramp_count_q <= '0;
      sdev_q       <= '0;
      trap_add_q   <= 1'b0;
    end else begin
      trap_add_q <= ramp_q && ramp_seen_q;
      trap_q     <= trap;

      if (trap_add_q) begin
        sdev_q <= sdev_sum > (SdevW + 1)'(SdevHi) ? SdevHi :
            sdev_sum < (SdevW + 1)'(SdevLo) ? SdevLo : SdevW'(sdev_sum);
      end

      if (ramp_q) begin
        if (!ramp_seen_q) begin
          i_first_q <= isum_q;
          t_first_q <= ts_q;
        end
        ramp_seen_q <= 1'b1;
        if (ramp_count_q != '1) begin
          ramp_count_q <= ramp_count_q + 1'b1;
        end
        i_last_q   <= isum_q;
        t_last_q   <= ts_q;
        dev_last_q <= dev_q;
      end
    end
  end

  // CHARGE WINDOW
  // The charge runs on through the samples after the override, and its value
  // at each of them is summed, so that it matches the mean deviation there.
  ts_t                             ts_open_q;
  dev_t                            dev_start_q;
  isum_val_t                       isum_start_q;
  logic signed [      ChargeW-1:0] charge_q;
  logic signed [   EndChargeW-1:0] end_charge_q;
  logic        [    EndTicksW-1:0] end_ticks_q;
  logic        [    EndCountW-1:0] end_count_q;
  logic signed [ISumW+EndLog2-1:0] end_isum_q;
  logic signed [ISumW+EndLog2-1:0] end_load_q;
  logic signed [ DevW+EndLog2-1:0] end_dev_q;
  logic signed [ISumW+EndLog2-1:0] load_block_q;
  logic        [    EndCountW-1:0] load_count_q;
  logic signed [  ChargeTrapW-1:0] charge_trap;
  logic signed [  ChargeTrapW-1:0] charge_trap_q;
  logic                            charge_add_q;
  logic                            end_charge_add_q;
  logic                            end_charge_take_q;
  logic signed [        ChargeW:0] charge_sum;
  logic signed [      ChargeW-1:0] charge_next;
  ts_t                             since_open;
  logic                            end_add;

  assign charge_trap = ChargeTrapW'(isum_pair_q) * $signed({1'b0, isum_gap_q});
  assign charge_sum = (ChargeW + 1)'(charge_q) + charge_trap_q;
  assign charge_next = charge_sum > (ChargeW + 1)'(ChargeHi) ? ChargeHi :
      charge_sum < (ChargeW + 1)'(ChargeLo) ? ChargeLo : ChargeW'(charge_sum);
  assign since_open = ts_q - ts_open_q;
  assign end_add = full_q && ((window_q == WindowRun && window_end_q) || window_q == WindowEnd);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_q     <= WindowWait;
      ts_open_q    <= '0;
      dev_start_q  <= '0;
      isum_start_q <= '0;
      end_ticks_q  <= '0;
      end_count_q  <= '0;
      end_isum_q   <= '0;
      end_load_q   <= '0;
      end_dev_q    <= '0;
      load_block_q <= '0;
      load_count_q <= '0;
    end else if (open_rise) begin
      window_q     <= WindowWait;
      end_ticks_q  <= '0;
      end_count_q  <= '0;
      end_isum_q   <= '0;
      end_load_q   <= '0;
      end_dev_q    <= '0;
      load_block_q <= '0;
      load_count_q <= '0;
    end else if (beat_q) begin
      if (window_q == WindowWait && window_open_q) begin
        ts_open_q    <= ts_q;
        dev_start_q  <= dev_q;
        isum_start_q <= isum_q;
        window_q     <= WindowRun;
      end

      if (end_add) begin
        end_ticks_q <= end_ticks_q + EndTicksW'(since_open);
        end_isum_q  <= end_isum_q + (ISumW + EndLog2)'(isum_q);
        end_load_q  <= end_load_q + (ISumW + EndLog2)'(i_load_q);
        end_dev_q   <= end_dev_q + (DevW + EndLog2)'(dev_q);
        end_count_q <= end_count_q + 1'b1;
        if (end_count_q == EndCountW'(EndSamples - 1)) begin
          window_q <= WindowDone;
        end else begin
          window_q <= WindowEnd;
        end
      end

      // Later groups of eight replace the load sum, because the observer
      // settles after the override.
      if (window_q == WindowDone && full_q) begin
        if (load_count_q == EndCountW'(EndSamples - 1)) begin
          end_load_q   <= load_block_q + (ISumW + EndLog2)'(i_load_q);
          load_block_q <= '0;
          load_count_q <= '0;
        end else begin
          load_block_q <= load_block_q + (ISumW + EndLog2)'(i_load_q);
          load_count_q <= load_count_q + 1'b1;
        end
      end
    end
  end

  // CHARGE SUM
  // The trapezoid product is registered with the beat and added a clock
  // later, and the end charge takes the new running charge a clock after that.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      charge_trap_q     <= '0;
      charge_add_q      <= 1'b0;
      end_charge_add_q  <= 1'b0;
      end_charge_take_q <= 1'b0;
      charge_q          <= '0;
      end_charge_q      <= '0;
    end else if (open_rise) begin
      charge_add_q      <= 1'b0;
      end_charge_add_q  <= 1'b0;
      end_charge_take_q <= 1'b0;
      charge_q          <= '0;
      end_charge_q      <= '0;
    end else begin
      charge_trap_q     <= charge_trap;
      charge_add_q      <= beat_q && (window_q == WindowRun || window_q == WindowEnd);
      end_charge_add_q  <= beat_q && end_add;
      end_charge_take_q <= end_charge_add_q;
      if (charge_add_q) begin
        charge_q <= charge_next;
      end
      if (end_charge_take_q) begin
        end_charge_q <= end_charge_q + EndChargeW'(charge_q);
      end
    end
  end

  // RECORD
  assign meas_o.side = interval_q != IntervalWait && first_len_q != '0;
  assign meas_o.first_high = first_high_q;
  assign meas_o.first_len = first_len_q;
  assign meas_o.ramp_count = ramp_count_q;
  assign meas_o.ramp_rise = first_high_q ?
      (ISumW + 1)'(i_last_q) - (ISumW + 1)'(i_first_q) :
      (ISumW + 1)'(i_first_q) - (ISumW + 1)'(i_last_q);
  assign meas_o.ramp_ticks = t_last_q - t_first_q;
  assign meas_o.sdev = sdev_q;
  assign meas_o.window = window_q == WindowDone;
  assign meas_o.dev_start = dev_start_q;
  assign meas_o.isum_start = isum_start_q;
  assign meas_o.end_charge = end_charge_q;
  assign meas_o.end_ticks = end_ticks_q;
  assign meas_o.end_isum = end_isum_q;
  assign meas_o.end_load = end_load_q;
  assign meas_o.end_dev = end_dev_q;

  // Detector fields the estimator does not read
  logic unused_inputs;
  assign unused_inputs = ^{tdet_i.code, tdet_i.slope, tdet_i.win_ok, tdet_i.trip, tdet_i.dir_up,
                           tdet_i.trip_ts, tdet_i.i_base, tdet_i.di_cur, tdet_i.chk,
                           tdet_i.di_cap, tdet_i.plaus_fault, tdet_i.second, tdet_i.di_second,
                           override_state_i.release_edge, override_state_i.seg,
                           override_state_i.first, override_state_i.last,
                           override_state_i.remain};

  // CHECKS
  `AG_ASSERT_KNOWN(IntervalKnown, interval_q)
  `AG_ASSERT(BeatAfterStrobe, tdet_i.beat |-> $signed(now_q - tdet_i.ts) > 0)
  `AG_ASSERT(BeatsApart, beat_q |-> !tdet_i.beat)
  `AG_ASSERT_KNOWN(WindowKnown, window_q)
  `AG_COVER(RampTwoSamples, ramp_count_q >= RampCountW'(2))
  `AG_COVER(WindowComplete, window_q == WindowDone)
  `AG_COVER(WindowAfterFirst, window_open && interval_q == IntervalAfter)
  `AG_COVER(RampAfterFirst, ramp_sample && interval_q == IntervalAfter)

endmodule
