// Current balance: phase means, per-phase trim integrators, pulse corrections and the trimmed duties.
module ag_pm_balance
  import ag_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        clear_i,
    input  logic        [          3:0] bal_shift_i,
    input  logic        [    TrimW-2:0] bal_trim_max_i,
    input  phase_mask_t                 carry_i,
    input  phase_cnt_t                  n_carry_i,  // length of the window carry_i is made from
    input  phase_mask_t                 leaving_i,
    input  phase_mask_t                 joining_i,
    input  logic                        start_i,
    input  logic                        wrap_i,
    input  phase_mask_t                 cstart_i,
    input  phase_idx_t  [NumPhases-1:0] slot_i,
    input  phase_cnt_t                  n_slots_i,
    input  logic                        avg_valid_i,   // clean windows
    input  logic                        any_valid_i,   // every window
    input  phase_idx_t                  avg_phase_i,
    input  ival_t                       avg_i,
    input  ival_t                       ramp_target_i,
    input  ival_t                       join_target_i,
    input  duty_t                       duty_i,
    input  logic                        override_busy_i,
    input  logic                        event_open_i,
    output duty_t       [NumPhases-1:0] phase_duty_o,
    output ival_t       [NumPhases-1:0] avg_o,
    output phase_mask_t                 have_o,
    output ival_t                       load_mean_o,
    output logic                        load_ready_o,
    output isum_val_t   [NumPhases-1:0] deviation_o    // N A[p] less the sum, summed-current LSB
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
      // The arms only return, and Verilator counts no hit on such an arm
      // verilator coverage_off
      4'd1: return 16'd32768;
      4'd2: return 16'd16384;
      4'd3: return 16'd10923;
      4'd4: return 16'd8192;
      4'd5: return 16'd6554;
      4'd6: return 16'd5461;
      4'd7: return 16'd4681;
      4'd8: return 16'd4096;
      default: return 16'd0;
      // verilator coverage_on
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

  // COMMITTED TRIM LIMIT
  // The limit is registered to keep the configuration off the output clamp, so
  // a commit reaches the clamps one clock after the configuration changes.
  wide_trim_t trim_max;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trim_max <= '0;
    end else begin
      trim_max <= wide_trim_t'(bal_trim_max_i);
    end
  end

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

  assign bal_mask = carry_i & have_q & ~leaving_i & ~joining_i;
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
  acc_t                       increment_q;
  err_t                       update_err_q;
  acc_t       [NumPhases-1:0] acc_q;
  acc_t                       acc_sel_q;  // integrator of update_phase_q
  logic                       wide_range;
  acc_t                       acc_limit;
  logic       [          3:0] shift;
  err_t                       err;
  acc_t                       acc_sum;
  acc_t                       acc_next;
  acc_t                       acc_next_q;  // written to acc_q in the trim clock
  logic                       trim_valid_q;
  phase_idx_t                 trim_phase_q;
  ival_t                      target;
  logic                       usable;
  logic                       join_pending;

  always_comb begin
    if (leaving_i[avg_phase_i]) begin
      target = ramp_target_i;
    end else if (joining_i[avg_phase_i]) begin
      target = join_target_i;
    end else begin
      target = bal_mean_q;
    end
  end

  // The leaving phase of a rotation holds its trim until the incoming phase's
  // first average has set the ramp that it follows.
  assign join_pending = (joining_i & ~have_q) != '0;
  assign usable = carry_i[avg_phase_i] && have_q[avg_phase_i]
      && (leaving_i[avg_phase_i] ? !join_pending : (joining_i[avg_phase_i] || bal_ok_q));

  // The leaving phase must reach the duty of zero current, which the dead time
  // moves by up to dead_lh / period once its valley current turns negative, so
  // it has its own wider limit and a faster integrator. The incoming phase of a
  // rotation follows the leaving phase's ramp in mirror image and gets the same
  // range until the handover ends.
  assign wide_range = leaving_i[avg_phase_i] || joining_i[avg_phase_i];

  assign acc_limit = acc_t'(update_limit_q) <<< TrimFracW;
  assign err = err_t'(target) - err_t'(avg_i);
  assign shift = ShiftTop - ((wide_range && bal_shift_i > LeaveShift) ? LeaveShift : bal_shift_i);

  // The integrator is picked in the clock of the average, and the clamped sum is
  // registered and written back in the trim clock, to keep the phase select and
  // the write off the adder. A phase's averages are a switching period apart,
  // so the pick never misses a write of its own.
  assign acc_sum = acc_sel_q + increment_q;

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
      increment_q    <= '0;
      update_err_q   <= '0;
      acc_q          <= '0;
      acc_sel_q      <= '0;
      acc_next_q     <= '0;
    end else begin
      update_valid_q <= avg_valid_i && usable && !clear_i;
      update_phase_q <= avg_phase_i;
      update_limit_q <= wide_range ? LeaveTrimMax : trim_max;
      increment_q    <= acc_t'(err) <<< shift;
      update_err_q   <= err;
      acc_sel_q      <= acc_q[avg_phase_i];
      acc_next_q     <= acc_next;

      for (int p = 0; p < NumPhases; p++) begin
        if (clear_i || !carry_i[p]) begin
          acc_q[p] <= '0;
        end else if (trim_valid_q && trim_phase_q == phase_idx_t'(p)) begin
          acc_q[p] <= acc_next_q;
        end
      end
    end
  end

  // PROPORTIONAL PATH
  // The plant integrates a duty offset, so the integrator alone would leave a
  // double integration that only the winding resistance damps.
  err_t                       trim_err_q;
  wide_trim_t                 trim_limit_q;
  trim_sum_t                  integral;
  trim_sum_t                  proportional;
  trim_sum_t                  trim_sum;
  trim_sum_t                  trim_limit;
  wide_trim_t                 trim_next;
  wide_trim_t [NumPhases-1:0] trim_d;
  wide_trim_t [NumPhases-1:0] trim_q;

  assign integral = trim_sum_t'(acc_next_q >>> TrimFracW);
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

  always_comb begin
    for (int p = 0; p < NumPhases; p++) begin
      if (clear_i || !carry_i[p]) begin
        trim_d[p] = '0;
      end else if (trim_valid_q && trim_phase_q == phase_idx_t'(p)) begin
        trim_d[p] = trim_next;
      end else begin
        trim_d[p] = trim_q[p];
      end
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
      trim_q       <= trim_d;
    end
  end

  // JOIN CUT
  // A rotation's incoming phase starts from zero current in the slot just ahead
  // of the leaving phase, and its first pulse lifts it to half its ripple
  // current. The leaving phase gives up the same current over its next two
  // pulses, D (1 - D) / 2 of duty in all, split 1 : n between them so that the
  // charge of the pair is balanced over the join.
  typedef logic [2*DutyW-1:0] square_t;
  typedef logic [DutyW+MeanRecipW-1:0] cut_prod_t;
  typedef enum logic [1:0] {
    CutIdle,
    CutFirst,
    CutSecond
  } cut_state_t;

  localparam int unsigned DutyHalfW = DutyW / 2;

  duty_t                       duty_square;  // D^2, high half
  logic       [MeanRecipW-1:0] cut_recip_q;  // 1/N of the slot count, 0 above eight
  cut_prod_t                   cut_low_q;
  cut_prod_t                   cut_high_q;
  duty_t                       cut_total_q;
  duty_t                       cut_total_late_q;  // in step with cut_first_q
  duty_t                       cut_first_q;
  cut_state_t                  cut_state_q;
  duty_t                       cut;

  assign duty_square = duty_t'((square_t'(duty_i) * square_t'(duty_i)) >> DutyW);

  // The share of the first pulse is cut_total / N. The two halves of
  // cut_total are multiplied in one clock and added in the next, because one
  // full product missed the clock.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cut_recip_q      <= '0;
      cut_low_q        <= '0;
      cut_high_q       <= '0;
      cut_total_q      <= '0;
      cut_total_late_q <= '0;
      cut_first_q      <= '0;
      cut_state_q      <= CutIdle;
    end else begin
      cut_recip_q      <= mean_recip(n_slots_i);
      cut_total_q      <= duty_t'(({1'b0, duty_i} - {1'b0, duty_square}) >> 1);
      cut_total_late_q <= cut_total_q;
      cut_low_q        <= cut_prod_t'(cut_total_q[DutyHalfW-1:0]) * cut_prod_t'(cut_recip_q);
      cut_high_q       <= cut_prod_t'(cut_total_q[DutyW-1:DutyHalfW]) * cut_prod_t'(cut_recip_q);
      cut_first_q      <= duty_t'(((cut_high_q << DutyHalfW) + cut_low_q) >> MeanFracW);

      if (clear_i || joining_i == '0) begin
        cut_state_q <= CutIdle;
      end else if (start_i) begin
        cut_state_q <= CutFirst;
      end else if ((cstart_i & leaving_i) != '0) begin
        cut_state_q <= cut_state_q == CutFirst ? CutSecond : CutIdle;
      end
    end
  end

  always_comb begin
    case (cut_state_q)
      CutFirst:  cut = cut_first_q;
      CutSecond: cut = cut_total_late_q - cut_first_q;
      default:   cut = '0;
    endcase
  end

  // CARRIER MOVES
  // A phase whose slot fraction changes while it stays active has one cycle
  // shortened or lengthened by the move, which would leave its current off by
  // the move times Vout / L. Its first pulse at the new offset is corrected by
  // the duty times the move, as a fraction of the period. One multiplier serves
  // the phases in turn, and a correction waits for the phase's own carrier
  // start at the old offset if that is still to come.
  typedef logic [DutyW-1:0] frac_t;
  typedef logic signed [DutyW-1:0] move_t;
  typedef logic signed [DutyW:0] correct_t;
  typedef logic signed [2*DutyW+1:0] move_prod_t;

  function automatic logic [DutyW:0] slot_recip(phase_cnt_t n);
    case (n)
      // The arms only return, and Verilator counts no hit on such an arm
      // verilator coverage_off
      4'd1: return 17'd65536;
      4'd2: return 17'd32768;
      4'd3: return 17'd21846;
      4'd4: return 17'd16384;
      4'd5: return 17'd13108;
      4'd6: return 17'd10923;
      4'd7: return 17'd9363;
      default: return 17'd8192;
      // verilator coverage_on
    endcase
  endfunction

  frac_t       [NumPhases-1:0] frac;
  frac_t       [NumPhases-1:0] frac_now_q;
  frac_t       [NumPhases-1:0] frac_q;
  move_t       [NumPhases-1:0] move_q;
  correct_t    [NumPhases-1:0] correct_q;
  phase_mask_t                 carry_last_q;
  phase_mask_t                 carry_before_q;
  phase_mask_t                 seen_q;  // carrier start passed in this master cycle
  phase_mask_t                 armed_q;  // a correction is to be applied
  phase_mask_t                 pending_q;  // waiting for the multiplier
  phase_mask_t                 waiting_q;  // old-offset carrier start still to come
  phase_mask_t                 moved;
  phase_mask_t                 ready;  // correction computed
  phase_idx_t                  pick;
  logic                        pick_valid;
  logic                        mult_valid_q;
  phase_idx_t                  mult_phase_q;
  move_t                       mult_move_q;
  logic                        part_valid_q;
  phase_idx_t                  part_phase_q;
  move_prod_t                  part_low_q;
  move_prod_t                  part_high_q;
  move_prod_t                  move_product;

  // The slot fractions are registered before they are compared, and the
  // product is formed from the two halves of the duty in one clock and added
  // in the next. Both keep the move path inside the clock, and a correction
  // reaches the duty two clocks later than the move.
  always_comb begin
    pick       = '0;
    pick_valid = 1'b0;
    for (int p = NumPhases - 1; p >= 0; p--) begin
      frac[p] = frac_t'(slot_i[p] * slot_recip(n_slots_i));
      moved[p] = carry_last_q[p] && carry_before_q[p] && frac_now_q[p] != frac_q[p];
      ready[p] = armed_q[p] && !pending_q[p] && !(mult_valid_q && mult_phase_q == phase_idx_t'(p))
          && !(part_valid_q && part_phase_q == phase_idx_t'(p));
      if (pending_q[p] && !moved[p]) begin
        pick       = phase_idx_t'(p);
        pick_valid = 1'b1;
      end
    end
  end

  assign move_product = (part_high_q <<< DutyHalfW) + part_low_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frac_now_q     <= '0;
      frac_q         <= '0;
      carry_last_q   <= '0;
      carry_before_q <= '0;
      seen_q         <= '0;
      mult_valid_q   <= 1'b0;
      mult_phase_q   <= '0;
      mult_move_q    <= '0;
      part_valid_q   <= 1'b0;
      part_phase_q   <= '0;
      part_low_q     <= '0;
      part_high_q    <= '0;
    end else begin
      frac_now_q <= frac;
      frac_q <= frac_now_q;
      carry_last_q <= carry_i;
      carry_before_q <= carry_last_q;
      seen_q <= cstart_i | (wrap_i ? '0 : seen_q);
      mult_valid_q <= pick_valid;
      mult_phase_q <= pick;
      mult_move_q <= move_q[pick];
      part_valid_q <= mult_valid_q;
      part_phase_q <= mult_phase_q;
      part_low_q <= move_prod_t'($signed(
          {1'b0, duty_i[DutyHalfW-1:0]}
      )) * move_prod_t'(mult_move_q);
      part_high_q <= move_prod_t'($signed(
          {1'b0, duty_i[DutyW-1:DutyHalfW]}
      )) * move_prod_t'(mult_move_q);
    end
  end

  for (genvar p = 0; p < NumPhases; p++) begin : g_move
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        move_q[p]    <= '0;
        correct_q[p] <= '0;
        armed_q[p]   <= 1'b0;
        pending_q[p] <= 1'b0;
        waiting_q[p] <= 1'b0;
      end else if (clear_i || !carry_i[p]) begin
        move_q[p]    <= '0;
        armed_q[p]   <= 1'b0;
        pending_q[p] <= 1'b0;
        waiting_q[p] <= 1'b0;
      end else if (moved[p]) begin
        // a second move before the first is applied adds to it
        move_q[p]    <= (armed_q[p] ? move_q[p] : '0) + move_t'(frac_now_q[p] - frac_q[p]);
        armed_q[p]   <= 1'b1;
        pending_q[p] <= 1'b1;
        waiting_q[p] <= !seen_q[p];
      end else begin
        if (pick_valid && pick == phase_idx_t'(p)) begin
          pending_q[p] <= 1'b0;
        end
        if (part_valid_q && part_phase_q == phase_idx_t'(p)) begin
          correct_q[p] <= correct_t'(move_product >>> DutyW);
        end
        if (cstart_i[p] && waiting_q[p]) begin
          waiting_q[p] <= 1'b0;
        end else if (cstart_i[p] && ready[p]) begin
          armed_q[p] <= 1'b0;
        end
      end
    end
  end

  // ADJUSTMENTS
  // The cut and the move correction are registered per phase to keep them off
  // the path of the output clamp, which moves them one clock later.
  correct_t [NumPhases-1:0] adjust_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      adjust_q <= '0;
    end else begin
      for (int p = 0; p < NumPhases; p++) begin
        correct_t adjust;
        adjust = '0;
        if (leaving_i[p]) begin
          adjust = adjust - correct_t'({1'b0, cut});
        end
        if (ready[p] && !waiting_q[p]) begin
          adjust = adjust + correct_q[p];
        end
        adjust_q[p] <= clear_i ? '0 : adjust;
      end
    end
  end

  // TRIMMED DUTIES
  // The output clamp repeats the trim clamp so that a lower limit from a
  // commit, or the end of a cancelled handover, holds at once rather than at
  // the phase's next update. The trim clamped to L is registered next to the
  // trim, and both sums are formed before the handover masks pick one duty, to
  // keep the limit and the masks off the adders.
  function automatic wide_trim_t clamp_trim(wide_trim_t value, wide_trim_t limit);
    if (value > limit) begin
      return limit;
    end else if (value < -limit) begin
      return -limit;
    end
    return value;
  endfunction

  wide_trim_t [NumPhases-1:0] trim_normal_q;
  wide_trim_t [NumPhases-1:0] trim_handover;
  wide_trim_t [NumPhases-1:0] trim;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trim_normal_q <= '0;
    end else begin
      for (int p = 0; p < NumPhases; p++) begin
        trim_normal_q[p] <= clamp_trim(trim_d[p], wide_trim_t'(bal_trim_max_i));
      end
    end
  end

  always_comb begin
    for (int p = 0; p < NumPhases; p++) begin
      trim_handover[p] = clamp_trim(trim_q[p], LeaveTrimMax);
      trim[p] = (leaving_i[p] || joining_i[p]) ? trim_handover[p] : trim_normal_q[p];
    end
  end

  function automatic duty_t trimmed_duty(duty_t duty, wide_trim_t trim_value, correct_t adjust);
    duty_sum_t sum;
    sum = duty_sum_t'({2'b00, duty}) + duty_sum_t'(trim_value);
    sum = sum + duty_sum_t'(adjust);
    if (sum < 0) begin
      return '0;
    end else if (sum > DutyTop) begin
      return '1;
    end
    return duty_t'(sum);
  endfunction

  duty_t [NumPhases-1:0] duty_normal;
  duty_t [NumPhases-1:0] duty_handover;

  always_comb begin
    for (int p = 0; p < NumPhases; p++) begin
      duty_normal[p]   = trimmed_duty(duty_i, trim_normal_q[p], adjust_q[p]);
      duty_handover[p] = trimmed_duty(duty_i, trim_handover[p], adjust_q[p]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_duty_o <= '0;
    end else begin
      for (int p = 0; p < NumPhases; p++) begin
        phase_duty_o[p] <= (leaving_i[p] || joining_i[p]) ? duty_handover[p] : duty_normal[p];
      end
    end
  end

  // DEVIATIONS FROM THE AVERAGE CURRENT
  // The solver's current window takes each phase's mean less the average of
  // the phases, N A[p] less their sum, from the latest whole window of every
  // phase. A window is whole when no override dropped its samples, and the
  // window in which an override ends never is. An override moves every phase
  // by the same current but leaves each one on another carrier position, so
  // the set of before it is kept until every active phase has a whole window
  // after it. The set is frozen while an event is open, so that every request
  // of the event sees the phases as they were at its start.
  localparam int unsigned LevelSumW = IValW + 3;

  typedef logic signed [LevelSumW-1:0] level_sum_t;

  phase_mask_t                 window_whole_q;  // no override in the open window
  phase_mask_t                 closed_whole_q;  // nor in the one that closed last
  phase_mask_t                 fresh_q;  // a whole window since the last override
  ival_t       [NumPhases-1:0] level_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_whole_q <= '0;
      closed_whole_q <= '0;
      fresh_q        <= '0;
      level_q        <= '0;
    end else begin
      for (int p = 0; p < NumPhases; p++) begin
        if (clear_i || !carry_i[p]) begin
          window_whole_q[p] <= 1'b0;
          closed_whole_q[p] <= 1'b0;
          fresh_q[p]        <= 1'b0;
          level_q[p]        <= '0;
        end else begin
          if (cstart_i[p]) begin
            closed_whole_q[p] <= window_whole_q[p];
            window_whole_q[p] <= !override_busy_i;
          end else if (override_busy_i) begin
            window_whole_q[p] <= 1'b0;
          end

          if (override_busy_i) begin
            fresh_q[p] <= 1'b0;
          end else if (any_valid_i && avg_phase_i == phase_idx_t'(p) && closed_whole_q[p]) begin
            fresh_q[p] <= 1'b1;
            level_q[p] <= avg_i;
          end
        end
      end
    end
  end

  // The sum is formed in two quads and the products N A[p] beside it, then
  // the difference, all from one clock's levels. A change of the active set
  // clears the set, since its N and its sum no longer apply.
  phase_cnt_t                      level_count;
  level_sum_t [1:0]                level_quad_q;
  level_sum_t [NumPhases-1:0]      level_scaled_q;
  logic                            level_ok_q;
  phase_mask_t                     level_carry_q;
  level_sum_t                      level_total_q;
  level_sum_t [NumPhases-1:0]      level_scaled_r_q;
  logic                            level_ok_r_q;
  phase_mask_t                     level_carry_r_q;
  isum_val_t  [NumPhases-1:0]      deviation_q;

  // The carried set is a window of n_carry_i phases, so its count is taken
  // from that register instead of a popcount ahead of the products.
  assign level_count = (n_carry_i > phase_cnt_t'(NumPhases)) ? phase_cnt_t'(NumPhases)
      : n_carry_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      level_quad_q     <= '0;
      level_scaled_q   <= '0;
      level_ok_q       <= 1'b0;
      level_carry_q    <= '0;
      level_total_q    <= '0;
      level_scaled_r_q <= '0;
      level_ok_r_q     <= 1'b0;
      level_carry_r_q  <= '0;
      deviation_q      <= '0;
    end else begin
      for (int h = 0; h < 2; h++) begin
        level_quad_q[h] <= level_sum_t'(level_q[4*h]) + level_sum_t'(level_q[4*h+1]) +
            level_sum_t'(level_q[4*h+2]) + level_sum_t'(level_q[4*h+3]);
      end
      for (int p = 0; p < NumPhases; p++) begin
        level_scaled_q[p] <= level_sum_t'(level_q[p]) * level_sum_t'($signed({1'b0, level_count}));
      end
      level_ok_q       <= carry_i != '0 && (carry_i & ~fresh_q) == '0 && !clear_i;
      level_carry_q    <= carry_i;

      level_total_q    <= level_quad_q[0] + level_quad_q[1];
      level_scaled_r_q <= level_scaled_q;
      level_ok_r_q     <= level_ok_q;
      level_carry_r_q  <= level_carry_q;

      if (clear_i || level_carry_r_q != carry_i) begin
        deviation_q <= '0;
      end else if (level_ok_r_q && !event_open_i) begin
        for (int p = 0; p < NumPhases; p++) begin
          deviation_q[p] <= level_carry_r_q[p] ?
              isum_val_t'(level_scaled_r_q[p]) - isum_val_t'(level_total_q) : '0;
        end
      end
    end
  end

  assign deviation_o = deviation_q;

  // CHECKS
  `AG_ASSERT(LevelCountOfCarry, $countones(carry_i) == int'(level_count))
  `AG_ASSERT(TrimMaxFollowsConfig, $past(rst_ni) && $stable(bal_trim_max_i)
                                   |-> trim_max == wide_trim_t'(bal_trim_max_i))
  for (genvar p = 0; p < NumPhases; p++) begin : g_checks
    wide_trim_t limit;
    assign limit = (leaving_i[p] || joining_i[p]) ? LeaveTrimMax : trim_max;
    `AG_ASSERT(TrimInLimit, trim[p] <= limit && trim[p] >= -limit)
    `AG_ASSERT(StayingTrimInLimit,
               leaving_i[p] || joining_i[p] || (trim[p] <= trim_max && trim[p] >= -trim_max))
    `AG_ASSERT(IdleTrimZero, $past(carry_i[p]) || (acc_q[p] == '0 && trim_q[p] == '0))
  end
  `AG_ASSERT(HaveOnlyCarry, (have_q & ~$past(carry_i)) == '0)
  `AG_ASSERT_NEVER(AverageBackToBack,
                   avg_valid_i && update_valid_q && update_phase_q == avg_phase_i)
  `AG_ASSERT(CutOnlyInRotation, cut_state_q == CutIdle || $past(joining_i) != '0)
  `AG_ASSERT(MoveOnlyCarry, ((armed_q | pending_q | waiting_q) & ~$past(carry_i)) == '0)
  `AG_ASSERT(PendingArmed, (pending_q & ~armed_q) == '0)
  `AG_ASSERT_KNOWN(PhaseDutyKnown, phase_duty_o)

endmodule
