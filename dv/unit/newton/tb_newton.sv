// Newton reciprocal and square root against double precision.
`timescale 1ns / 1ps

module tb_newton;

  // SETTINGS
  localparam time ClockPeriod = 3.0ns;
  localparam int FracW = 24;
  localparam int WideW = 32;
  localparam int NarrowW = 16;
  localparam int WideShiftW = $clog2(WideW);
  localparam int NarrowShiftW = $clog2(NarrowW);
  localparam int WatchdogCycles = 100_000;
  localparam int RecipLatency = 8;  // valid_i to valid_o
  localparam int RootLatency = 15;

  // Largest errors allowed, in LSB of the Q1.24 result (result minus exact)
  localparam real RecipErrLow = -1.5;
  localparam real RecipErrHigh = 0.5;
  localparam real RootErrLow = -2.5;
  localparam real RootErrHigh = 0.5;

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #(ClockPeriod / 2) clk = ~clk;
  end

  // DUTS
  logic                    in_valid;
  logic [       WideW-1:0] x_wide;
  logic [     NarrowW-1:0] x_narrow;
  logic                    recip_valid;
  logic [         FracW:0] recip;
  logic [  WideShiftW-1:0] recip_shift;
  logic                    recip_zero;
  logic                    narrow_valid;
  logic [         FracW:0] narrow_recip;
  logic [NarrowShiftW-1:0] narrow_shift;
  logic                    narrow_zero;
  logic                    root_valid;
  logic [         FracW:0] root;
  logic [  WideShiftW-1:0] root_shift;
  logic                    root_zero;

  ag_newton_recip #(
      .InW  (WideW),
      .FracW(FracW)
  ) u_recip (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .valid_i(in_valid),
      .x_i    (x_wide),
      .valid_o(recip_valid),
      .recip_o(recip),
      .shift_o(recip_shift),
      .zero_o (recip_zero)
  );

  ag_newton_recip #(
      .InW  (NarrowW),
      .FracW(FracW)
  ) u_recip_narrow (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .valid_i(in_valid),
      .x_i    (x_narrow),
      .valid_o(narrow_valid),
      .recip_o(narrow_recip),
      .shift_o(narrow_shift),
      .zero_o (narrow_zero)
  );

  ag_newton_sqrt #(
      .InW  (WideW),
      .FracW(FracW)
  ) u_sqrt (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .valid_i(in_valid),
      .x_i    (x_wide),
      .valid_o(root_valid),
      .root_o (root),
      .shift_o(root_shift),
      .zero_o (root_zero)
  );

  // CHECKING
  int errors;
  int checked_recip;
  int checked_narrow;
  int checked_root;
  real worst_recip_low;
  real worst_recip_high;
  real worst_root_low;
  real worst_root_high;
  logic [WideW-1:0] recip_inputs[$];
  logic [NarrowW-1:0] narrow_inputs[$];
  logic [WideW-1:0] root_inputs[$];
  int recip_cycles[$];
  int narrow_cycles[$];
  int root_cycles[$];
  int cycle;

  always @(posedge clk) cycle++;

  function automatic void check_latency(string name, ref int cycles[$], input int latency);
    int taken;
    taken = cycles.pop_front();
    if (cycle - taken != latency) begin
      fail($sformatf(
           "%s result %0d clocks after its input, expected %0d", name, cycle - taken, latency));
    end
  endfunction

  function automatic void fail(string msg);
    errors++;
    $error("%s", msg);
  endfunction

  function automatic int leading_zeros(longint unsigned value, int width);
    for (int i = width - 1; i >= 0; i--) begin
      if (value[i]) return width - 1 - i;
    end
    return width - 1;
  endfunction

  // Error in result LSB of a reciprocal mantissa
  function automatic real recip_error(longint unsigned x, int width, longint unsigned result,
                                      int shift);
    real mant;
    mant = real'(x) / (2.0 ** (width - 1 - shift));
    return real'(result) - (2.0 ** FracW) / mant;
  endfunction

  task automatic check_recip(longint unsigned x, int width, longint unsigned result, int shift,
                             logic zero, ref real low, ref real high);
    real err;
    if (x == 0) begin
      if (!zero) fail("zero input not flagged");
      return;
    end
    if (zero || shift != leading_zeros(x, width)) begin
      fail($sformatf("recip %0d bits of %0h: shift %0d zero %b", width, x, shift, zero));
      return;
    end
    err = recip_error(x, width, result, shift);
    if (err < low) low = err;
    if (err > high) high = err;
    if (err < RecipErrLow || err > RecipErrHigh) begin
      fail($sformatf("recip of %0h: %0h, error %f LSB", x, result, err));
    end
  endtask

  task automatic check_root(longint unsigned x, longint unsigned result, int shift, logic zero);
    real exact, err;
    if (x == 0) begin
      if (!zero || result != 0) fail("zero root wrong");
      return;
    end
    exact = $sqrt(real'(x)) / (2.0 ** shift);
    if (zero || exact < 1.0 || exact >= 2.0) begin
      fail($sformatf("root of %0h: shift %0d zero %b", x, shift, zero));
      return;
    end
    if (result < (64'(1) << FracW) || result >= (64'(2) << FracW)) begin
      fail($sformatf("root of %0h: %0h outside [1, 2)", x, result));
    end
    err = real'(result) - exact * (2.0 ** FracW);
    if (err < worst_root_low) worst_root_low = err;
    if (err > worst_root_high) worst_root_high = err;
    if (err < RootErrLow || err > RootErrHigh) begin
      fail($sformatf("root of %0h: %0h, error %f LSB", x, result, err));
    end
  endtask

  always @(negedge clk) begin
    if (rst_n && recip_valid) begin
      check_latency("recip", recip_cycles, RecipLatency);
      check_recip(recip_inputs.pop_front(), WideW, recip, int'(recip_shift), recip_zero,
                  worst_recip_low, worst_recip_high);
      checked_recip++;
    end
    if (rst_n && narrow_valid) begin
      check_latency("narrow recip", narrow_cycles, RecipLatency);
      check_recip(narrow_inputs.pop_front(), NarrowW, narrow_recip, int'(narrow_shift), narrow_zero,
                  worst_recip_low, worst_recip_high);
      checked_narrow++;
    end
    if (rst_n && root_valid) begin
      check_latency("root", root_cycles, RootLatency);
      check_root(root_inputs.pop_front(), root, int'(root_shift), root_zero);
      checked_root++;
    end
  end

  // STIMULUS
  function automatic logic [WideW-1:0] random_wide(int which);
    logic [WideW-1:0] value;
    case (which % 8)
      0: value = WideW'(1) << $urandom_range(WideW - 1);
      1: value = (WideW'(1) << $urandom_range(WideW - 1)) - 1;
      2: value = (WideW'(1) << $urandom_range(WideW - 1)) + 1;
      3: value = $urandom_range(255);
      default: value = $urandom() >> $urandom_range(WideW - 1);
    endcase
    return value;
  endfunction

  string test_name;
  int    seed;
  int    count;
  int    gap;

  // Just above and below the even powers of two, where m is close to 1 or 4
  task automatic send_range_edges();
    logic [WideW-1:0] value;
    for (int k = 1; k < WideW / 2; k++) begin
      for (int j = 1; j <= 8; j++) begin
        for (int below = 0; below < 2; below++) begin
          @(negedge clk);
          value = below ? (WideW'(1) << (2 * k)) - WideW'(j) : (WideW'(1) << (2 * k)) + WideW'(j);
          in_valid = 1'b1;
          x_wide = value;
          x_narrow = NarrowW'(value);
          recip_inputs.push_back(x_wide);
          narrow_inputs.push_back(x_narrow);
          root_inputs.push_back(x_wide);
          recip_cycles.push_back(cycle);
          narrow_cycles.push_back(cycle);
          root_cycles.push_back(cycle);
        end
      end
    end
  endtask

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "newton";
    if (test_name != "newton" && test_name != "newton_root_range") begin
      $fatal(1, "unknown test %s", test_name);
    end
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    count = (test_name == "newton") ? 60_000 : 0;
    worst_recip_low  = 0.0;
    worst_recip_high = -100.0;
    worst_root_low   = 0.0;
    worst_root_high  = -100.0;

    rst_n    = 1'b0;
    in_valid = 1'b0;
    x_wide   = '0;
    x_narrow = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Back-to-back inputs with the odd idle clock
    for (int i = 0; i < count; i++) begin
      @(negedge clk);
      gap = ($urandom_range(9) == 0);
      in_valid = !gap;
      x_wide = (i == 0) ? '0 : random_wide(i);
      x_narrow = NarrowW'(random_wide(i + 3) >> (i % 3 == 0 ? 16 : 0));
      if (i == 1) x_narrow = '1;
      if (in_valid) begin
        recip_inputs.push_back(x_wide);
        narrow_inputs.push_back(x_narrow);
        root_inputs.push_back(x_wide);
        recip_cycles.push_back(cycle);
        narrow_cycles.push_back(cycle);
        root_cycles.push_back(cycle);
      end
    end
    if (test_name == "newton_root_range") send_range_edges();
    @(negedge clk);
    in_valid = 1'b0;
    repeat (20) @(negedge clk);

    if (recip_inputs.size() != 0 || root_inputs.size() != 0 || narrow_inputs.size() != 0) begin
      fail("results missing");
    end
    if (checked_recip < count / 2 || checked_root < count / 2 ||
        (test_name == "newton_root_range" && checked_root != 240)) begin
      fail("too few results");
    end
    $display("reciprocal error %f .. %f LSB over %0d + %0d, root error %f .. %f LSB over %0d",
             worst_recip_low, worst_recip_high, checked_recip, checked_narrow, worst_root_low,
             worst_root_high, checked_root);
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("PASS %s", test_name);
    $finish;
  end

  // WATCHDOG
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "watchdog");
  end

endmodule
