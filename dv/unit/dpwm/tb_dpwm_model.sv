// Cycle model of the DPWM, written from the note DPWM and gate guard.
module tb_dpwm_model
  import ag_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  cfg_dpwm_t                   cfg_i,
    input  logic                        run_i,
    input  phase_mask_t                 active_i,
    input  phase_idx_t  [NumPhases-1:0] slot_i,
    input  phase_cnt_t                  n_slots_i,
    input  duty_t       [NumPhases-1:0] duty_i,
    input  override_t                   override_i,
    input  logic                        kill_i,
    input  phase_mask_t                 oc_cut_i,
    input  logic                        low_disable_i,
    input  ival_t       [NumPhases-1:0] iph_avg_i,
    input  isample_t    [NumPhases-1:0] iph_i,
    input  ts_t                         now_i,
    input  duty_t                       duty_ff_i,
    input  slope_t                      slope_up_i,
    input  slope_t                      slope_down_i,
    output phase_mask_t                 pwmh_o,
    output phase_mask_t                 pwml_o,
    output logic                        wrap_o,
    output phase_mask_t                 cstart_o,
    output phase_mask_t                 blank_o,
    output logic                        switching_o,
    output logic                        override_busy_o,
    output override_state_t             override_state_o,
    output int                          master_o,
    output int                          period_o
);

  localparam int PeriodMin = 167;
  localparam int PeriodMax = 667;
  localparam int CaptureLead = 4;
  localparam int CarrierTop = 2047;
  localparam int AgeMax = 1023;
  localparam int RatioMax = (1 << 18) - 1;

  typedef enum int {
    KindHigh,
    KindHold,
    KindLow
  } kind_e;

  // CARRIER STATE
  int master;
  int period;
  int offset[NumPhases];
  int captured_period;
  int captured_offset[NumPhases];
  bit captured_member[NumPhases];  // active at the capture and ever since
  bit member[NumPhases];  // may have carrier starts

  // MODULATOR STATE
  int on_time[NumPhases];  // ticks x 16
  int on_ticks[NumPhases];
  int accumulator[NumPhases];
  int skipped[NumPhases];
  int carrier[NumPhases];
  bit armed[NumPhases];
  bit started[NumPhases];  // a carrier start since the phase was enabled

  // DEAD-TIME COMPENSATION STATE
  int ripple_duty;
  int ripple_period;
  int ripple_on;
  int ripple_off;
  int ripple_slope;
  int half_ripple;
  int up_slope;
  int up_exp;
  int up_entry;
  bit up_zero;
  int recip;  // ticks per current LSB, Q6.11
  longint half_ticks;
  longint valley_base;
  longint peak_base;
  longint sample_peak_base;
  int ratio_early;  // a clock ahead of ratio
  int ratio;  // slope_down / slope_up, Q2.16
  int sample[NumPhases];
  int age[NumPhases];
  int fall[NumPhases];
  bit known[NumPhases];
  bit mode[NumPhases];
  int amps[NumPhases];
  int reach[NumPhases];
  int up[NumPhases];
  int start[NumPhases];
  bit mode2[NumPhases];
  longint amps_ticks[NumPhases];
  longint drop[NumPhases];
  int up2[NumPhases];
  int start2[NumPhases];
  int start3[NumPhases];
  int valley_ticks4[NumPhases];
  longint valley[NumPhases];
  longint peak[NumPhases];
  longint start_valley[NumPhases];
  longint start_peak[NumPhases];
  int start4[NumPhases];
  int dead_comp[NumPhases];
  int partial_comp[NumPhases];
  int hold_comp[NumPhases];
  bit low_interval;

  // OVERRIDE STATE
  int seq_count;  // intervals left, the current one first
  kind_e seq_kind[3];
  int seq_left[3];
  int seq_place[3];  // 0 first, 1 hold, 2 last of the loaded order
  int hold_time;  // ticks with 4 fraction bits
  int hold_acc[NumPhases];
  int hold_carry[NumPhases];

  // REQUESTS THIS CYCLE
  gate_t [NumPhases-1:0] request;
  gate_t [NumPhases-1:0] gate;

  always_comb begin
    for (int p = 0; p < NumPhases; p++) begin
      bit enabled;
      bit high;
      enabled = run_i && active_i[p];
      if (seq_count != 0) begin
        high = seq_kind[0] == KindHigh
            || (seq_kind[0] == KindHold
                && carrier[p] < hold_time / 16 + hold_carry[p]
                                - (low_interval ? partial_comp[p] : hold_comp[p]));
      end else begin
        high = armed[p] && carrier[p] < on_ticks[p];
      end
      request[p].high = enabled && high;
      request[p].low  = enabled && !high && (seq_count != 0 || started[p]);
    end
  end

  function automatic int at_least_one(int ticks);
    return ticks == 0 ? 1 : ticks;
  endfunction

  // leading one of the up slope
  function automatic int leading_one(int value);
    int index;
    index = 0;
    for (int i = 0; i < SlopeW; i++) if (value & (1 << i)) index = i;
    return index;
  endfunction

  // 1/m at the middle of each 1/32 of [1, 2), Q0.9
  function automatic int recip_entry(int value);
    int  index;
    real low;
    if (leading_one(value) < 5) index = (value << (5 - leading_one(value))) & 31;
    else index = (value >> (leading_one(value) - 5)) & 31;
    low = 1.0 + real'(index) / 32.0;
    return int'($floor(1024.0 / (2.0 * low + 1.0 / 32.0) + 0.5));
  endfunction

  function automatic int recip_of(int entry, int exponent, bit zero);
    longint wide;
    if (zero) return (1 << 17) - 1;
    wide = exponent <= 14 ? longint'(entry) << (14 - exponent) : longint'(entry) >> (exponent - 14);
    return wide > (1 << 17) - 1 ? (1 << 17) - 1 : int'(wide);
  endfunction

  // ticks of one dead time that see a negative current
  function automatic int edge_ticks(longint scaled, int dead);
    longint whole;
    if (scaled < 0) return 0;
    whole = scaled / 2048;
    return whole > at_least_one(dead) ? at_least_one(dead) : int'(whole);
  endfunction

  function automatic int clamp_period(int value);
    if (value < PeriodMin) return PeriodMin;
    if (value > PeriodMax) return PeriodMax;
    return value;
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    int    next_master;
    int    next_period;
    int    next_offset[NumPhases];
    int    ahead_period;
    int    slots;
    int    slot;
    bit    busy_now;
    bit    release_now;
    int    count;
    kind_e kinds[3];
    int    lengths[3];
    int    places[3];
    kind_e order[3];
    int    order_length[3];
    bit    cstart_next;
    bit    next_member;
    int    next_carrier;
    int    next_ticks;
    int    floor_ticks;
    int    limit_ticks;
    int    sum;

    if (!rst_ni) begin
      master          <= PeriodMin - CaptureLead;
      period          <= PeriodMin;
      captured_period <= PeriodMin;
      hold_time       <= 0;
      hold_acc        <= '{default: 0};
      hold_carry      <= '{default: 0};
      seq_count       <= 0;
      ripple_duty     <= 0;
      ripple_period   <= 0;
      ripple_on       <= 0;
      ripple_off      <= 0;
      ripple_slope    <= 0;
      half_ripple     <= 0;
      up_slope        <= 0;
      up_exp          <= 0;
      up_entry        <= 0;
      up_zero         <= 1;
      recip           <= 0;
      half_ticks      <= 0;
      valley_base     <= 0;
      peak_base       <= 0;
      sample_peak_base <= 0;
      ratio_early     <= 0;
      ratio           <= 0;
      low_interval    <= 0;
      for (int p = 0; p < NumPhases; p++) begin
        offset[p]          <= 0;
        captured_offset[p] <= 0;
        captured_member[p] <= 0;
        member[p]          <= 0;
        on_time[p]         <= 0;
        on_ticks[p]        <= 0;
        accumulator[p]     <= 0;
        skipped[p]         <= 0;
        carrier[p]         <= 0;
        armed[p]           <= 0;
        started[p]         <= 0;
        dead_comp[p]       <= 0;
        partial_comp[p]    <= 0;
        hold_comp[p]       <= 0;
        sample[p]          <= 0;
        age[p]             <= AgeMax;
        fall[p]            <= AgeMax;
        known[p]           <= 0;
        mode[p]            <= 0;
        amps[p]            <= 0;
        reach[p]           <= 0;
        up[p]              <= 0;
        start[p]           <= 0;
        mode2[p]           <= 0;
        amps_ticks[p]      <= 0;
        drop[p]            <= 0;
        up2[p]             <= 0;
        start2[p]          <= 0;
        start3[p]          <= 0;
        valley_ticks4[p]   <= 0;
        valley[p]          <= 0;
        peak[p]            <= 0;
        start_valley[p]    <= 0;
        start_peak[p]      <= 0;
        start4[p]          <= 0;
      end
    end else begin
      // half ripple of the down slope over the off-time, and the edges per phase
      ripple_duty   <= int'(duty_ff_i);
      ripple_period <= period;
      ripple_on     <= ripple_duty * period / 65536;
      ripple_off    <= ripple_period - ripple_on;
      ripple_slope  <= int'(slope_down_i);
      half_ripple   <= (longint'(ripple_slope) * ripple_off / 8192 > 1023) ? 1023
                       : int'(longint'(ripple_slope) * ripple_off / 8192);
      up_slope      <= int'(slope_up_i);
      up_exp        <= leading_one(up_slope);
      up_entry      <= recip_entry(up_slope);
      up_zero       <= up_slope == 0;
      recip         <= recip_of(up_entry, up_exp, up_zero);
      half_ticks    <= longint'(half_ripple) * recip;
      valley_base   <= half_ticks + 1024;
      peak_base     <= 1024 - half_ticks;
      sample_peak_base <= 1024 - 2 * half_ticks;
      ratio_early   <= (longint'(ripple_slope) * recip / 128 > RatioMax) ? RatioMax
                       : int'(longint'(ripple_slope) * recip / 128);
      ratio         <= ratio_early;
      low_interval  <= seq_count != 0 && seq_kind[0] == KindLow;
      for (int p = 0; p < NumPhases; p++) begin
        bit enabled;
        bit sample_mode;
        int to_start;
        bit hold_first;
        bit hold_next;
        int low_part;
        int span;
        int lead;
        int valley_ticks;
        int peak_ticks;
        int start_valley_ticks;
        int start_peak_ticks;
        longint vbase;
        longint pbase;

        // latest sample, its age and the clocks since the high side was on
        enabled = run_i && active_i[p];
        if (!enabled) begin
          known[p] <= 0;
          age[p]   <= AgeMax;
        end else if (iph_i[p].beat && iph_i[p].ok) begin
          sample[p] <= int'(iph_i[p].amps);
          known[p]  <= 1;
          age[p]    <= (int'(ts_t'(now_i - iph_i[p].ts)) > AgeMax) ? AgeMax
                       : int'(ts_t'(now_i - iph_i[p].ts));
        end else if (age[p] != AgeMax) begin
          age[p] <= age[p] + 1;
        end
        fall[p] <= gate[p].high ? 0 : (fall[p] == AgeMax ? AgeMax : fall[p] + 1);

        // stage 1
        hold_next   = seq_count >= 2 && seq_kind[0] == KindLow && seq_place[0] == 0
                      && seq_kind[1] == KindHold;
        sample_mode = (seq_count != 0 && seq_kind[0] == KindHold || hold_next)
                      && known[p] && age[p] != AgeMax;
        to_start    = carrier[p] < period ? period - carrier[p] : 0;
        hold_first  = hold_next && seq_left[0] < to_start;
        low_part    = age[p] < fall[p] ? age[p] : fall[p];
        span        = low_part + (hold_first ? seq_left[0] : to_start);
        mode[p]     <= sample_mode;
        amps[p]     <= sample_mode ? sample[p] : int'(iph_avg_i[p]);
        reach[p]    <= !sample_mode ? 0 : (span > AgeMax ? AgeMax : span);
        up[p]       <= sample_mode ? age[p] - low_part : 0;
        start[p]    <= hold_first ? carrier[p] + seq_left[0] : 0;

        // stage 2
        mode2[p]      <= mode[p];
        amps_ticks[p] <= longint'(amps[p]) * recip;
        drop[p]       <= longint'(reach[p]) * ratio / 32;
        up2[p]        <= up[p];
        start2[p]     <= start[p];

        // stage 3
        vbase = mode2[p] ? 1024 : valley_base;
        pbase = mode2[p] ? sample_peak_base : peak_base;
        valley[p] <= vbase + drop[p] - longint'(up2[p]) * 2048 - amps_ticks[p];
        peak[p]   <= pbase + drop[p] - longint'(up2[p]) * 2048 - amps_ticks[p];
        start3[p] <= start2[p];

        // stage 4
        valley_ticks    = edge_ticks(valley[p], int'(cfg_i.dead_lh));
        peak_ticks      = edge_ticks(peak[p], int'(cfg_i.dead_hl));
        dead_comp[p]    <= cfg_i.dt_comp_en ? valley_ticks + peak_ticks : 0;
        valley_ticks4[p] <= valley_ticks;
        start_valley[p] <= valley[p] + longint'(start3[p]) * 2048;
        start_peak[p]   <= peak[p] + longint'(start3[p]) * 2048;
        start4[p]       <= start3[p];

        // stage 5
        start_valley_ticks = edge_ticks(start_valley[p], int'(cfg_i.dead_lh));
        start_peak_ticks   = edge_ticks(start_peak[p], int'(cfg_i.dead_hl));
        lead = start4[p] + start_valley_ticks;
        if (lead > at_least_one(int'(cfg_i.dead_lh))) lead = at_least_one(int'(cfg_i.dead_lh));
        partial_comp[p] <= cfg_i.dt_comp_en ? start_valley_ticks + start_peak_ticks
                                              + valley_ticks4[p] - lead : 0;
      end

      // master count and capture
      if (master == period - 1) begin
        next_master = 0;
        next_period = captured_period;
        for (int p = 0; p < NumPhases; p++) next_offset[p] = captured_offset[p];
      end else begin
        next_master = master + 1;
        next_period = period;
        for (int p = 0; p < NumPhases; p++) next_offset[p] = offset[p];
      end

      if (master == period - CaptureLead) begin
        slots = int'(n_slots_i);
        if (slots == 0) slots = 1;
        if (slots > NumPhases) slots = NumPhases;
        captured_period <= clamp_period(int'(cfg_i.period));
        for (int p = 0; p < NumPhases; p++) begin
          slot = int'(slot_i[p]);
          if (slot >= slots) slot = 0;
          captured_offset[p] <= slot * clamp_period(int'(cfg_i.period)) / slots;
          captured_member[p] <= active_i[p];
        end
      end else begin
        for (int p = 0; p < NumPhases; p++) begin
          captured_member[p] <= captured_member[p] && active_i[p];
        end
      end

      // period two cycles ahead
      ahead_period = (master + 2 >= period) ? captured_period : period;

      // override sequence
      busy_now = seq_count != 0;
      count    = seq_count;
      kinds    = seq_kind;
      lengths  = seq_left;
      places   = seq_place;
      if (override_i.abort) begin
        count = 0;
      end else if (override_i.load) begin
        if (override_i.high_first) begin
          order        = '{KindHigh, KindHold, KindLow};
          order_length = '{int'(override_i.t_on), int'(override_i.t_hold), int'(override_i.t_off)};
        end else begin
          order        = '{KindLow, KindHold, KindHigh};
          order_length = '{int'(override_i.t_off), int'(override_i.t_hold), int'(override_i.t_on)};
        end
        count = 0;
        for (int i = 0; i < 3; i++) begin
          if (order_length[i] != 0) begin
            kinds[count]   = order[i];
            lengths[count] = order_length[i];
            places[count]  = i;
            count++;
          end
        end
        hold_time <= int'(override_i.hold_duty) * period / 4096;
      end else if (busy_now) begin
        lengths[0]--;
        if (lengths[0] == 0) begin
          kinds[0]   = kinds[1];
          kinds[1]   = kinds[2];
          lengths[0] = lengths[1];
          lengths[1] = lengths[2];
          places[0]  = places[1];
          places[1]  = places[2];
          count--;
        end
      end
      release_now = busy_now && count == 0;
      seq_count <= count;
      seq_kind  <= kinds;
      seq_left  <= lengths;
      seq_place <= places;

      // phases
      for (int p = 0; p < NumPhases; p++) begin
        next_member = (master == period - 1 ? captured_member[p] : member[p]) && active_i[p];
        cstart_next = next_member && next_master == next_offset[p];
        member[p] <= next_member;
        next_carrier = cstart_next ? 0 : (carrier[p] == CarrierTop ? CarrierTop : carrier[p] + 1);
        next_ticks   = on_ticks[p];
        if (cstart_next) hold_comp[p] <= dead_comp[p];
        else if (seq_count != 0 && seq_kind[0] == KindHold && low_interval) hold_comp[p] <= partial_comp[p];
        if (cstart_next) begin
          if (cfg_i.dither_en) begin
            hold_acc[p]   <= (hold_acc[p] + hold_time % 16) % 16;
            hold_carry[p] <= (hold_acc[p] + hold_time % 16) / 16;
          end else begin
            hold_acc[p]   <= 0;
            hold_carry[p] <= 0;
          end
          if (cfg_i.dither_en) begin
            sum = accumulator[p] + on_time[p] % 16;
            next_ticks = on_time[p] / 16 + sum / 16;
            accumulator[p] <= (run_i && active_i[p]) ? sum % 16 : 0;
          end else begin
            next_ticks = on_time[p] / 16;
            accumulator[p] <= 0;
          end
          // Below the guard's shortest pulse plus the compensation the carry or
          // debt of the last start is added, a sum under the shortest pulse is
          // skipped, and a pulse stretched to it owes the ticks it gains.
          floor_ticks = int'(cfg_i.min_on) + at_least_one(int'(cfg_i.dead_lh));
          limit_ticks = floor_ticks + dead_comp[p];
          skipped[p] <= 0;
          if (next_ticks < limit_ticks) begin
            next_ticks += skipped[p];
            if (next_ticks < floor_ticks) begin
              skipped[p] <= next_ticks;
              next_ticks = 0;
            end else if (next_ticks < limit_ticks) begin
              skipped[p] <= next_ticks - limit_ticks;
              next_ticks = floor_ticks;
            end else begin
              next_ticks -= dead_comp[p];
            end
          end else begin
            next_ticks -= dead_comp[p];
          end
        end else if (!(run_i && active_i[p])) begin
          accumulator[p] <= 0;
          skipped[p] <= 0;
        end
        on_ticks[p] <= next_ticks;
        carrier[p]  <= next_carrier;
        on_time[p]  <= int'(duty_i[p]) * ahead_period / 4096;
        if (cstart_next) begin
          started[p] <= 1;
          armed[p]   <= 1;
        end else if (!(run_i && active_i[p])) begin
          started[p] <= 0;
          armed[p]   <= 0;
        end else if (release_now && next_ticks - next_carrier < int'(cfg_i.min_on)) begin
          armed[p] <= 0;
        end
      end

      master <= next_master;
      period <= next_period;
      offset <= next_offset;
    end
  end

  // GUARDS

  for (genvar p = 0; p < NumPhases; p++) begin : g_guard
    tb_guard_model u_guard (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .dead_hl_i    (cfg_i.dead_hl),
        .dead_lh_i    (cfg_i.dead_lh),
        .min_on_i     (cfg_i.min_on),
        .min_off_i    (cfg_i.min_off),
        .request_i    (request[p]),
        .kill_i       (kill_i),
        .oc_cut_i     (oc_cut_i[p]),
        .low_disable_i(low_disable_i),
        .gate_o       (gate[p]),
        .blank_o      (blank_o[p])
    );

    assign pwmh_o[p] = gate[p].high;
    assign pwml_o[p] = gate[p].low;
  end

  // OUTPUTS
  always_comb begin
    wrap_o = master == 0;
    for (int p = 0; p < NumPhases; p++) begin
      cstart_o[p] = member[p] && master == offset[p];
    end
  end

  assign switching_o     = run_i && !kill_i && (|active_i);
  assign override_busy_o = seq_count != 0;

  always_comb begin
    override_state_o = '0;
    if (seq_count != 0) begin
      override_state_o.busy   = 1'b1;
      override_state_o.high   = seq_kind[0] == KindHigh;
      override_state_o.hold   = seq_kind[0] == KindHold;
      override_state_o.seg    = seq_kind[0] == KindHigh ? CbsSegHigh
                              : seq_kind[0] == KindHold ? CbsSegHold : CbsSegLow;
      override_state_o.first  = seq_place[0] == 0;
      override_state_o.last   = seq_place[0] == 2;
      override_state_o.remain = tick_t'(seq_left[0]);
      override_state_o.release_edge = override_i.abort
          || (override_i.load && override_i.t_on == 0 && override_i.t_hold == 0 && override_i.t_off == 0)
          || (!override_i.load && seq_count == 1 && seq_left[0] == 1);
    end
  end
  assign master_o        = master;
  assign period_o        = period;

endmodule
