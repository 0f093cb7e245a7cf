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
  localparam int unsigned FiltFracW = 8;
  localparam int unsigned FiltW = ISumW + FiltFracW + 1;
  localparam int unsigned StepW = FiltW + AlphaW;
  localparam int unsigned PointW = 14;  // x and y, saturated
  localparam int unsigned CountW = 9;
  localparam int unsigned SumW = PointW + CountW;
  localparam int unsigned SqW = 2 * PointW;
  localparam int unsigned SqSumW = SqW + CountW;
  localparam int unsigned HalfW = SqSumW / 2;
  localparam int unsigned PartW = SumW + HalfW + 1;
  localparam int unsigned ProdW = SumW + SqSumW;
  localparam int unsigned NumW = ProdW + 1;
  localparam int unsigned SyLowW = SumW / 2;
  localparam int unsigned CrossW = 2 * SumW;
  localparam int unsigned DenW = CrossW + 1;
  localparam int unsigned QuotW = ISumW + 1;

  typedef logic [8+InvTauW-1:0] rate_t;
  typedef logic signed [FiltW-1:0] filt_t;
  typedef logic signed [PointW-1:0] point_t;
  typedef logic [CountW-1:0] count_t;
  typedef logic signed [SumW-1:0] sum_t;
  typedef logic signed [SqSumW-1:0] sq_sum_t;
  typedef logic signed [PartW-1:0] part_t;
  typedef logic signed [ProdW-1:0] prod_t;
  typedef logic signed [NumW-1:0] num_t;
  typedef logic signed [CrossW-1:0] cross_t;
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
  // the rate dt inv_tau of each usable beat taken to 16 fraction bits.
  ts_t                    last_ts_q;
  ts_t                    dt;
  rate_t                  rate;
  logic      [AlphaW-1:0] alpha_a_q;
  isum_val_t              isum_a_q;
  isum_val_t              load_a_q;
  logic                   beat_a_q;

  assign dt   = ts_i - last_ts_q;
  assign rate = rate_t'(dt[7:0]) * rate_t'(inv_tau_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_ts_q <= '0;
      alpha_a_q <= '0;
      isum_a_q  <= '0;
      load_a_q  <= '0;
      beat_a_q  <= 1'b0;
    end else begin
      beat_a_q <= sample_i && !restart_i;
      if (sample_i) begin
        last_ts_q <= ts_i;
        isum_a_q  <= isum_i;
        load_a_q  <= i_load_i;
        if (dt[TsW-1:8] != '0 || rate >= RateOne) begin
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
  // keeps the step's own transient small.
  filt_t                   filt_q;
  isum_val_t               filt_whole;
  logic signed [FiltW-1:0] filt_gap;
  logic signed [StepW-1:0] step_b_q;
  logic                    beat_b_q;
  point_t                  x_b_q;
  point_t                  y_b_q;
  isum_val_t               ref_q;
  count_t                  seen_q;  // usable beats since the trip

  assign filt_whole = isum_val_t'(filt_q >>> FiltFracW);
  assign filt_gap   = (FiltW'(isum_a_q) <<< FiltFracW) - filt_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      filt_q   <= '0;
      step_b_q <= '0;
      beat_b_q <= 1'b0;
      x_b_q    <= '0;
      y_b_q    <= '0;
      ref_q    <= '0;
      seen_q   <= '0;
    end else if (restart_i) begin
      filt_q   <= FiltW'(start_i) <<< FiltFracW;
      beat_b_q <= 1'b0;
      ref_q    <= ref_i;
      seen_q   <= '0;
    end else begin
      beat_b_q <= beat_a_q;
      if (beat_a_q) begin
        step_b_q <= StepW'(filt_gap) * $signed({1'b0, alpha_a_q});
        x_b_q    <= point_sat((ISumW + 1)'(filt_whole) - (ISumW + 1)'(ref_q));
        y_b_q    <= point_sat((ISumW + 1)'(load_a_q) - (ISumW + 1)'(filt_whole));
        if (seen_q != MaxSamples) seen_q <= seen_q + count_t'(1);
      end
      if (beat_b_q) begin
        filt_q <= filt_q + FiltW'(step_b_q >>> AlphaFracW);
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
  // 1 / r = (n Sxx - Sx Sx) / (Sx Sy - n Sxy). The wide products are formed
  // from halves of the square sums and of Sx and Sy, and joined a clock later.
  logic        [       HalfW-1:0] xx_low;
  logic signed [SqSumW-HalfW-1:0] xx_high;
  logic        [       HalfW-1:0] xy_low;
  logic signed [SqSumW-HalfW-1:0] xy_high;
  logic        [      SyLowW-1:0] sy_low;
  logic signed [ SumW-SyLowW-1:0] sy_high;
  logic        [      SyLowW-1:0] sx_low;
  logic signed [ SumW-SyLowW-1:0] sx_high;
  part_t                          a_low_e_q;
  part_t                          a_high_e_q;
  part_t                          b_low_e_q;
  part_t                          b_high_e_q;
  cross_t                         c_low_e_q;
  cross_t                         c_high_e_q;
  part_t                          d_low_e_q;
  part_t                          d_high_e_q;
  part_t                          e_low_e_q;
  part_t                          e_high_e_q;
  cross_t                         f_low_e_q;
  cross_t                         f_high_e_q;
  logic                           ready_e_q;
  prod_t                          a_f_q;
  prod_t                          b_f_q;
  cross_t                         c_f_q;
  cross_t                         d_f_q;
  prod_t                          e_f_q;
  cross_t                         f_f_q;
  logic                           ready_f_q;
  num_t                           num_g_q;
  den_t                           den_g_q;
  num_t                           spread_g_q;  // n Sxx - Sx Sx
  logic                           ready_g_q;
  num_t                           spread_h_q;
  logic        [        DenW-2:0] den_h_q;  // above zero
  logic                           ready_h_q;

  assign xx_low  = sum_xx_q[HalfW-1:0];
  assign xx_high = sum_xx_q[SqSumW-1:HalfW];
  assign xy_low  = sum_xy_q[HalfW-1:0];
  assign xy_high = sum_xy_q[SqSumW-1:HalfW];
  assign sy_low  = sum_y_q[SyLowW-1:0];
  assign sy_high = sum_y_q[SumW-1:SyLowW];
  assign sx_low  = sum_x_q[SyLowW-1:0];
  assign sx_high = sum_x_q[SumW-1:SyLowW];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_low_e_q  <= '0;
      a_high_e_q <= '0;
      b_low_e_q  <= '0;
      b_high_e_q <= '0;
      c_low_e_q  <= '0;
      c_high_e_q <= '0;
      d_low_e_q  <= '0;
      d_high_e_q <= '0;
      e_low_e_q  <= '0;
      e_high_e_q <= '0;
      f_low_e_q  <= '0;
      f_high_e_q <= '0;
      ready_e_q  <= 1'b0;
      a_f_q      <= '0;
      b_f_q      <= '0;
      c_f_q      <= '0;
      d_f_q      <= '0;
      e_f_q      <= '0;
      f_f_q      <= '0;
      ready_f_q  <= 1'b0;
      num_g_q    <= '0;
      den_g_q    <= '0;
      spread_g_q <= '0;
      ready_g_q  <= 1'b0;
      spread_h_q <= '0;
      den_h_q    <= '0;
      ready_h_q  <= 1'b0;
    end else begin
      ready_e_q <= take_d_q && !restart_i && n_q >= MinSamples;
      if (take_d_q) begin
        a_low_e_q  <= PartW'(sum_y_q) * $signed({1'b0, xx_low});
        a_high_e_q <= PartW'(sum_y_q) * PartW'(xx_high);
        b_low_e_q  <= PartW'(sum_x_q) * $signed({1'b0, xy_low});
        b_high_e_q <= PartW'(sum_x_q) * PartW'(xy_high);
        c_low_e_q  <= CrossW'(sum_x_q) * $signed({1'b0, sy_low});
        c_high_e_q <= CrossW'(sum_x_q) * CrossW'(sy_high);
        d_low_e_q  <= PartW'($signed({1'b0, n_q})) * $signed({1'b0, xy_low});
        d_high_e_q <= PartW'($signed({1'b0, n_q})) * PartW'(xy_high);
        e_low_e_q  <= PartW'($signed({1'b0, n_q})) * $signed({1'b0, xx_low});
        e_high_e_q <= PartW'($signed({1'b0, n_q})) * PartW'(xx_high);
        f_low_e_q  <= CrossW'(sum_x_q) * $signed({1'b0, sx_low});
        f_high_e_q <= CrossW'(sum_x_q) * CrossW'(sx_high);
      end
      ready_f_q  <= ready_e_q && !restart_i;
      a_f_q      <= (ProdW'(a_high_e_q) <<< HalfW) + ProdW'(a_low_e_q);
      b_f_q      <= (ProdW'(b_high_e_q) <<< HalfW) + ProdW'(b_low_e_q);
      c_f_q      <= (c_high_e_q <<< SyLowW) + c_low_e_q;
      d_f_q      <= CrossW'((ProdW'(d_high_e_q) <<< HalfW) + ProdW'(d_low_e_q));
      e_f_q      <= (ProdW'(e_high_e_q) <<< HalfW) + ProdW'(e_low_e_q);
      f_f_q      <= (f_high_e_q <<< SyLowW) + f_low_e_q;
      ready_g_q  <= ready_f_q && !restart_i;
      num_g_q    <= NumW'(a_f_q) - NumW'(b_f_q);
      den_g_q    <= DenW'(c_f_q) - DenW'(d_f_q);
      spread_g_q <= NumW'(e_f_q) - NumW'(f_f_q);
      ready_h_q  <= ready_g_q && den_g_q > 0 && !restart_i;
      spread_h_q <= spread_g_q <<< CScaleFracW;
      den_h_q    <= den_g_q[DenW-2:0];
    end
  end

  // Both quotients share the divider, the load first and its ratio a clock
  // later. A load that meets a ratio goes first and that ratio is dropped,
  // which only beats in consecutive clocks could cause.
  logic  load_go;
  logic  quot_valid;
  quot_t quot;
  logic  quot_scale;  // the quotient is 1 / r

  assign load_go = ready_g_q && den_g_q > 0;

  ag_tdet_divide #(
      .NumW    (NumW),
      .DenW    (DenW - 1),
      .NumShift(0),
      .DenShift(0),
      .OutW    (QuotW),
      .TagW    (1),
      .NumLag  (0)
  ) u_divide (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(load_go || ready_h_q),
      .num_i  (load_go ? num_g_q : spread_h_q),
      .den_i  (load_go ? den_g_q[DenW-2:0] : den_h_q),
      .tag_i  (!load_go),
      .valid_o(quot_valid),
      .quot_o (quot),
      .tag_o  (quot_scale)
  );

  // RESULT
  // A load outside the filtered sums seen so far would be extrapolated from
  // points on one side of it, where the noise and the transient weigh most,
  // so only a load that the filtered sum has passed is given. Its ratio
  // follows a clock later and is kept until the next trip, limited to r
  // between 1/4 and 4.
  logic restart_seen_q;  // a restart came while a quotient was under way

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
      end else if (ready_g_q) begin
        restart_seen_q <= 1'b0;
      end
      valid_o <= quot_valid && !quot_scale && !restart_i && !restart_seen_q &&
          quot >= QuotW'(x_min_q) && quot <= QuotW'(x_max_q);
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
