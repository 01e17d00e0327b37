// glint_ram: the project's RAM wrapper, one write port and one read port with
// a synchronous read of one cycle's latency. A behavioral array in
// simulation; in synthesis up to 4,096 bits in flops, above that the kit's
// sram_1rw1r_32_256_8_sky130 macros side by side, the only place named.
`include "glint_assert.svh"

module glint_ram #(
    parameter  int unsigned WIDTH  = 64,
    parameter  int unsigned DEPTH  = 256,
    // Derived; not to be overridden.
    localparam int unsigned ADDR_W = (DEPTH < 2) ? 1 : $clog2(DEPTH)
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] waddr_i,
    input  logic [ WIDTH-1:0] wdata_i,
    input  logic              re_i,
    input  logic [ADDR_W-1:0] raddr_i,
    output logic [ WIDTH-1:0] rdata_o
);

  // Limits live here, not in a package, so that any block can use the
  // wrapper alone: one macro row holds 256 words, two macros 64 bits.
  localparam int unsigned WIDTH_MIN = 1;
  localparam int unsigned WIDTH_MAX = 64;
  localparam int unsigned DEPTH_MIN = 2;
  localparam int unsigned DEPTH_MAX = 256;
  localparam int unsigned DEPTH_POW2_MAX = ((DEPTH & (DEPTH - 1)) == 0) ? DEPTH_MAX : 0;

  `GLINT_STATIC_RANGE(g_width_range, WIDTH, WIDTH_MIN, WIDTH_MAX)
  `GLINT_STATIC_RANGE(g_depth_range, DEPTH, DEPTH_MIN, DEPTH_MAX)
  `GLINT_STATIC_RANGE(g_depth_pow2, DEPTH, DEPTH_MIN, DEPTH_POW2_MAX)

  typedef logic [WIDTH-1:0] word_t;

`ifdef SYNTHESIS
  // The flow's largest memory in flops; a larger array goes to macros of 32
  // bits by 256 words.
  localparam int unsigned FLOP_BITS_MAX = 4096;
  localparam int unsigned MACRO_WIDTH = 32;
  localparam int unsigned MACRO_ADDR_W = 8;
  localparam int unsigned NUM_MACROS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;

  if (WIDTH * DEPTH > FLOP_BITS_MAX) begin : g_macro
    // Port 0 (read-write) only writes, all bytes at once; port 1 (read-only)
    // reads. Both take their inputs at the rising edge; the read data follows
    // the falling edge, so the next rising edge takes it.
    localparam int unsigned PAD_W = NUM_MACROS * MACRO_WIDTH;

    logic [       PAD_W-1:0] wdata_pad;
    logic [       PAD_W-1:0] rdata_pad;
    logic [MACRO_ADDR_W-1:0] waddr_macro;
    logic [MACRO_ADDR_W-1:0] raddr_macro;

    assign wdata_pad   = PAD_W'(wdata_i);
    assign waddr_macro = MACRO_ADDR_W'(waddr_i);
    assign raddr_macro = MACRO_ADDR_W'(raddr_i);

    for (genvar column = 0; column < NUM_MACROS; column++) begin : g_column
      sram_1rw1r_32_256_8_sky130 u_sram (
          .clk0  (clk_i),
          .csb0  (!we_i),
          .web0  (1'b0),
          .wmask0(4'b1111),
          .addr0 (waddr_macro),
          .din0  (wdata_pad[column*MACRO_WIDTH+:MACRO_WIDTH]),
          .dout0 (),
          .clk1  (clk_i),
          .csb1  (!re_i),
          .addr1 (raddr_macro),
          .dout1 (rdata_pad[column*MACRO_WIDTH+:MACRO_WIDTH])
      );
    end

    assign rdata_o = rdata_pad[WIDTH-1:0];
  end else begin : g_flops
    word_t mem_q[DEPTH];
    word_t rdata_q;

    always_ff @(posedge clk_i) begin
      if (we_i) begin
        mem_q[waddr_i] <= wdata_i;
      end
      if (re_i) begin
        rdata_q <= mem_q[raddr_i];
      end
    end

    assign rdata_o = rdata_q;
  end
`else
  // Behavioral model of the macro's documented behaviour: the write takes
  // effect at the edge; a read returns the array as the earlier edges left
  // it, and X when the same edge writes its address or no read was asked.
  word_t mem_q[DEPTH];
  word_t rdata_q;

  always_ff @(posedge clk_i) begin
    if (we_i) begin
      mem_q[waddr_i] <= wdata_i;
    end
    if (re_i && !(we_i && waddr_i == raddr_i)) begin
      rdata_q <= mem_q[raddr_i];
    end else begin
      rdata_q <= 'x;
    end
  end

  assign rdata_o = rdata_q;
`endif

  `GLINT_ASSERT(a_known_controls, !$isunknown({we_i, re_i}))
  `GLINT_ASSERT(a_known_write_address, we_i |-> !$isunknown(waddr_i))
  `GLINT_ASSERT(a_known_read_address, re_i |-> !$isunknown(raddr_i))
  `GLINT_ASSERT(a_write_address_in_range, we_i |-> (int'(waddr_i) < DEPTH))
  `GLINT_ASSERT(a_read_address_in_range, re_i |-> (int'(raddr_i) < DEPTH))

endmodule
