// Active window, interleave slots, add and shed, rotation and handover control.
module ag_pm_set
  import ag_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        run_i,
    input  cfg_core_t                   cfg_core_i,
    input  logic        [         15:0] rotate_cycles_i,
    input  isum_val_t                   add_thresh_i,
    input  isum_val_t                   shed_thresh_i,
    input  logic        [         11:0] add_dwell_i,
    input  logic        [         11:0] shed_dwell_i,
    input  logic                        commit_i,
    input  logic                        wrap_i,
    input  phase_mask_t                 oc_i,
    input  logic                        trip_i,
    input  logic                        hold_i,
    input  ival_t                       load_mean_i,
    input  logic                        load_ready_i,
    input  logic                        done_i,
    output phase_mask_t                 active_o,
    output phase_mask_t                 leaving_o,
    output phase_mask_t                 joining_o,
    output phase_idx_t  [NumPhases-1:0] slot_o,
    output phase_cnt_t                  n_slots_o,
    output phase_cnt_t                  n_active_o,
    output logic                        start_o,
    output phase_mask_t                 retime_o
);

  `include "ag_assert.svh"

  localparam int unsigned DwellW = 12;
  localparam int unsigned RotateW = 16;
  localparam phase_cnt_t AllPhases = phase_cnt_t'(NumPhases);

  typedef logic [DwellW-1:0] dwell_t;
  typedef logic [RotateW-1:0] rotate_t;
  typedef phase_idx_t [NumPhases-1:0] slots_t;

  // Phases base .. base+len-1, modulo eight
  function automatic phase_mask_t window(phase_idx_t base, phase_cnt_t len);
    phase_mask_t mask;
    for (int p = 0; p < NumPhases; p++) begin
      phase_idx_t position;
      position = phase_idx_t'(p) - base;
      mask[p]  = {1'b0, position} < len;
    end
    return mask;
  endfunction

  // Even spacing: the phase at window position j takes slot j
  function automatic slots_t spread(phase_idx_t base, phase_cnt_t len);
    slots_t slots;
    for (int p = 0; p < NumPhases; p++) begin
      phase_idx_t position;
      position = phase_idx_t'(p) - base;
      slots[p] = ({1'b0, position} < len) ? position : '0;
    end
    return slots;
  endfunction

  function automatic phase_mask_t phase_bit(phase_idx_t index);
    phase_mask_t mask;
    mask        = '0;
    mask[index] = 1'b1;
    return mask;
  endfunction

  function automatic phase_cnt_t popcount(phase_mask_t mask);
    phase_cnt_t n;
    n = '0;
    for (int p = 0; p < NumPhases; p++) begin
      n = n + phase_cnt_t'(mask[p]);
    end
    return n;
  endfunction

  // COMMITTED LIMITS
  // The limits are decoded into registers, so every decision sees them one
  // clock after the configuration changes. A commit is acted on in that same
  // clock, when the limits already hold the new values.
  phase_cnt_t count_max_d;
  phase_cnt_t count_min_d;
  phase_cnt_t count_max;
  phase_cnt_t count_min;
  logic       shed_mode;
  dwell_t     add_count_top;  // count that the next counted wrap completes
  dwell_t     shed_count_top;
  rotate_t    rotate_cycles;
  rotate_t    rotate_count_top;
  logic       commit_q;

  always_comb begin
    if (cfg_core_i.phases == '0) begin
      count_max_d = phase_cnt_t'(1);
    end else if (cfg_core_i.phases > AllPhases) begin
      count_max_d = AllPhases;
    end else begin
      count_max_d = cfg_core_i.phases;
    end

    if (cfg_core_i.phases_min == '0) begin
      count_min_d = phase_cnt_t'(1);
    end else if (cfg_core_i.phases_min > count_max_d) begin
      count_min_d = count_max_d;
    end else begin
      count_min_d = cfg_core_i.phases_min;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_max        <= AllPhases;
      count_min        <= phase_cnt_t'(1);
      shed_mode        <= 1'b0;
      add_count_top    <= '0;
      shed_count_top   <= '0;
      rotate_cycles    <= '0;
      rotate_count_top <= '0;
      commit_q         <= 1'b0;
    end else begin
      count_max        <= count_max_d;
      count_min        <= count_min_d;
      shed_mode        <= cfg_core_i.mode == ModeLinearShed;
      add_count_top    <= add_dwell_i == '0 ? '0 : add_dwell_i - 1'b1;
      shed_count_top   <= shed_dwell_i == '0 ? '0 : shed_dwell_i - 1'b1;
      rotate_cycles    <= rotate_cycles_i;
      rotate_count_top <= rotate_cycles_i - 1'b1;
      commit_q         <= commit_i;
    end
  end

  // STATE
  phase_idx_t  base_q;
  phase_cnt_t  len_q;  // window length, leaving and incoming phases included
  logic        handover_q;
  logic        rotation_q;  // the handover is a rotation
  logic        drain_q;  // leaving phase of a rotation runs its last cycle
  slots_t      slot_q;
  phase_cnt_t  level_q;  // shed mode phase count before a handover
  dwell_t      add_count_q;
  dwell_t      shed_count_q;
  rotate_t     rotate_count_q;
  logic        fast_q;  // fast add held by an open event
  phase_mask_t active_q;
  phase_mask_t leaving_q;
  phase_mask_t joining_q;
  phase_cnt_t  n_slots_q;
  logic        start_q;
  slots_t      slot_last_q;
  phase_mask_t active_last_q;
  phase_cnt_t  n_slots_last_q;

  phase_idx_t  base_d;
  phase_cnt_t  len_d;
  logic        handover_d;
  logic        rotation_d;
  logic        drain_d;
  slots_t      slot_d;
  phase_cnt_t  level_d;
  dwell_t      add_count_d;
  dwell_t      shed_count_d;
  rotate_t     rotate_count_d;
  logic        fast_d;
  logic        start_d;
  phase_mask_t active_d;
  phase_mask_t leaving_d;
  phase_mask_t joining_d;
  phase_cnt_t  n_slots_d;

  // WRAP AHEAD
  // The master period is taken as the count between the last two wraps.
  localparam int unsigned ClockCountW = 10;
  localparam int unsigned WrapLead = 5;  // the leaving phase drops 3 clocks ahead of the wrap
  localparam int unsigned DrainAgeW = 4;
  localparam logic [DrainAgeW-1:0] DrainAgeFull = '1;

  typedef logic [ClockCountW-1:0] clock_count_t;

  clock_count_t                 since_wrap_q;
  clock_count_t                 period_q;
  logic         [DrainAgeW-1:0] drain_age_q;  // clocks since the drain started, saturating
  logic                         wrap_soon_q;
  logic                         held_q;  // an event was open in this lead

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_wrap_q <= '0;
      period_q     <= '0;
      wrap_soon_q  <= 1'b0;
      drain_age_q  <= '0;
      held_q       <= 1'b0;
    end else begin
      if (wrap_i) begin
        since_wrap_q <= clock_count_t'(1);
        period_q     <= since_wrap_q;
      end else if (since_wrap_q != '1) begin
        since_wrap_q <= since_wrap_q + 1'b1;
      end
      wrap_soon_q <= !wrap_i && since_wrap_q + clock_count_t'(WrapLead) >= period_q;
      held_q      <= hold_i || (held_q && wrap_soon_q);

      if (!drain_q) begin
        drain_age_q <= '0;
      end else if (drain_age_q != DrainAgeFull) begin
        drain_age_q <= drain_age_q + 1'b1;
      end
    end
  end

  // WINDOW ENDS
  phase_mask_t first_mask;
  phase_mask_t last_mask;
  phase_mask_t next_mask;

  assign first_mask = phase_bit(base_q);
  assign last_mask  = phase_bit(base_q + phase_idx_t'(len_q - 1'b1));
  assign next_mask  = phase_bit(base_q + phase_idx_t'(len_q));

  // DECISIONS
  phase_cnt_t stay;
  phase_cnt_t wanted;
  logic       fast_request;
  logic       fast_now;
  logic       counted_wrap;
  logic       decide;
  logic       drain_start;
  logic       drain_end;
  logic       rotate_enabled;
  logic       rotate_due;
  logic       above;
  logic       below;
  logic       add_reached;
  logic       shed_reached;

  assign stay = len_q - phase_cnt_t'(handover_q);
  assign fast_request = (oc_i & active_q) != '0 || trip_i;
  assign fast_now = !hold_i && (fast_request || (fast_q && wrap_i));
  assign counted_wrap = wrap_i && !hold_i;
  assign decide = !hold_i && (wrap_i || commit_q);
  assign drain_start = !hold_i && handover_q && rotation_q && !drain_q && done_i;
  assign drain_end    = drain_q && drain_age_q == DrainAgeFull && wrap_soon_q && !hold_i && !held_q
      && !fast_now && !(decide && wanted > stay);
  assign above = isum_val_t'(load_mean_i) > add_thresh_i;
  assign below = isum_val_t'(load_mean_i) < shed_thresh_i;
  assign add_reached = above && add_count_q >= add_count_top;
  assign shed_reached = below && !handover_q && shed_count_q >= shed_count_top;

  // The shed level is clamped to the limits of the next clock as it is
  // stored, so that no compare against the limits sits ahead of the decisions.
  phase_cnt_t level_held;

  always_comb begin
    if (level_d < count_min_d) begin
      level_held = count_min_d;
    end else if (level_d > count_max_d) begin
      level_held = count_max_d;
    end else begin
      level_held = level_d;
    end
  end

  always_comb begin
    base_d         = base_q;
    len_d          = len_q;
    handover_d     = handover_q;
    rotation_d     = rotation_q;
    drain_d        = drain_q;
    slot_d         = slot_q;
    level_d        = level_q;
    add_count_d    = add_count_q;
    shed_count_d   = shed_count_q;
    rotate_count_d = rotate_count_q;
    fast_d         = fast_q || fast_request;
    start_d        = 1'b0;
    wanted         = count_max;
    rotate_enabled = 1'b0;
    rotate_due     = 1'b0;

    if (!run_i) begin
      base_d         = '0;
      len_d          = count_max;
      handover_d     = 1'b0;
      rotation_d     = 1'b0;
      drain_d        = 1'b0;
      slot_d         = spread('0, count_max);
      level_d        = count_max;
      add_count_d    = '0;
      shed_count_d   = '0;
      rotate_count_d = '0;
      fast_d         = 1'b0;
    end else begin
      // add and shed dwell
      if (!shed_mode) begin
        add_count_d  = '0;
        shed_count_d = '0;
        level_d      = count_max;
      end else if (counted_wrap && load_ready_i) begin
        add_count_d  = above ? add_count_q + 1'b1 : '0;
        shed_count_d = (below && !handover_q) ? shed_count_q + 1'b1 : '0;
        if (add_reached) begin
          add_count_d  = '0;
          shed_count_d = '0;
          if (level_q < count_max) begin
            level_d = level_q + 1'b1;
          end
        end else if (shed_reached) begin
          shed_count_d = '0;
          if (level_q > count_min) begin
            level_d = level_q - 1'b1;
          end
        end
      end
      wanted = shed_mode ? level_d : count_max;

      // rotation interval, counted outside handovers
      rotate_enabled = rotate_cycles != '0 && stay < AllPhases;
      if (!rotate_enabled) begin
        rotate_count_d = '0;
      end else if (counted_wrap && !handover_q && rotate_count_q < rotate_cycles) begin
        rotate_count_d = rotate_count_q + 1'b1;
      end
      rotate_due = rotate_enabled && (rotate_count_q >= rotate_cycles
          || (counted_wrap && !handover_q && rotate_count_q == rotate_count_top));

      // window changes, one per clock
      if (fast_now) begin
        fast_d = 1'b0;
        if (stay < count_max) begin
          handover_d   = 1'b0;
          rotation_d   = 1'b0;
          drain_d      = 1'b0;
          len_d        = count_max;
          slot_d       = spread(base_q, count_max);
          level_d      = count_max;
          add_count_d  = '0;
          shed_count_d = '0;
        end
      end else if (decide) begin
        if (handover_q && wanted > stay) begin
          handover_d = 1'b0;
          rotation_d = 1'b0;
          drain_d    = 1'b0;
          len_d      = wanted > len_q ? wanted : len_q;
          slot_d     = spread(base_q, len_d);
        end else if (!handover_q && wanted > len_q) begin
          len_d  = wanted;
          slot_d = spread(base_q, wanted);
        end else if (drain_start) begin
          drain_d = 1'b1;
          slot_d  = spread(base_q + 1'b1, len_q - 1'b1);
        end else if (handover_q && !rotation_q && done_i && wrap_i) begin
          handover_d = 1'b0;
          rotation_d = 1'b0;
          drain_d    = 1'b0;
          len_d      = len_q - 1'b1;
          base_d     = rotation_q ? base_q + 1'b1 : base_q;
          slot_d     = spread(base_d, len_d);
        end else if (!handover_q && wanted < len_q && wrap_i) begin
          handover_d = 1'b1;
          rotation_d = 1'b0;
          start_d    = 1'b1;
        end else if (!handover_q && rotate_due && wrap_i) begin
          handover_d     = 1'b1;
          rotation_d     = 1'b1;
          start_d        = 1'b1;
          len_d          = len_q + 1'b1;
          slot_d         = spread(base_q, len_d);
          rotate_count_d = '0;
        end
      end else if (drain_start) begin
        // The staying phases take their final slots now, and the DPWM moves
        // them at the next wrap, just after the leaving phase drops out.
        drain_d = 1'b1;
        slot_d  = spread(base_q + 1'b1, len_q - 1'b1);
      end

      // The leaving phase of a rotation drops out a few clocks ahead of the
      // wrap, before its next carrier start. An open event holds it back, and
      // so does one that closes inside the lead, so that a late drop cannot
      // cut a pulse that has started at the wrap.
      if (drain_end) begin
        handover_d = 1'b0;
        rotation_d = 1'b0;
        drain_d    = 1'b0;
        len_d      = len_q - 1'b1;
        base_d     = base_q + 1'b1;
        slot_d     = spread(base_d, len_d);
      end
    end

    active_d  = window(base_d, len_d);
    n_slots_d = len_d - phase_cnt_t'(drain_d);

    // A handover that is kept or started leaves the window where it stands,
    // but for the one more phase of a starting rotation. The masks are
    // therefore decoded from the registered window, off the decision path.
    leaving_d = '0;
    joining_d = '0;  // incoming phase of a rotation
    if (handover_d && rotation_d) begin
      leaving_d = first_mask;
      joining_d = start_d ? next_mask : last_mask;
    end else if (handover_d) begin
      leaving_d = last_mask;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      base_q         <= '0;
      len_q          <= AllPhases;
      handover_q     <= 1'b0;
      rotation_q     <= 1'b0;
      drain_q        <= 1'b0;
      slot_q         <= spread('0, AllPhases);
      level_q        <= AllPhases;
      add_count_q    <= '0;
      shed_count_q   <= '0;
      rotate_count_q <= '0;
      fast_q         <= 1'b0;
      active_q       <= '1;
      leaving_q      <= '0;
      joining_q      <= '0;
      n_slots_q      <= AllPhases;
      start_q        <= 1'b0;
      slot_last_q    <= spread('0, AllPhases);
      active_last_q  <= '1;
      n_slots_last_q <= AllPhases;
    end else begin
      base_q         <= base_d;
      len_q          <= len_d;
      handover_q     <= handover_d;
      rotation_q     <= rotation_d;
      drain_q        <= drain_d;
      slot_q         <= slot_d;
      level_q        <= level_held;
      add_count_q    <= add_count_d;
      shed_count_q   <= shed_count_d;
      rotate_count_q <= rotate_count_d;
      fast_q         <= fast_d;
      active_q       <= active_d;
      leaving_q      <= leaving_d;
      joining_q      <= joining_d;
      n_slots_q      <= n_slots_d;
      start_q        <= start_d;
      slot_last_q    <= slot_q;
      active_last_q  <= active_q;
      n_slots_last_q <= n_slots_q;
    end
  end

  // A retime marks the clock in which a phase's slot, its membership or the
  // slot count is first shown. It compares the outputs with their values of
  // the clock before, to keep the decisions off this path.
  phase_mask_t retime;

  always_comb begin
    for (int p = 0; p < NumPhases; p++) begin
      retime[p] = slot_q[p] != slot_last_q[p] || active_q[p] != active_last_q[p]
          || n_slots_q != n_slots_last_q;
    end
  end

  assign active_o   = active_q;
  assign leaving_o  = leaving_q;
  assign joining_o  = joining_q;
  assign slot_o     = slot_q;
  assign n_slots_o  = n_slots_q;
  assign n_active_o = len_q;
  assign start_o    = start_q;
  assign retime_o   = retime;

  // CHECKS
  `AG_ASSERT(ActiveIsWindow, active_q == window(base_q, len_q))
  `AG_ASSERT(ActiveCount, popcount(active_q) == len_q)
  `AG_ASSERT(CountRange, len_q >= phase_cnt_t'(1) && len_q <= AllPhases)
  `AG_ASSERT(LeavingOneHot, $onehot0(leaving_q))
  `AG_ASSERT(LeavingAtWindowEnd, leaving_q == (!handover_q ? '0 : phase_bit(
             rotation_q ? base_q : base_q + phase_idx_t'(len_q - 1'b1))))
  `AG_ASSERT(JoiningAtWindowEnd, joining_q == (!(handover_q && rotation_q) ? '0 : phase_bit(
             base_q + phase_idx_t'(len_q - 1'b1))))
  `AG_ASSERT(LeavingActive, (leaving_q & ~active_q) == '0)
  `AG_ASSERT(LeavingMeansHandover, (leaving_q != '0) == handover_q)
  `AG_ASSERT(RotationInHandover, !rotation_q || handover_q)
  `AG_ASSERT(JoiningOneHot, $onehot0(joining_q))
  `AG_ASSERT(JoiningMeansRotation, (joining_q != '0) == (handover_q && rotation_q))
  `AG_ASSERT(JoiningNotLeaving, (joining_q & leaving_q) == '0)
  `AG_ASSERT(JoiningActive, (joining_q & ~active_q) == '0)
  `AG_ASSERT(DrainInRotation, !drain_q || (handover_q && rotation_q))
  `AG_ASSERT(SlotSpacing, n_slots_q == len_q - phase_cnt_t'(drain_q))
  for (genvar p = 0; p < NumPhases; p++) begin : g_slot_checks
    `AG_ASSERT(SlotInRange, !active_q[p] || {1'b0, slot_q[p]} < n_slots_q)
    for (genvar q = p + 1; q < NumPhases; q++) begin : g_pair
      `AG_ASSERT(SlotUnique, !(active_q[p] && active_q[q] && !drain_q) || slot_q[p] != slot_q[q])
    end
  end
  logic limits_current;
  assign limits_current = count_max == count_max_d && count_min == count_min_d
      && shed_mode == (cfg_core_i.mode == ModeLinearShed) && rotate_cycles == rotate_cycles_i
      && add_count_top == (add_dwell_i == '0 ? '0 : add_dwell_i - 1'b1)
      && shed_count_top == (shed_dwell_i == '0 ? '0 : shed_dwell_i - 1'b1);
  logic [2*DwellW+RotateW-1:0] limit_fields;
  assign limit_fields = {add_dwell_i, shed_dwell_i, rotate_cycles_i};
  `AG_ASSERT(LimitsFollowConfig, $past(rst_ni) && $stable(cfg_core_i) && $stable(limit_fields)
                                 |-> limits_current)
  `AG_ASSERT(CommitSeesLimits, commit_q |-> limits_current)
  `AG_ASSERT(LevelInLimits, level_q >= count_min && level_q <= count_max)
  `AG_COVER(CoverRotation, start_q && rotation_q)
  `AG_COVER(CoverShed, start_q && !rotation_q)
  `AG_COVER(CoverFastAdd, fast_now && stay < count_max)

endmodule
