// Median, MAD and Hampel threshold of one sample window per clock.
module ag_sense_hampel
  import ag_pkg::*;
#(
    parameter int unsigned CodeW  = VCodeW,
    parameter int unsigned WinLen = 7,
    parameter int unsigned TagW   = 1,
    parameter int unsigned KW     = 8,
    parameter int unsigned ThrW   = CodeW + KW
) (
    input logic          clk_i,
    input logic          rst_ni,
    input logic [KW-1:0] k_i,     // Q4.4
    input logic [   7:0] floor_i,

    // JOB
    input logic                         start_i,
    input logic [  TagW-1:0]            tag_i,
    input logic [WinLen-1:0][CodeW-1:0] window_i,

    // RESULT
    output logic             done_o,
    output logic [ TagW-1:0] tag_o,
    output logic [CodeW-1:0] median_o,
    output logic [ ThrW-1:0] thresh_o
);

  `include "ag_assert.svh"

  localparam int unsigned MidRank = WinLen / 2;
  localparam int unsigned RankW = $clog2(WinLen);

  typedef logic [WinLen-1:0][CodeW-1:0] window_t;

  // RANK SELECT
  // Element i has rank r when exactly r others sort before it, ties broken by
  // position. One comparator per pair serves both ranks.
  function automatic logic [CodeW-1:0] pick_middle(input window_t values);
    logic [WinLen-1:0][WinLen-1:0] no_greater;
    logic [WinLen-1:0] is_middle;
    logic [RankW-1:0] below;
    logic [CodeW-1:0] middle;

    no_greater = '0;
    for (int a = 0; a < WinLen; a++) begin
      for (int b = a + 1; b < WinLen; b++) begin
        no_greater[a][b] = values[a] <= values[b];
      end
    end

    for (int i = 0; i < WinLen; i++) begin
      below = '0;
      for (int j = 0; j < WinLen; j++) begin
        if (j < i) begin
          below = below + RankW'(no_greater[j][i]);
        end else if (j > i) begin
          below = below + RankW'(!no_greater[i][j]);
        end
      end
      is_middle[i] = below == RankW'(MidRank);
    end

    middle = '0;
    for (int i = 0; i < WinLen; i++) begin
      middle = middle | (values[i] & {CodeW{is_middle[i]}});
    end
    return middle;
  endfunction

  // INPUT REGISTER
  logic               in_valid_q;
  logic    [TagW-1:0] in_tag_q;
  window_t            in_window_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q  <= 1'b0;
      in_tag_q    <= '0;
      in_window_q <= '0;
    end else begin
      in_valid_q <= start_i;
      if (start_i) begin
        in_tag_q    <= tag_i;
        in_window_q <= window_i;
      end
    end
  end

  // MEDIAN
  logic                med_valid_q;
  logic    [ TagW-1:0] med_tag_q;
  logic    [CodeW-1:0] med_q;
  window_t             med_window_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      med_valid_q  <= 1'b0;
      med_tag_q    <= '0;
      med_q        <= '0;
      med_window_q <= '0;
    end else begin
      med_valid_q <= in_valid_q;
      if (in_valid_q) begin
        med_tag_q    <= in_tag_q;
        med_q        <= pick_middle(in_window_q);
        med_window_q <= in_window_q;
      end
    end
  end

  // ABSOLUTE DEVIATIONS
  logic                dev_valid_q;
  logic    [ TagW-1:0] dev_tag_q;
  logic    [CodeW-1:0] dev_med_q;
  window_t             dev_q;
  window_t             dev_d;

  always_comb begin
    for (int i = 0; i < WinLen; i++) begin
      if (med_window_q[i] >= med_q) begin
        dev_d[i] = med_window_q[i] - med_q;
      end else begin
        dev_d[i] = med_q - med_window_q[i];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dev_valid_q <= 1'b0;
      dev_tag_q   <= '0;
      dev_med_q   <= '0;
      dev_q       <= '0;
    end else begin
      dev_valid_q <= med_valid_q;
      if (med_valid_q) begin
        dev_tag_q <= med_tag_q;
        dev_med_q <= med_q;
        dev_q     <= dev_d;
      end
    end
  end

  // MAD WITH FLOOR
  logic             mad_valid_q;
  logic [ TagW-1:0] mad_tag_q;
  logic [CodeW-1:0] mad_med_q;
  logic [CodeW-1:0] mad_q;
  logic [CodeW-1:0] mad_raw;
  logic [CodeW-1:0] mad_floor;

  assign mad_raw   = pick_middle(dev_q);
  assign mad_floor = CodeW'(floor_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mad_valid_q <= 1'b0;
      mad_tag_q   <= '0;
      mad_med_q   <= '0;
      mad_q       <= '0;
    end else begin
      mad_valid_q <= dev_valid_q;
      if (dev_valid_q) begin
        mad_tag_q <= dev_tag_q;
        mad_med_q <= dev_med_q;
        mad_q     <= (mad_raw > mad_floor) ? mad_raw : mad_floor;
      end
    end
  end

  // THRESHOLD
  logic             thr_valid_q;
  logic [ TagW-1:0] thr_tag_q;
  logic [CodeW-1:0] thr_med_q;
  logic [ ThrW-1:0] thr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      thr_valid_q <= 1'b0;
      thr_tag_q   <= '0;
      thr_med_q   <= '0;
      thr_q       <= '0;
    end else begin
      thr_valid_q <= mad_valid_q;
      if (mad_valid_q) begin
        thr_tag_q <= mad_tag_q;
        thr_med_q <= mad_med_q;
        thr_q     <= ThrW'(k_i) * ThrW'(mad_q);
      end
    end
  end

  assign done_o   = thr_valid_q;
  assign tag_o    = thr_tag_q;
  assign median_o = thr_med_q;
  assign thresh_o = thr_q;

  // ASSERTIONS
  `AG_ASSERT_KNOWN(hampel_done_known, done_o)
  `AG_ASSERT(hampel_result_known, done_o |-> !$isunknown({tag_o, median_o, thresh_o}))

endmodule
