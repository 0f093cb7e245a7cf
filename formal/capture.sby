[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 12
timeout 600

[engines]
prove: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
read_slang -D FORMAL -D SYNTHESIS -I . ag_pkg.sv ag_regs_pkg.sv ag_regs_apb.sv ram_port.sv ag_evcap_cap.sv ag_capture_formal.sv ag_capture_props.sv bind.sv --top ag_capture_formal
prep -top ag_capture_formal

[files]
../rtl/common/ag_pkg.sv
../rtl/common/ag_assert.svh
../rtl/regs/ag_regs_pkg.sv
../rtl/regs/ag_regs_apb.sv
../rtl/evcap/ag_evcap_cap.sv
ag_capture_formal.sv
ag_capture_props.sv

[file ram_port.sv]
// The RAM's contents play no part in who owns its port, so its read data is free.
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
  (* anyseq *) logic [Width-1:0] data;
  assign rdata_o = data;
endmodule

[file bind.sv]
bind ag_capture_formal ag_capture_props u_props (
    .*,
    .ram_req  (u_cap.ram_req),
    .ram_write(u_cap.write_q),
    .ram_addr (u_cap.ram_addr),
    .armed    (u_cap.armed_q),
    .done     (u_cap.done_q)
);
