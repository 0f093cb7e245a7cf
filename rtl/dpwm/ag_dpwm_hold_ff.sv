// Hold on-time term that follows the output voltage's distance from the reference.
module ag_dpwm_hold_ff
  import ag_pkg::*;
#(
    parameter int unsigned FeedW = 11
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  vsample_t                vout_i,
    input  vcode_t                  vref_i,
    input  logic     [InvVinW-1:0]  inv_vin_i,  // 2^32 / Vin[mV]
    input  period_t                 period_i,
    output logic signed [FeedW-1:0] feed_o      // ticks, 4 fraction bits
);

  `include "ag_assert.svh"

  // WIDTHS
  // An offset of one voltage LSB is P inv_vin / 2^33 ticks of on-time, so
  // offset * ((inv_vin P) >> ScaleShift) >> ProductShift is in Q.4 ticks.
  localparam int unsigned OffsetW = 12;
  localparam int unsigned ScaleFullW = InvVinW + PeriodW;
  localparam int unsigned ScaleShift = 14;
  localparam int unsigned ScaleW = ScaleFullW - ScaleShift;
  localparam int unsigned ProductW = OffsetW + ScaleW + 1;
  localparam int unsigned ProductShift = 33 - OnTimeFracW - ScaleShift;

  typedef logic signed [OffsetW-1:0] offset_t;
  typedef logic [ScaleW-1:0] scale_t;
  typedef logic signed [ProductW-1:0] product_t;
  typedef logic signed [FeedW-1:0] feed_t;

  localparam offset_t OffsetMax = offset_t'((1 << (OffsetW - 1)) - 1);
  localparam offset_t OffsetMin = -OffsetMax;
  localparam feed_t FeedMax = feed_t'((1 << (FeedW - 1)) - 1);
  localparam feed_t FeedMin = -FeedMax;

  // SCALE
  // Vin and the period move slowly, so their product is kept in the
  // background. Both are registered here first, so that the multiplier does
  // not load the carrier's period register, which already drives the gate
  // guards' paths. The product is taken in two halves of inv_vin and
  // joined a clock later.
  localparam int unsigned InvLowW = InvVinW / 2;
  localparam int unsigned InvHighW = InvVinW - InvLowW;

  logic    [        InvVinW-1:0] inv_vin_q;
  period_t                       period_q;
  logic    [InvLowW+PeriodW-1:0] scale_low_q;
  logic    [InvHighW+PeriodW-1:0] scale_high_q;
  logic    [     ScaleFullW-1:0] scale_full;
  scale_t                        scale_q;

  assign scale_full = ScaleFullW'(scale_low_q) + (ScaleFullW'(scale_high_q) << InvLowW);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inv_vin_q    <= '0;
      period_q     <= '0;
      scale_low_q  <= '0;
      scale_high_q <= '0;
      scale_q      <= '0;
    end else begin
      inv_vin_q    <= inv_vin_i;
      period_q     <= period_i;
      scale_low_q  <= (InvLowW + PeriodW)'(inv_vin_q[InvLowW-1:0]) * (InvLowW + PeriodW)'(period_q);
      scale_high_q <= (InvHighW + PeriodW)'(inv_vin_q[InvVinW-1:InvLowW]) *
          (InvHighW + PeriodW)'(period_q);
      scale_q      <= scale_t'(scale_full >> ScaleShift);
    end
  end

  // DEVIATION
  // v - vref of the latest valid sample, a suspect one is passed over
  logic signed [VCodeW:0] offset_full;
  offset_t                offset_q;

  assign offset_full = (VCodeW + 1)'(vout_i.code) - (VCodeW + 1)'(vref_i);

  logic unused_fields;
  assign unused_fields = ^{vout_i.why, vout_i.ts};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offset_q <= '0;
    end else if (vout_i.beat && vout_i.ok) begin
      if (offset_full > (VCodeW + 1)'(OffsetMax)) begin
        offset_q <= OffsetMax;
      end else if (offset_full < (VCodeW + 1)'(OffsetMin)) begin
        offset_q <= OffsetMin;
      end else begin
        offset_q <= offset_t'(offset_full);
      end
    end
  end

  // PRODUCT
  product_t product_q;
  product_t shifted;
  feed_t    feed_q;

  assign shifted = product_q >>> ProductShift;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      product_q <= '0;
      feed_q    <= '0;
    end else begin
      product_q <= product_t'(offset_q) * product_t'(signed'({1'b0, scale_q}));
      if (shifted > product_t'(FeedMax)) begin
        feed_q <= FeedMax;
      end else if (shifted < product_t'(FeedMin)) begin
        feed_q <= FeedMin;
      end else begin
        feed_q <= feed_t'(shifted);
      end
    end
  end

  assign feed_o = feed_q;

  // CHECKS
  `AG_ASSERT_NEVER(FeedPastLimit, feed_q > FeedMax || feed_q < FeedMin)

endmodule
