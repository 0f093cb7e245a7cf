// Cycle model of one gate guard, written from the note DPWM and gate guard, section Rules.
module tb_guard_model
  import ag_pkg::*;
(
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic  [   DeadW-1:0] dead_hl_i,
    input  logic  [   DeadW-1:0] dead_lh_i,
    input  logic  [MinTimeW-1:0] min_on_i,
    input  logic  [MinTimeW-1:0] min_off_i,
    input  gate_t                request_i,
    input  logic                 kill_i,
    input  logic                 oc_cut_i,
    input  logic                 low_disable_i,
    output gate_t                gate_o,
    output logic                 blank_o
);

  localparam int HighTimerMax = 255;
  localparam int LowTimerMax = 63;

  bit high;
  bit low;
  int high_on;
  int high_off;
  int low_off;

  always @(posedge clk_i or negedge rst_ni) begin
    bit both;
    bit requested_high;
    bit requested_low;
    bit wanted_high;
    bit wanted_low;
    bit next_high;
    bit next_low;

    if (!rst_ni) begin
      high     <= 0;
      low      <= 0;
      high_on  <= 0;
      high_off <= 0;
      low_off  <= 0;
    end else begin
      // requests
      both           = request_i.high && request_i.low;
      requested_high = request_i.high && !both;
      requested_low  = request_i.low && !both;
      wanted_high    = requested_high && !kill_i && !oc_cut_i;
      wanted_low     = (requested_low || (requested_high && oc_cut_i)) && !kill_i && !low_disable_i;

      // high side
      if (high) begin
        next_high = wanted_high || high_on < int'(min_on_i);
      end else begin
        next_high = wanted_high && !low && low_off >= int'(dead_lh_i) && high_off >= int'(min_off_i);
      end

      // low side
      if (low) begin
        next_low = wanted_low && !high && !next_high;
      end else begin
        next_low = wanted_low && !high && !next_high && high_off >= int'(dead_hl_i);
      end

      // timers
      high_on  <= next_high ? (high ? (high_on < HighTimerMax ? high_on + 1 : high_on) : 1) : 0;
      high_off <= next_high ? 0 : (high ? 1 : (high_off < HighTimerMax ? high_off + 1 : high_off));
      low_off  <= next_low ? 0 : (low ? 1 : (low_off < LowTimerMax ? low_off + 1 : low_off));
      high     <= next_high;
      low      <= next_low;
    end
  end

  assign gate_o.high = high;
  assign gate_o.low  = low;
  assign blank_o     = high && high_on < int'(min_on_i);

endmodule
