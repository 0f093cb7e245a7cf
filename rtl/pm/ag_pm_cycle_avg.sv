// Per-phase cycle average of the valid current samples, one result per clock at most.
module ag_pm_cycle_avg
  import ag_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        clear_i,
    input  logic                        restart_i,   // drop the samples of the open windows
    input  phase_mask_t                 carry_i,
    input  phase_mask_t                 taint_i,
    input  isample_t    [NumPhases-1:0] iph_i,
    input  phase_mask_t                 cstart_i,
    output logic                        avg_valid_o,
    output phase_idx_t                  avg_phase_o,
    output logic                        avg_clean_o,  // window without an event or a carrier move
    output ival_t                       avg_o
);

  `include "ag_assert.svh"

  localparam int unsigned CountW = 8;
  localparam int unsigned SumW = IValW + CountW;
  localparam int unsigned RecipW = 17;
  localparam int unsigned RecipFracW = 16;
  localparam int unsigned ProdW = SumW + RecipW + 1;
  localparam logic [CountW-1:0] CountMax = '1;

  typedef logic signed [SumW-1:0] sum_t;
  typedef logic [CountW-1:0] count_t;
  typedef logic signed [ProdW-1:0] prod_t;

  localparam prod_t RoundHalf = prod_t'(1) <<< (RecipFracW - 1);
  localparam prod_t AvgMax = prod_t'((1 << (IValW - 1)) - 1);
  localparam prod_t AvgMin = -prod_t'(1 << (IValW - 1));

  // ACCUMULATION
  sum_t        [NumPhases-1:0] sum_q;
  count_t      [NumPhases-1:0] count_q;
  phase_mask_t                 open_q;  // a carrier start has opened the window
  phase_mask_t                 dirty_q;  // window unusable
  sum_t        [NumPhases-1:0] held_sum_q;
  count_t      [NumPhases-1:0] held_count_q;
  phase_mask_t                 pending_q;
  phase_mask_t                 held_dirty_q;
  phase_mask_t                 grant;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_q        <= '0;
      count_q      <= '0;
      open_q       <= '0;
      dirty_q      <= '0;
      held_sum_q   <= '0;
      held_count_q <= '0;
      pending_q    <= '0;
      held_dirty_q <= '0;
    end else begin
      for (int p = 0; p < NumPhases; p++) begin
        logic take;
        take = iph_i[p].beat && iph_i[p].ok;

        if (grant[p]) begin
          pending_q[p] <= 1'b0;
        end

        if (clear_i || !carry_i[p]) begin
          sum_q[p]     <= '0;
          count_q[p]   <= '0;
          open_q[p]    <= 1'b0;
          dirty_q[p]   <= 1'b0;
          pending_q[p] <= 1'b0;
        end else if (cstart_i[p]) begin
          if (open_q[p] && count_q[p] != '0) begin
            held_sum_q[p]   <= sum_q[p];
            held_count_q[p] <= count_q[p];
            held_dirty_q[p] <= dirty_q[p] || taint_i[p];
            pending_q[p]    <= 1'b1;
          end
          sum_q[p]   <= take ? sum_t'(iph_i[p].amps) : '0;
          count_q[p] <= take ? count_t'(1) : '0;
          open_q[p]  <= 1'b1;
          dirty_q[p] <= taint_i[p];
        end else if (restart_i) begin
          sum_q[p]   <= '0;
          count_q[p] <= '0;
          if (taint_i[p]) begin
            dirty_q[p] <= 1'b1;
          end
        end else begin
          if (take && count_q[p] != CountMax) begin
            sum_q[p]   <= sum_q[p] + sum_t'(iph_i[p].amps);
            count_q[p] <= count_q[p] + 1'b1;
          end
          if (taint_i[p]) begin
            dirty_q[p] <= 1'b1;
          end
        end
      end
    end
  end

  // ARBITRATION
  // Lowest phase first. Requests come once per switching cycle per phase, so a
  // request waits at most NumPhases - 1 clocks.
  phase_idx_t grant_phase;
  logic       grant_valid;

  always_comb begin
    grant       = '0;
    grant_phase = '0;
    grant_valid = 1'b0;
    for (int p = NumPhases - 1; p >= 0; p--) begin
      if (pending_q[p]) begin
        grant_phase = phase_idx_t'(p);
        grant_valid = 1'b1;
      end
    end
    if (grant_valid) begin
      grant[grant_phase] = 1'b1;
    end
  end

  logic [RecipW-1:0] recip;
  logic signed [RecipW:0] recip_signed;

  ag_pm_recip u_recip (
      .n_i    (held_count_q[grant_phase]),
      .recip_o(recip)
  );

  // DIVIDE BY COUNT
  // The product is formed from two registered halves of the reciprocal and
  // added with the rounding in the next clock, to keep the multiplier inside
  // the clock.
  localparam int unsigned RecipLowW = RecipW / 2;
  localparam int unsigned RecipHighW = RecipW - RecipLowW;

  logic                       lookup_valid_q;
  logic                       lookup_clean_q;
  phase_idx_t                 lookup_phase_q;
  sum_t                       lookup_sum_q;
  logic        [  RecipW-1:0] lookup_recip_q;
  logic                       part_valid_q;
  logic                       part_clean_q;
  phase_idx_t                 part_phase_q;
  prod_t                      part_low_q;
  prod_t                      part_high_q;
  logic                       product_valid_q;
  logic                       product_clean_q;
  phase_idx_t                 product_phase_q;
  prod_t                      product_q;
  prod_t                      rounded;

  logic signed [ RecipLowW:0] recip_low;
  logic signed [RecipHighW:0] recip_high;

  assign recip_signed = {1'b0, lookup_recip_q};
  assign recip_low    = {1'b0, lookup_recip_q[RecipLowW-1:0]};
  assign recip_high   = {1'b0, lookup_recip_q[RecipW-1:RecipLowW]};
  assign rounded      = product_q >>> RecipFracW;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_valid_q  <= 1'b0;
      lookup_clean_q  <= 1'b0;
      lookup_phase_q  <= '0;
      lookup_sum_q    <= '0;
      lookup_recip_q  <= '0;
      part_valid_q    <= 1'b0;
      part_clean_q    <= 1'b0;
      part_phase_q    <= '0;
      part_low_q      <= '0;
      part_high_q     <= '0;
      product_valid_q <= 1'b0;
      product_clean_q <= 1'b0;
      product_phase_q <= '0;
      product_q       <= '0;
      avg_valid_o     <= 1'b0;
      avg_clean_o     <= 1'b0;
      avg_phase_o     <= '0;
      avg_o           <= '0;
    end else begin
      lookup_valid_q  <= grant_valid && !clear_i;
      lookup_clean_q  <= !held_dirty_q[grant_phase];
      lookup_phase_q  <= grant_phase;
      lookup_sum_q    <= held_sum_q[grant_phase];
      lookup_recip_q  <= recip;

      part_valid_q    <= lookup_valid_q && !clear_i;
      part_clean_q    <= lookup_clean_q;
      part_phase_q    <= lookup_phase_q;
      part_low_q      <= prod_t'(lookup_sum_q) * prod_t'(recip_low);
      part_high_q     <= prod_t'(lookup_sum_q) * prod_t'(recip_high);

      product_valid_q <= part_valid_q && !clear_i;
      product_clean_q <= part_clean_q;
      product_phase_q <= part_phase_q;
      product_q       <= (part_high_q <<< RecipLowW) + part_low_q + RoundHalf;

      avg_valid_o     <= product_valid_q && !clear_i;
      avg_clean_o     <= product_clean_q;
      avg_phase_o     <= product_phase_q;
      if (rounded > AvgMax) begin
        avg_o <= ival_t'(AvgMax);
      end else if (rounded < AvgMin) begin
        avg_o <= ival_t'(AvgMin);
      end else begin
        avg_o <= ival_t'(rounded);
      end
    end
  end

  // CHECKS
  `AG_ASSERT(GrantOneHot, $onehot0(grant))
  `AG_ASSERT(GrantPending, (grant & ~pending_q) == '0)
  `AG_ASSERT_KNOWN(AvgValidKnown, avg_valid_o)
  `AG_ASSERT(ProductSplit, part_valid_q |=> product_q == $past
                           (prod_t'(lookup_sum_q) * prod_t'(recip_signed), 2) + RoundHalf)

endmodule
