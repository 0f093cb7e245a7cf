// Protection supervisor: overcurrent, voltage, sensor and driver faults.
module ag_prot
  import ag_pkg::*;
(
    input  logic          clk_i,
    input  logic          rst_ni,
    input  cfg_prot_t     cfg_i,
    input  logic          enable_i,
    input  logic          clear_i,
    input  vsample_t      vout_i,
    input  phase_mask_t   over_i,
    input  phase_mask_t   blank_i,
    input  sensor_fault_t sensor_fault_i,
    input  phase_mask_t   carry_i,
    input  phase_mask_t   drv_fault_i,
    input  logic          pgood_i,
    input  phase_mask_t   cstart_i,
    output logic          kill_o,
    output phase_mask_t   oc_cut_o,
    output phase_mask_t   oc_event_o,
    output logic          restart_o,
    output fault_status_t status_o,
    output logic          fault_new_o
);

  `include "ag_assert.svh"

  // CONSTANTS
  localparam int unsigned RunW = 8;  // OC cut run, saturating
  localparam int unsigned RetryW = 4;
  localparam int unsigned HiccupUnitShift = 10;  // hiccup_time counts 1024 clocks
  localparam int unsigned HiccupW = $bits(cfg_i.hiccup_time) + HiccupUnitShift;
  localparam int unsigned GoodRunW = 16;  // 65536 clocks of power good
  localparam int unsigned ChanW = 4;
  localparam int unsigned OverLatency = 2;  // front end, strobe to over_i

  localparam logic [RunW-1:0] RunMax = '1;
  localparam logic [GoodRunW-1:0] GoodRunLast = '1;
  localparam logic [HiccupW-1:0] HiccupLastCount = HiccupW'(1);

  // STATE
  phase_mask_t                                  cut_q;
  phase_mask_t                                  cut_d;
  logic         [      NumPhases-1:0][RunW-1:0] run_q;
  logic         [      NumPhases-1:0][RunW-1:0] run_d;
  phase_mask_t                                  oc_event_q;

  logic                                         kill_q;
  logic                                         kill_d;
  logic                                         latched_q;
  logic                                         latched_d;
  logic                                         hiccup_q;
  logic                                         hiccup_d;
  logic         [        HiccupW-1:0]           timer_q;
  logic         [        HiccupW-1:0]           timer_d;
  logic                                         restart_q;
  logic                                         restart_d;
  logic         [         RetryW-1:0]           retry_q;
  logic         [         RetryW-1:0]           retry_d;
  logic         [       GoodRunW-1:0]           good_q;
  logic         [       GoodRunW-1:0]           good_d;
  logic                                         fault_new_q;

  logic         [NumFaultClasses-1:0]           sticky_q;
  logic         [NumFaultClasses-1:0]           sticky_d;
  logic                                         first_valid_q;
  logic                                         first_valid_d;
  fault_class_e                                 first_class_q;
  fault_class_e                                 first_class_d;
  logic         [          ChanW-1:0]           first_chan_q;
  logic         [          ChanW-1:0]           first_chan_d;
  phase_mask_t                                  oc_phases_q;
  phase_mask_t                                  oc_phases_d;
  phase_mask_t                                  drv_phases_q;
  phase_mask_t                                  drv_phases_d;

  function automatic phase_idx_t lowest_phase(phase_mask_t mask);
    lowest_phase = '0;
    for (int p = NumPhases - 1; p >= 0; p--) begin
      if (mask[p]) lowest_phase = phase_idx_t'(p);
    end
  endfunction

  // BLANKING AT THE STROBE
  // over_i comes exactly OverLatency clocks after its sample's strobe. blank_i
  // is delayed to match, so that a sample strobed late in blanking cannot cut
  // after blanking has ended.
  phase_mask_t [OverLatency-1:0] blank_q;
  phase_mask_t                   blank_at_strobe;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      blank_q <= '0;
    end else begin
      blank_q <= {blank_q[OverLatency-2:0], blank_i};
    end
  end

  assign blank_at_strobe = blank_q[OverLatency-1];

  // CYCLE-BY-CYCLE OVERCURRENT
  logic                   oc_armed;
  logic        [RunW-1:0] escalate_at;
  phase_mask_t            cut_start;
  phase_mask_t            oc_fault;

  assign oc_armed    = enable_i && !kill_q;
  assign escalate_at = (cfg_i.oc_escalate == '0) ? RunW'(1) : cfg_i.oc_escalate;

  always_comb begin
    for (int p = 0; p < NumPhases; p++) begin
      logic [RunW-1:0] run_base;
      logic [RunW-1:0] run_next;

      // A cstart ends the cut, and a cut may begin again in the same clock
      cut_start[p] = oc_armed && carry_i[p] && over_i[p] && !blank_at_strobe[p]
                     && (!cut_q[p] || cstart_i[p]);

      // The run survives a cycle boundary only if the cycle that ends had a cut
      run_base = (cstart_i[p] && !cut_q[p]) ? '0 : run_q[p];
      run_next = (run_base == RunMax) ? RunMax : run_base + RunW'(1);
      oc_fault[p] = cut_start[p] && (run_next >= escalate_at);

      if (!oc_armed || !carry_i[p]) begin
        cut_d[p] = 1'b0;
        run_d[p] = '0;
      end else if (cut_start[p]) begin
        cut_d[p] = 1'b1;
        run_d[p] = run_next;
      end else begin
        cut_d[p] = cut_q[p] && !cstart_i[p];
        run_d[p] = run_base;
      end
    end
  end

  // VOLTAGE PAIRS
  // OV and UV need two valid beats in a row past the code. The front end
  // passes the first sample of an equal outlier pair as valid, so a single
  // valid sample is not enough. Any suspect beat, a missing-strobe verdict
  // included, breaks the pair.
  logic vout_valid;
  logic ov_beyond;
  logic uv_beyond;
  logic ov_first_q;
  logic uv_first_q;

  assign vout_valid = vout_i.beat && vout_i.ok;
  assign ov_beyond  = vout_valid && (vout_i.code > cfg_i.ov_thresh);
  assign uv_beyond  = vout_valid && pgood_i && (vout_i.code < cfg_i.uv_thresh);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ov_first_q <= 1'b0;
      uv_first_q <= 1'b0;
    end else if (!enable_i) begin
      ov_first_q <= 1'b0;
      uv_first_q <= 1'b0;
    end else if (vout_i.beat) begin
      ov_first_q <= ov_beyond;
      uv_first_q <= uv_beyond;
    end
  end

  // FAULT DETECTION
  logic                              ov_hit;
  logic                              uv_hit;
  phase_mask_t                       sensor_phases;
  logic                              sensor_hit;
  logic                              driver_hit;
  logic        [NumFaultClasses-1:0] class_hit;

  assign ov_hit        = ov_beyond && ov_first_q;
  assign uv_hit        = uv_beyond && uv_first_q;
  assign sensor_phases = sensor_fault_i.iph & carry_i;
  assign sensor_hit    = sensor_fault_i.vout || sensor_fault_i.vin || (|sensor_phases);
  assign driver_hit    = |drv_fault_i;

  always_comb begin
    class_hit              = '0;
    class_hit[FaultOc]     = |oc_fault;
    class_hit[FaultOv]     = enable_i && ov_hit;
    class_hit[FaultUv]     = enable_i && uv_hit;
    class_hit[FaultSensor] = enable_i && sensor_hit;
    class_hit[FaultDriver] = enable_i && driver_hit;
  end

  // FIRST FAULT CANDIDATE
  fault_class_e             hit_class;
  logic         [ChanW-1:0] hit_chan;

  always_comb begin
    hit_class = FaultDriver;
    hit_chan  = ChanW'(lowest_phase(drv_fault_i));
    if (class_hit[FaultOc]) begin
      hit_class = FaultOc;
      hit_chan  = ChanW'(lowest_phase(oc_fault));
    end else if (class_hit[FaultOv] || class_hit[FaultUv]) begin
      hit_class = class_hit[FaultOv] ? FaultOv : FaultUv;
      hit_chan  = ChanW'(ChanVout);
    end else if (class_hit[FaultSensor]) begin
      hit_class = FaultSensor;
      if (|sensor_phases) begin
        hit_chan = ChanW'(lowest_phase(sensor_phases));
      end else if (sensor_fault_i.vout) begin
        hit_chan = ChanW'(ChanVout);
      end else begin
        hit_chan = ChanW'(ChanVin);
      end
    end
  end

  // RESPONSE
  logic              any_hit;
  logic              release_latch;
  logic              latch_held;
  logic              latch_class;
  logic              new_fault;
  logic              latch_now;
  logic              good_done;
  logic [RetryW-1:0] retry_base;

  assign any_hit       = |class_hit;
  assign release_latch = clear_i && latched_q;
  assign new_fault     = any_hit && (!kill_q || release_latch);
  assign good_done     = enable_i && pgood_i && !kill_q && (good_q == GoodRunLast);
  assign retry_base    = (clear_i || good_done) ? '0 : retry_q;

  // A new fault meets a held latch only in the clock in which enable_i rises
  // again. It joins the latch, so that a latch and a hiccup are never held together.
  assign latch_held    = latched_q && !clear_i;
  assign latch_class   = |(class_hit & cfg_i.latch);
  assign latch_now     = latch_class || (retry_base >= cfg_i.retries) || latch_held;

  always_comb begin
    latched_d = latched_q && !clear_i;
    hiccup_d  = hiccup_q;
    timer_d   = timer_q;
    retry_d   = retry_base;

    // Hiccup off time
    if (hiccup_q) begin
      if (timer_q <= HiccupLastCount) begin
        hiccup_d = 1'b0;
        timer_d  = '0;
      end else begin
        timer_d = timer_q - HiccupW'(1);
      end
    end

    if (new_fault) begin
      if (latch_now) begin
        latched_d = 1'b1;
        hiccup_d  = 1'b0;
        timer_d   = '0;
      end else begin
        hiccup_d = 1'b1;
        timer_d  = {cfg_i.hiccup_time, HiccupUnitShift'(0)};
        retry_d  = retry_base + RetryW'(1);
      end
    end

    // Disable drops the kill and forgets the hiccup, the latch stays
    if (!enable_i) begin
      hiccup_d = 1'b0;
      timer_d  = '0;
    end

    kill_d    = enable_i && (latched_d || hiccup_d);
    restart_d = enable_i && kill_q && !kill_d;
  end

  // Power-good run that forgives the retries
  always_comb begin
    if (enable_i && pgood_i && !kill_q) begin
      good_d = (good_q == GoodRunLast) ? good_q : good_q + GoodRunW'(1);
    end else begin
      good_d = '0;
    end
  end

  // STICKY STATUS
  always_comb begin
    sticky_d      = (clear_i ? '0 : sticky_q) | class_hit;
    oc_phases_d   = (clear_i ? '0 : oc_phases_q) | oc_fault;
    drv_phases_d  = (clear_i ? '0 : drv_phases_q) | (enable_i ? drv_fault_i : '0);
    first_valid_d = first_valid_q && !clear_i;
    first_class_d = clear_i ? FaultOc : first_class_q;
    first_chan_d  = clear_i ? '0 : first_chan_q;
    if (any_hit && !first_valid_d) begin
      first_valid_d = 1'b1;
      first_class_d = hit_class;
      first_chan_d  = hit_chan;
    end
  end

  // REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cut_q         <= '0;
      run_q         <= '0;
      oc_event_q    <= '0;
      kill_q        <= 1'b0;
      latched_q     <= 1'b0;
      hiccup_q      <= 1'b0;
      timer_q       <= '0;
      restart_q     <= 1'b0;
      retry_q       <= '0;
      good_q        <= '0;
      fault_new_q   <= 1'b0;
      sticky_q      <= '0;
      first_valid_q <= 1'b0;
      first_class_q <= FaultOc;
      first_chan_q  <= '0;
      oc_phases_q   <= '0;
      drv_phases_q  <= '0;
    end else begin
      cut_q         <= cut_d;
      run_q         <= run_d;
      oc_event_q    <= cut_start;
      kill_q        <= kill_d;
      latched_q     <= latched_d;
      hiccup_q      <= hiccup_d;
      timer_q       <= timer_d;
      restart_q     <= restart_d;
      retry_q       <= retry_d;
      good_q        <= good_d;
      fault_new_q   <= new_fault;
      sticky_q      <= sticky_d;
      first_valid_q <= first_valid_d;
      first_class_q <= first_class_d;
      first_chan_q  <= first_chan_d;
      oc_phases_q   <= oc_phases_d;
      drv_phases_q  <= drv_phases_d;
    end
  end

  // The OC limit is applied in the sense front end
  logic unused_inputs;
  assign unused_inputs = ^{cfg_i.oc_limit, vout_i.why, vout_i.ts};

  // OUTPUTS
  assign kill_o        = kill_q;
  assign oc_cut_o      = cut_q;
  assign oc_event_o    = oc_event_q;
  assign restart_o     = restart_q;
  assign fault_new_o   = fault_new_q;

  always_comb begin
    status_o             = '0;
    status_o.sticky      = sticky_q;
    status_o.first_valid = first_valid_q;
    status_o.first_class = first_class_q;
    status_o.first_chan  = first_chan_q;
    status_o.oc_phases   = oc_phases_q;
    status_o.drv_phases  = drv_phases_q;
    status_o.latched     = latched_q;
    status_o.hiccup      = hiccup_q;
    status_o.retry_count = retry_q;
  end

  // ASSERTIONS
  `AG_ASSERT_KNOWN(KillKnown, kill_o)
  `AG_ASSERT_KNOWN(CutKnown, oc_cut_o)
  `AG_ASSERT_KNOWN(RestartKnown, restart_o)
  `AG_ASSERT_KNOWN(StatusKnown, status_o)
  `AG_ASSERT(DisableDropsKill, !enable_i |=> !kill_o)
  `AG_ASSERT(LatchHoldsKill, (latched_q && enable_i && !clear_i) |=> kill_o)
  `AG_ASSERT_NEVER(RestartWhileKilled, restart_o && kill_o)
  `AG_ASSERT(RestartIsPulse, restart_o |=> !restart_o)
  `AG_ASSERT_NEVER(LatchedAndHiccup, latched_q && hiccup_q)
  `AG_ASSERT_NEVER(EventWithoutCut, |(oc_event_o & ~oc_cut_o))
  `AG_ASSERT(KillClearsCuts, kill_o |=> (oc_cut_o == '0))
  `AG_ASSERT(NewFaultKills, fault_new_o |-> kill_o)
  `AG_ASSERT_NEVER(FirstWithoutSticky, first_valid_q && (sticky_q == '0))
  `AG_COVER(HiccupRestart, restart_o && !$past(clear_i))
  `AG_COVER(LatchByRetries, fault_new_o && latched_q && (retry_q != '0))
  `AG_COVER(EscalatedOc, |oc_phases_q)

endmodule
