// Types, numeric formats and configuration records shared by every unit.
package ag_pkg;

  // SIZES
  localparam int unsigned NumPhases = 8;
  localparam int unsigned PhaseIdxW = 3;
  localparam int unsigned PhaseCntW = 4;  // 0..8

  // SAMPLE CODES
  localparam int unsigned VCodeW = 12;  // output voltage, 0.5 mV per LSB
  localparam int unsigned ICodeW = 10;  // phase current ADC code
  localparam int unsigned VinCodeW = 12;  // input voltage, 4 mV per LSB
  localparam int unsigned IValW = 11;  // signed phase current, 93.75 mA per LSB
  localparam int unsigned ISumW = 15;  // signed summed current, 93.75 mA per LSB
  localparam int unsigned IZeroCode = 427;  // current code that reads 0 A
  localparam int unsigned ICodeTop = (1 << ICodeW) - 1;
  localparam int unsigned VoutMvPerLsbShift = 1;  // mV = code >> 1
  localparam int unsigned VinMvPerLsb = 4;

  // TIME
  localparam int unsigned TsW = 16;  // free-running strobe timestamp, clocks
  localparam int unsigned StrobeClocks = 8;  // nominal spacing of one channel's strobes
  localparam int unsigned PeriodW = 10;  // switching period, ticks
  localparam int unsigned OnTimeW = 14;  // on-time, ticks with 4 fraction bits
  localparam int unsigned OnTimeFracW = 4;
  localparam int unsigned TickW = 13;  // event instants, ticks
  localparam int unsigned DeadW = 6;
  localparam int unsigned MinTimeW = 8;

  // DUTY AND COMPENSATOR
  localparam int unsigned DutyW = 16;  // unsigned Q0.16
  localparam int unsigned CoefW = 24;  // signed coefficients, see the interface spec
  localparam int unsigned CompHistW = 24;  // signed output history, Q2.22 duty
  localparam int unsigned CompErrW = 14;  // signed error, 0.5 mV per LSB
  localparam int unsigned NumCoef = 7;  // b0 b1 b2 b3 a1 a2 a3
  localparam int unsigned TrimW = 12;  // signed per-phase duty trim, Q0.16 LSB

  // REFERENCE
  localparam int unsigned VrefFracW = 24;
  localparam int unsigned VrefFineW = VCodeW + VrefFracW;  // unsigned Q12.24 code

  // PLANT TERMS
  localparam int unsigned SlopeW = 18;  // unsigned, current LSB per tick, Q6.12
  localparam int unsigned SlopeFracW = 12;
  localparam int unsigned InvVinW = 24;  // 2^32 / Vin in mV
  localparam int unsigned InvMW = 24;  // ticks per current LSB, Q4.20
  localparam int unsigned InvEsrW = 20;  // current LSB per voltage LSB, Q8.12

  // TRANSIENT PATH
  localparam int unsigned DevW = 14;  // signed deviation vref - v, 0.5 mV per LSB
  localparam int unsigned VSlopeW = 16;  // signed slope, voltage LSB per tick, Q5.10
  localparam int unsigned VSlopeFracW = 10;
  localparam int unsigned WinMin = 4;  // slope window, samples
  localparam int unsigned WinMax = 8;
  localparam int unsigned TdetWinW = 4;
  localparam int unsigned CGainW = 24;  // C_eff, current LSB tick per voltage LSB, Q16.8
  localparam int unsigned CGainFracW = 8;
  localparam int unsigned CScaleW = 15;  // ratio of two capacitances, Q3.12
  localparam int unsigned CScaleFracW = 12;
  localparam int unsigned InvCW = 24;  // 1 / C_eff, voltage LSB per current LSB tick, Q0.28
  localparam int unsigned InvCFracW = 28;
  localparam int unsigned EsrGainW = 20;  // ESR, voltage LSB per current LSB, Q0.20
  localparam int unsigned EsrGainFracW = 20;
  localparam int unsigned InvTauW = 24;  // 1 / (ESR C_eff) per tick, Q0.28
  localparam int unsigned InvTauFracW = 28;
  localparam int unsigned EffW = 20;  // effective L in nH and C in uF, Q16.4
  localparam int unsigned EffFracW = 4;
  localparam int unsigned SeqNumW = 16;
  localparam int unsigned SettleW = 24;  // clocks
  localparam int unsigned LogDepth = 16;
  localparam int unsigned LogIdxW = 4;
  localparam int unsigned CapDepth = 1024;
  localparam int unsigned CapAddrW = 10;
  localparam int unsigned CapCountW = 11;  // 0..1024
  localparam int unsigned CapWidth = 64;

  // APB
  localparam int unsigned ApbAddrW = 12;
  localparam int unsigned ApbDataW = 32;

  // SCALAR TYPES
  typedef logic [VCodeW-1:0] vcode_t;
  typedef logic [ICodeW-1:0] icode_t;
  typedef logic [VinCodeW-1:0] vincode_t;
  typedef logic signed [IValW-1:0] ival_t;
  typedef logic signed [ISumW-1:0] isum_val_t;
  typedef logic [CScaleW-1:0] c_scale_t;

  localparam isum_val_t ISumMax = {1'b0, {(ISumW - 1) {1'b1}}};
  localparam isum_val_t ISumMin = {1'b1, {(ISumW - 1) {1'b0}}};

  typedef logic [TsW-1:0] ts_t;
  typedef logic [PeriodW-1:0] period_t;
  typedef logic [OnTimeW-1:0] ontime_t;
  typedef logic [TickW-1:0] tick_t;
  typedef logic [DutyW-1:0] duty_t;
  typedef logic signed [CoefW-1:0] coef_t;
  typedef logic signed [TrimW-1:0] trim_t;
  typedef logic [VrefFineW-1:0] vref_fine_t;
  typedef logic [SlopeW-1:0] slope_t;
  typedef logic [PhaseIdxW-1:0] phase_idx_t;
  typedef logic [PhaseCntW-1:0] phase_cnt_t;
  typedef logic [NumPhases-1:0] phase_mask_t;
  typedef logic signed [DevW-1:0] dev_t;
  typedef logic signed [VSlopeW-1:0] vslope_t;
  typedef logic [TdetWinW-1:0] win_t;
  typedef logic [EffW-1:0] eff_t;

  // SATURATING ARITHMETIC
  // The width follows the caller, so each adder and its overflow compare are
  // built at the operands' own width. A single wide version was slower on the
  // sequencer's critical paths. Yosys's read_slang stops on a module that calls
  // one function at two widths, so each module keeps to a single width.
  virtual class sat_math #(
      parameter int unsigned W = 16
  );
    static function logic signed [W-1:0] add(input logic signed [W-1:0] a,
                                             input logic signed [W-1:0] b);
      logic signed [W:0] sum;
      sum = {a[W-1], a} + {b[W-1], b};
      if (sum[W] != sum[W-1]) begin
        return sum[W] ? {1'b1, {(W - 1) {1'b0}}} : {1'b0, {(W - 1) {1'b1}}};
      end
      return sum[W-1:0];
    endfunction

    static function logic [W-1:0] add_unsigned(input logic [W-1:0] a, input logic [W-1:0] b);
      logic [W:0] sum;
      sum = {1'b0, a} + {1'b0, b};
      return sum[W] ? '1 : sum[W-1:0];
    endfunction
  endclass

  // MODES AND CLASSES
  typedef enum logic [1:0] {
    ModeLinear      = 2'd0,
    ModeLinearShed  = 2'd1,
    ModeTob         = 2'd2,
    ModeTobAdaptive = 2'd3
  } mode_e;

  typedef enum logic [2:0] {
    FaultOc     = 3'd0,
    FaultOv     = 3'd1,
    FaultUv     = 3'd2,
    FaultSensor = 3'd3,
    FaultDriver = 3'd4
  } fault_class_e;

  localparam int unsigned NumFaultClasses = 5;

  typedef enum logic {
    RespHiccup = 1'b0,
    RespLatch  = 1'b1
  } fault_resp_e;

  typedef enum logic [3:0] {
    FallbackNone         = 4'd0,
    FallbackVoltInvalid  = 4'd1,
    FallbackSumInvalid   = 4'd2,
    FallbackPlausibility = 4'd3,
    FallbackHeadroom     = 4'd4,
    FallbackRadicand     = 4'd5,
    FallbackProtection   = 4'd6,
    FallbackSaturated    = 4'd7,
    FallbackNotSettled   = 4'd8,
    FallbackFalseTrip    = 4'd9
  } fallback_e;

  // Sensor channel index used in fault reports
  typedef enum logic [3:0] {
    ChanIph0 = 4'd0,
    ChanVout = 4'd8,
    ChanVin  = 4'd9
  } chan_e;

  // SAMPLE STREAMS
  // A beat carries the verdict on one sample. ok low means suspect.
  typedef struct packed {
    logic outlier;
    logic missing;
    logic stuck;
    logic range;
  } suspect_t;

  typedef struct packed {
    logic     beat;
    logic     ok;
    suspect_t why;
    vcode_t   code;
    ts_t      ts;
  } vsample_t;

  typedef struct packed {
    logic     beat;
    logic     ok;
    suspect_t why;
    vincode_t code;
    ts_t      ts;
  } vinsample_t;

  typedef struct packed {
    logic     beat;
    logic     ok;
    suspect_t why;
    ival_t    amps;
    ts_t      ts;
  } isample_t;

  // Summed current, one beat with every voltage beat, advanced to that
  // voltage sample's strobe time
  typedef struct packed {
    logic      beat;
    logic      ok;
    isum_val_t amps;
    ts_t       ts;
  } isum_t;

  typedef struct packed {
    logic vout;
    logic vin;
    phase_mask_t iph;
  } sensor_fault_t;

  // GATES
  typedef struct packed {
    logic high;
    logic low;
  } gate_t;

  // OVERRIDE SEQUENCE
  // high_first: high side for t_on, hold, low side for t_off.
  // otherwise:  low side for t_off, hold, high side for t_on.
  // A load replaces whatever remains of the running sequence.
  typedef struct packed {
    logic  load;
    logic  abort;
    logic  high_first;
    tick_t t_on;
    tick_t t_hold;
    duty_t hold_duty;
    tick_t t_off;
  } override_t;

  // PLANT TERMS
  typedef struct packed {
    logic                valid;
    logic [InvVinW-1:0]  inv_vin;     // 2^32 / Vin[mV]
    duty_t               duty_ff;     // Vo / Vin
    slope_t              slope_up;    // per phase, (Vin - Vo) / L
    slope_t              slope_down;  // per phase, Vo / L
    logic [InvMW-1:0]    inv_m1;      // 1 / (N slope_up)
    logic [InvMW-1:0]    inv_m2;      // 1 / (N slope_down)
    logic [InvEsrW-1:0]  inv_esr;
    logic [CGainW-1:0]   c_gain;      // C_eff
    logic [InvCW-1:0]    inv_c;       // 1 / C_eff
    logic [EsrGainW-1:0] esr_gain;    // ESR
    logic [InvTauW-1:0]  inv_tau;     // 1 / (ESR C_eff)
  } plant_terms_t;

  // Effective plant values from the estimator, or the committed ones
  typedef struct packed {
    eff_t l_nh;
    eff_t c_uf;
  } plant_eff_t;

  // CONFIGURATION RECORDS
  typedef struct packed {
    mode_e      mode;
    phase_cnt_t phases;
    phase_cnt_t phases_min;
  } cfg_core_t;

  typedef struct packed {
    logic [15:0] l_nh;
    logic [15:0] c_uf;
    logic [15:0] esr_uohm;
    logic [15:0] vin_mv;
  } cfg_plant_t;

  typedef struct packed {
    period_t             period;
    logic [DeadW-1:0]    dead_hl;
    logic [DeadW-1:0]    dead_lh;
    logic [MinTimeW-1:0] min_on;
    logic [MinTimeW-1:0] min_off;
    logic                dither_en;
    logic                dt_comp_en;  // dead-time compensation per phase and edge
  } cfg_dpwm_t;

  typedef struct packed {
    logic [2:0] rate_log2;  // control rate divider R = 2^rate_log2, 0..4
    duty_t      duty_min;
    duty_t      duty_max;
    logic       bank;
    logic [7:0] err_step;   // largest error step between valid samples, 0 is off
  } cfg_comp_t;

  typedef coef_t [1:0][NumCoef-1:0] coef_banks_t;

  typedef struct packed {
    logic [15:0]      rotate_cycles;    // 0 switches rotation off
    logic [3:0]       bal_shift;
    logic [TrimW-2:0] bal_trim_max;
    isum_val_t        add_thresh;       // total current per active phase
    isum_val_t        shed_thresh;
    logic [11:0]      add_dwell;
    logic [11:0]      shed_dwell;
    logic [7:0]       handover_cycles;
    logic [7:0]       handover_zero;    // current LSB
  } cfg_pm_t;

  typedef struct packed {
    logic [15:0] ss_slew;  // uV per us
  } cfg_seq_t;

  typedef struct packed {
    icode_t                     oc_limit;
    logic [7:0]                 oc_escalate;
    vcode_t                     ov_thresh;
    vcode_t                     uv_thresh;
    logic [NumFaultClasses-1:0] latch;        // per class, 1 latches, 0 hiccups
    logic [3:0]                 retries;
    logic [15:0]                hiccup_time;  // units of 1024 clocks
  } cfg_prot_t;

  typedef struct packed {
    vcode_t      v_lo;
    vcode_t      v_hi;
    icode_t      i_lo;
    icode_t      i_hi;
    vincode_t    vin_lo;
    vincode_t    vin_hi;
    logic [15:0] stuck_v;           // samples, 0 switches the check off
    logic [15:0] stuck_i;
    logic [15:0] stuck_vin;
    logic [7:0]  timeout_v;         // clocks
    logic [7:0]  timeout_i;
    logic [9:0]  timeout_vin;
    logic [7:0]  hampel_k_v;        // Q4.4
    logic [7:0]  hampel_floor_v;
    logic [7:0]  hampel_tol_v;
    logic [7:0]  hampel_k_i;
    logic [7:0]  hampel_floor_i;
    logic [7:0]  hampel_tol_i;
    logic [7:0]  hampel_k_vin;
    logic [7:0]  hampel_floor_vin;
    logic [7:0]  hampel_tol_vin;
    logic [7:0]  persist_v;
    logic [7:0]  persist_i;
    logic [7:0]  persist_vin;
    logic [7:0]  isum_age;          // clocks
  } cfg_sense_t;

  typedef struct packed {
    dev_t       th_high;        // fire on two samples past it
    dev_t       th_low;         // fire on two samples past it with the slope
    vslope_t    slope_min;      // slope magnitude that counts for th_low
    dev_t       release_band;   // re-arm band
    logic [7:0] release_count;  // samples inside the band to re-arm
    win_t       window;         // W, 4..8
    logic [7:0] plaus_rel;      // relative margin, 1/256 of the larger estimate
    isum_val_t  plaus_abs;      // absolute margin, current LSB
    isum_val_t  second_step;    // second-step size, current LSB
    logic [7:0] second_count;   // samples beyond it
    dev_t       false_band;     // false-trip band around the pre-trip level, 0 is off
  } cfg_tdet_t;

  typedef struct packed {
    ival_t       i_max;           // per-phase current window, current LSB
    ival_t       i_min;
    tick_t       t_on_max;
    tick_t       t_off_max;
    tick_t       t_hold_max;
    logic [15:0] headroom_mv;     // minimum Vin - Vo
    dev_t        settle_band;     // settled band around vref
    logic [7:0]  settle_count;    // consecutive valid samples inside it
    logic [15:0] settle_timeout;  // voltage samples (8 clocks each)
  } cfg_cbs_t;

  typedef struct packed {
    logic [3:0]  gain_shift;  // update = (estimate - present) >> shift
    logic [15:0] l_min_nh;
    logic [15:0] l_max_nh;
    logic [15:0] c_min_uf;
    logic [15:0] c_max_uf;
  } cfg_pest_t;

  typedef enum logic [1:0] {
    TrigTransient = 2'd0,
    TrigFault     = 2'd1,
    TrigSoftware  = 2'd2
  } cap_trigger_e;

  typedef struct packed {
    cap_trigger_e         trigger;
    logic [CapCountW-1:0] pre;
    logic [CapCountW-1:0] post;
  } cfg_cap_t;

  // DETECTOR STREAM
  // One beat per voltage beat, valid or not, three clocks after the sense
  // front end's beat. Fields other than beat and ok are meaningful only with
  // ok high, except the pulses, which are low otherwise.
  typedef struct packed {
    logic      beat;
    logic      ok;           // the voltage sample was valid
    vcode_t    code;
    ts_t       ts;           // strobe time of the sample
    dev_t      dev;          // vref - v
    vslope_t   slope;        // least-squares slope of v over the window
    logic      win_ok;       // the window holds W valid samples and no gap
    isum_val_t isum;         // aligned summed current of the same instant
    logic      isum_ok;
    isum_val_t i_load;       // observed load current
    logic      trip;         // detection, this beat is the second sample
    logic      dir_up;       // direction of the trip, and of the event
    ts_t       trip_ts;      // strobe time of the first sample of the pair
    isum_val_t i_base;       // load current before the step, frozen at the trip
    isum_val_t di_cur;       // step from the current estimate, at the trip
    logic      chk;          // slope window full of post-step samples
    isum_val_t di_cap;       // step from the capacitor estimate, with chk
    logic      plaus_fault;  // with chk, the two estimates disagree
    logic      second;       // second step while an event is open
    isum_val_t di_second;    // new step size against i_base, with second
    logic      false_trip;   // first valid sample after the trip pair is back in the band
  } tdet_t;

  // SOLVER REQUEST AND RESULT
  localparam int unsigned CbsLatency = 47;  // request to result, clocks
  localparam int unsigned CbsEarlyLatency = 24;  // request to the unlimited instants
  localparam int unsigned OverrideLead = 3;  // result to the gate-guard outputs

  typedef enum logic [2:0] {
    CbsSegFree = 3'd0,  // no override, the inductor current is taken as level
    CbsSegHigh = 3'd1,  // every active phase on its high side
    CbsSegLow  = 3'd2,  // every active phase on its low side
    CbsSegHold = 3'd3   // modulated at the hold duty
  } cbs_seg_e;

  typedef struct packed {
    logic       valid;
    logic       second_half;  // the request falls in the second interval
    cbs_seg_e   seg;          // interval that runs from the sample to takeover
    ts_t        ts;           // strobe time of the state's samples
    ts_t        takeover;     // planned takeover at the gate guards
    ts_t        origin;       // provisional takeover, where the phase offsets are taken
    vcode_t     code;
    vcode_t     vref;
    isum_val_t  isum;         // aligned summed current
    isum_val_t  i_load;       // working load current
    phase_cnt_t n_active;
  } cbs_req_t;

  typedef struct packed {
    logic  valid;
    logic  high_first;
    tick_t t_on;
    tick_t t_hold;
    tick_t t_off;
    duty_t hold_duty;
    logic  limited;       // current-limited ramp, hold, ramp
    logic  cut;           // an interval was cut at its maximum
    logic  radicand_neg;
    logic  headroom_low;
    ts_t   takeover;
  } cbs_sol_t;

  // Override progress seen by the event sequencer
  typedef struct packed {
    logic     busy;
    logic     high;
    logic     hold;
    logic     release_edge;  // the sequence ends at this edge
    cbs_seg_e seg;           // kind of the running interval
    logic     first;         // the running interval is the first of the sequence
    logic     last;          // the running interval is the last of the sequence
    tick_t    remain;        // clocks of the running interval from this one on
  } override_state_t;

  // Event sequencer state
  typedef enum logic [2:0] {
    EvtIdle     = 3'd0,
    EvtSolve    = 3'd1,  // first result under way
    EvtRun      = 3'd2,  // override loaded, re-solves
    EvtHandback = 3'd3,
    EvtSettle   = 3'd4,
    EvtClose    = 3'd5,
    EvtRemove   = 3'd6   // removing the current of an override that fell back
  } evt_state_e;

  // Load that the removal count takes a beat's surplus against
  typedef enum logic [2:0] {
    ExcessAtMean,      // observed load mean
    ExcessAtBase,      // load before the event
    ExcessAtRef,       // load held since a rebase
    ExcessAtLandMean,  // held load mean of a landing
    ExcessAtPre,       // pre-trip load mean of a landing
    ExcessAtMax,       // fit saturated high
    ExcessAtMin,       // fit saturated low
    ExcessAtFit        // fit, from its two terms
  } excess_pick_e;

  // EVENT RECORD
  // Handed from the event sequencer to the event log once per event, at close.
  typedef struct packed {
    logic        valid;
    logic        dir_up;
    fallback_e   fallback;
    isum_val_t   di_est;       // step estimate used
    tick_t       t_on;         // high-side ticks run by the override
    tick_t       t_off;        // low-side ticks run by the override
    tick_t       t_hold;
    ts_t         trip_ts;      // strobe of the first sample of the trip pair
    logic [15:0] takeover;     // clocks from trip_ts to the takeover
    logic        second;       // a second step was seen
    logic        interrupted;  // closed by protection or a mode change
  } evt_rec_t;

  // Event log entry as software reads it
  typedef struct packed {
    logic               valid;
    logic [SeqNumW-1:0] seq;
    logic               dir_up;
    fallback_e          fallback;
    dev_t               dv_peak;   // v - vref at the largest deviation
    isum_val_t          di_est;
    tick_t              t_on;
    tick_t              t_off;
    tick_t              t_hold;
    logic [SettleW-1:0] settle;    // clocks from trip_ts to the last sample outside the band
    logic [15:0]        takeover;
    ts_t                trip_ts;
  } evt_entry_t;

  typedef struct packed {
    logic [SeqNumW-1:0] total;  // events logged since reset
    logic [15:0]        lost;   // entries overwritten unread
    logic [LogIdxW:0]   held;   // entries held, 0..16
  } log_status_t;

  typedef struct packed {
    logic                 armed;
    logic                 triggered;
    logic                 done;
    logic [CapCountW-1:0] count;      // entries recorded in the buffer
    logic [CapAddrW-1:0]  start;      // RAM address of the oldest entry
  } cap_status_t;

  // Estimator status
  typedef struct packed {
    plant_eff_t  eff;
    logic [15:0] used;
    logic [15:0] ignored;
  } pest_status_t;

  // STATUS RECORDS
  typedef struct packed {
    logic [NumFaultClasses-1:0] sticky;
    logic                       first_valid;
    fault_class_e               first_class;
    logic [3:0]                 first_chan;   // phase, or chan_e for sensors
    phase_mask_t                oc_phases;    // sticky
    phase_mask_t                drv_phases;   // sticky
    logic                       latched;
    logic                       hiccup;
    logic [3:0]                 retry_count;
  } fault_status_t;

endpackage
