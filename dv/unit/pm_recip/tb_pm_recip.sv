`timescale 1ns / 1ps

module tb_pm_recip;

  localparam int IndexW = 8;
  localparam int RecipW = 17;
  localparam int NumEntries = 1 << IndexW;
  localparam longint Scale = 64'd1 << 16;
  localparam int WatchdogCycles = 4 * NumEntries;
  localparam time ClockPeriod = 3.0ns;

  logic clk;
  logic [IndexW-1:0] n;
  logic [RecipW-1:0] recip;

  initial begin
    clk = 1'b0;
    forever #(ClockPeriod / 2) clk = ~clk;
  end

  ag_pm_recip u_dut (
      .n_i    (n),
      .recip_o(recip)
  );

  // round half up of 2^16 / n, and 0 for n = 0
  function automatic longint expected_recip(input int index);
    if (index == 0) return 0;
    return (2 * Scale + index) / (2 * index);
  endfunction

  // TABLE SWEEP
  initial begin
    string test_name;
    int    seed;
    int    errors;
    int    order[NumEntries];

    if (!$value$plusargs("TEST=%s", test_name)) test_name = "pm_recip_table";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (test_name != "pm_recip_table") $fatal(1, "unknown test '%s'", test_name);
    void'($urandom(seed));

    // Every entry is visited once, in a seeded order, so that a decode that
    // holds its last value cannot pass by accident.
    for (int i = 0; i < NumEntries; i++) order[i] = i;
    order.shuffle();

    errors = 0;
    n = '0;
    @(negedge clk);
    for (int i = 0; i < NumEntries; i++) begin
      n = IndexW'(order[i]);
      @(negedge clk);
      if ($isunknown(recip) || longint'(recip) != expected_recip(order[i])) begin
        errors++;
        if (errors <= 8)
          $display("pm_recip_table: n %0d gives %0d, expected %0d", order[i], recip,
                   expected_recip(order[i]));
      end
    end

    if (errors != 0) $error("pm_recip_table: %0d of %0d entries wrong", errors, NumEntries);
    else $display("PASS pm_recip_table");
    $finish;
  end

  // WATCHDOG
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "watchdog: pm_recip_table still running after %0d cycles", WatchdogCycles);
  end

endmodule
