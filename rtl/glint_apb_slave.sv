// glint_apb_slave: the APB3 slave port the diagnostic companions share. Runs
// the setup and access phases with no wait state, hands the register file one
// request strobe per aligned transfer and answers from flops.
`include "glint_assert.svh"

module glint_apb_slave #(
    parameter int unsigned ADDR_WIDTH = 8
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  psel_i,
    input  logic                  penable_i,
    input  logic                  pwrite_i,
    input  logic [ADDR_WIDTH-1:0] paddr_i,
    input  logic [          31:0] pwdata_i,
    output logic [          31:0] prdata_o,
    output logic                  pready_o,
    output logic                  pslverr_o,
    output logic                  req_o,
    output logic                  write_o,
    output logic [ADDR_WIDTH-3:0] addr_o,
    output logic [          31:0] wdata_o,
    input  logic [          31:0] rdata_i,
    input  logic                  error_i
);

  // Limits live here, not in a package, so that any block can use the
  // adapter alone. Three bits address two words; sixteen are 64 KiB of
  // registers, more than any companion has.
  localparam int unsigned ADDR_WIDTH_MIN = 3;
  localparam int unsigned ADDR_WIDTH_MAX = 16;

  `GLINT_STATIC_RANGE(g_addr_width_range, ADDR_WIDTH, ADDR_WIDTH_MIN, ADDR_WIDTH_MAX)

  typedef logic [31:0] word_t;

  localparam word_t WORD_ZERO = '0;

  logic  setup;
  logic  aligned;
  logic  pready_d;
  logic  pready_q;
  logic  pslverr_d;
  logic  pslverr_q;
  word_t prdata_d;
  word_t prdata_q;

  // The whole transfer is decided in its setup cycle; the access cycle only
  // shows the answer, so every transfer completes there.
  assign setup = psel_i && !penable_i;
  assign aligned = (paddr_i[1:0] == 2'b00);

  assign req_o = setup && aligned;
  assign write_o = pwrite_i;
  assign addr_o = paddr_i[ADDR_WIDTH-1:2];
  assign wdata_o = pwdata_i;

  assign pready_d = setup;
  assign pslverr_d = setup && (!aligned || error_i);

  // Read data is loaded only at the end of a setup cycle and held until the
  // next one; a write or a refused transfer returns zero.
  always_comb begin
    prdata_d = prdata_q;
    if (setup) begin
      prdata_d = (aligned && !pwrite_i && !error_i) ? rdata_i : WORD_ZERO;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pready_q  <= 1'b0;
      pslverr_q <= 1'b0;
      prdata_q  <= WORD_ZERO;
    end else begin
      pready_q  <= pready_d;
      pslverr_q <= pslverr_d;
      prdata_q  <= prdata_d;
    end
  end

  assign pready_o  = pready_q;
  assign pslverr_o = pslverr_q;
  assign prdata_o  = prdata_q;

`ifndef SYNTHESIS
  // The transfer as its setup cycle showed it, for the master's hold check:
  // address and direction, and the write data of a write (PWDATA carries
  // nothing on a read).
  logic                   setup_seen_q;
  logic  [ADDR_WIDTH-1:0] setup_addr_q;
  logic                   setup_write_q;
  word_t                  setup_wdata_q;
  logic                   access_after_setup;
  logic                   transfer_held;

  always_ff @(posedge clk_i) begin
    setup_seen_q  <= setup;
    setup_addr_q  <= paddr_i;
    setup_write_q <= pwrite_i;
    setup_wdata_q <= pwdata_i;
  end

  assign access_after_setup = psel_i && penable_i && setup_seen_q;
  assign transfer_held = (paddr_i == setup_addr_q) && (pwrite_i == setup_write_q) &&
      (!pwrite_i || pwdata_i == setup_wdata_q);
`endif

  // The slave's side of the protocol.
  `GLINT_ASSERT(a_pready_in_access, pready_o |-> (psel_i && penable_i))
  `GLINT_ASSERT(a_pready_after_setup, pready_o |-> $past(setup))
  `GLINT_ASSERT(a_pslverr_with_pready, pslverr_o |-> pready_o)
  `GLINT_ASSERT(a_req_once, req_o |=> !req_o)
  `GLINT_ASSERT(a_known_outputs, !$isunknown({pready_o, pslverr_o, prdata_o}))
  // The master's side: an access cycle only after a setup cycle, PENABLE
  // only with PSEL, and the transfer held from setup to access.
  `GLINT_ASSERT(a_access_after_setup, (psel_i && penable_i) |-> $past(setup))
  `GLINT_ASSERT(a_penable_with_psel, penable_i |-> psel_i)
  `GLINT_ASSERT(a_master_holds_transfer, access_after_setup |-> transfer_held)
  `GLINT_ASSERT(a_known_select, !$isunknown({psel_i, penable_i}))
  `GLINT_ASSERT(a_known_transfer, psel_i |-> !$isunknown({pwrite_i, paddr_i}))
  `GLINT_ASSERT(a_known_write_data, (psel_i && pwrite_i) |-> !$isunknown(pwdata_i))
  `GLINT_ASSERT(a_known_answer, req_o |-> !$isunknown({error_i, rdata_i}))
  `GLINT_ASSERT_RESET(a_reset_values, !pready_o && !pslverr_o && prdata_o == WORD_ZERO)

endmodule
