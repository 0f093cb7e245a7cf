// Unknown-value watch on the control outputs of the netlist once reset is released.
module ag_x_check #(
    parameter int unsigned SyncStages = 2,  // stages of the block's reset synchronizer
    parameter int unsigned MaxReports = 8
) (
    input logic        clk_i,
    input logic        rst_ni,
    input logic [ 7:0] pwmh_i,
    input logic [ 7:0] pwml_i,
    input logic        pready_i,
    input logic        pslverr_i,
    input logic        irq_i,
    input logic [31:0] prdata_i
);

  // RELEASE TRACKING
  // The internal reset rises at the last stage's edge, and the check starts one
  // clock later.
  int unsigned edges = 0;
  int unsigned releases = 0;
  longint      checked = 0;
  longint      unknown = 0;
  bit          unknown_at_start;

  // START STATE
  // Control outputs should be unknown before the first reset, which shows that
  // the run began from X and not from a two-state start.
  initial begin
    #1ps;
    unknown_at_start = $isunknown({pwmh_i, pwml_i, pready_i, pslverr_i, irq_i, prdata_i});
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (rst_ni !== 1'b1) edges <= 0;
    else if (edges <= SyncStages) edges <= edges + 1;
  end

  always @(posedge clk_i) begin
    if (rst_ni === 1'b1 && edges == SyncStages) releases++;
  end

  // CHECK
  // Outputs are sampled at the falling edge, where every net of the cycle has settled.
  always @(negedge clk_i) begin
    if (rst_ni === 1'b1 && edges > SyncStages) begin
      checked++;
      if ($isunknown({pwmh_i, pwml_i, pready_i, pslverr_i, irq_i, prdata_i})) begin
        unknown++;
        if (unknown <= MaxReports)
          $error(
              "x check: unknown output at %0t: pwmh %b pwml %b pready %b pslverr %b irq %b prdata %h",
              $time,
              pwmh_i,
              pwml_i,
              pready_i,
              pslverr_i,
              irq_i,
              prdata_i
          );
      end
    end
  end

  final begin
    $display(
        "x check: outputs %0s at start, %0d reset releases, %0d clocks checked, %0d with an unknown output",
        unknown_at_start ? "unknown" : "known", releases, checked, unknown);
    if (releases == 0) $error("x check: reset was never released");
  end

endmodule

bind tb_top ag_x_check u_x_check (
    .clk_i    (clk),
    .rst_ni   (rst_n),
    .pwmh_i   (pwmh),
    .pwml_i   (pwml),
    .pready_i (apb_pready),
    .pslverr_i(apb_pslverr),
    .irq_i    (irq),
    .prdata_i (apb_prdata)
);
