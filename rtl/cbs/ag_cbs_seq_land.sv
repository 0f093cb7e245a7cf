// Working load of the next request, and where the override lands after a plausibility fault.
module ag_cbs_seq_land
  import ag_pkg::*;
(
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic         pre_take_i,     // usable beat while idle, before the trip
    input  logic         dir_up_i,
    input  isum_val_t    i_base_i,       // load before the event
    input  isum_val_t    i_base_d_i,     // its value in the next clock
    input  isum_val_t    i_work_i,       // working load of the event
    input  isum_val_t    load_mean_i,    // observed load mean
    input  isum_val_t    di_cap_i,       // capacitor fit of the step, with chk
    input  logic         chk_bad_i,
    input  logic         take_mean_i,    // the working load follows the load mean
    input  logic         landed_i,       // the override has landed
    input  logic         sample_i,       // usable beat
    input  isum_val_t    isum_i,         // its summed current
    input  logic         second_beat_i,
    input  isum_val_t    trip_base_i,    // the detector's base load, with a second step
    input  isum_val_t    di_second_i,
    input  logic [InvTauW-1:0] inv_tau_i,
    input  logic         accept_i,       // accepted trip
    input  ts_t          ts_i,
    input  isum_val_t    i_load_i,       // observed load of the beat
    output logic         fit_ok_o,
    output logic         follow_o,       // a landed working load moves to follow_load_o
    output isum_val_t    follow_load_o,
    output logic         land_o,
    output isum_val_t    land_load_o,
    output excess_pick_e land_pick_o,
    output isum_val_t    land_mean_o,
    output isum_val_t    pre_mean_o,
    output isum_val_t    est_next_o,     // i_work_next - i_base, saturated, without a second step
    output isum_val_t    i_work_next_o,
    output logic         scaled_o,       // a landed event's fit gives scale_o
    output c_scale_t     scale_o         // stage's C over the programmed C_eff
);

  `include "ag_assert.svh"

  // LOAD AFTER A FAULT
  // After a plausibility fault the fit is kept unless it lies past the load
  // before the event, beyond a margin of the detector's reset ABS. An offset of
  // the voltage moves the observer alone and leaves the fit there, while a
  // wrong ESR throws the fit past the load before the event. A fit beyond the
  // observed load lands on that load, because a removal can only undo the
  // override and would hand back with the current still short of the step.
  localparam isum_val_t FitMargin = isum_val_t'(107);

  typedef logic signed [ISumW+1:0] wide_load_t;

  localparam wide_load_t LoadMax = wide_load_t'(ISumMax);
  localparam wide_load_t LoadMin = wide_load_t'(ISumMin);

  isum_val_t  fit_load;
  logic       fit_over;
  logic       fit_under;
  isum_val_t  fit_base;  // fit_load - i_base, in the estimate's width
  wide_load_t fit_pre;  // fit_load - pre_mean_q, before saturation
  wide_load_t base_wide;
  wide_load_t mean_wide;
  isum_val_t  pre_mean_q;  // load mean at the first sample of the trip's pair
  wide_load_t pre_wide;
  wide_load_t pre_gap_q;  // i_base - pre_mean_q
  isum_val_t  land_mean_q;  // load mean, held at pre_mean_q when it lies past it
  wide_load_t land_gap_q;  // i_base - land_mean_q
  wide_load_t land_wide;
  logic       fit_short;  // fit on the far side of the load before the event
  logic       land_on_base;
  logic       land_on_mean;

  assign fit_load  = sat_math#(ISumW)::add(i_base_i, di_cap_i);
  assign base_wide = wide_load_t'(i_base_i);
  assign mean_wide = wide_load_t'(load_mean_i);
  assign pre_wide  = wide_load_t'(pre_mean_q);
  assign land_wide = wide_load_t'(land_mean_q);

  // A landing on the load before the event takes the mean of eight samples,
  // which spreads less than the four of i_base. The trip beat itself is left
  // out, so the value stays that of the pair's first sample.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pre_mean_q <= '0;
    end else if (pre_take_i) begin
      pre_mean_q <= load_mean_i;
    end
  end

  // The observer's mean reads the end of a code offset as a load change and
  // can fall past the load before the event. The mean moves only with usable
  // beats, so it is held a clock ahead of the chk that reads it, together
  // with its distance from i_base, which keeps i_base off the chk's path.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pre_gap_q   <= '0;
      land_mean_q <= '0;
      land_gap_q  <= '0;
    end else begin
      pre_gap_q <= base_wide - pre_wide;
      if (dir_up_i ? (load_mean_i < pre_mean_q) : (load_mean_i > pre_mean_q)) begin
        land_mean_q <= pre_mean_q;
        land_gap_q  <= base_wide - pre_wide;
      end else begin
        land_mean_q <= load_mean_i;
        land_gap_q  <= base_wide - mean_wide;
      end
    end
  end

  // BASE TERMS
  // The terms of i_base alone are registered from its next value, so that
  // they match i_base in every clock and the fit's overflow is a plain
  // comparison of di_cap.
  wide_load_t room_max_q;  // LoadMax - i_base
  wide_load_t room_min_q;  // LoadMin - i_base
  logic       short_max_up_q;
  logic       short_max_down_q;
  logic       short_min_up_q;
  logic       short_min_down_q;
  logic       base_at_min_q;
  wide_load_t room_max_d;
  wide_load_t room_min_d;

  assign room_max_d = LoadMax - wide_load_t'(i_base_d_i);
  assign room_min_d = LoadMin - wide_load_t'(i_base_d_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      room_max_q       <= LoadMax;
      room_min_q       <= LoadMin;
      short_max_up_q   <= LoadMax < -wide_load_t'(FitMargin);
      short_max_down_q <= LoadMax > wide_load_t'(FitMargin);
      short_min_up_q   <= LoadMin < -wide_load_t'(FitMargin);
      short_min_down_q <= LoadMin > wide_load_t'(FitMargin);
      base_at_min_q    <= 1'b0;
    end else begin
      room_max_q       <= room_max_d;
      room_min_q       <= room_min_d;
      short_max_up_q   <= room_max_d < -wide_load_t'(FitMargin);
      short_max_down_q <= room_max_d > wide_load_t'(FitMargin);
      short_min_up_q   <= room_min_d < -wide_load_t'(FitMargin);
      short_min_down_q <= room_min_d > wide_load_t'(FitMargin);
      base_at_min_q    <= wide_load_t'(i_base_d_i) == LoadMin;
    end
  end

  // fit overflow
  assign fit_over  = wide_load_t'(di_cap_i) > room_max_q;
  assign fit_under = wide_load_t'(di_cap_i) < room_min_q;

  always_comb begin
    if (fit_over) begin
      fit_base = isum_val_t'(room_max_q);
    end else if (fit_under) begin
      fit_base = isum_val_t'(room_min_q);
    end else begin
      fit_base = di_cap_i;
    end
  end

  // Only the sign of fit_pre is used. Where saturation would change it, the
  // pre-trip mean sits at the limit and equals the saturated fit, so the
  // landing's load is the same and fit_pre stays off the overflow's select.
  assign fit_pre = wide_load_t'(di_cap_i) + pre_gap_q;

  // Each comparison is formed for the sum and for both saturated ends, and
  // the overflow picks among the finished bits, so that the sum's carry
  // chain and the comparisons' run side by side.
  wide_load_t mean_sum;  // fit_load - land_mean_q, unsaturated
  logic       short_max;
  logic       short_min;
  logic       short_sum;
  logic       mean_max;
  logic       mean_min;
  logic       mean_sum_past;

  assign mean_sum = wide_load_t'(di_cap_i) + land_gap_q;

  always_comb begin
    if (dir_up_i) begin
      short_max     = short_max_up_q;
      short_min     = short_min_up_q;
      short_sum     = wide_load_t'(di_cap_i) < -wide_load_t'(FitMargin);
      mean_max      = LoadMax - land_wide > 0;
      mean_min      = LoadMin - land_wide > 0;
      mean_sum_past = mean_sum > 0;
      land_on_base  = fit_pre < 0;
    end else begin
      short_max     = short_max_down_q;
      short_min     = short_min_down_q;
      short_sum     = wide_load_t'(di_cap_i) > wide_load_t'(FitMargin);
      mean_max      = LoadMax - land_wide < 0;
      mean_min      = LoadMin - land_wide < 0;
      mean_sum_past = mean_sum < 0;
      land_on_base  = fit_pre > 0;
    end
  end

  always_comb begin
    if (fit_over) begin
      fit_short    = short_max;
      land_on_mean = mean_max;
    end else if (fit_under) begin
      fit_short    = short_min;
      land_on_mean = mean_min;
    end else begin
      fit_short    = short_sum;
      land_on_mean = mean_sum_past;
    end
  end

  assign land_load_o = land_on_mean ? land_mean_q : land_on_base ? pre_mean_q : fit_load;

  // The removal count takes the landing's load by name, and an unsaturated
  // fit from its two terms, so that no adder runs ahead of its subtraction.
  always_comb begin
    if (land_on_mean) begin
      land_pick_o = ExcessAtLandMean;
    end else if (land_on_base) begin
      land_pick_o = ExcessAtPre;
    end else if (fit_over) begin
      land_pick_o = ExcessAtMax;
    end else if (fit_under) begin
      land_pick_o = ExcessAtMin;
    end else begin
      land_pick_o = ExcessAtFit;
    end
  end

  assign land_mean_o = land_mean_q;
  assign pre_mean_o  = pre_mean_q;

  // TARGET AFTER A LANDING
  // With a wrong C_eff the observer and the fit both take a share of the
  // capacitor current for load. The load where the capacitor current is zero
  // needs no C_eff, and once the filtered summed current has passed it, a
  // landed working load follows every new value of it. Until then it follows
  // the held mean on a beat after one whose sum lay within FitMargin of it,
  // which stays within that distance for a C_eff off by less than a factor of
  // two. The sum is registered first to keep the compare off the request path.
  logic       restart_q;
  logic       zero_valid;
  isum_val_t  zero_load;
  logic       zero_scaled;
  logic       zero_fresh_q;  // a zero-current load not yet followed
  logic       zero_used_q;  // the working load has followed one in this event
  isum_val_t  sum_q;
  wide_load_t sum_gap;
  logic       agree_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      restart_q <= 1'b0;
    end else begin
      restart_q <= accept_i;
    end
  end

  // The filter restarts a clock after the trip, on the trip's working load.
  ag_cbs_seq_zero u_zero (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .inv_tau_i    (inv_tau_i),
      .restart_i    (restart_q),
      .start_i      (i_work_i),
      .ref_i        (i_base_i),
      .sample_i     (sample_i),
      .ts_i         (ts_i),
      .isum_i       (isum_i),
      .i_load_i     (i_load_i),
      .valid_o      (zero_valid),
      .load_o       (zero_load),
      .scaled_o     (zero_scaled),
      .scale_o      (scale_o)
  );

  assign sum_gap = wide_load_t'(sum_q) - land_wide;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_q        <= '0;
      agree_q      <= 1'b0;
      zero_fresh_q <= 1'b0;
      zero_used_q  <= 1'b0;
    end else begin
      if (sample_i) sum_q <= isum_i;
      agree_q <= sum_gap <= wide_load_t'(FitMargin) && sum_gap >= -wide_load_t'(FitMargin);
      if (accept_i) begin
        zero_fresh_q <= 1'b0;
        zero_used_q  <= 1'b0;
      end else begin
        if (zero_valid) begin
          zero_fresh_q <= 1'b1;
        end else if (follow_o) begin
          zero_fresh_q <= 1'b0;
        end
        if (follow_o && zero_fresh_q) zero_used_q <= 1'b1;
      end
    end
  end

  assign follow_o      = landed_i && sample_i && (zero_fresh_q || (agree_q && !zero_used_q));
  assign follow_load_o = zero_fresh_q ? zero_load : land_mean_q;
  assign scaled_o      = landed_i && zero_scaled;

  assign fit_ok_o      = !fit_short;
  assign land_o        = chk_bad_i && fit_ok_o;

  // ESTIMATE FROM THE NEXT WORKING LOAD
  // Every candidate of i_work_next is taken against i_base ahead of the
  // select, to keep the fit's comparisons out of the subtraction. The fit's
  // own difference is exact except at the most negative base, where the
  // negated base wraps and the sum saturates. The other candidates saturate
  // there in the same way.
  isum_val_t fit_est;
  isum_val_t base_est;
  isum_val_t mean_est;
  isum_val_t work_est;
  isum_val_t held_est;
  isum_val_t follow_est;
  isum_val_t land_est;

  assign fit_est = base_at_min_q ? isum_val_t'(LoadMin) : fit_base;
  assign base_est = sat_math#(ISumW)::add(pre_mean_q, -i_base_i);
  assign mean_est = sat_math#(ISumW)::add(load_mean_i, -i_base_i);
  assign work_est = sat_math#(ISumW)::add(i_work_i, -i_base_i);
  assign held_est = sat_math#(ISumW)::add(land_mean_q, -i_base_i);
  assign follow_est = sat_math#(ISumW)::add(follow_load_o, -i_base_i);
  assign land_est = land_on_mean ? held_est : land_on_base ? base_est : fit_est;

  always_comb begin
    if (land_o) begin
      est_next_o = land_est;
    end else if (take_mean_i) begin
      est_next_o = landed_i ? follow_est : mean_est;
    end else begin
      est_next_o = work_est;
    end
  end

  always_comb begin
    if (second_beat_i) begin
      i_work_next_o = sat_math#(ISumW)::add(trip_base_i, di_second_i);
    end else if (take_mean_i) begin
      i_work_next_o = landed_i ? follow_load_o : load_mean_i;
    end else begin
      i_work_next_o = i_work_i;
    end
  end

endmodule
