// Trip estimate, input headroom and the duty held for the next event.
module ag_cbs_seq_trip
  import ag_pkg::*;
(
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    run_i,
    input  isum_val_t               i_base_i,
    input  isum_val_t               di_cur_i,
    input  logic      [InvTauW-1:0] inv_tau_i,
    input  logic                    vin_valid_i,
    input  vincode_t                vin_code_i,
    input  vcode_t                  vref_i,
    input  logic      [       15:0] headroom_mv_i,
    input  logic                    beat_ok_i,
    input  logic                    in_band_i,
    input  duty_t                   pre_duty_i,
    output isum_val_t               i_trip_o,
    output vincode_t                vin_code_o,
    output logic                    headroom_low_o,
    output duty_t                   band_duty_o
);

  `include "ag_assert.svh"

  localparam int unsigned HeadroomW = 18;

  typedef logic signed [HeadroomW-1:0] headroom_t;

  // TRIP ESTIMATE
  // The observer takes the capacitor's discharge between the step and the
  // first sample that sees it for load current, so di_cur overstates a step by
  // up to a sample period over ESR C_eff. We take that bound off. The factor
  // is registered from the plant terms to keep the trip path short.
  localparam int unsigned DerateW = 5;  // Q0.8, at most 31 / 256
  localparam int unsigned DerateFracW = 8;
  localparam int unsigned DerateFullW = InvTauW + 4;
  localparam int unsigned DerateLsb = InvTauFracW - DerateFracW;
  localparam int unsigned TripSumW = ISumW + DerateFracW + 2;

  typedef logic signed [TripSumW-1:0] trip_sum_t;

  logic      [DerateFullW-1:0] derate_full;
  logic      [    DerateW-1:0] derate_q;
  trip_sum_t                   trip_sum;
  logic      [        ISumW:0] pair_sum;

  assign derate_full = DerateFullW'(inv_tau_i) * DerateFullW'(StrobeClocks);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      derate_q <= '0;
    end else if (derate_full[DerateFullW-1:DerateLsb+DerateW] != '0) begin
      derate_q <= '1;
    end else begin
      derate_q <= derate_full[DerateLsb+DerateW-1:DerateLsb];
    end
  end

  // One sum, so that the product and both terms share a single carry chain.
  // The result lies between i_base and i_base + di_cur, so it saturates only
  // where that sum does, which is known before the long carry settles.
  assign trip_sum = (trip_sum_t'(i_base_i) <<< DerateFracW)
      + (trip_sum_t'(di_cur_i) <<< DerateFracW)
      - trip_sum_t'(di_cur_i) * trip_sum_t'({1'b0, derate_q});
  assign pair_sum = {i_base_i[ISumW-1], i_base_i} + {di_cur_i[ISumW-1], di_cur_i};

  always_comb begin
    if (pair_sum[ISumW] == pair_sum[ISumW-1]) begin
      i_trip_o = trip_sum[DerateFracW+:ISumW];
    end else if (pair_sum[ISumW]) begin
      i_trip_o = ISumMin;
    end else begin
      i_trip_o = ISumMax;
    end
  end

  // INPUT VOLTAGE AND HEADROOM
  vincode_t  vin_code_q;
  logic      headroom_low_q;
  headroom_t headroom;

  assign headroom = headroom_t'({vin_code_q, 2'b00}) - headroom_t'(vref_i[VCodeW-1:VoutMvPerLsbShift]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vin_code_q     <= '0;
      headroom_low_q <= 1'b1;
    end else begin
      if (vin_valid_i) begin
        vin_code_q <= vin_code_i;
      end
      headroom_low_q <= headroom < headroom_t'(headroom_mv_i);
    end
  end

  assign vin_code_o     = vin_code_q;
  assign headroom_low_o = headroom_low_q;

  // DUTY BEFORE THE BAND WAS LEFT
  // A step whose ESR jump stays under the threshold trips only once the droop
  // has crept over it, and by then the compensator has answered the droop for
  // several updates. The pre-event duty therefore stops with the first valid
  // sample outside the settle band.
  logic  last_in_band_q;
  logic  band_take_q;
  duty_t band_duty_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_in_band_q <= 1'b0;
      band_take_q    <= 1'b0;
      band_duty_q    <= '0;
    end else begin
      if (beat_ok_i) begin
        last_in_band_q <= in_band_i;
      end
      band_take_q <= beat_ok_i && last_in_band_q;
      if (band_take_q || !run_i) begin
        band_duty_q <= pre_duty_i;
      end
    end
  end

  assign band_duty_o = band_duty_q;

  // Dropped bits of the derating product, the trip sum and the reference
  logic unused_bits;
  assign unused_bits = ^{derate_full[DerateLsb-1:0], trip_sum[DerateFracW-1:0],
                         trip_sum[TripSumW-1:DerateFracW+ISumW], vref_i[VoutMvPerLsbShift-1:0]};

endmodule
