// STEP CLASSES
// One fast step up and its release in each size class of the transient
// cover points (below 40 A, 40 A to 150 A, 150 A and more) in TOB on the
// default plant. Each event must be logged with its direction and the output
// must come back. Peak and settling are judged by the performance run.
typedef struct {
  real base;
  real size;
} tcv_class_t;

localparam tcv_class_t TcvClasses[3] = '{'{40.0, 30.0}, '{40.0, 80.0}, '{20.0, 160.0}};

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

task automatic test_tob_cover_steps();
  tb_op_t op;
  tb_watchdog(6_000_000);
  op = tb_op_default();
  tob_start(op, TOB);
  foreach (TcvClasses[i]) begin
    tob_load_slow(TcvClasses[i].base);
    tcv_step(TcvClasses[i].base + TcvClasses[i].size,
             $sformatf("tob_cover_steps, %0.0f A up", TcvClasses[i].size));
    tob_load_slow(TcvClasses[i].base + TcvClasses[i].size);
    tcv_step(TcvClasses[i].base, $sformatf("tob_cover_steps, %0.0f A down", TcvClasses[i].size));
  end
endtask
