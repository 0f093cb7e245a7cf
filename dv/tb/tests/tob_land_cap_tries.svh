// LANDINGS ON A WRONG CAPACITOR FIT, REPEATED
// PLANT_C at half and at twice the stage's 1,000 uF, four 160 A to 40 A
// releases each. A C_eff off by a factor of two must fault on plausibility at
// steps of 40% of the rated current and more, and each landing may leave at
// most 5 A of the added current, measured as tob_land_cap_half measures it.
localparam int LcTries = 4;
localparam real LcFromAmps = 160.0;
localparam real LcToAmps = 40.0;

task automatic lc_releases(input tb_op_t op, input int plant_c_uf, output real worst,
                           output bit killed);
  ag_reg_write(ag_reg("PLANT_C"), plant_c_uf);
  ag_commit();
  worst = 0.0;
  killed = 1'b0;
  for (int n = 0; n < LcTries && !killed; n++) begin
    tob_step_t step;
    string where;
    real left;
    where = $sformatf("tob_land_cap_tries PLANT_C %0d release %0d", plant_c_uf, n);
    tob_load_slow(LcFromAmps, 40.0);
    tob_step_begin(LcToAmps, 0.0, 1.0, step);
    tob_step_end(1.0, op.phases, 200.0, step);
    tob_check_logged(step, where, TbFallbackPlausibility);
    land_judge(op, step, where, left);
    if ((left < 0.0 ? -left : left) > (worst < 0.0 ? -worst : worst)) worst = left;
    tob_killed(1.0, where, killed);
  end
  $display("tob_land_cap_tries: PLANT_C %0d, largest current left %0.2f A", plant_c_uf, worst);
endtask

task automatic test_tob_land_cap_tries();
  tb_op_t op;
  real worst;
  bit killed;
  tb_watchdog(4_000_000);
  op = tb_op_default();
  tb_vadc_config(1.5, 0.0, 0, 0.0, 0.0);
  tob_ov_extra_mv = 450;
  tob_start(op, TOB);
  lc_releases(op, 500, worst, killed);
  if (!killed) lc_releases(op, 2000, worst, killed);
  if (!killed) tob_expect_recovered(1.0, "tob_land_cap_tries");
endtask
