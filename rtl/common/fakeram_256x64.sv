// Simulation model of the ASAP7 256 x 64 single-port SRAM macro.
module fakeram_256x64 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 7:0] addr_in,
    input  logic [63:0] wd_in,
    output logic [63:0] rd_out
);

  logic [63:0] mem[256];

  // Like the kit's model, the read port shows the old word on a write and is
  // undefined in a clock without ce_in, so nothing may rely on it holding.
  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
      end
      rd_out <= mem[addr_in];
    end else begin
      rd_out <= 'x;
    end
  end

endmodule
