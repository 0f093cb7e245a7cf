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

  // APB
  localparam int unsigned ApbAddrW = 12;
  localparam int unsigned ApbDataW = 32;

  // SCALAR TYPES
  typedef logic [VCodeW-1:0] vcode_t;
  typedef logic [ICodeW-1:0] icode_t;
  typedef logic [VinCodeW-1:0] vincode_t;
  typedef logic signed [IValW-1:0] ival_t;
  typedef logic signed [ISumW-1:0] isum_val_t;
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
    FallbackNotSettled   = 4'd8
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
    logic [InvVinW-1:0]  inv_vin;    // 2^32 / Vin[mV]
    duty_t               duty_ff;    // Vo / Vin
    slope_t              slope_up;   // per phase, (Vin - Vo) / L
    slope_t              slope_down; // per phase, Vo / L
    logic [InvMW-1:0]    inv_m1;     // 1 / (N slope_up)
    logic [InvMW-1:0]    inv_m2;     // 1 / (N slope_down)
    logic [InvEsrW-1:0]  inv_esr;
  } plant_terms_t;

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
    period_t              period;
    logic [DeadW-1:0]     dead_hl;
    logic [DeadW-1:0]     dead_lh;
    logic [MinTimeW-1:0]  min_on;
    logic [MinTimeW-1:0]  min_off;
    logic                 dither_en;
  } cfg_dpwm_t;

  typedef struct packed {
    logic [2:0] rate_log2;  // control rate divider R = 2^rate_log2, 0..4
    duty_t      duty_min;
    duty_t      duty_max;
    logic       bank;
  } cfg_comp_t;

  typedef coef_t [1:0][NumCoef-1:0] coef_banks_t;

  typedef struct packed {
    logic [15:0]      rotate_cycles;  // 0 switches rotation off
    logic [3:0]       bal_shift;
    logic [TrimW-2:0] bal_trim_max;
    isum_val_t        add_thresh;     // total current per active phase
    isum_val_t        shed_thresh;
    logic [11:0]      add_dwell;
    logic [11:0]      shed_dwell;
    logic [7:0]       handover_cycles;
    logic [7:0]       handover_zero;  // current LSB
  } cfg_pm_t;

  typedef struct packed {
    logic [15:0] ss_slew;  // uV per us
  } cfg_seq_t;

  typedef struct packed {
    icode_t                     oc_limit;
    logic [7:0]                 oc_escalate;
    vcode_t                     ov_thresh;
    vcode_t                     uv_thresh;
    logic [NumFaultClasses-1:0] latch;  // per class, 1 latches, 0 hiccups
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
    logic [15:0] stuck_v;    // samples, 0 switches the check off
    logic [15:0] stuck_i;
    logic [15:0] stuck_vin;
    logic [7:0]  timeout_v;  // clocks
    logic [7:0]  timeout_i;
    logic [9:0]  timeout_vin;
    logic [7:0]  hampel_k_v;  // Q4.4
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
    logic [7:0]  isum_age;  // clocks
  } cfg_sense_t;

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
