// Transient detector: deviation, window slope, step estimates and plausibility.
module ag_tdet
  import ag_pkg::*;
(
    input  logic         clk_i,
    input  logic         rst_ni,
    input  cfg_tdet_t    cfg_i,
    input  logic         run_i,
    input  vsample_t     vout_i,
    input  isum_t        isum_i,
    input  vcode_t       vref_i,
    input  plant_terms_t terms_i,
    input  logic         event_open_i,
    input  isum_val_t    i_work_i,
    output tdet_t        tdet_o
);

  `include "ag_assert.svh"

  // WIDTHS
  localparam int unsigned NumW = 30;
  localparam int unsigned DenW = 23;
  localparam int unsigned SlotW = 2;
  localparam int unsigned NumSlots = 1 << SlotW;
  localparam int unsigned LagSamples = 2;  // the slope leaves with the second valid sample after
  localparam int unsigned BaseSamples = 4;  // deviations in the pre-trip level
  localparam int unsigned HistDepth = BaseSamples + 1;  // and the first sample of the pair
  localparam int unsigned StaleSamples = BaseSamples + 1;  // trips after a false trip on its levels
  localparam int unsigned StaleW = 3;
  localparam int unsigned CourseDepth = 2 * BaseSamples + 1;  // codes behind the course
  localparam int unsigned CourseSumW = VCodeW + 2;
  localparam int unsigned CourseNumW = CourseSumW + 5;
  localparam int unsigned CourseShift = 5;

  localparam isum_val_t LoadMax = {1'b0, {(ISumW - 1) {1'b1}}};
  localparam isum_val_t LoadMin = {1'b1, {(ISumW - 1) {1'b0}}};

  typedef logic [SlotW-1:0] slot_t;
  typedef logic signed [ISumW+1:0] wide_i_t;
  typedef logic signed [DevW+2:0] wide_dev_t;
  typedef logic signed [ISumW+2:0] bound_t;
  typedef logic [StaleW-1:0] stale_t;
  typedef logic [CourseSumW-1:0] course_sum_t;
  typedef logic signed [CourseNumW-1:0] course_num_t;

  function automatic isum_val_t sat_current(wide_i_t value);
    if (value > wide_i_t'(LoadMax)) return LoadMax;
    if (value < wide_i_t'(LoadMin)) return LoadMin;
    return isum_val_t'(value);
  endfunction

  // WINDOW SIZE
  win_t size;

  always_comb begin
    size = cfg_i.window;
    if (cfg_i.window < win_t'(WinMin)) size = win_t'(WinMin);
    if (cfg_i.window > win_t'(WinMax)) size = win_t'(WinMax);
  end

  // RUN RISE
  logic run_q;
  logic run_rise;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
    end else begin
      run_q <= run_i;
    end
  end

  assign run_rise = run_i && !run_q;

  // STAGE 1: DEVIATION
  logic      push;
  logic      beat_s1_q;
  logic      ok_s1_q;
  vcode_t    code_s1_q;
  ts_t       ts_s1_q;
  isum_val_t isum_s1_q;
  logic      isum_ok_s1_q;
  dev_t      dev_s1_q;
  logic      run_s1_q;
  logic      open_s1_q;
  isum_val_t work_s1_q;
  vcode_t    vref_s1_q;

  assign push = vout_i.beat && vout_i.ok;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_s1_q <= 1'b0;
      ok_s1_q   <= 1'b0;
    end else begin
      beat_s1_q <= vout_i.beat;
      ok_s1_q   <= push;
    end
  end

  always_ff @(posedge clk_i) begin
    if (vout_i.beat) begin
      code_s1_q    <= vout_i.code;
      ts_s1_q      <= vout_i.ts;
      isum_s1_q    <= isum_i.amps;
      isum_ok_s1_q <= isum_i.beat && isum_i.ok;
      dev_s1_q     <= dev_t'({1'b0, vref_i}) - dev_t'({1'b0, vout_i.code});
      run_s1_q     <= run_i;
      open_s1_q    <= event_open_i;
      work_s1_q    <= i_work_i;
      vref_s1_q    <= vref_i;
    end
  end

  // STAGE 2: THRESHOLDS
  typedef struct packed {
    logic pos;
    logic neg;
    logic high_pos;
    logic high_neg;
    logic low_pos;
    logic low_neg;
  } level_t;

  function automatic level_t level_of(wide_dev_t dev, dev_t high, dev_t low);
    level_of.pos      = dev > 0;
    level_of.neg      = dev < 0;
    level_of.high_pos = dev >= wide_dev_t'(high);
    level_of.high_neg = dev <= -wide_dev_t'(high);
    level_of.low_pos  = dev >= wide_dev_t'(low);
    level_of.low_neg  = dev <= -wide_dev_t'(low);
  endfunction

  level_t    level;
  logic      band;
  level_t    level_s2_q;
  logic      droop_sure_s2_q;  // the pair droops whatever the slope
  logic      droop_slope_s2_q;  // the pair droops if the slope falls
  logic      rise_sure_s2_q;
  logic      rise_slope_s2_q;
  logic      droop_side_s2_q;  // a trip on this pair is a droop
  logic      follow_s2_q;  // the pair is judged against the output's course
  logic      band_s2_q;
  logic      beat_s2_q;
  logic      ok_s2_q;
  vcode_t    code_s2_q;
  ts_t       ts_s2_q;
  isum_val_t isum_s2_q;
  logic      isum_ok_s2_q;
  dev_t      dev_s2_q;
  logic      run_s2_q;
  logic      open_s2_q;
  isum_val_t work_s2_q;

  assign level = level_of(wide_dev_t'(dev_s1_q), cfg_i.th_high, cfg_i.th_low);
  assign band  = (dev_s1_q <= cfg_i.release_band) && (dev_s1_q >= -cfg_i.release_band);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_s2_q <= 1'b0;
      ok_s2_q   <= 1'b0;
    end else begin
      beat_s2_q <= beat_s1_q;
      ok_s2_q   <= ok_s1_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_s1_q) begin
      level_s2_q   <= level;
      band_s2_q    <= band;
      code_s2_q    <= code_s1_q;
      ts_s2_q      <= ts_s1_q;
      isum_s2_q    <= isum_s1_q;
      isum_ok_s2_q <= isum_ok_s1_q;
      dev_s2_q     <= dev_s1_q;
      run_s2_q     <= run_s1_q;
      open_s2_q    <= open_s1_q;
      work_s2_q    <= work_s1_q;
    end
  end

  // SLOPE WINDOW
  // A false trip's pair leaves the window at the next valid sample
  logic                   false_trip;
  logic                   win_ok;
  logic                   slope_ge;
  logic                   slope_le;
  logic signed [NumW-1:0] slope_num;
  logic        [DenW-1:0] slope_den;

  ag_tdet_window #(
      .NumW(NumW),
      .DenW(DenW)
  ) u_window (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .window_i   (cfg_i.window),
      .slope_min_i(cfg_i.slope_min),
      .push_i     (push),
      .purge_i    (false_trip),
      .ts_i       (vout_i.ts),
      .code_i     (vout_i.code),
      .win_ok_o   (win_ok),
      .slope_ge_o (slope_ge),
      .slope_le_o (slope_le),
      .num_o      (slope_num),
      .den_o      (slope_den)
  );

  // SLOPE VALUE
  // The quotient takes longer than the beat, so each result waits in a slot
  // for the second valid sample after its own.
  slot_t   index_q;
  logic    quot_valid;
  vslope_t quot;
  slot_t   quot_tag;
  vslope_t slot_q     [NumSlots];
  logic    written_q  [NumSlots];
  slot_t   read_index;

  assign read_index = index_q - slot_t'(LagSamples);

  ag_tdet_divide #(
      .NumW    (NumW),
      .DenW    (DenW),
      .NumShift(VSlopeFracW),
      .DenShift(0),
      .OutW    (VSlopeW),
      .TagW    (SlotW)
  ) u_divide (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(ok_s2_q),
      .num_i  (slope_num),
      .den_i  (slope_den),
      .tag_i  (index_q),
      .valid_o(quot_valid),
      .quot_o (quot),
      .tag_o  (quot_tag)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      index_q <= '0;
      for (int i = 0; i < NumSlots; i++) begin
        slot_q[i]    <= '0;
        written_q[i] <= 1'b1;
      end
    end else begin
      if (ok_s2_q) begin
        index_q            <= index_q + 1'b1;
        written_q[index_q] <= 1'b0;
      end
      if (quot_valid) begin
        slot_q[quot_tag]    <= quot;
        written_q[quot_tag] <= 1'b1;
      end
    end
  end

  // LOAD-CURRENT OBSERVER
  isum_val_t i_load;
  isum_val_t load_prev;
  isum_val_t load_base;

  ag_tdet_observer u_observer (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .terms_i  (terms_i),
      .restart_i(run_rise),
      .push_i   (push),
      .code_i   (vout_i.code),
      .ts_i     (vout_i.ts),
      .isum_i   (isum_i.amps),
      .isum_ok_i(isum_i.beat && isum_i.ok),
      .i_load_o (i_load),
      .prev_o   (load_prev),
      .base_o   (load_base)
  );

  // PRE-TRIP LEVEL
  dev_t      dev_hist_q[HistDepth];  // valid deviations, newest first
  wide_dev_t dev_sum;
  dev_t      dev_base;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < HistDepth; i++) begin
        dev_hist_q[i] <= '0;
      end
    end else if (ok_s2_q) begin
      dev_hist_q[0] <= dev_s2_q;
      for (int i = 1; i < HistDepth; i++) begin
        dev_hist_q[i] <= dev_hist_q[i-1];
      end
    end
  end

  always_comb begin
    dev_sum = '0;
    for (int i = 1; i < HistDepth; i++) begin
      dev_sum = dev_sum + wide_dev_t'(dev_hist_q[i]);
    end
  end

  assign dev_base = dev_t'(dev_sum >>> 2);

  // OUTPUT COURSE
  // The line through the mean codes of the four valid samples before the pair
  // and of the four before those, one sample period apart, extended to both
  // samples of the pair. The history is filled with the first valid sample
  // after reset, and a false trip's pair takes the checked sample's code at
  // once, as it later does in the slope window.
  vcode_t code_hist_q[CourseDepth];  // valid codes, newest first
  logic code_fill_q;  // no valid sample since reset
  course_sum_t near_sum_q;  // codes 1 to 4 before the pair's first sample
  course_sum_t far_sum_q;  // codes 5 to 8
  course_num_t first_num;
  course_num_t second_num;
  course_num_t third_num;
  dev_t course_first_q;  // course at the pair's first sample
  dev_t course_second_q;  // and at its second
  dev_t course_third_q;  // and at the sample after the pair

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      code_fill_q <= 1'b1;
      for (int i = 0; i < CourseDepth; i++) begin
        code_hist_q[i] <= '0;
      end
    end else if (ok_s2_q) begin
      code_fill_q    <= 1'b0;
      code_hist_q[0] <= code_s2_q;
      for (int i = 1; i < CourseDepth; i++) begin
        code_hist_q[i] <= code_fill_q ? code_s2_q : code_hist_q[i-1];
      end
      if (false_trip) begin
        code_hist_q[1] <= code_s2_q;
        code_hist_q[2] <= code_s2_q;
      end
    end
  end

  // The history is still between samples, so the sums and the course are
  // registered in turn and are ready for the next sample's stage 1.
  always_ff @(posedge clk_i) begin
    near_sum_q <= course_sum_t'(code_hist_q[1]) + course_sum_t'(code_hist_q[2]) +
        course_sum_t'(code_hist_q[3]) + course_sum_t'(code_hist_q[4]);
    far_sum_q <= course_sum_t'(code_hist_q[5]) + course_sum_t'(code_hist_q[6]) +
        course_sum_t'(code_hist_q[7]) + course_sum_t'(code_hist_q[8]);
  end

  assign first_num = course_num_t'(13) * course_num_t'(near_sum_q) -
      course_num_t'(5) * course_num_t'(far_sum_q);
  assign second_num = course_num_t'(15) * course_num_t'(near_sum_q) -
      course_num_t'(7) * course_num_t'(far_sum_q);
  assign third_num = course_num_t'(17) * course_num_t'(near_sum_q) -
      course_num_t'(9) * course_num_t'(far_sum_q);

  always_ff @(posedge clk_i) begin
    course_first_q  <= dev_t'(first_num >>> CourseShift);
    course_second_q <= dev_t'(second_num >>> CourseShift);
    course_third_q  <= dev_t'(third_num >>> CourseShift);
  end

  // TRIP
  logic            armed_q;
  logic      [7:0] band_count_q;
  logic            prev_valid_q;
  level_t          prev_level_q;
  ts_t             prev_ts_q;
  logic            droop;
  logic            rise;
  logic            trip_ready;  // the trip's terms but the slope
  logic            trip_sure;
  logic            trip_on_le;
  logic            trip_on_ge;
  logic            trip;
  isum_val_t       di_cur;
  logic            after_false_q;  // a false trip came and no fit has started since
  logic            false_dir_q;  // direction of that false trip
  bound_t          rose_bound_q;  // i_load from which the pair's di_cur passes STEP upward
  bound_t          fell_bound_q;  // and downward
  logic            load_rose;
  logic            load_fell;
  logic            answer_droop;  // a droop inside a false trip's event that no load drove
  logic            answer_rise;
  stale_t          stale_q;  // valid samples left on the false trip's levels
  isum_val_t       i_base_used;
  dev_t            dev_base_used;
  isum_val_t       i_base_q;
  dev_t            dev_base_q;

  // The slope signs come last in the clock, so every other term is formed
  // beside the slope test and the signs enter the trip through one gate.
  assign droop = droop_sure_s2_q || (droop_slope_s2_q && slope_le);
  assign rise = rise_sure_s2_q || (rise_slope_s2_q && slope_ge);
  assign trip_ready = ok_s2_q && prev_valid_q && armed_q && run_s2_q;
  assign trip_sure = trip_ready &&
      ((droop_sure_s2_q && !answer_droop) || (rise_sure_s2_q && !answer_rise));
  assign trip_on_le = trip_ready && droop_slope_s2_q && !answer_droop;
  assign trip_on_ge = trip_ready && rise_slope_s2_q && !answer_rise;
  assign trip = trip_sure || (trip_on_le && slope_le) || (trip_on_ge && slope_ge);

  // A pair that begins up to four valid samples after the checked sample takes
  // the false trip's own levels. The fourth one's history is clear of the
  // outliers, but the observer's capacitor voltage still carries them.
  assign i_base_used = (stale_q != '0) ? i_base_q : load_base;
  assign dev_base_used = (stale_q != '0) ? dev_base_q : dev_base;

  // OUTPUT'S ANSWER
  // The false trip's own provisional and removal move the output against its
  // direction, so inside its event such a pair trips only when its unsaturated
  // di_cur passes the second-step size that way. The bounds are registered from
  // the first sample's levels, which hold still until the trip, to keep the
  // sum off the trip's path.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rose_bound_q <= '0;
      fell_bound_q <= '0;
    end else begin
      rose_bound_q <= ((bound_t'(i_base_used) + bound_t'(cfg_i.second_step) + bound_t'(1)) <<< 1)
          - bound_t'(load_prev);
      fell_bound_q <= ((bound_t'(i_base_used) - bound_t'(cfg_i.second_step)) <<< 1) - bound_t'(1)
          - bound_t'(load_prev);
    end
  end

  assign load_rose    = bound_t'(i_load) >= rose_bound_q;
  assign load_fell    = bound_t'(i_load) <= fell_bound_q;
  assign answer_droop = after_false_q && open_s2_q && !false_dir_q && !load_rose;
  assign answer_rise  = after_false_q && open_s2_q && false_dir_q && !load_fell;

  // REFERENCE FOLLOWING
  // While the reference moves the loop lags it by an amount that grows and
  // shrinks with the loop's own response, and the lag reads as a deviation.
  // The trip then judges each sample of the pair by its distance from the
  // output's course instead, until the output has stayed in the release band
  // of a still reference for the release count. The inductor currents keep
  // the course smooth through the starts and stops of a ramp, while a load
  // step leaves it at once by its ESR jump, so no slope test is needed there.
  vcode_t          vref_last_q;  // reference of the last valid sample
  logic            follow_q;
  logic      [7:0] follow_count_q;
  logic            moved;
  logic            follow;
  level_t          pair_level;  // levels of the second sample of the pair
  level_t          pair_first;  // and of the first
  wide_dev_t       pair_dist;  // distance of the second sample of the pair from its level
  wide_dev_t       pair_first_dist;  // and of the first
  wide_dev_t       pair_dist_s2_q;
  wide_dev_t       pair_first_dist_s2_q;

  assign moved  = vref_s1_q != vref_last_q;
  assign follow = follow_q || moved;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vref_last_q    <= '0;
      follow_q       <= 1'b0;
      follow_count_q <= '0;
    end else if (ok_s1_q) begin
      vref_last_q <= vref_s1_q;
      if (moved) begin
        follow_q       <= 1'b1;
        follow_count_q <= '0;
      end else if (follow_q) begin
        if (band) begin
          if (follow_count_q != '1) begin
            follow_count_q <= follow_count_q + 1'b1;
          end
          if (follow_count_q + 9'd1 >= 9'(cfg_i.release_count)) begin
            follow_q <= 1'b0;
          end
        end else begin
          follow_count_q <= '0;
        end
      end
    end
  end

  always_comb begin
    pair_dist       = wide_dev_t'(dev_s1_q);
    pair_first_dist = wide_dev_t'(dev_hist_q[0]);
    if (follow) begin
      pair_dist       = wide_dev_t'(course_second_q) - wide_dev_t'({1'b0, code_s1_q});
      pair_first_dist = wide_dev_t'(course_first_q) - wide_dev_t'({1'b0, code_hist_q[0]});
    end
  end

  always_comb begin
    pair_level = level;
    pair_first = prev_level_q;
    if (follow) begin
      pair_level = level_of(pair_dist, cfg_i.th_high, cfg_i.th_low);
      pair_first = level_of(pair_first_dist, cfg_i.th_high, cfg_i.th_low);
    end
  end

  // Pair levels, slope apart
  logic droop_sure;
  logic droop_slope;
  logic rise_sure;
  logic rise_slope;

  always_comb begin
    droop_slope = pair_level.pos && pair_first.pos && pair_level.low_pos && pair_first.low_pos;
    droop_sure = (pair_level.pos && pair_first.pos && pair_level.high_pos && pair_first.high_pos)
        || (droop_slope && follow);
    rise_slope = pair_level.neg && pair_first.neg && pair_level.low_neg && pair_first.low_neg;
    rise_sure = (pair_level.neg && pair_first.neg && pair_level.high_neg && pair_first.high_neg)
        || (rise_slope && follow);
  end

  always_ff @(posedge clk_i) begin
    if (beat_s1_q) begin
      droop_sure_s2_q      <= droop_sure;
      droop_slope_s2_q     <= droop_slope;
      rise_sure_s2_q       <= rise_sure;
      rise_slope_s2_q      <= rise_slope;
      droop_side_s2_q      <= pair_level.pos;
      pair_dist_s2_q       <= pair_dist;
      pair_first_dist_s2_q <= pair_first_dist;
      follow_s2_q          <= follow;
    end
  end

  // PAIR JUMP
  // A false trip needs a pair that stands clear of the pre-trip level, which a
  // deviation that creeps over the high threshold does not. While following,
  // the pair's distances from the course stand against a level of zero. The
  // jump is taken at twice its size, from the sum of the pair, so that no
  // rounding leans to one direction.
  wide_dev_t pair_sum;
  wide_dev_t pair_base;
  wide_dev_t jump_min;  // twice the least jump
  wide_dev_t jump_droop;  // twice the pair's mean jump toward a droop
  wide_dev_t jump_rise;  // and toward a rise
  logic      jumped;

  assign pair_sum = pair_first_dist_s2_q + pair_dist_s2_q;
  assign pair_base = follow_s2_q ? '0 : (wide_dev_t'(dev_base_used) <<< 1);
  assign jump_min = wide_dev_t'(cfg_i.false_band) <<< 2;
  assign jump_droop = pair_sum - pair_base;
  assign jump_rise = pair_base - pair_sum;
  assign jumped = droop_side_s2_q ? (jump_droop >= jump_min) : (jump_rise >= jump_min);

  assign di_cur = sat_current(
      ((wide_i_t'(load_prev) + wide_i_t'(i_load)) >>> 1) - wide_i_t'(i_base_used)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_q      <= 1'b1;
      band_count_q <= '0;
      prev_valid_q <= 1'b0;
    end else begin
      if (beat_s2_q) begin
        prev_valid_q <= ok_s2_q;
      end
      if (trip) begin
        armed_q      <= 1'b0;
        band_count_q <= '0;
      end else if (run_rise || false_trip) begin
        armed_q      <= 1'b1;
        band_count_q <= '0;
      end else if (ok_s2_q && !armed_q) begin
        if (band_s2_q) begin
          if (band_count_q != '1) begin
            band_count_q <= band_count_q + 1'b1;
          end
          if (band_count_q + 9'd1 >= 9'(cfg_i.release_count)) begin
            armed_q <= 1'b1;
          end
        end else begin
          band_count_q <= '0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (ok_s2_q) begin
      prev_level_q <= level_s2_q;
      prev_ts_q    <= ts_s2_q;
    end
  end

  // FROZEN AT THE TRIP
  // The trip arrives late in its clock, so the values to freeze are staged
  // every clock and frozen one clock later by the registered trip. The next
  // valid sample is at least eight clocks away, so no reader sees the gap.
  // A droop needs a pair of positive deviations and a rise one of negative
  // deviations, so at a trip the pair's side gives the direction without the
  // slope test.
  logic      trip_q;
  logic      dir_up_stage_q;
  ts_t       trip_ts_stage_q;
  isum_val_t i_base_stage_q;
  isum_val_t di_cur_stage_q;
  dev_t      dev_base_stage_q;
  logic      jumped_stage_q;
  logic      jumped_q;
  logic      follow_stage_q;
  logic      follow_trip_q;  // the trip judged its pair against the course
  dev_t      third_stage_q;
  dev_t      third_q;  // course at the sample after the trip's pair
  wide_dev_t jump_droop_stage_q;
  wide_dev_t jump_rise_stage_q;
  wide_dev_t reach_up_q;  // the checked sample's largest gap toward a droop
  wide_dev_t reach_down_q;  // and toward a rise, negative
  logic      dir_up_q;
  ts_t       trip_ts_q;
  isum_val_t di_cur_q;

  always_ff @(posedge clk_i) begin
    dir_up_stage_q   <= droop_side_s2_q;
    trip_ts_stage_q  <= prev_ts_q;
    i_base_stage_q   <= i_base_used;
    dev_base_stage_q <= dev_base_used;
    jumped_stage_q   <= jumped;
    di_cur_stage_q   <= di_cur;
    follow_stage_q   <= follow_s2_q;
    third_stage_q    <= course_third_q;
    jump_droop_stage_q <= jump_droop;
    jump_rise_stage_q  <= jump_rise;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trip_q        <= 1'b0;
      dir_up_q      <= 1'b0;
      trip_ts_q     <= '0;
      i_base_q      <= '0;
      dev_base_q    <= '0;
      jumped_q      <= 1'b0;
      di_cur_q      <= '0;
      follow_trip_q <= 1'b0;
      third_q       <= '0;
      reach_up_q    <= '0;
      reach_down_q  <= '0;
    end else begin
      trip_q <= trip;
      if (trip_q) begin
        dir_up_q      <= dir_up_stage_q;
        trip_ts_q     <= trip_ts_stage_q;
        i_base_q      <= i_base_stage_q;
        dev_base_q    <= dev_base_stage_q;
        jumped_q      <= jumped_stage_q;
        di_cur_q      <= di_cur_stage_q;
        follow_trip_q <= follow_stage_q;
        third_q       <= third_stage_q;
        if (dir_up_stage_q) begin
          reach_up_q   <= jump_droop_stage_q >>> 2;
          reach_down_q <= -(jump_droop_stage_q >>> 1);
        end else begin
          reach_up_q   <= jump_rise_stage_q >>> 1;
          reach_down_q <= -(jump_rise_stage_q >>> 2);
        end
      end
    end
  end

  // FIT START
  // A trip inside an open event is one the sequencer ignores, unless a false
  // trip came before it. It starts no fit, so the event's own fit keeps
  // running on the timestamp and baseline of the trip that opened it.
  logic      fit_start;
  logic      fit_start_q;
  ts_t       fit_ts_q;
  isum_val_t fit_base_q;
  isum_val_t fit_cur_q;

  assign fit_start = trip && (!open_s2_q || after_false_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fit_start_q <= 1'b0;
      fit_ts_q    <= '0;
      fit_base_q  <= '0;
      fit_cur_q   <= '0;
    end else begin
      fit_start_q <= fit_start;
      if (fit_start_q) begin
        fit_ts_q   <= trip_ts_stage_q;
        fit_base_q <= i_base_stage_q;
        fit_cur_q  <= di_cur_stage_q;
      end
    end
  end

  // FALSE TRIP
  // The beat after a trip that starts a fit is checked against the pre-trip
  // level, or against the course when the trip followed the reference. A
  // suspect beat there ends the check, because the next valid sample comes
  // after the provisional override has reached the gates.
  // A step keeps its pair's deviation, so toward the trip the checked sample
  // must have come back by half the pair's mean jump. No step takes it the
  // other way, so there the whole jump is allowed.
  logic      check_q;
  wide_dev_t false_gap;
  logic      false_near;

  assign false_gap = follow_trip_q ? wide_dev_t'(third_q) - wide_dev_t'({1'b0, code_s2_q}) :
      wide_dev_t'(dev_s2_q) - wide_dev_t'(dev_base_q);
  assign false_near = false_gap <= reach_up_q && false_gap >= reach_down_q;
  assign false_trip = check_q && beat_s2_q && ok_s2_q && cfg_i.false_band != '0 && jumped_q
      && false_near;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_q       <= 1'b0;
      after_false_q <= 1'b0;
      false_dir_q   <= 1'b0;
      stale_q       <= '0;
    end else begin
      if (fit_start_q) begin
        check_q <= 1'b1;
      end else if (beat_s2_q || run_rise) begin
        check_q <= 1'b0;
      end

      if (fit_start || run_rise) begin
        after_false_q <= 1'b0;
      end else if (false_trip) begin
        after_false_q <= 1'b1;
        false_dir_q   <= dir_up_q;
      end

      if (run_rise) begin
        stale_q <= '0;
      end else if (false_trip) begin
        stale_q <= stale_t'(StaleSamples);
      end else if (ok_s2_q && stale_q != '0) begin
        stale_q <= stale_q - 1'b1;
      end
    end
  end

  // SECOND STEP
  // The count rests until the fit holds its first two samples, and up to the
  // fit's verdict when the observer there already left the trip's estimate, or
  // a wrong plant would report its own error as a second step and end the fit
  // that is to judge it. A count that the fit saw on fewer than two samples
  // rests while a chk is due, and every count rests after a plausibility fault
  // until the next fit.
  logic      [7:0] second_count_q;
  logic            second_sign_q;
  wide_i_t         work_diff;
  logic            beyond_pos;
  logic            beyond_neg;
  logic            beyond;
  logic      [8:0] second_run;
  logic            second;
  logic            counted;
  logic            faulted_q;
  logic            fit_join;
  logic            fit_open;
  logic            fit_pair;
  isum_val_t       di_fit;
  logic            fit_half;
  isum_val_t       di_half;
  logic            fit_due;
  logic      [1:0] fit_run_q;  // samples of the running count that the fit took, up to two
  wide_i_t         fit_gap;
  wide_i_t         half_gap;
  wide_i_t         doubt_step;
  logic            doubt_q;  // observer off the trip's estimate on the fit's first samples
  logic            second_held;

  assign fit_gap    = wide_i_t'(di_fit) - wide_i_t'(fit_cur_q);
  assign half_gap   = wide_i_t'(di_half) - wide_i_t'(fit_cur_q);
  assign doubt_step = wide_i_t'(cfg_i.second_step) >>> 1;

  // LEANING OBSERVER
  // A wrong C_eff moves the observer away from the working current at the
  // rate of a lowpass with the time constant ESR C_eff, so it leans past half
  // the step on some samples before the count could start. A load step
  // crosses that band within the one sample that its edge can share.
  logic lean_pos;
  logic lean_neg;
  logic lean_prev_pos_q;  // lean of the fit's latest sample
  logic lean_prev_neg_q;
  logic drift_q;  // a fit sample after the pair leaned as the one before it
  logic pair_seen_q;
  wide_i_t pair_lean;  // mean observer of the fit's first two samples against i_work
  logic pair_leans;

  assign lean_pos = open_s2_q && work_diff > doubt_step;
  assign lean_neg = open_s2_q && work_diff < -doubt_step;

  // The pair is judged in the clock after its second sample, whose working
  // current is still staged.
  assign pair_lean = wide_i_t'(fit_base_q) + wide_i_t'(di_fit) - wide_i_t'(work_s2_q);
  assign pair_leans = fit_pair && !pair_seen_q && open_s2_q &&
      (pair_lean > doubt_step || pair_lean < -doubt_step);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lean_prev_pos_q <= 1'b0;
      lean_prev_neg_q <= 1'b0;
      drift_q         <= 1'b0;
      pair_seen_q     <= 1'b0;
    end else begin
      pair_seen_q <= fit_pair;
      drift_q <= fit_join && fit_pair && !fit_start && !beyond &&
          ((lean_pos && lean_prev_pos_q) || (lean_neg && lean_prev_neg_q));
      if (fit_start) begin
        lean_prev_pos_q <= 1'b0;
        lean_prev_neg_q <= 1'b0;
      end else if (fit_join) begin
        lean_prev_pos_q <= lean_pos;
        lean_prev_neg_q <= lean_neg;
      end
    end
  end

  // The observer drifts over the fit on a wrong plant, so it is looked at
  // again on every fit sample after the pair, and at the fit's W-th sample
  // when no count runs there.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      doubt_q <= 1'b0;
    end else if (fit_start) begin
      doubt_q <= 1'b0;
    end else if (fit_pair && (fit_gap > doubt_step || fit_gap < -doubt_step)) begin
      doubt_q <= 1'b1;
    end else if (fit_half && second_count_q == '0 &&
                 (half_gap > doubt_step || half_gap < -doubt_step)) begin
      doubt_q <= 1'b1;
    end else if (drift_q || pair_leans) begin
      doubt_q <= 1'b1;
    end
  end

  assign second_held = (fit_open && !fit_pair) || (doubt_q && (fit_open || fit_due)) ||
      (fit_due && fit_run_q != 2'd2) || faulted_q;
  assign counted = ok_s2_q && isum_ok_s2_q && open_s2_q && !second_held;
  assign work_diff = wide_i_t'(i_load) - wide_i_t'(work_s2_q);
  assign beyond_pos = work_diff > wide_i_t'(cfg_i.second_step);
  assign beyond_neg = work_diff < -wide_i_t'(cfg_i.second_step);
  assign beyond = beyond_pos || beyond_neg;

  always_comb begin
    second_run = 9'd1;
    if (second_count_q != '0 && second_sign_q == beyond_pos) begin
      second_run = 9'(second_count_q) + 9'd1;
    end
  end

  assign second = counted && beyond && (second_run >= 9'(cfg_i.second_count));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      second_count_q <= '0;
      second_sign_q  <= 1'b0;
    end else if (!event_open_i || second_held) begin
      second_count_q <= '0;
    end else if (counted) begin
      if (!beyond || second) begin
        second_count_q <= '0;
      end else begin
        second_count_q <= (second_run > 9'hff) ? 8'hff : 8'(second_run);
        second_sign_q  <= beyond_pos;
      end
    end
  end

  // CAPACITOR ESTIMATE
  logic      chk;
  isum_val_t di_cap;
  logic      plaus_fault;

  ag_tdet_capfit u_capfit (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .terms_i      (terms_i),
      .size_i       (size),
      .plaus_rel_i  (cfg_i.plaus_rel),
      .plaus_abs_i  (cfg_i.plaus_abs),
      .valid_i      (ok_s2_q),
      .ts_i         (ts_s2_q),
      .code_i       (code_s2_q),
      .isum_i       (isum_s2_q),
      .isum_ok_i    (isum_ok_s2_q),
      .i_load_i     (i_load),
      .start_i      (fit_start),
      .trip_ts_i    (fit_ts_q),
      .i_base_i     (fit_base_q),
      .drop_i       (second || false_trip),
      .join_o       (fit_join),
      .open_o       (fit_open),
      .pair_o       (fit_pair),
      .di_fit_o     (di_fit),
      .half_o       (fit_half),
      .di_half_o    (di_half),
      .due_o        (fit_due),
      .chk_o        (chk),
      .di_cap_o     (di_cap),
      .plaus_fault_o(plaus_fault)
  );

  // SECOND STEP INSIDE THE FIT
  // A fit that shares samples with a running second-step count saw two steps,
  // so its disagreement is no fault of the plant terms.
  logic       continues;
  logic [1:0] fit_run_d;
  logic       overlap;
  logic       fault;

  assign continues = beyond && second_count_q != '0 && second_sign_q == beyond_pos;

  always_comb begin
    fit_run_d = fit_run_q;
    if (second_held) begin
      fit_run_d = '0;
    end else if (counted) begin
      if (!beyond || second) begin
        fit_run_d = '0;
      end else if (continues) begin
        fit_run_d = (fit_run_q == 2'd2) ? 2'd2 : fit_run_q + 2'(fit_join);
      end else begin
        fit_run_d = 2'(fit_join);
      end
    end
  end

  assign overlap = fit_run_d != '0;
  assign fault   = chk && plaus_fault && !overlap;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fit_run_q <= '0;
      faulted_q <= 1'b0;
    end else begin
      if (!event_open_i || fit_start) begin
        fit_run_q <= '0;
      end else begin
        fit_run_q <= fit_run_d;
      end
      if (fit_start) begin
        faulted_q <= 1'b0;
      end else if (fault || false_trip) begin
        faulted_q <= 1'b1;
      end
    end
  end

  // RETURN
  // The observer's change on a sample the fit takes is registered and judged
  // a clock later, so the compares stay off the observer's path. A jump of an
  // equal outlier pair comes back within two valid samples, so a return counts
  // only once two valid samples have passed without a change that cancels it.
  typedef logic signed [ISumW+2:0] back_t;

  localparam int unsigned RelW = ISumW + 8;
  localparam logic [1:0] BackHold = 2'd2;  // valid samples that confirm a return

  logic  [ISumW-1:0] back_abs;
  logic  [ RelW-9:0] back_rel;  // above 1/256
  back_t             back_margin_q;  // plausibility margin of the fit's own trip
  back_t             back_floor_q;  // its negative
  logic              back_take_q;
  logic              back_valid_q;
  back_t             back_diff_q;  // i_load less that of the valid sample before
  back_t             back_gap;
  back_t             back_undo_gap;
  back_t             back_jump_q;  // the change of the waiting return
  logic              back_large;
  logic              back_hit;
  logic              back_undo;
  logic  [      1:0] back_wait_q;  // valid samples until a return is confirmed
  logic              returned_q;  // the running fit holds a confirmed return
  logic              return_seen;  // a return, confirmed or still waiting

  assign back_abs = fit_cur_q[ISumW-1] ? ISumW'(-fit_cur_q) : ISumW'(fit_cur_q);
  assign back_rel = (RelW - 8)'((RelW'(cfg_i.plaus_rel) * RelW'(back_abs)) >> 8);

  always_ff @(posedge clk_i) begin
    back_margin_q <= back_t'(cfg_i.plaus_abs) + back_t'({1'b0, back_rel});
    back_floor_q  <= -(back_t'(cfg_i.plaus_abs) + back_t'({1'b0, back_rel}));
    back_diff_q   <= back_t'(i_load) - back_t'(load_prev);
  end

  assign back_gap = back_diff_q + back_t'(fit_cur_q);
  assign back_undo_gap = back_diff_q + back_jump_q;
  assign back_large = back_diff_q >= back_margin_q || back_diff_q <= back_floor_q;
  assign back_hit = back_large && back_gap <= back_margin_q && back_gap >= back_floor_q;
  assign back_undo = back_large && back_undo_gap <= back_margin_q && back_undo_gap >= back_floor_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      back_take_q  <= 1'b0;
      back_valid_q <= 1'b0;
      back_wait_q  <= '0;
      returned_q   <= 1'b0;
    end else begin
      back_take_q  <= fit_join && !fit_start;
      back_valid_q <= ok_s2_q && !fit_start;
      if (fit_start) begin
        back_wait_q <= '0;
        returned_q  <= 1'b0;
      end else if (back_valid_q && back_wait_q != '0) begin
        if (back_undo) begin
          back_wait_q <= '0;
        end else begin
          back_wait_q <= back_wait_q - 2'd1;
          if (back_wait_q == 2'd1) returned_q <= 1'b1;
        end
      end else if (back_take_q && back_hit) begin
        back_wait_q <= BackHold;
      end
    end
  end

  // The change is read only while a return waits, and every wait starts with
  // its load, so the load leaves out the trip's fit start, which arrives late.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      back_jump_q <= '0;
    end else if (!(back_valid_q && back_wait_q != '0) && back_take_q && back_hit) begin
      back_jump_q <= back_diff_q;
    end
  end

  // A chk that comes before the return is confirmed takes it as one
  assign return_seen = returned_q || back_wait_q != '0;

  // OUTPUT
  tdet_t tdet_d;
  tdet_t tdet_q;

  always_comb begin
    tdet_d = '0;
    if (beat_s2_q) begin
      tdet_d.beat        = beat_s2_q;
      tdet_d.ok          = ok_s2_q;
      tdet_d.code        = code_s2_q;
      tdet_d.ts          = ts_s2_q;
      tdet_d.dev         = dev_s2_q;
      tdet_d.slope       = ok_s2_q ? slot_q[read_index] : '0;
      tdet_d.win_ok      = win_ok;
      tdet_d.isum        = isum_s2_q;
      tdet_d.isum_ok     = isum_ok_s2_q;
      tdet_d.i_load      = ok_s2_q ? i_load : '0;
      tdet_d.trip        = trip;
      tdet_d.chk         = chk;
      tdet_d.di_cap      = (chk && !(return_seen && plaus_fault)) ? di_cap : '0;
      tdet_d.plaus_fault = fault;
      tdet_d.second      = second;
      tdet_d.di_second   = second ? sat_current(wide_i_t'(i_load) - wide_i_t'(i_base_q)) : '0;
      tdet_d.false_trip  = false_trip;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tdet_q <= '0;
    end else begin
      tdet_q <= tdet_d;
    end
  end

  // The frozen values leave from their own registers, and in the clock of the
  // trip beat from the staged ones, so the trip decision drives no copy. Two
  // registered selects keep the output to one gate after the registers.
  logic show_stage_q;
  logic show_frozen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      show_stage_q  <= 1'b0;
      show_frozen_q <= 1'b0;
    end else begin
      show_stage_q  <= beat_s2_q && trip;
      show_frozen_q <= beat_s2_q && !trip;
    end
  end

  always_comb begin
    tdet_o         = tdet_q;
    tdet_o.dir_up  = (show_stage_q && dir_up_stage_q) || (show_frozen_q && dir_up_q);
    tdet_o.trip_ts = ({TsW{show_stage_q}} & trip_ts_stage_q) | ({TsW{show_frozen_q}} & trip_ts_q);
    tdet_o.i_base  = ({ISumW{show_stage_q}} & i_base_stage_q) | ({ISumW{show_frozen_q}} & i_base_q);
    tdet_o.di_cur  = ({ISumW{show_stage_q}} & di_cur_stage_q) | ({ISumW{show_frozen_q}} & di_cur_q);
  end

  // Only the voltage verdict and the summed current's own bit are used.
  logic unused_inputs;
  assign unused_inputs = ^{vout_i.why, isum_i.ts};

  // ASSERTIONS
  `AG_ASSERT(BeatTiming_A, vout_i.beat |-> ##3 tdet_o.beat)
  `AG_ASSERT(BeatOnlyAfterInput_A, tdet_o.beat |-> $past(vout_i.beat, 3))
  `AG_ASSERT(OkFollowsInput_A, tdet_o.beat |-> tdet_o.ok == $past(vout_i.ok, 3))
  `AG_ASSERT_NEVER(
      PulseWithoutOk_A,
      !tdet_o.ok && (tdet_o.trip || tdet_o.chk || tdet_o.second || tdet_o.plaus_fault || tdet_o.false_trip))
  `AG_ASSERT_NEVER(PulseWithoutBeat_A, !tdet_o.beat && tdet_o.ok)
  `AG_ASSERT(TripNeedsPair_A, trip |-> prev_valid_q && ok_s2_q)
  `AG_ASSERT(PairKnown_A, ok_s2_q && prev_valid_q |-> !$isunknown({prev_level_q, prev_ts_q}))
  `AG_ASSERT(SlopeReady_A, ok_s2_q |-> written_q[read_index])
  `AG_ASSERT(SumWithVoltage_A, isum_i.beat == vout_i.beat)
  `AG_ASSERT_KNOWN(OutputKnown_A, tdet_o)
  `AG_ASSERT(TripSide_A, trip |-> droop == droop_side_s2_q)
  `AG_COVER(TripDroop_C, trip && droop)
  `AG_COVER(TripRise_C, trip && rise)
  `AG_COVER(Check_C, tdet_o.chk)
  `AG_COVER(Second_C, tdet_o.second)
  `AG_COVER(TripInEvent_C, trip && open_s2_q)
  `AG_COVER(TripOnCourse_C, trip && follow_s2_q)
  `AG_ASSERT_NEVER(ChkWithSecond_A, tdet_o.chk && tdet_o.second)
  `AG_COVER(SecondInFit_C, chk && plaus_fault && overlap)
  `AG_COVER(HeldWhileDue_C, fit_due && fit_run_q != 2'd2 && ok_s2_q && open_s2_q)
  `AG_ASSERT_NEVER(SecondWhileDue_A, second && fit_due && fit_run_q != 2'd2)
  `AG_ASSERT_NEVER(FalseWithChk_A, tdet_o.false_trip && (tdet_o.chk || tdet_o.trip))
  `AG_ASSERT(FalseRearms_A, false_trip |=> armed_q)
  `AG_COVER(FalseTrip_C, false_trip)
  `AG_COVER(TripAfterFalse_C, fit_start && stale_q != '0)
  `AG_COVER(Return_C, back_take_q && back_hit)
  `AG_COVER(ReturnFault_C, chk && plaus_fault && returned_q)
  `AG_COVER(ReturnUndone_C, back_valid_q && back_wait_q != '0 && back_undo)

endmodule
