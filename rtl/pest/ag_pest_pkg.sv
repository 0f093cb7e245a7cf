// Widths and records private to the parameter estimator.
package ag_pest_pkg;

  import ag_pkg::*;

  // WIDTHS
  localparam int unsigned FirstLenW = 16;  // clocks of the first interval, saturating
  localparam int unsigned RampCountW = 4;  // ramp samples, saturating
  localparam int unsigned SdevW = 32;  // twice the deviation integral, voltage LSB tick
  localparam int unsigned RatioW = 24;  // quotients, the L ratio in Q4.20
  localparam int unsigned RatioFracW = 20;

  localparam int unsigned ChargeW = 32;  // twice the summed-current integral, current LSB tick
  localparam int unsigned EndLog2 = 3;
  localparam int unsigned EndSamples = 1 << EndLog2;  // samples after the override
  localparam int unsigned EndCountW = EndLog2 + 1;
  localparam int unsigned EndChargeW = ChargeW + EndLog2;
  localparam int unsigned EndTicksW = TsW + EndLog2;

  // RULES
  localparam int unsigned FirstLenMin = 8;  // clocks
  localparam int unsigned RampLeadIn = 24;  // clocks from the interval start to a ramp strobe
  localparam int unsigned RampBeatLate = 18;  // clocks after the interval to a ramp beat
  localparam int unsigned FirstAgeW = 5;
  localparam int unsigned DvMin = 16;  // voltage LSB, a smaller swing leaves C alone

  // Measurements of one event, complete at its close. The ramp is signed in
  // the direction the first interval drives.
  typedef struct packed {
    logic side;  // the override began with a high or low side
    logic first_high;
    logic [FirstLenW-1:0] first_len;
    logic [RampCountW-1:0] ramp_count;
    logic signed [ISumW:0] ramp_rise;  // summed-current change between the ramp samples
    ts_t ramp_ticks;  // and their strobe distance
    logic signed [SdevW-1:0] sdev;
    logic window;  // the charge window is complete
    dev_t dev_start;  // deviation and sum at the window start
    isum_val_t isum_start;
    logic signed [EndChargeW-1:0] end_charge;  // charge at each sample after the override, summed
    logic [EndTicksW-1:0] end_ticks;  // their distances from the window start, summed
    logic signed [ISumW+EndLog2-1:0] end_isum;  // summed current there, summed
    logic signed [ISumW+EndLog2-1:0] end_load;  // observed load, last complete group of eight
    logic signed [DevW+EndLog2-1:0] end_dev;
  } pest_meas_t;

endpackage
