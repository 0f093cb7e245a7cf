// Register map of the APB register file: offsets, layouts and reset values.
package ag_regs_pkg;

  import ag_pkg::*;

  localparam int unsigned RegW = ApbDataW;
  localparam int unsigned StrbW = ApbDataW / 8;

  typedef logic [ApbAddrW-1:0] reg_addr_t;
  typedef logic [RegW-1:0] reg_word_t;

  // A write's bytes over the old word, mask being the byte strobes expanded to bits
  function automatic reg_word_t merge_bytes(reg_word_t old_word, reg_word_t mask, reg_word_t data);
    return (old_word & ~mask) | (data & mask);
  endfunction

  // DIRECT REGISTERS
  localparam reg_addr_t OffsetId = 12'h000;
  localparam reg_addr_t OffsetCtrl = 12'h004;
  localparam reg_addr_t OffsetCommit = 12'h008;
  localparam reg_addr_t OffsetStatus = 12'h00C;
  localparam reg_addr_t OffsetIrqStatus = 12'h010;
  localparam reg_addr_t OffsetIrqEnable = 12'h014;
  localparam reg_addr_t OffsetFaultStatus = 12'h018;
  localparam reg_addr_t OffsetFaultFirst = 12'h01C;
  localparam reg_addr_t OffsetFaultClear = 12'h020;
  localparam reg_addr_t OffsetVrefTarget = 12'h024;
  localparam reg_addr_t OffsetVrefSlew = 12'h028;
  localparam reg_addr_t OffsetVrefNow = 12'h02C;
  localparam reg_addr_t OffsetTelemV = 12'h030;
  localparam reg_addr_t OffsetTelemI = 12'h034;
  localparam reg_addr_t OffsetTelemDuty = 12'h038;

  // EVENT LOG, ESTIMATOR AND CAPTURE
  localparam reg_addr_t OffsetEvtIndex = 12'h200;
  localparam reg_addr_t OffsetEvtInfo = 12'h204;
  localparam reg_addr_t OffsetEvtPeak = 12'h208;
  localparam reg_addr_t OffsetEvtDi = 12'h20C;
  localparam reg_addr_t OffsetEvtTimes = 12'h210;
  localparam reg_addr_t OffsetEvtHold = 12'h214;
  localparam reg_addr_t OffsetEvtSettle = 12'h218;
  localparam reg_addr_t OffsetEvtTakeover = 12'h21C;
  localparam reg_addr_t OffsetEvtCount = 12'h220;
  localparam reg_addr_t OffsetPestL = 12'h230;
  localparam reg_addr_t OffsetPestC = 12'h234;
  localparam reg_addr_t OffsetPestCount = 12'h238;
  localparam reg_addr_t OffsetPestCtrl = 12'h23C;
  localparam reg_addr_t OffsetCapCtrl = 12'h240;
  localparam reg_addr_t OffsetCapCount = 12'h244;
  localparam reg_addr_t OffsetCapCmd = 12'h248;
  localparam reg_addr_t OffsetCapStatus = 12'h24C;
  localparam reg_addr_t OffsetCapIndex = 12'h250;
  localparam reg_addr_t OffsetCapDataLo = 12'h254;
  localparam reg_addr_t OffsetCapDataHi = 12'h258;

  localparam reg_word_t IdValue = 32'h4147_5057;  // "AGPW"

  localparam int unsigned CtrlEnableBit = 0;
  localparam int unsigned CommitRequestBit = 0;
  localparam int unsigned FaultClearBit = 0;
  localparam int unsigned PestResetBit = 0;
  localparam int unsigned CapArmBit = 0;
  localparam int unsigned CapTriggerBit = 1;
  localparam int unsigned CapTriggerW = 2;

  localparam logic [CapCountW-1:0] CapPreReset = 11'd256;
  localparam logic [CapCountW-1:0] CapPostReset = 11'd768;

  localparam int unsigned VrefTargetW = 11;
  localparam int unsigned VrefSlewW = 16;
  localparam logic [VrefTargetW-1:0] VrefTargetReset = 11'd1000;
  localparam logic [VrefSlewW-1:0] VrefSlewReset = 16'd1000;

  // IRQ BITS
  typedef enum int unsigned {
    IrqFault   = 0,
    IrqPgood   = 1,
    IrqCommit  = 2,
    IrqRamp    = 3,
    IrqEvent   = 4,
    IrqCapture = 5
  } irq_bit_e;

  localparam int unsigned NumIrq = 6;

  // SHADOW BANK
  // The bank spans 48 words up to 0x0FC.
  localparam reg_addr_t ShadowBase = 12'h040;
  localparam int unsigned NumShadow = 48;
  localparam int unsigned ShadowIdxW = 6;

  typedef enum logic [ShadowIdxW-1:0] {
    ShMode           = 6'd0,
    ShPhases         = 6'd1,
    ShPlantL         = 6'd2,
    ShPlantC         = 6'd3,
    ShPlantEsr       = 6'd4,
    ShPlantVin       = 6'd5,
    ShDpwmPeriod     = 6'd6,
    ShDpwmDead       = 6'd7,
    ShDpwmMinTime    = 6'd8,
    ShCompCfg        = 6'd9,
    ShCompDutyLim    = 6'd10,
    ShPmRotate       = 6'd11,
    ShPmBalance      = 6'd12,
    ShPmShedThresh   = 6'd13,
    ShPmDwell        = 6'd14,
    ShPmHandover     = 6'd15,
    ShSeqSsSlew      = 6'd16,
    ShProtOc         = 6'd17,
    ShProtOvUv       = 6'd18,
    ShProtResp       = 6'd19,
    ShProtHiccup     = 6'd20,
    ShSenseVRange    = 6'd21,
    ShSenseIRange    = 6'd22,
    ShSenseVinRange  = 6'd23,
    ShSenseStuck     = 6'd24,
    ShSenseStuckVin  = 6'd25,
    ShSenseTimeout   = 6'd26,
    ShSenseHampelV   = 6'd27,
    ShSenseHampelI   = 6'd28,
    ShSenseHampelVin = 6'd29,
    ShSensePersist   = 6'd30,
    ShSenseIsumAge   = 6'd31,
    ShTdetThresh     = 6'd32,
    ShTdetRelease    = 6'd33,
    ShTdetSlope      = 6'd34,
    ShTdetPlaus      = 6'd35,
    ShTdetSecond     = 6'd36,
    ShCbsWindow      = 6'd37,
    ShCbsTmax        = 6'd38,
    ShCbsThold       = 6'd39,
    ShCbsHeadroom    = 6'd40,
    ShCbsSettle      = 6'd41,
    ShCbsTimeout     = 6'd42,
    ShPestGain       = 6'd43,
    ShPestLBounds    = 6'd44,
    ShPestCBounds    = 6'd45,
    ShTdetFalse      = 6'd46,
    ShCompStep       = 6'd47
  } shadow_idx_e;

  typedef reg_word_t [NumShadow-1:0] shadow_words_t;

  // Writable bits of each shadow word, index 0 on the right
  localparam shadow_words_t ShadowMask = {
    32'h0000_00FF,  // COMP_STEP
    32'h0000_0FFF,  // TDET_FALSE
    32'hFFFF_FFFF,  // PEST_C_BOUNDS
    32'hFFFF_FFFF,  // PEST_L_BOUNDS
    32'h0000_000F,  // PEST_GAIN
    32'h0000_FFFF,  // CBS_TIMEOUT
    32'h00FF_0FFF,  // CBS_SETTLE
    32'h0000_FFFF,  // CBS_HEADROOM
    32'h0000_1FFF,  // CBS_THOLD
    32'h1FFF_1FFF,  // CBS_TMAX
    32'h07FF_07FF,  // CBS_WINDOW
    32'h00FF_7FFF,  // TDET_SECOND
    32'h7FFF_00FF,  // TDET_PLAUS
    32'h0000_FFFF,  // TDET_SLOPE
    32'h0FFF_0FFF,  // TDET_RELEASE
    32'h0FFF_0FFF,  // TDET_THRESH
    32'h0000_00FF,  // SENSE_ISUM_AGE
    32'h00FF_FFFF,  // SENSE_PERSIST
    32'h00FF_FFFF,  // SENSE_HAMPEL_VIN
    32'h00FF_FFFF,  // SENSE_HAMPEL_I
    32'h00FF_FFFF,  // SENSE_HAMPEL_V
    32'h03FF_FFFF,  // SENSE_TIMEOUT
    32'h0000_FFFF,  // SENSE_STUCK_VIN
    32'hFFFF_FFFF,  // SENSE_STUCK
    32'h0FFF_0FFF,  // SENSE_VIN_RANGE
    32'h03FF_03FF,  // SENSE_I_RANGE
    32'h0FFF_0FFF,  // SENSE_V_RANGE
    32'h0000_FFFF,  // PROT_HICCUP
    32'h0000_0F1F,  // PROT_RESP
    32'h0FFF_0FFF,  // PROT_OVUV
    32'h00FF_03FF,  // PROT_OC
    32'h0000_FFFF,  // SEQ_SS_SLEW
    32'h00FF_00FF,  // PM_HANDOVER
    32'h0FFF_0FFF,  // PM_DWELL
    32'h7FFF_7FFF,  // PM_SHED_THRESH
    32'h07FF_000F,  // PM_BALANCE
    32'h0000_FFFF,  // PM_ROTATE
    32'hFFFF_FFFF,  // COMP_DUTY_LIM
    32'h0000_0107,  // COMP_CFG
    32'h0001_FFFF,  // DPWM_MINTIME
    32'h0001_3F3F,  // DPWM_DEAD
    32'h0000_03FF,  // DPWM_PERIOD
    32'h0000_FFFF,  // PLANT_VIN
    32'h0000_FFFF,  // PLANT_ESR
    32'h0000_FFFF,  // PLANT_C
    32'h0000_FFFF,  // PLANT_L
    32'h0000_0F0F,  // PHASES
    32'h0000_0003  // MODE
  };

  localparam shadow_words_t ShadowReset = {
    32'h0000_0020,  // COMP_STEP 32
    32'h0000_0006,  // TDET_FALSE 6
    32'h07D0_01F4,  // PEST_C_BOUNDS 500, 2000
    32'h00F0_003C,  // PEST_L_BOUNDS 60, 240
    32'h0000_0002,  // PEST_GAIN 2
    32'h0000_2000,  // CBS_TIMEOUT 8192
    32'h0020_0014,  // CBS_SETTLE 20, 32
    32'h0000_03E8,  // CBS_HEADROOM 1000
    32'h0000_1F40,  // CBS_THOLD 8000
    32'h1F40_1F40,  // CBS_TMAX 8000, 8000
    32'h06AB_01AB,  // CBS_WINDOW 427, -341
    32'h0004_0140,  // TDET_SECOND 320, 4
    32'h006B_0030,  // TDET_PLAUS 48, 107
    32'h0000_0100,  // TDET_SLOPE 256
    32'h0810_0008,  // TDET_RELEASE 8, 16, 8
    32'h000C_0030,  // TDET_THRESH 48, 12
    32'h0000_0018,  // SENSE_ISUM_AGE 24
    32'h0010_1010,  // SENSE_PERSIST 16, 16, 16
    32'h0008_0430,  // SENSE_HAMPEL_VIN 48, 4, 8
    32'h0010_0430,  // SENSE_HAMPEL_I 48, 4, 16
    32'h0018_0430,  // SENSE_HAMPEL_V 48, 4, 24
    32'h0200_2018,  // SENSE_TIMEOUT 24, 32, 512
    32'h0000_0000,  // SENSE_STUCK_VIN off
    32'h0800_0800,  // SENSE_STUCK 2048, 2048
    32'h0FA0_00FA,  // SENSE_VIN_RANGE 250, 4000
    32'h03FE_0001,  // SENSE_I_RANGE 1, 1022
    32'h0FA0_0000,  // SENSE_V_RANGE 0, 4000
    32'h0000_0064,  // PROT_HICCUP 100
    32'h0000_0300,  // PROT_RESP all hiccup, 3 retries
    32'h0640_0960,  // PROT_OVUV 2400, 1600
    32'h0008_038B,  // PROT_OC 907, 8
    32'h0000_03E8,  // SEQ_SS_SLEW 1000
    32'h0010_0020,  // PM_HANDOVER 32, 16
    32'h0040_0004,  // PM_DWELL 4, 64
    32'h0055_00D5,  // PM_SHED_THRESH 213, 85
    32'h0200_0006,  // PM_BALANCE 6, 0x200
    32'h0000_0000,  // PM_ROTATE off
    32'h8000_0000,  // COMP_DUTY_LIM 0, 0x8000
    32'h0000_0002,  // COMP_CFG rate 2, bank 0
    32'h0001_0A0A,  // DPWM_MINTIME 10, 10, dither on
    32'h0000_0404,  // DPWM_DEAD 4, 4, compensation on
    32'h0000_014D,  // DPWM_PERIOD 333
    32'h0000_2EE0,  // PLANT_VIN 12000
    32'h0000_012C,  // PLANT_ESR 300
    32'h0000_03E8,  // PLANT_C 1000
    32'h0000_0078,  // PLANT_L 120
    32'h0000_0108,  // PHASES 8, min 1
    32'h0000_0000  // MODE LINEAR
  };

  // COEFFICIENT BANKS
  // Bank b, coefficient k at CoefBase + b * 0x20 + k * 4; k = 7 is unmapped
  localparam reg_addr_t CoefBase = 12'h100;
  localparam int unsigned CoefIdxW = 3;
  localparam int unsigned NumCoefBanks = 2;

  typedef coef_t [NumCoef-1:0] coef_bank_t;

  // Bank 0 resets to the default plant's design (8 phases, 1 MHz, 12 V to 1 V)
  localparam coef_bank_t Coef0Reset = {
    24'h02_94D2,  // a3
    24'h05_6E42,  // a2
    24'hE7_FCEC,  // a1
    24'h00_1AB8,  // b3
    24'hFF_E458,  // b2
    24'hFF_E54A,  // b1
    24'h00_1BAA  // b0
  };
  localparam coef_bank_t Coef1Reset = '0;

  // READ-ONLY LAYOUTS
  typedef struct packed {
    logic [4:0]  reserved_31;
    logic        bank;
    mode_e       mode;
    phase_mask_t active;
    logic [3:0]  reserved_15;
    phase_cnt_t  n_active;
    logic        event_open;
    logic        latched;
    logic        kill;
    logic        ramp_busy;
    logic        soft_start;
    logic        commit_pending;
    logic        pgood;
    logic        run;
  } status_reg_t;

  typedef struct packed {
    logic [3:0]                 retry_count;
    logic [1:0]                 reserved_27;
    logic                       hiccup;
    logic                       latched;
    phase_mask_t                drv_phases;
    phase_mask_t                oc_phases;
    logic [2:0]                 reserved_7;
    logic [NumFaultClasses-1:0] sticky;
  } fault_status_reg_t;

  typedef struct packed {
    logic [19:0]  reserved_31;
    logic [3:0]   chan;
    logic         reserved_7;
    fault_class_e fault_class;
    logic [2:0]   reserved_3;
    logic         valid;
  } fault_first_reg_t;

  typedef struct packed {
    logic [3:0] reserved_31;
    vincode_t   vin;
    logic [3:0] reserved_15;
    vcode_t     vout;
  } telem_v_reg_t;

  // SHADOW LAYOUTS
  typedef struct packed {
    logic [29:0] reserved_31;
    mode_e       mode;
  } mode_reg_t;

  typedef struct packed {
    logic [19:0] reserved_31;
    phase_cnt_t  min;
    logic [3:0]  reserved_7;
    phase_cnt_t  count;
  } phases_reg_t;

  typedef struct packed {
    logic [15:0] reserved_31;
    logic [15:0] value;
  } value16_reg_t;

  typedef struct packed {
    logic [15:0] high;
    logic [15:0] low;
  } pair16_reg_t;

  typedef struct packed {
    logic [3:0]  reserved_31;
    logic [11:0] high;
    logic [3:0]  reserved_15;
    logic [11:0] low;
  } pair12_reg_t;

  typedef struct packed {
    logic [5:0] reserved_31;
    icode_t     high;
    logic [5:0] reserved_15;
    icode_t     low;
  } pair10_reg_t;

  typedef struct packed {
    logic [7:0] reserved_31;
    logic [7:0] byte2;
    logic [7:0] byte1;
    logic [7:0] byte0;
  } bytes_reg_t;

  typedef struct packed {
    logic [21:0] reserved_31;
    period_t     period;
  } period_reg_t;

  typedef struct packed {
    logic [14:0]      reserved_31;
    logic             comp_off;
    logic [1:0]       reserved_15;
    logic [DeadW-1:0] lh;
    logic [1:0]       reserved_7;
    logic [DeadW-1:0] hl;
  } dead_reg_t;

  typedef struct packed {
    logic [14:0]         reserved_31;
    logic                dither;
    logic [MinTimeW-1:0] min_off;
    logic [MinTimeW-1:0] min_on;
  } min_time_reg_t;

  typedef struct packed {
    logic [22:0] reserved_31;
    logic        bank;
    logic [4:0]  reserved_7;
    logic [2:0]  rate;
  } comp_cfg_reg_t;

  typedef struct packed {
    logic [23:0] reserved_31;
    logic [7:0]  step;
  } comp_step_reg_t;

  typedef struct packed {
    duty_t duty_max;
    duty_t duty_min;
  } duty_lim_reg_t;

  typedef struct packed {
    logic [4:0]       reserved_31;
    logic [TrimW-2:0] trim_max;
    logic [11:0]      reserved_15;
    logic [3:0]       shift;
  } balance_reg_t;

  typedef struct packed {
    logic      reserved_31;
    isum_val_t shed;
    logic      reserved_15;
    isum_val_t add;
  } thresh_reg_t;

  typedef struct packed {
    logic [7:0] reserved_31;
    logic [7:0] zero_band;
    logic [7:0] reserved_15;
    logic [7:0] cycles;
  } handover_reg_t;

  typedef struct packed {
    logic [7:0] reserved_31;
    logic [7:0] escalate;
    logic [5:0] reserved_15;
    icode_t     limit;
  } prot_oc_reg_t;

  typedef struct packed {
    logic [19:0]                reserved_31;
    logic [3:0]                 retries;
    logic [2:0]                 reserved_7;
    logic [NumFaultClasses-1:0] latch;
  } prot_resp_reg_t;

  typedef struct packed {
    logic [5:0] reserved_31;
    logic [9:0] vin;
    logic [7:0] current;
    logic [7:0] voltage;
  } timeout_reg_t;

  // TRANSIENT PATH LAYOUTS
  typedef struct packed {
    logic [3:0]  reserved_31;
    win_t        window;
    logic [7:0]  count;
    logic [3:0]  reserved_15;
    logic [11:0] band;
  } tdet_release_reg_t;

  typedef struct packed {
    logic [19:0] reserved_31;
    logic [11:0] band;
  } tdet_false_reg_t;

  typedef struct packed {
    logic       reserved_31;
    isum_val_t  abs_margin;
    logic [7:0] reserved_15;
    logic [7:0] rel_margin;
  } tdet_plaus_reg_t;

  typedef struct packed {
    logic [7:0] reserved_31;
    logic [7:0] count;
    logic       reserved_15;
    isum_val_t  step;
  } tdet_second_reg_t;

  typedef struct packed {
    logic [4:0] reserved_31;
    ival_t      i_min;
    logic [4:0] reserved_15;
    ival_t      i_max;
  } cbs_window_reg_t;

  typedef struct packed {
    logic [2:0] reserved_31;
    tick_t      high;
    logic [2:0] reserved_15;
    tick_t      low;
  } tick_pair_reg_t;

  typedef struct packed {
    logic [18:0] reserved_31;
    tick_t       value;
  } tick_reg_t;

  typedef struct packed {
    logic [7:0]  reserved_31;
    logic [7:0]  count;
    logic [3:0]  reserved_15;
    logic [11:0] band;
  } cbs_settle_reg_t;

  typedef struct packed {
    logic [27:0] reserved_31;
    logic [3:0]  shift;
  } pest_gain_reg_t;

  // EVENT LOG, ESTIMATOR AND CAPTURE LAYOUTS
  typedef struct packed {
    logic [SeqNumW-1:0] seq;
    logic [7:0]         reserved_15;
    fallback_e          fallback;
    logic [1:0]         reserved_3;
    logic               dir_up;
    logic               valid;
  } evt_info_reg_t;

  typedef struct packed {
    logic [7:0]         reserved_31;
    logic [SettleW-1:0] settle;
  } evt_settle_reg_t;

  typedef struct packed {
    ts_t         trip_ts;
    logic [15:0] takeover;
  } evt_takeover_reg_t;

  typedef struct packed {
    logic [4:0]           reserved_31;
    logic [CapCountW-1:0] post;
    logic [4:0]           reserved_15;
    logic [CapCountW-1:0] pre;
  } cap_count_reg_t;

  typedef struct packed {
    logic [5:0]           reserved_31;
    logic [CapAddrW-1:0]  start;
    logic                 reserved_15;
    logic [CapCountW-1:0] count;
    logic                 reserved_3;
    logic                 done;
    logic                 triggered;
    logic                 armed;
  } cap_status_reg_t;

endpackage
