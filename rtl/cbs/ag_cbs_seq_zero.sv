// Load current where the capacitor current is zero, fitted from the observer without C_eff.
module ag_cbs_seq_zero
  import ag_pkg::*;
(
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic      [InvTauW-1:0] inv_tau_i,
    input  logic                    restart_i,  // accepted trip
    input  isum_val_t               start_i,    // trip's load estimate, with restart_i
    input  isum_val_t               ref_i,      // trip's i_base, with restart_i
    input  logic                    sample_i,   // usable beat
    input  ts_t                     ts_i,
    input  isum_val_t               isum_i,
    input  isum_val_t               i_load_i,
    output logic                    valid_o,    // a new load lies inside the summed currents seen
    output isum_val_t               load_o,
    output logic                    scaled_o,   // scale_o holds the ratio of a fit that gave a load
    output c_scale_t                scale_o     // stage's C over the programmed C_eff
);

  `include "ag_assert.svh"

  // WIDTHS
  localparam int unsigned AlphaW = 17;  // Q1.16, at most one
  localparam int unsigned AlphaFracW = 16;
  localparam int unsigned AlphaSliceW = 6;
  localparam int unsigned FiltFracW = 8;
  localparam int unsigned FiltW = ISumW + FiltFracW + 1;
  localparam int unsigned GapLowW = FiltW / 2;
  localparam int unsigned StepW = FiltW + AlphaW;
  localparam int unsigned PointW = 14;  // x and y, saturated
  localparam int unsigned CountW = 9;
  localparam int unsigned SumW = PointW + CountW;
  localparam int unsigned SqW = 2 * PointW;
  localparam int unsigned SqSumW = SqW + CountW;
  localparam int unsigned NumW = SumW + SqSumW + 1;
  localparam int unsigned DenW = 2 * SumW + 1;
  localparam int unsigned QuotW = ISumW + 1;

  typedef logic [8+InvTauW-1:0] rate_t;
  typedef logic signed [FiltW-1:0] filt_t;
  typedef logic signed [PointW-1:0] point_t;
  typedef logic [CountW-1:0] count_t;
  typedef logic signed [SumW-1:0] sum_t;
  typedef logic signed [SqSumW-1:0] sq_sum_t;
  typedef logic signed [NumW-1:0] num_t;
  typedef logic signed [DenW-1:0] den_t;
  typedef logic signed [QuotW-1:0] quot_t;

  localparam rate_t RateOne = rate_t'(1) << InvTauFracW;
  localparam count_t SkipSamples = count_t'(24);
  localparam count_t MinSamples = count_t'(16);
  localparam count_t MaxSamples = {CountW{1'b1}};
  localparam point_t PointMax = {1'b0, {(PointW - 1) {1'b1}}};
  localparam point_t PointMin = {1'b1, {(PointW - 1) {1'b0}}};
  localparam quot_t ScaleMin = quot_t'(1 << (CScaleFracW - 2));  // r of 4
  localparam quot_t ScaleMax = quot_t'(1 << (CScaleFracW + 2));  // r of 1/4

  function automatic point_t point_sat(input logic signed [ISumW:0] value);
    if (value > (ISumW + 1)'(PointMax)) return PointMax;
    if (value < (ISumW + 1)'(PointMin)) return PointMin;
    return point_t'(value);
  endfunction

  // FILTER RATE
  // The summed current is filtered as the observer filters the voltage, with
  // the rate dt inv_tau of each usable beat taken to 16 fraction bits. The
  // beat's gap in time is registered first, which keeps the timestamp's
  // subtraction off the product.
  ts_t                    last_ts_q;
  ts_t                    dt_q;
  rate_t                  rate;
  logic      [AlphaW-1:0] alpha_a_q;
  isum_val_t              isum_in_q;
  isum_val_t              load_in_q;
  isum_val_t              isum_a_q;
  isum_val_t              load_a_q;
  logic                   beat_in_q;
  logic                   beat_a_q;

  assign rate = rate_t'(dt_q[7:0]) * rate_t'(inv_tau_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_ts_q <= '0;
      dt_q      <= '0;
      isum_in_q <= '0;
      load_in_q <= '0;
      beat_in_q <= 1'b0;
      alpha_a_q <= '0;
      isum_a_q  <= '0;
      load_a_q  <= '0;
      beat_a_q  <= 1'b0;
    end else begin
      beat_in_q <= sample_i && !restart_i;
      if (sample_i) begin
        last_ts_q <= ts_i;
        dt_q      <= ts_i - last_ts_q;
        isum_in_q <= isum_i;
        load_in_q <= i_load_i;
      end

      beat_a_q <= beat_in_q && !restart_i;
      if (beat_in_q) begin
        isum_a_q <= isum_in_q;
        load_a_q <= load_in_q;
        if (dt_q[TsW-1:8] != '0 || rate >= RateOne) begin
          alpha_a_q <= AlphaW'(1) << AlphaFracW;
        end else begin
          alpha_a_q <= AlphaW'(rate >> (InvTauFracW - AlphaFracW));
        end
      end
    end
  end

  // FILTERED SUM AND THE POINT OF EACH BEAT
  // The observer takes i_load against v_c before the sample updates it, so
  // the point pairs i_load with the filtered sum before this beat's update.
  // Where the two are equal, the filtered capacitor current is zero whatever
  // C_eff is programmed. The filter restarts on the trip's own estimate, which
  // keeps the step's own transient small. The gap, the products of its two
  // halves with three 6-bit slices of alpha, three clocks to join them and the
  // update take a clock each, inside the eight clocks between valid samples.
  filt_t                   filt_q;
  isum_val_t               filt_whole;
  filt_t                   gap_b_q;
  logic      [AlphaW-1:0] alpha_b_q;
  logic        [GapLowW+AlphaSliceW-1:0] part_low_c_q[3];  // gap halves times each slice
  logic signed [FiltW-GapLowW+AlphaSliceW:0] part_high_c_q[3];
  logic signed [FiltW+AlphaSliceW:0] step_c_q[3];  // gap times each slice of alpha
  logic signed [StepW-AlphaSliceW-1:0] step_high_d_q;  // the upper two joined
  logic signed [FiltW+AlphaSliceW:0] step_low_d_q;
  logic signed [StepW-1:0] step_e_q;
  logic                    beat_b_q;
  logic                    beat_c_q;
  logic                    beat_d_q;
  logic                    beat_e_q;
  logic                    beat_f_q;
  logic [AlphaSliceW-1:0]  alpha_slice[3];
  point_t                  x_b_q;
  point_t                  y_b_q;
  isum_val_t               ref_q;
  count_t                  seen_q;  // usable beats since the trip

  assign filt_whole     = isum_val_t'(filt_q >>> FiltFracW);
  assign alpha_slice[0] = alpha_b_q[AlphaSliceW-1:0];
  assign alpha_slice[1] = alpha_b_q[2*AlphaSliceW-1:AlphaSliceW];
  assign alpha_slice[2] = AlphaSliceW'(alpha_b_q[AlphaW-1:2*AlphaSliceW]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      filt_q    <= '0;
      gap_b_q   <= '0;
      alpha_b_q <= '0;
      part_low_c_q  <= '{default: '0};
      part_high_c_q <= '{default: '0};
      step_c_q      <= '{default: '0};
      step_high_d_q <= '0;
      step_low_d_q  <= '0;
      step_e_q      <= '0;
      beat_b_q  <= 1'b0;
      beat_c_q  <= 1'b0;
      beat_d_q  <= 1'b0;
      beat_e_q  <= 1'b0;
      beat_f_q  <= 1'b0;
      x_b_q     <= '0;
      y_b_q     <= '0;
      ref_q     <= '0;
      seen_q    <= '0;
    end else if (restart_i) begin
      filt_q   <= FiltW'(start_i) <<< FiltFracW;
      beat_b_q <= 1'b0;
      beat_c_q <= 1'b0;
      beat_d_q <= 1'b0;
      beat_e_q <= 1'b0;
      beat_f_q <= 1'b0;
      ref_q    <= ref_i;
      seen_q   <= '0;
    end else begin
      beat_b_q <= beat_a_q;
      beat_c_q <= beat_b_q;
      beat_d_q <= beat_c_q;
      beat_e_q <= beat_d_q;
      beat_f_q <= beat_e_q;
      if (beat_a_q) begin
        gap_b_q   <= (FiltW'(isum_a_q) <<< FiltFracW) - filt_q;
        alpha_b_q <= alpha_a_q;
        x_b_q     <= point_sat((ISumW + 1)'(filt_whole) - (ISumW + 1)'(ref_q));
        y_b_q     <= point_sat((ISumW + 1)'(load_a_q) - (ISumW + 1)'(filt_whole));
        if (seen_q != MaxSamples) seen_q <= seen_q + count_t'(1);
      end
      if (beat_b_q) begin
        for (int i = 0; i < 3; i++) begin
          part_low_c_q[i]  <= gap_b_q[GapLowW-1:0] * alpha_slice[i];
          part_high_c_q[i] <= $signed(gap_b_q[FiltW-1:GapLowW]) * $signed({1'b0, alpha_slice[i]});
        end
      end
      if (beat_c_q) begin
        for (int i = 0; i < 3; i++) begin
          step_c_q[i] <= ((FiltW + AlphaSliceW + 1)'(part_high_c_q[i]) <<< GapLowW) +
              (FiltW + AlphaSliceW + 1)'({1'b0, part_low_c_q[i]});
        end
      end
      if (beat_d_q) begin
        step_high_d_q <= ((StepW - AlphaSliceW)'(step_c_q[2]) <<< AlphaSliceW) +
            (StepW - AlphaSliceW)'(step_c_q[1]);
        step_low_d_q  <= step_c_q[0];
      end
      if (beat_e_q) begin
        step_e_q <= (StepW'(step_high_d_q) <<< AlphaSliceW) + StepW'(step_low_d_q);
      end
      if (beat_f_q) begin
        filt_q <= filt_q + FiltW'(step_e_q >>> AlphaFracW);
      end
    end
  end

  // SUMS
  // The first beats after the trip still carry the step's transient and are
  // left out.
  logic                  take_b;
  logic                  take_c_q;
  logic signed [SqW-1:0] xx_c_q;
  logic signed [SqW-1:0] xy_c_q;
  point_t                x_c_q;
  point_t                y_c_q;
  count_t                n_q;
  sum_t                  sum_x_q;
  sum_t                  sum_y_q;
  sq_sum_t               sum_xx_q;
  sq_sum_t               sum_xy_q;
  point_t                x_min_q;
  point_t                x_max_q;
  logic                  take_d_q;

  assign take_b = beat_b_q && seen_q > SkipSamples && n_q != MaxSamples;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      take_c_q <= 1'b0;
      xx_c_q   <= '0;
      xy_c_q   <= '0;
      x_c_q    <= '0;
      y_c_q    <= '0;
      n_q      <= '0;
      sum_x_q  <= '0;
      sum_y_q  <= '0;
      sum_xx_q <= '0;
      sum_xy_q <= '0;
      x_min_q  <= PointMax;
      x_max_q  <= PointMin;
      take_d_q <= 1'b0;
    end else if (restart_i) begin
      take_c_q <= 1'b0;
      n_q      <= '0;
      sum_x_q  <= '0;
      sum_y_q  <= '0;
      sum_xx_q <= '0;
      sum_xy_q <= '0;
      x_min_q  <= PointMax;
      x_max_q  <= PointMin;
      take_d_q <= 1'b0;
    end else begin
      take_c_q <= take_b;
      take_d_q <= take_c_q;
      if (take_b) begin
        xx_c_q <= x_b_q * x_b_q;
        xy_c_q <= x_b_q * y_b_q;
        x_c_q  <= x_b_q;
        y_c_q  <= y_b_q;
      end
      if (take_c_q) begin
        n_q      <= n_q + count_t'(1);
        sum_x_q  <= sum_x_q + SumW'(x_c_q);
        sum_y_q  <= sum_y_q + SumW'(y_c_q);
        sum_xx_q <= sum_xx_q + SqSumW'(xx_c_q);
        sum_xy_q <= sum_xy_q + SqSumW'(xy_c_q);
        if (x_c_q < x_min_q) x_min_q <= x_c_q;
        if (x_c_q > x_max_q) x_max_q <= x_c_q;
      end
    end
  end

  // LEAST SQUARES
  // The points lie on y = -r (x - load) with r the ratio of the programmed
  // C_eff to the stage's, so load = (Sy Sxx - Sx Sxy) / (Sx Sy - n Sxy) and
  // 1 / r = (n Sxx - Sx Sx) / (Sx Sy - n Sxy). The sums are copied once they
  // are complete and cut into 12-bit slices, the top slice signed. The slice
  // products are gathered by weight and joined over the next clocks, and the
  // numerator's last add is split at bit 30 with its carry registered.
  localparam int unsigned SliceW = 12;
  localparam int unsigned SumTopW = SumW - SliceW;
  localparam int unsigned SqTopW = SqSumW - 2 * SliceW;
  localparam int unsigned MulW = 28;  // slice products and their sums by weight
  localparam int unsigned JoinW = MulW + SliceW + 1;
  localparam int unsigned NumLowW = 30;
  localparam int unsigned NumHighW = NumW - NumLowW;

  typedef logic signed [MulW-1:0] mul_t;
  typedef logic signed [JoinW-1:0] join_t;
  typedef logic signed [SliceW:0] slice_t;  // unsigned slice, sign bit added

  sum_t      sx_o_q;
  (* keep *) sum_t sx_xy_o_q;  // copy of sx_o_q for the products with Sxy
  sum_t      sy_o_q;
  (* keep *) sum_t sy_xx_o_q;  // copy of sy_o_q for the products with Sxx
  sq_sum_t   sxx_o_q;
  sq_sum_t   sxy_o_q;
  count_t    n_o_q;
  logic      ready_o_q;
  slice_t    x_low;
  logic signed [SumTopW-1:0] x_top;
  slice_t    x_xy_low;
  logic signed [SumTopW-1:0] x_xy_top;
  slice_t    y_low;
  logic signed [SumTopW-1:0] y_top;
  slice_t    y_xx_low;
  logic signed [SumTopW-1:0] y_xx_top;
  slice_t    xx_slice[2];
  logic signed [SqTopW-1:0] xx_top;
  slice_t    xy_slice[2];
  logic signed [SqTopW-1:0] xy_top;
  logic signed [CountW:0] count;

  assign x_low       = $signed({1'b0, sx_o_q[SliceW-1:0]});
  assign x_top       = sx_o_q[SumW-1:SliceW];
  assign x_xy_low    = $signed({1'b0, sx_xy_o_q[SliceW-1:0]});
  assign x_xy_top    = sx_xy_o_q[SumW-1:SliceW];
  assign y_low       = $signed({1'b0, sy_o_q[SliceW-1:0]});
  assign y_top       = sy_o_q[SumW-1:SliceW];
  assign y_xx_low    = $signed({1'b0, sy_xx_o_q[SliceW-1:0]});
  assign y_xx_top    = sy_xx_o_q[SumW-1:SliceW];
  assign xx_slice[0] = $signed({1'b0, sxx_o_q[SliceW-1:0]});
  assign xx_slice[1] = $signed({1'b0, sxx_o_q[2*SliceW-1:SliceW]});
  assign xx_top      = sxx_o_q[SqSumW-1:2*SliceW];
  assign xy_slice[0] = $signed({1'b0, sxy_o_q[SliceW-1:0]});
  assign xy_slice[1] = $signed({1'b0, sxy_o_q[2*SliceW-1:SliceW]});
  assign xy_top      = sxy_o_q[SqSumW-1:2*SliceW];
  assign count       = $signed({1'b0, n_o_q});

  // Slice products, indexed by the weight of the square sum's slice
  mul_t  sy_low_xx_p_q[3];  // Sy's low slice times Sxx's
  mul_t  sy_top_xx_p_q[3];
  mul_t  sx_low_xy_p_q[3];
  mul_t  sx_top_xy_p_q[3];
  mul_t  n_xy_p_q[3];
  mul_t  n_xx_p_q[3];
  mul_t  sx_sy_ll_p_q;
  mul_t  sx_sy_lt_p_q;
  mul_t  sx_sy_tl_p_q;
  mul_t  sx_sy_tt_p_q;
  mul_t  sx_sx_ll_p_q;
  mul_t  sx_sx_lt_p_q;
  mul_t  sx_sx_tt_p_q;
  logic  ready_p_q;

  // Sums by weight: 2^0, 2^12, 2^24 and 2^36
  mul_t  num_t_q[4];
  mul_t  den_t_q[3];
  mul_t  spread_t_q[3];
  logic  ready_t_q;

  // Joined at weights 2^0 and 2^24
  join_t num_j_q[2];
  join_t den_j_q[2];
  join_t spread_j_q[2];
  logic  ready_j_q;

  // Numerator's low bits with their carry, and the other results
  logic [NumLowW:0] num_low_s_q;
  logic [NumHighW-1:0] num_high_a_s_q;
  logic [NumHighW-1:0] num_high_b_s_q;
  den_t  den_s_q;
  den_t  spread_s_q;  // n Sxx - Sx Sx
  logic  ready_s_q;

  num_t  num_u_q;
  den_t  den_u_q;
  den_t  spread_u_q;
  logic  ready_u_q;

  num_t  num_wide_a;
  num_t  num_wide_b;

  assign num_wide_a = NumW'(num_j_q[0]);
  assign num_wide_b = NumW'(num_j_q[1]) <<< (2 * SliceW);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sx_o_q         <= '0;
      sx_xy_o_q      <= '0;
      sy_o_q         <= '0;
      sy_xx_o_q      <= '0;
      sxx_o_q        <= '0;
      sxy_o_q        <= '0;
      n_o_q          <= '0;
      ready_o_q      <= 1'b0;
      sy_low_xx_p_q  <= '{default: '0};
      sy_top_xx_p_q  <= '{default: '0};
      sx_low_xy_p_q  <= '{default: '0};
      sx_top_xy_p_q  <= '{default: '0};
      n_xy_p_q       <= '{default: '0};
      n_xx_p_q       <= '{default: '0};
      sx_sy_ll_p_q   <= '0;
      sx_sy_lt_p_q   <= '0;
      sx_sy_tl_p_q   <= '0;
      sx_sy_tt_p_q   <= '0;
      sx_sx_ll_p_q   <= '0;
      sx_sx_lt_p_q   <= '0;
      sx_sx_tt_p_q   <= '0;
      ready_p_q      <= 1'b0;
      num_t_q        <= '{default: '0};
      den_t_q        <= '{default: '0};
      spread_t_q     <= '{default: '0};
      ready_t_q      <= 1'b0;
      num_j_q        <= '{default: '0};
      den_j_q        <= '{default: '0};
      spread_j_q     <= '{default: '0};
      ready_j_q      <= 1'b0;
      num_low_s_q    <= '0;
      num_high_a_s_q <= '0;
      num_high_b_s_q <= '0;
      den_s_q        <= '0;
      spread_s_q     <= '0;
      ready_s_q      <= 1'b0;
      num_u_q        <= '0;
      den_u_q        <= '0;
      spread_u_q     <= '0;
      ready_u_q      <= 1'b0;
    end else begin
      // Copy of the sums
      ready_o_q <= take_d_q && !restart_i && n_q >= MinSamples;
      if (take_d_q) begin
        sx_o_q    <= sum_x_q;
        sx_xy_o_q <= sum_x_q;
        sy_o_q    <= sum_y_q;
        sy_xx_o_q <= sum_y_q;
        sxx_o_q   <= sum_xx_q;
        sxy_o_q   <= sum_xy_q;
        n_o_q     <= n_q;
      end

      // Slice products
      ready_p_q <= ready_o_q && !restart_i;
      for (int i = 0; i < 2; i++) begin
        sy_low_xx_p_q[i] <= MulW'(y_xx_low) * MulW'(xx_slice[i]);
        sy_top_xx_p_q[i] <= MulW'(y_xx_top) * MulW'(xx_slice[i]);
        sx_low_xy_p_q[i] <= MulW'(x_xy_low) * MulW'(xy_slice[i]);
        sx_top_xy_p_q[i] <= MulW'(x_xy_top) * MulW'(xy_slice[i]);
        n_xy_p_q[i]      <= MulW'(count) * MulW'(xy_slice[i]);
        n_xx_p_q[i]      <= MulW'(count) * MulW'(xx_slice[i]);
      end
      sy_low_xx_p_q[2] <= MulW'(y_xx_low) * MulW'(xx_top);
      sy_top_xx_p_q[2] <= MulW'(y_xx_top) * MulW'(xx_top);
      sx_low_xy_p_q[2] <= MulW'(x_xy_low) * MulW'(xy_top);
      sx_top_xy_p_q[2] <= MulW'(x_xy_top) * MulW'(xy_top);
      n_xy_p_q[2]      <= MulW'(count) * MulW'(xy_top);
      n_xx_p_q[2]      <= MulW'(count) * MulW'(xx_top);
      sx_sy_ll_p_q     <= MulW'(x_low) * MulW'(y_low);
      sx_sy_lt_p_q     <= MulW'(x_low) * MulW'(y_top);
      sx_sy_tl_p_q     <= MulW'(x_top) * MulW'(y_low);
      sx_sy_tt_p_q     <= MulW'(x_top) * MulW'(y_top);
      sx_sx_ll_p_q     <= MulW'(x_low) * MulW'(x_low);
      sx_sx_lt_p_q     <= MulW'(x_low) * MulW'(x_top);
      sx_sx_tt_p_q     <= MulW'(x_top) * MulW'(x_top);

      // Sums by weight
      ready_t_q     <= ready_p_q && !restart_i;
      num_t_q[0]    <= sy_low_xx_p_q[0] - sx_low_xy_p_q[0];
      num_t_q[1]    <= (sy_low_xx_p_q[1] + sy_top_xx_p_q[0]) - (sx_low_xy_p_q[1] + sx_top_xy_p_q[0]);
      num_t_q[2]    <= (sy_low_xx_p_q[2] + sy_top_xx_p_q[1]) - (sx_low_xy_p_q[2] + sx_top_xy_p_q[1]);
      num_t_q[3]    <= sy_top_xx_p_q[2] - sx_top_xy_p_q[2];
      den_t_q[0]    <= sx_sy_ll_p_q - n_xy_p_q[0];
      den_t_q[1]    <= (sx_sy_lt_p_q + sx_sy_tl_p_q) - n_xy_p_q[1];
      den_t_q[2]    <= sx_sy_tt_p_q - n_xy_p_q[2];
      spread_t_q[0] <= n_xx_p_q[0] - sx_sx_ll_p_q;
      spread_t_q[1] <= n_xx_p_q[1] - (sx_sx_lt_p_q <<< 1);
      spread_t_q[2] <= n_xx_p_q[2] - sx_sx_tt_p_q;

      // Joined by pairs
      ready_j_q     <= ready_t_q && !restart_i;
      num_j_q[0]    <= JoinW'(num_t_q[0]) + (JoinW'(num_t_q[1]) <<< SliceW);
      num_j_q[1]    <= JoinW'(num_t_q[2]) + (JoinW'(num_t_q[3]) <<< SliceW);
      den_j_q[0]    <= JoinW'(den_t_q[0]) + (JoinW'(den_t_q[1]) <<< SliceW);
      den_j_q[1]    <= JoinW'(den_t_q[2]);
      spread_j_q[0] <= JoinW'(spread_t_q[0]) + (JoinW'(spread_t_q[1]) <<< SliceW);
      spread_j_q[1] <= JoinW'(spread_t_q[2]);

      // Results, exact in their widths although the shifted terms are wider
      ready_s_q      <= ready_j_q && !restart_i;
      num_low_s_q    <= {1'b0, num_wide_a[NumLowW-1:0]} + {1'b0, num_wide_b[NumLowW-1:0]};
      num_high_a_s_q <= num_wide_a[NumW-1:NumLowW];
      num_high_b_s_q <= num_wide_b[NumW-1:NumLowW];
      den_s_q        <= DenW'(den_j_q[0]) + (DenW'(den_j_q[1]) <<< (2 * SliceW));
      spread_s_q     <= DenW'(spread_j_q[0]) + (DenW'(spread_j_q[1]) <<< (2 * SliceW));

      ready_u_q  <= ready_s_q && !restart_i;
      num_u_q    <= {num_high_a_s_q + num_high_b_s_q + NumHighW'(num_low_s_q[NumLowW]),
                     num_low_s_q[NumLowW-1:0]};
      den_u_q    <= den_s_q;
      spread_u_q <= spread_s_q;
    end
  end

  // DIVIDER ENTRY
  // Both quotients share the divider, the load first and its ratio a clock
  // later. A load that meets a ratio goes first and that ratio is dropped,
  // which only beats in consecutive clocks could cause. The operands are
  // registered so that the select stays off the divider's first adder.
  logic  load_go;
  logic  ratio_q;  // the ratio of the load that went in the clock before
  num_t  ratio_num_q;
  logic  [DenW-2:0] ratio_den_q;
  logic  div_valid_q;
  num_t  div_num_q;
  logic  [DenW-2:0] div_den_q;
  logic  div_scale_q;
  logic  quot_valid;
  quot_t quot;
  logic  quot_scale;  // the quotient is 1 / r

  assign load_go = ready_u_q && den_u_q > 0 && !restart_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ratio_q     <= 1'b0;
      ratio_num_q <= '0;
      ratio_den_q <= '0;
      div_valid_q <= 1'b0;
      div_num_q   <= '0;
      div_den_q   <= '0;
      div_scale_q <= 1'b0;
    end else begin
      ratio_q     <= load_go;
      ratio_num_q <= NumW'(spread_u_q) <<< CScaleFracW;
      ratio_den_q <= den_u_q[DenW-2:0];
      div_valid_q <= load_go || (ratio_q && !restart_i);
      div_num_q   <= load_go ? num_u_q : ratio_num_q;
      div_den_q   <= load_go ? den_u_q[DenW-2:0] : ratio_den_q;
      div_scale_q <= !load_go;
    end
  end

  ag_tdet_divide #(
      .NumW    (NumW),
      .DenW    (DenW - 1),
      .NumShift(0),
      .DenShift(0),
      .OutW    (QuotW),
      .TagW    (1),
      .NumLag  (0),
      .Wide    (1'b1)
  ) u_divide (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(div_valid_q),
      .num_i  (div_num_q),
      .den_i  (div_den_q),
      .tag_i  (div_scale_q),
      .valid_o(quot_valid),
      .quot_o (quot),
      .tag_o  (quot_scale)
  );

  // RESULT
  // A load outside the filtered sums seen so far would be extrapolated from
  // points on one side of it, where the noise and the transient weigh most,
  // so only a load that the filtered sum has passed is given. Its ratio
  // follows a clock later and is kept until the next trip, limited to r
  // between 1/4 and 4. The range is read six clocks late, the clocks that
  // the fit and its divider gained after the sums when their stages were
  // split, so that it covers the same beats as before that split.
  localparam int unsigned RangeLag = 6;

  logic   restart_seen_q;  // a restart came while a quotient was under way
  point_t range_min_q[RangeLag];
  point_t range_max_q[RangeLag];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < RangeLag; i++) begin
        range_min_q[i] <= PointMax;
        range_max_q[i] <= PointMin;
      end
    end else begin
      range_min_q[0] <= x_min_q;
      range_max_q[0] <= x_max_q;
      for (int i = 1; i < RangeLag; i++) begin
        range_min_q[i] <= range_min_q[i-1];
        range_max_q[i] <= range_max_q[i-1];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      restart_seen_q <= 1'b0;
      valid_o        <= 1'b0;
      load_o         <= '0;
      scaled_o       <= 1'b0;
      scale_o        <= '0;
    end else begin
      if (restart_i) begin
        restart_seen_q <= 1'b1;
      end else if (div_valid_q && !div_scale_q) begin
        restart_seen_q <= 1'b0;
      end
      valid_o <= quot_valid && !quot_scale && !restart_i && !restart_seen_q &&
          quot >= QuotW'(range_min_q[RangeLag-1]) && quot <= QuotW'(range_max_q[RangeLag-1]);
      if (quot_valid && !quot_scale) begin
        load_o <= sat_math#(ISumW)::add(ref_q, isum_val_t'(quot));
      end
      if (restart_i) begin
        scaled_o <= 1'b0;
      end else if (quot_valid && quot_scale && valid_o && !restart_seen_q) begin
        scaled_o <= 1'b1;
        if (quot < ScaleMin) begin
          scale_o <= CScaleW'(ScaleMin);
        end else if (quot > ScaleMax) begin
          scale_o <= CScaleW'(ScaleMax);
        end else begin
          scale_o <= CScaleW'(quot);
        end
      end
    end
  end

  // CHECKS
  `AG_ASSERT_NEVER(CountRange_A, n_q > seen_q)
  `AG_ASSERT_KNOWN(ValidKnown_A, valid_o)
  `AG_ASSERT_KNOWN(ScaledKnown_A, scaled_o)
  `AG_ASSERT_NEVER(ScaleRange_A,
                   scaled_o && (scale_o < CScaleW'(ScaleMin) || scale_o > CScaleW'(ScaleMax)))
  `AG_COVER(CoverLoad_A, valid_o)
  `AG_COVER(CoverScale_A, scaled_o)

endmodule
