`timescale 1ns / 1ps

module ag_pin_checker
  import ag_pkg::*;
#(
  parameter string Name = "pins"
) (
  input logic                clk_i,
  input logic                rst_ni,
  input phase_mask_t         pwmh_i,
  input phase_mask_t         pwml_i,
  input logic [DeadW-1:0]    dead_hl_i,
  input logic [DeadW-1:0]    dead_lh_i,
  input logic [MinTimeW-1:0] min_on_i,
  input logic [MinTimeW-1:0] min_off_i,
  input logic                quiet_i,     // count only, for planted faults
  output int                 overlaps_o,
  output int                 dead_o,
  output int                 min_on_o,
  output int                 min_off_o,
  output int                 reset_o,
  output int                 unknown_o
);

  localparam int CountMax = 1 << 16;
  localparam int ReportMax = 10;

  // RULES
  localparam int RuleOverlap = 0;
  localparam int RuleDead = 1;
  localparam int RuleMinOn = 2;
  localparam int RuleMinOff = 3;
  localparam int RuleReset = 4;
  localparam int RuleUnknown = 5;
  localparam int NumRules = 6;

  int counts[NumRules];

  assign overlaps_o = counts[RuleOverlap];
  assign dead_o = counts[RuleDead];
  assign min_on_o = counts[RuleMinOn];
  assign min_off_o = counts[RuleMinOff];
  assign reset_o = counts[RuleReset];
  assign unknown_o = counts[RuleUnknown];

  // PER-PHASE HISTORY
  // Gates are sampled at the falling clock edge, halfway between two updates.
  int  high_run     [NumPhases];  // cycles the high side has been on
  int  high_gap     [NumPhases];  // cycles since the high side fell
  int  low_gap      [NumPhases];  // cycles since the low side fell
  bit  high_seen    [NumPhases];  // a high pulse ended since reset
  bit  low_seen     [NumPhases];
  bit  high_last    [NumPhases];
  bit  low_last     [NumPhases];
  bit  pulse_clean  [NumPhases];  // the running pulse started out of reset
  int  reports;

  // A limit of 0 still needs one cycle, since both gates may not change in the same cycle.
  function automatic int at_least_one(input int limit);
    return limit < 1 ? 1 : limit;
  endfunction

  function automatic void flag(input int rule, input int phase, input string text, input int seen,
                               input int bound);
    counts[rule]++;
    if (!quiet_i && reports < ReportMax) begin
      reports++;
      $error("%s: phase %0d %s, %0d ticks against %0d at %0t", Name, phase, text, seen, bound,
             $time);
    end
  endfunction

  initial begin
    for (int rule = 0; rule < NumRules; rule++) counts[rule] = 0;
    reports = 0;
    for (int k = 0; k < NumPhases; k++) begin
      high_run[k] = 0;
      high_gap[k] = CountMax;
      low_gap[k] = CountMax;
      high_seen[k] = 0;
      low_seen[k] = 0;
      high_last[k] = 0;
      low_last[k] = 0;
      pulse_clean[k] = 0;
    end
  end

  // CHECKS
  // Nothing is checked before the first reset, since the gates start in any state.
  bit reset_seen = 1'b0;

  // A reset that starts after one falling edge and ends at the next is never
  // seen low here, yet it has dropped the gates, so its edge is kept.
  bit reset_hit = 1'b0;

  always @(negedge rst_ni) reset_hit = 1'b1;

  always @(negedge clk_i) begin
    if (rst_ni === 1'b0) reset_seen = 1'b1;
    if (reset_seen) begin
      if (!rst_ni || reset_hit) begin
        if (!rst_ni && (pwmh_i | pwml_i) !== '0) flag(RuleReset, 0, "gate on in reset", 0, 0);
        reset_hit = rst_ni === 1'b0;
        for (int k = 0; k < NumPhases; k++) begin
          high_run[k] = 0;
          high_gap[k] = CountMax;
          low_gap[k] = CountMax;
          high_seen[k] = 0;
          low_seen[k] = 0;
          high_last[k] = 0;
          low_last[k] = 0;
          pulse_clean[k] = 0;
        end
      end else if ($isunknown({pwmh_i, pwml_i})) begin
        flag(RuleUnknown, 0, "unknown gate", 0, 0);
      end else begin
        for (int k = 0; k < NumPhases; k++) begin
          bit high;
          bit low;
          high = pwmh_i[k];
          low  = pwml_i[k];

          if (high && low) flag(RuleOverlap, k, "both gates on", 1, 0);

          // low side rises
          if (low && !low_last[k] && high_seen[k] && high_gap[k] < at_least_one(int'(dead_hl_i)))
            flag(RuleDead, k, "high-to-low dead time", high_gap[k], int'(dead_hl_i));

          // high side rises
          if (high && !high_last[k]) begin
            if (low_seen[k] && low_gap[k] < at_least_one(int'(dead_lh_i)))
              flag(RuleDead, k, "low-to-high dead time", low_gap[k], int'(dead_lh_i));
            if (high_seen[k] && high_gap[k] < at_least_one(int'(min_off_i)))
              flag(RuleMinOff, k, "minimum off-time", high_gap[k], int'(min_off_i));
            high_run[k] = 0;
            pulse_clean[k] = 1;
          end

          // high side falls
          if (!high && high_last[k] && pulse_clean[k] && high_run[k] < at_least_one(int'(min_on_i)))
            flag(RuleMinOn, k, "minimum on-time", high_run[k], int'(min_on_i));

          // counters
          if (high) begin
            high_run[k]++;
            high_gap[k] = 0;
          end else begin
            if (high_last[k]) high_seen[k] = 1;
            if (high_gap[k] < CountMax) high_gap[k]++;
          end
          if (low) begin
            low_gap[k] = 0;
          end else begin
            if (low_last[k]) low_seen[k] = 1;
            if (low_gap[k] < CountMax) low_gap[k]++;
          end
          high_last[k] = high;
          low_last[k]  = low;
        end
      end
    end
  end

  // Reset turns the gates off asynchronously, without waiting for a clock edge.
  // The power-on reset is left out: from a random start state the block's own
  // reset net can already be low, and a simulated flop then waits for a clock.
  bit clocked = 1'b0;

  always @(posedge clk_i) clocked <= 1'b1;

  always @(negedge rst_ni) begin
    #0.1;
    if (clocked && !rst_ni && (pwmh_i | pwml_i) !== '0)
      flag(RuleReset, 0, "gate on after reset edge", 0, 0);
  end

endmodule
