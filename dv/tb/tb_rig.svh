// CONVERTER SCALES
localparam int NominalSpacing = 8;  // voltage strobe spacing of the converter model
localparam real AmpsPerLsb = 0.09375;  // phase current per code LSB

// RIG
import "DPI-C" function void tb_rig_init(input int seed);
import "DPI-C" function void tb_rig_clock(
  input int pwmh,
  input int pwml,
  output int vout_stb,
  output int vout_code,
  output int iph_stb,
  output int iph_code[8],
  output int vin_stb,
  output int vin_code,
  output int drv_fault
);

// PLANT
import "DPI-C" function void tb_plant_phase(input int phase, input real l_nh, input real dcr_mohm);
import "DPI-C" function void tb_plant_output(input real c_uf, input real esr_mohm);
import "DPI-C" function void tb_plant_vin(input real vin_v);
import "DPI-C" function void tb_plant_prebias(input real vout_v);
import "DPI-C" function void tb_plant_state(input real vout_v, input real i_each_a);
import "DPI-C" function void tb_load(input real amps, input real edge_ns);
import "DPI-C" function void tb_load_resistor(input real ohm);
import "DPI-C" function real tb_vout();
import "DPI-C" function real tb_iph(input int phase);
import "DPI-C" function real tb_iload();
import "DPI-C" function longint tb_clock();

// MEASUREMENT
import "DPI-C" function void tb_stats_clear();
import "DPI-C" function real tb_stats_vmin();
import "DPI-C" function real tb_stats_vmax();
import "DPI-C" function real tb_stats_vmean();
import "DPI-C" function real tb_stats_imean(input int phase);
import "DPI-C" function real tb_stats_imin(input int phase);
import "DPI-C" function real tb_stats_imax(input int phase);
import "DPI-C" function void tb_iph_span(input int phase, output real imin, output real imax);
import "DPI-C" function real tb_iph_sample_gain();
import "DPI-C" function void tb_track_start(input real target_v, input real band_v);
import "DPI-C" function real tb_track_peak();
import "DPI-C" function longint tb_track_settle();
import "DPI-C" function int tb_track_inside();

// CONVERTERS
import "DPI-C" function void tb_vadc_config(
  input real noise_lsb,
  input real outlier_rate,
  input int outlier_lsb,
  input real pair_fraction,
  input real missing_rate
);
import "DPI-C" function void tb_vadc_stuck(input int samples);
import "DPI-C" function void tb_vadc_drop(input int strobes);
import "DPI-C" function void tb_iadc_config(
  input int phase,
  input int period,
  input int offset,
  input real noise_lsb,
  input real outlier_rate,
  input int outlier_lsb,
  input int offset_code
);
import "DPI-C" function void tb_iadc_noise(input int phase, input real noise_lsb);
import "DPI-C" function void tb_iadc_stuck(input int phase, input int samples);
import "DPI-C" function void tb_iadc_drop(input int phase, input int strobes);
import "DPI-C" function void tb_vinadc_config(input real noise_lsb);
import "DPI-C" function longint tb_adc_outliers();
import "DPI-C" function void tb_iadc_pairs(input int phase, input real pair_fraction);
import "DPI-C" function void tb_vadc_outlier_sizes(input int min_lsb, input int max_lsb);
import "DPI-C" function void tb_vadc_inject(input int offset_lsb, input int samples);
import "DPI-C" function void tb_iadc_inject(input int phase, input int offset_code, input int samples);
import "DPI-C" function void tb_vadc_print_outliers(input int samples_back);

// DRIVERS
import "DPI-C" function void tb_drv_fault(input int phase, input int on);
import "DPI-C" function int tb_drv_overlaps();
import "DPI-C" function longint tb_drv_first_overlap();

// REGISTER MAP AND CASE FILES
import "DPI-C" function int tb_reg_offset(input string name);
import "DPI-C" function void tb_coef_file(input string name);
import "DPI-C" function int tb_coef_lookup(
  input int phases,
  input int fsw_khz,
  input int vin_mv,
  input int vout_mv,
  output int rate,
  output int coef[7]
);
