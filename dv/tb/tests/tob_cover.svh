// STEP CLASSES
// One fast step up and its release in each size class of the transient
// cover points (below 40 A, 40 A to 150 A, 150 A and more) in TOB on the
// default plant. Each event must be logged with its direction and the output
// must come back. Peak and settling are judged by the performance run.
task automatic tcv_step(input real to_amps, input string name);
  tob_step_t step;
  bit killed;
  tob_step_begin(to_amps, 0.0, 1.0, step);
  tob_step_end(1.0, NumPhases, 200.0, step);
  $display("%s: %s", name, tob_step_text(step));
  tob_check_logged(step, name, -1);
  tob_killed(1.0, name, killed);
  if (!killed) tob_expect_recovered(1.0, name);
endtask

// A constant array of structs with real fields crashed the coverage
// simulator's compiler, so the classes are two plain arrays.
task automatic test_tob_cover_steps();
  real bases[3] = '{40.0, 40.0, 20.0};
  real sizes[3] = '{30.0, 80.0, 160.0};
  tb_op_t op;
  tb_watchdog(6_000_000);
  op = tb_op_default();
  tob_start(op, TOB);
  foreach (sizes[i]) begin
    tob_load_slow(bases[i]);
    tcv_step(bases[i] + sizes[i], $sformatf("tob_cover_steps, %0.0f A up", sizes[i]));
    tob_load_slow(bases[i] + sizes[i]);
    tcv_step(bases[i], $sformatf("tob_cover_steps, %0.0f A down", sizes[i]));
  end
endtask
