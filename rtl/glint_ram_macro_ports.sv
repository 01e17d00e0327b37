// Port declaration of the kit's sram_1rw1r_32_256_8_sky130 macro (32 bits x
// 256 words, port 0 read-write, port 1 read-only), as its Verilog and
// Liberty views give them, for Yosys to elaborate glint_ram's macro build. A
// black box: the layout flow takes the Liberty view in its place.
`ifdef SYNTHESIS
(* blackbox *)
module sram_1rw1r_32_256_8_sky130 (
    input  logic        clk0,
    input  logic        csb0,
    input  logic        web0,
    input  logic [ 3:0] wmask0,
    input  logic [ 7:0] addr0,
    input  logic [31:0] din0,
    output logic [31:0] dout0,
    input  logic        clk1,
    input  logic        csb1,
    input  logic [ 7:0] addr1,
    output logic [31:0] dout1
);
endmodule
`endif
