// CONVERTER ENDS AND INPUT-VOLTAGE IMPAIRMENTS
// With the block disabled the stage is set to states that drive every
// converter to both ends of its range, and the input voltage is given one
// outlier, one pair and a run of identical codes.
typedef struct {
  int vout_top;
  int iph_low;
  int iph_top;
  int vin_low;
  int vin_top;
} cvr_ends_t;

task automatic cvr_watch(input int clocks, inout cvr_ends_t ends);
  repeat (clocks) begin
    @(posedge clk);
    if (vout_stb === 1'b1 && vout_code == '1) ends.vout_top++;
    if (vin_stb === 1'b1 && vin_code == '0) ends.vin_low++;
    if (vin_stb === 1'b1 && vin_code == '1) ends.vin_top++;
    for (int k = 0; k < NumPhases; k++) begin
      if (iph_stb[k] === 1'b1 && iph_code[k] == '0) ends.iph_low++;
      if (iph_stb[k] === 1'b1 && iph_code[k] == ICodeTop) ends.iph_top++;
    end
  end
endtask

task automatic cvr_vin_pulse(input real volts, input int strobes, output int codes[$]);
  codes = {};
  @(posedge clk iff vin_stb === 1'b1);
  tb_plant_vin(volts);
  repeat (strobes) begin
    @(posedge clk iff vin_stb === 1'b1);
    codes.push_back(int'(vin_code));
  end
  tb_plant_vin(12.0);
  @(posedge clk iff vin_stb === 1'b1);
  codes.push_back(int'(vin_code));
endtask

task automatic test_cover_converters();
  cvr_ends_t ends;
  int codes[$];

  tb_watchdog(200_000);
  ends = '{default: 0};
  tb_plant_setup(tb_op_default());
  tb_wait_us(2.0);

  // output voltage above 2.05 V
  tb_plant_state(2.2, 0.0);
  cvr_watch(200, ends);
  tb_plant_state(1.0, 0.0);

  // phase currents beyond +56 A and -40 A, each decaying through a body diode
  tb_plant_state(1.0, 60.0);
  cvr_watch(100, ends);
  tb_plant_state(1.0, -100.0);
  cvr_watch(60, ends);
  tb_plant_state(1.0, 0.0);
  cvr_watch(200, ends);

  // input voltage without noise: a run of one code, one outlier, one pair
  tb_vinadc_config(0.0);
  cvr_watch(20 * 64, ends);
  cvr_vin_pulse(13.5, 1, codes);
  $display("cover_converters: single outlier codes %p", codes);
  tb_check(codes[0] - codes[1] > 64, "no single input-voltage outlier at the port");
  cvr_vin_pulse(13.5, 2, codes);
  $display("cover_converters: outlier pair codes %p", codes);
  tb_check(codes[0] == codes[1] && codes[1] - codes[2] > 64,
           "no input-voltage outlier pair at the port");

  // input voltage at both ends
  tb_plant_vin(0.0);
  cvr_watch(4 * 64, ends);
  tb_plant_vin(17.0);
  cvr_watch(4 * 64, ends);
  tb_plant_vin(12.0);
  tb_vinadc_config(1.0);
  cvr_watch(4 * 64, ends);

  $display("cover_converters: end codes seen, output top %0d, phase low %0d, phase top %0d, input low %0d, input top %0d",
           ends.vout_top, ends.iph_low, ends.iph_top, ends.vin_low, ends.vin_top);
  tb_check(ends.vout_top > 0, "output voltage code never at its top");
  tb_check(ends.iph_low > 0, "phase current code never at 0");
  tb_check(ends.iph_top > 0, "phase current code never at its top");
  tb_check(ends.vin_low > 0, "input voltage code never at 0");
  tb_check(ends.vin_top > 0, "input voltage code never at its top");
endtask
