// glint_lockstep_in_delay: the system's input stream delayed DELAY_CYCLES
// clocks for the shadow solver, and the chain that releases the shadow's
// reset DELAY_CYCLES clocks after rst_ni, so the shadow runs time-shifted.
`include "glint_assert.svh"

module glint_lockstep_in_delay
  import glint_lockstep_pkg::*;
#(
    parameter int unsigned DELAY_CYCLES = LS_DELAY_CYCLES_DEFAULT
) (
    input  logic          clk_i,
    input  logic          rst_ni,
    input  ls_in_stream_t stream_i,
    output ls_in_stream_t shadow_stream_o,
    output logic          shadow_rst_no
);

  `GLINT_STATIC_RANGE(g_delay_cycles_range, DELAY_CYCLES, LS_DELAY_CYCLES_MIN, LS_DELAY_CYCLES_MAX)

  // The stream stages reset to no flit and no credit, so nothing presented
  // in reset reaches the shadow.
  glint_lockstep_delay #(
      .WIDTH       (LS_IN_STREAM_W),
      .DELAY_CYCLES(DELAY_CYCLES),
      .RESET_VALUE (LS_IN_STREAM_RESET)
  ) u_stream_delay (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(stream_i),
      .data_o(shadow_stream_o)
  );

  if (DELAY_CYCLES == 0) begin : g_plain_lockstep

    // Plain lockstep: both solvers leave reset in the same cycle.
    assign shadow_rst_no = rst_ni;

  end else begin : g_release_chain

    // rst_ni clears every stage at once, so the shadow enters reset with the
    // primary, without a clock; the release then walks one stage per clock
    // and leaves from a flop on clk_i, which gives the shadow's flops a
    // timed recovery and removal edge, like the integrator's synchronizer.
    localparam logic RELEASED = 1'b1;
    localparam logic IN_RESET = 1'b0;

    logic [DELAY_CYCLES-1:0] release_d;
    logic [DELAY_CYCLES-1:0] release_q;

    always_comb begin
      release_d[0] = RELEASED;
      for (int unsigned stage = 1; stage < DELAY_CYCLES; stage++) begin
        release_d[stage] = release_q[stage-1];
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        release_q <= {DELAY_CYCLES{IN_RESET}};
      end else begin
        release_q <= release_d;
      end
    end

    assign shadow_rst_no = release_q[DELAY_CYCLES-1];

  end

`ifndef SYNTHESIS
  // Checker bookkeeping only: edges with rst_ni high since the last reset,
  // saturating at DELAY_CYCLES; the shadow must be out of reset exactly when
  // the count is full.
  localparam int unsigned EDGES_W = $clog2(DELAY_CYCLES + 1) + 1;
  typedef logic [EDGES_W-1:0] edge_count_t;
  localparam edge_count_t EDGES_NONE = '0;
  localparam edge_count_t EDGES_ONE = edge_count_t'(1);
  localparam edge_count_t EDGES_FULL = edge_count_t'(DELAY_CYCLES);

  edge_count_t edges_since_reset_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      edges_since_reset_q <= EDGES_NONE;
    end else if (edges_since_reset_q != EDGES_FULL) begin
      edges_since_reset_q <= edges_since_reset_q + EDGES_ONE;
    end
  end
`endif

  `GLINT_ASSERT(a_shadow_reset_release, shadow_rst_no == (edges_since_reset_q == EDGES_FULL))
  `GLINT_ASSERT_RESET(a_shadow_in_reset, !shadow_rst_no)

endmodule
