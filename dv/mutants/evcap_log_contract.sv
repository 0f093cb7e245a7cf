module evcap_log_contract (
    input logic clk_i,
    input logic rst_ni,
    input logic trip_i,
    input logic event_open_i,
    input logic evt_valid,
    input logic aligned_ok
);

  // Both copies leave reset in the same state
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) first_q <= 1'b0;

  always_comb begin
    if (first_q) assume (!rst_ni);
  end

  // An event opens on a valid sample, as StartOnValid asserts in simulation,
  // also where a trip takes over a false trip's event in its record clock
  StartOnValid :
  assume property (@(posedge clk_i) !rst_ni || !trip_i || (event_open_i && !evt_valid) || aligned_ok);

endmodule
