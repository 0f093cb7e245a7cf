// Working load of the next request, and where the override lands after a plausibility fault.
module ag_cbs_seq_land
  import ag_pkg::*;
(
    input  logic      dir_up_i,
    input  isum_val_t i_base_i,       // load before the event
    input  isum_val_t i_work_i,       // working load of the event
    input  isum_val_t load_mean_i,    // observed load mean
    input  isum_val_t di_cap_i,       // capacitor fit of the step, with chk
    input  logic      chk_bad_i,
    input  logic      take_mean_i,    // the working load follows the load mean
    input  logic      second_beat_i,
    input  isum_val_t trip_base_i,    // the detector's base load, with a second step
    input  isum_val_t di_second_i,
    output logic      fit_ok_o,
    output logic      land_o,
    output isum_val_t land_load_o,
    output isum_val_t est_next_o,     // i_work_next - i_base, saturated, without a second step
    output isum_val_t i_work_next_o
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

  localparam wide_load_t LoadMax = wide_load_t'({1'b0, {(ISumW - 1) {1'b1}}});
  localparam wide_load_t LoadMin = wide_load_t'(isum_val_t'({1'b1, {(ISumW - 1) {1'b0}}}));

  isum_val_t  fit_load;
  wide_load_t fit_sum;  // not saturated
  logic       fit_over;
  logic       fit_under;
  wide_load_t fit_base;  // fit_load - i_base
  wide_load_t fit_mean;  // fit_load - load_mean
  wide_load_t base_wide;
  wide_load_t mean_wide;
  logic       fit_short;  // fit on the far side of the load before the event
  logic       land_on_base;
  logic       land_on_mean;

  assign fit_load  = sat_math#(ISumW)::add(i_base_i, di_cap_i);
  assign base_wide = wide_load_t'(i_base_i);
  assign mean_wide = wide_load_t'(load_mean_i);

  // The differences come from the unsaturated sum, and the overflow picks the
  // saturated fit's own, so the fit's adder runs beside the comparisons
  // instead of ahead of them.
  assign fit_sum   = base_wide + wide_load_t'(di_cap_i);
  assign fit_over  = fit_sum > LoadMax;
  assign fit_under = fit_sum < LoadMin;

  always_comb begin
    if (fit_over) begin
      fit_base = LoadMax - base_wide;
      fit_mean = LoadMax - mean_wide;
    end else if (fit_under) begin
      fit_base = LoadMin - base_wide;
      fit_mean = LoadMin - mean_wide;
    end else begin
      fit_base = wide_load_t'(di_cap_i);
      fit_mean = base_wide + wide_load_t'(di_cap_i) - mean_wide;
    end
  end

  always_comb begin
    if (dir_up_i) begin
      fit_short    = fit_base < -wide_load_t'(FitMargin);
      land_on_base = fit_base < 0;
      land_on_mean = fit_mean > 0;
    end else begin
      fit_short    = fit_base > wide_load_t'(FitMargin);
      land_on_base = fit_base > 0;
      land_on_mean = fit_mean < 0;
    end
  end

  assign land_load_o = land_on_mean ? load_mean_i : land_on_base ? i_base_i : fit_load;

  assign fit_ok_o = !fit_short;
  assign land_o = chk_bad_i && fit_ok_o;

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
  isum_val_t land_est;
  logic      base_at_min;

  assign base_at_min = base_wide == LoadMin;
  assign fit_est = base_at_min ? isum_val_t'(LoadMin) : isum_val_t'(fit_base);
  assign base_est = base_at_min ? isum_val_t'(LoadMin) : '0;
  assign mean_est = sat_math#(ISumW)::add(load_mean_i, -i_base_i);
  assign work_est = sat_math#(ISumW)::add(i_work_i, -i_base_i);
  assign land_est = land_on_mean ? mean_est : land_on_base ? base_est : fit_est;

  always_comb begin
    if (land_o) begin
      est_next_o = land_est;
    end else if (take_mean_i) begin
      est_next_o = mean_est;
    end else begin
      est_next_o = work_est;
    end
  end

  always_comb begin
    if (second_beat_i) begin
      i_work_next_o = sat_math#(ISumW)::add(trip_base_i, di_second_i);
    end else if (take_mean_i) begin
      i_work_next_o = load_mean_i;
    end else begin
      i_work_next_o = i_work_i;
    end
  end

endmodule
