// Current balance: phase means, per-phase trim integrators and the trimmed duties.
module ag_pm_balance
  import ag_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        clear_i,
    input  logic        [          3:0] bal_shift_i,
    input  logic        [    TrimW-2:0] bal_trim_max_i,
    input  phase_mask_t                 carry_i,
    input  phase_mask_t                 leaving_i,
    input  phase_mask_t                 joining_i,
    input  logic                        avg_valid_i,
    input  phase_idx_t                  avg_phase_i,
    input  ival_t                       avg_i,
    input  ival_t                       ramp_target_i,
    input  duty_t                       duty_i,
    output duty_t       [NumPhases-1:0] phase_duty_o,
    output ival_t       [NumPhases-1:0] avg_o,
    output phase_mask_t                 have_o,
    output ival_t                       load_mean_o,
    output logic                        load_ready_o
);

  `include "ag_assert.svh"

  localparam int unsigned QuadW = IValW + 2;
  localparam int unsigned TotalW = IValW + 3;
  localparam int unsigned MeanRecipW = 16;
  localparam int unsigned MeanFracW = 15;
  localparam int unsigned MeanProdW = TotalW + MeanRecipW + 1;
  localparam int unsigned ErrW = IValW + 1;
  localparam int unsigned TrimFracW = 15;
  localparam int unsigned WideTrimW = TrimW + 2;  // leaving phase, one eighth of the period
  localparam int unsigned AccW = WideTrimW + TrimFracW + 1;
  localparam int unsigned DutySumW = DutyW + 2;
  localparam int unsigned ProportionalShift = 3;  // gain of 8 duty LSB per current LSB
  localparam int unsigned TrimSumW = ErrW + ProportionalShift + 3;
  localparam logic [3:0] LeaveShift = 4'd1;  // leaving phase integrator shift at most

  typedef logic signed [QuadW-1:0] quad_t;
  typedef logic signed [TotalW-1:0] total_t;
  typedef logic signed [MeanProdW-1:0] mean_prod_t;
  typedef logic signed [ErrW-1:0] err_t;
  typedef logic signed [AccW-1:0] acc_t;
  typedef logic signed [DutySumW-1:0] duty_sum_t;
  typedef logic signed [TrimSumW-1:0] trim_sum_t;
  typedef logic signed [WideTrimW-1:0] wide_trim_t;

  localparam mean_prod_t MeanRoundHalf = mean_prod_t'(1) <<< (MeanFracW - 1);
  localparam mean_prod_t MeanMax = mean_prod_t'((1 << (IValW - 1)) - 1);
  localparam mean_prod_t MeanMin = -mean_prod_t'(1 << (IValW - 1));
  localparam logic [3:0] ShiftTop = 4'(TrimFracW);
  localparam duty_sum_t DutyTop = duty_sum_t'((1 << DutyW) - 1);
  localparam wide_trim_t LeaveTrimMax = wide_trim_t'((1 << (WideTrimW - 1)) - 1);

  // 1/N in Q1.15 for N active phases
  function automatic logic [MeanRecipW-1:0] mean_recip(phase_cnt_t n);
    case (n)
      4'd1: return 16'd32768;
      4'd2: return 16'd16384;
      4'd3: return 16'd10923;
      4'd4: return 16'd8192;
      4'd5: return 16'd6554;
      4'd6: return 16'd5461;
      4'd7: return 16'd4681;
      4'd8: return 16'd4096;
      default: return 16'd0;
    endcase
  endfunction

  function automatic phase_cnt_t popcount(phase_mask_t mask);
    phase_cnt_t n;
    n = '0;
    for (int p = 0; p < NumPhases; p++) begin
      n = n + phase_cnt_t'(mask[p]);
    end
    return n;
  endfunction

  // LATEST CYCLE AVERAGES
  ival_t       [NumPhases-1:0] avg_q;
  phase_mask_t                 have_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      avg_q  <= '0;
      have_q <= '0;
    end else begin
      for (int p = 0; p < NumPhases; p++) begin
        if (clear_i || !carry_i[p]) begin
          avg_q[p]  <= '0;
          have_q[p] <= 1'b0;
        end else if (avg_valid_i && avg_phase_i == phase_idx_t'(p)) begin
          avg_q[p]  <= avg_i;
          have_q[p] <= 1'b1;
        end
      end
    end
  end

  assign avg_o  = avg_q;
  assign have_o = have_q;

  // MEANS
  // One multiplier serves both means. Even clocks form the balance mean over the
  // staying phases with an average, odd clocks the load per active phase, where
  // a phase without an average yet counts as zero.
  logic                         load_turn_q;
  phase_mask_t                  bal_mask;
  phase_mask_t                  mean_mask;
  phase_cnt_t                   mean_count;
  logic                         quad_load_q;
  logic                         quad_ok_q;
  quad_t       [           1:0] quad_q;
  logic        [MeanRecipW-1:0] quad_recip_q;
  logic                         total_load_q;
  logic                         total_ok_q;
  total_t                       total_q;
  logic        [MeanRecipW-1:0] total_recip_q;
  logic                         prod_load_q;
  logic                         prod_ok_q;
  mean_prod_t                   prod_q;
  mean_prod_t                   mean_rounded;
  ival_t                        mean_clamped;
  logic signed [  MeanRecipW:0] total_recip_signed;
  ival_t                        bal_mean_q;
  logic                         bal_ok_q;
  ival_t                        load_mean_q;
  logic                         load_ready_q;

  assign bal_mask = carry_i & have_q & ~leaving_i;
  assign mean_mask = load_turn_q ? carry_i : bal_mask;
  assign mean_count = popcount(mean_mask);

  assign total_recip_signed = {1'b0, total_recip_q};
  assign mean_rounded = (prod_q + MeanRoundHalf) >>> MeanFracW;

  always_comb begin
    if (mean_rounded > MeanMax) begin
      mean_clamped = ival_t'(MeanMax);
    end else if (mean_rounded < MeanMin) begin
      mean_clamped = ival_t'(MeanMin);
    end else begin
      mean_clamped = ival_t'(mean_rounded);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_turn_q   <= 1'b0;
      quad_load_q   <= 1'b0;
      quad_ok_q     <= 1'b0;
      quad_q        <= '0;
      quad_recip_q  <= '0;
      total_load_q  <= 1'b0;
      total_ok_q    <= 1'b0;
      total_q       <= '0;
      total_recip_q <= '0;
      prod_load_q   <= 1'b0;
      prod_ok_q     <= 1'b0;
      prod_q        <= '0;
      bal_mean_q    <= '0;
      bal_ok_q      <= 1'b0;
      load_mean_q   <= '0;
      load_ready_q  <= 1'b0;
    end else begin
      load_turn_q <= !load_turn_q;

      for (int h = 0; h < 2; h++) begin
        quad_t quad;
        quad = '0;
        for (int k = 0; k < NumPhases / 2; k++) begin
          if (mean_mask[h*NumPhases/2+k]) begin
            quad = quad + quad_t'(avg_q[h*NumPhases/2+k]);
          end
        end
        quad_q[h] <= quad;
      end
      quad_recip_q  <= mean_recip(mean_count);
      quad_load_q   <= load_turn_q;
      quad_ok_q     <= load_turn_q ? ((carry_i & ~have_q) == '0) : (mean_count != '0);

      total_q       <= total_t'(quad_q[0]) + total_t'(quad_q[1]);
      total_recip_q <= quad_recip_q;
      total_load_q  <= quad_load_q;
      total_ok_q    <= quad_ok_q;

      prod_q        <= total_q * total_recip_signed;
      prod_load_q   <= total_load_q;
      prod_ok_q     <= total_ok_q;

      if (prod_load_q) begin
        load_mean_q  <= mean_clamped;
        load_ready_q <= prod_ok_q && !clear_i;
      end else begin
        bal_mean_q <= mean_clamped;
        bal_ok_q   <= prod_ok_q && !clear_i;
      end
    end
  end

  assign load_mean_o  = load_mean_q;
  assign load_ready_o = load_ready_q;

  // TRIM INTEGRATORS
  // A phase's first average after it joins only seeds avg_q, because the mean
  // it would be compared with does not contain it yet.
  logic                       update_valid_q;
  phase_idx_t                 update_phase_q;
  wide_trim_t                 update_limit_q;
  logic       [          3:0] update_shift_q;
  err_t                       update_err_q;
  acc_t       [NumPhases-1:0] acc_q;
  logic                       wide_range;
  acc_t                       acc_limit;
  logic       [          3:0] shift;
  acc_t                       increment;
  acc_t                       acc_sum;
  acc_t                       acc_next;
  ival_t                      target;
  logic                       usable;

  assign target = leaving_i[avg_phase_i] ? ramp_target_i : bal_mean_q;
  assign usable = carry_i[avg_phase_i] && have_q[avg_phase_i]
      && (leaving_i[avg_phase_i] || bal_ok_q);

  // The leaving phase must reach the duty of zero current, which the dead time
  // moves by up to dead_lh / period once its valley current turns negative, so
  // it has its own wider limit and a faster integrator. The incoming phase of a
  // rotation shares the leaving phase's slot and with it the duty that slot
  // latches, which can sit thousands of LSB off the other slots at low
  // frequency, so it gets the same range until the handover ends.
  assign wide_range = leaving_i[avg_phase_i] || joining_i[avg_phase_i];

  assign acc_limit = acc_t'(update_limit_q) <<< TrimFracW;
  assign shift = ShiftTop - update_shift_q;
  assign increment = acc_t'(update_err_q) <<< shift;
  assign acc_sum = acc_q[update_phase_q] + increment;

  always_comb begin
    if (acc_sum > acc_limit) begin
      acc_next = acc_limit;
    end else if (acc_sum < -acc_limit) begin
      acc_next = -acc_limit;
    end else begin
      acc_next = acc_sum;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      update_valid_q <= 1'b0;
      update_phase_q <= '0;
      update_limit_q <= '0;
      update_shift_q <= '0;
      update_err_q   <= '0;
      acc_q          <= '0;
    end else begin
      update_valid_q <= avg_valid_i && usable && !clear_i;
      update_phase_q <= avg_phase_i;
      update_limit_q <= wide_range ? LeaveTrimMax : wide_trim_t'(bal_trim_max_i);
      update_shift_q <= (wide_range && bal_shift_i > LeaveShift) ? LeaveShift : bal_shift_i;
      update_err_q   <= err_t'(target) - err_t'(avg_i);

      for (int p = 0; p < NumPhases; p++) begin
        if (clear_i || !carry_i[p]) begin
          acc_q[p] <= '0;
        end else if (update_valid_q && update_phase_q == phase_idx_t'(p)) begin
          acc_q[p] <= acc_next;
        end
      end
    end
  end

  // PROPORTIONAL PATH
  // The plant integrates a duty offset, so the integrator alone would leave a
  // double integration that only the winding resistance damps.
  logic                       trim_valid_q;
  phase_idx_t                 trim_phase_q;
  err_t                       trim_err_q;
  wide_trim_t                 trim_limit_q;
  trim_sum_t                  integral;
  trim_sum_t                  proportional;
  trim_sum_t                  trim_sum;
  trim_sum_t                  trim_limit;
  wide_trim_t                 trim_next;
  wide_trim_t [NumPhases-1:0] trim_q;

  assign integral = trim_sum_t'(acc_q[trim_phase_q] >>> TrimFracW);
  assign proportional = trim_sum_t'(trim_err_q) <<< ProportionalShift;
  assign trim_sum = integral + proportional;
  assign trim_limit = trim_sum_t'(trim_limit_q);

  always_comb begin
    if (trim_sum > trim_limit) begin
      trim_next = wide_trim_t'(trim_limit);
    end else if (trim_sum < -trim_limit) begin
      trim_next = -wide_trim_t'(trim_limit);
    end else begin
      trim_next = wide_trim_t'(trim_sum);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trim_valid_q <= 1'b0;
      trim_phase_q <= '0;
      trim_err_q   <= '0;
      trim_limit_q <= '0;
      trim_q       <= '0;
    end else begin
      trim_valid_q <= update_valid_q && !clear_i;
      trim_phase_q <= update_phase_q;
      trim_err_q   <= update_err_q;
      trim_limit_q <= update_limit_q;

      for (int p = 0; p < NumPhases; p++) begin
        if (clear_i || !carry_i[p]) begin
          trim_q[p] <= '0;
        end else if (trim_valid_q && trim_phase_q == phase_idx_t'(p)) begin
          trim_q[p] <= trim_next;
        end
      end
    end
  end

  // TRIMMED DUTIES
  // The output clamp repeats the trim clamp so that a lower limit from a
  // commit, or the end of a cancelled handover, holds at once rather than at
  // the phase's next update.
  wide_trim_t [NumPhases-1:0] limit;
  wide_trim_t [NumPhases-1:0] trim;

  always_comb begin
    for (int p = 0; p < NumPhases; p++) begin
      limit[p] = (leaving_i[p] || joining_i[p]) ? LeaveTrimMax : wide_trim_t'(bal_trim_max_i);
      if (trim_q[p] > limit[p]) begin
        trim[p] = limit[p];
      end else if (trim_q[p] < -limit[p]) begin
        trim[p] = -limit[p];
      end else begin
        trim[p] = trim_q[p];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_duty_o <= '0;
    end else begin
      for (int p = 0; p < NumPhases; p++) begin
        duty_sum_t sum;
        sum = duty_sum_t'({2'b00, duty_i}) + duty_sum_t'(trim[p]);
        if (sum < 0) begin
          phase_duty_o[p] <= '0;
        end else if (sum > DutyTop) begin
          phase_duty_o[p] <= '1;
        end else begin
          phase_duty_o[p] <= duty_t'(sum);
        end
      end
    end
  end

  // CHECKS
  for (genvar p = 0; p < NumPhases; p++) begin : g_checks
    `AG_ASSERT(TrimInLimit, trim[p] <= limit[p] && trim[p] >= -limit[p])
    `AG_ASSERT(StayingTrimInLimit,
               leaving_i[p] || joining_i[p] || (trim[p] <= wide_trim_t'(bal_trim_max_i)
               && trim[p] >= -wide_trim_t'(bal_trim_max_i)))
    `AG_ASSERT(IdleTrimZero, $past(carry_i[p]) || (acc_q[p] == '0 && trim_q[p] == '0))
  end
  `AG_ASSERT(HaveOnlyCarry, (have_q & ~$past(carry_i)) == '0)
  `AG_ASSERT_KNOWN(PhaseDutyKnown, phase_duty_o)

endmodule
