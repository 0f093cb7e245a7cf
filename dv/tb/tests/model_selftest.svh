// The controller model's own checks, run inside the simulator that uses it.
task automatic test_model_selftest();
  int failures;
  failures = model_selftest_run();
  tb_check(failures == 0, $sformatf("%0d model self-test checks failed", failures));
endtask
