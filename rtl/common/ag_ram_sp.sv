// Single-port RAM, flops when small and ASAP7 SRAM macros when large.
module ag_ram_sp #(
    parameter  int unsigned Depth = 64,
    parameter  int unsigned Width = 32,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             req_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] addr_i,
    input  logic [Width-1:0] wdata_i,
    output logic [Width-1:0] rdata_o
);

  `include "ag_assert.svh"

  // MAPPING
  localparam int unsigned FlopMaxBits = 4096;
  localparam int unsigned MacroDepth = 256;
  localparam int unsigned MacroWidth = 64;
  localparam int unsigned MacroAddrW = $clog2(MacroDepth);
  localparam bit UseFlops = (Depth * Width <= FlopMaxBits);
  localparam int unsigned NumRows = UseFlops ? 1 : Depth / MacroDepth;
  localparam int unsigned NumCols = UseFlops ? 1 : Width / MacroWidth;
  localparam int unsigned RowW = (NumRows > 1) ? $clog2(NumRows) : 1;

  if (UseFlops) begin : g_flops
    logic [Width-1:0] mem_q        [Depth];
    logic [Width-1:0] rdata_q;
    logic             unused_reset;

    assign unused_reset = rst_ni;  // flops hold data only

    always_ff @(posedge clk_i) begin
      if (req_i && we_i) begin
        mem_q[addr_i] <= wdata_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (req_i && !we_i) begin
        rdata_q <= mem_q[addr_i];
      end
    end

    assign rdata_o = rdata_q;

  end else begin : g_macros
    // Each macro is 256 x 64 with no write mask, so rows take the top
    // address bits and columns split the word.
    if (Depth % MacroDepth != 0 || Width % MacroWidth != 0) begin : g_unsupported
      $fatal(1, "ag_ram_sp: %0d x %0d does not tile onto 256 x 64 macros", Depth, Width);
    end

    logic [      RowW-1:0] row;
    logic [      RowW-1:0] row_q;
    logic [MacroAddrW-1:0] macro_addr;
    logic [     Width-1:0] row_data   [NumRows];

    if (NumRows > 1) begin : g_row
      assign row = addr_i[AddrW-1-:RowW];
    end else begin : g_one_row
      assign row = '0;
    end
    assign macro_addr = addr_i[MacroAddrW-1:0];

    for (genvar r = 0; r < NumRows; r++) begin : g_rows
      logic select;

      assign select = req_i && (row == RowW'(r));

      for (genvar c = 0; c < NumCols; c++) begin : g_cols
        fakeram_256x64 u_macro (
            .clk    (clk_i),
            .ce_in  (select),
            .we_in  (we_i),
            .addr_in(macro_addr),
            .wd_in  (wdata_i[c*MacroWidth+:MacroWidth]),
            .rd_out (row_data[r][c*MacroWidth+:MacroWidth])
        );
      end
    end

    // Read data follows the row of the last read. The macro's read port is
    // only defined in the clock after a read, so the word is also kept in
    // flops that hold it through idle and write clocks, as the flop mapping does.
    logic             read_q;
    logic [Width-1:0] hold_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        row_q  <= '0;
        read_q <= 1'b0;
      end else begin
        read_q <= req_i && !we_i;
        if (req_i && !we_i) begin
          row_q <= row;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (read_q) begin
        hold_q <= row_data[row_q];
      end
    end

    assign rdata_o = read_q ? row_data[row_q] : hold_q;
  end

  // ASSERTIONS
  `AG_ASSERT_KNOWN(ReqKnown_A, req_i)
  `AG_ASSERT(AddrKnown_A, req_i |-> !$isunknown({we_i, addr_i}))
  `AG_ASSERT(AddrInRange_A, req_i |-> 32'(addr_i) < Depth)

endmodule
