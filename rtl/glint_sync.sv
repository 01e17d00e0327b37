// glint_sync: the project's only synchronizer. WIDTH independent chains of
// STAGES flops bring asynchronous inputs onto clk_i; each bit is resolved on
// its own, so the bits of a bus carry no coherency between them.
`include "glint_assert.svh"

// A plain flop chain for simulation, lint and synthesis. An integrator maps
// this module to the library's synchronizer cell (flops characterized for
// metastability resolution, kept together and never retimed), the one place
// in the project where that substitution is needed.
module glint_sync #(
    parameter int unsigned WIDTH  = 1,
    parameter int unsigned STAGES = 2
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [WIDTH-1:0] async_i,
    output logic [WIDTH-1:0] sync_o
);

  // Limits live here, not in a package, so that any block can use the
  // wrapper alone. Two stages are the least that resolves metastability at
  // 50 MHz; more than four only adds latency.
  localparam int unsigned WIDTH_MIN = 1;
  localparam int unsigned WIDTH_MAX = 64;
  localparam int unsigned STAGES_MIN = 2;
  localparam int unsigned STAGES_MAX = 4;

  `GLINT_STATIC_RANGE(g_width_range, WIDTH, WIDTH_MIN, WIDTH_MAX)
  `GLINT_STATIC_RANGE(g_stages_range, STAGES, STAGES_MIN, STAGES_MAX)

  typedef logic [STAGES-1:0] chain_t;

  // Every stage resets to the low (off) level, so a synchronized input reads
  // low until the field has really driven it high.
  localparam chain_t CHAIN_RESET = '0;

  // One chain per input bit: stage 0 samples the asynchronous input, stage
  // STAGES-1 is the output.
  chain_t [WIDTH-1:0] chain_d;
  chain_t [WIDTH-1:0] chain_q;

  always_comb begin
    for (int unsigned bit_index = 0; bit_index < WIDTH; bit_index++) begin
      chain_d[bit_index] = {chain_q[bit_index][STAGES-2:0], async_i[bit_index]};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chain_q <= {WIDTH{CHAIN_RESET}};
    end else begin
      chain_q <= chain_d;
    end
  end

  always_comb begin
    for (int unsigned bit_index = 0; bit_index < WIDTH; bit_index++) begin
      sync_o[bit_index] = chain_q[bit_index][STAGES-1];
    end
  end

`ifndef SYNTHESIS
  // Stage-major view of the chains, for the checks only.
  logic [STAGES-1:0][WIDTH-1:0] stage_view;
  always_comb begin
    for (int unsigned stage = 0; stage < STAGES; stage++) begin
      for (int unsigned bit_index = 0; bit_index < WIDTH; bit_index++) begin
        stage_view[stage][bit_index] = chain_q[bit_index][stage];
      end
    end
  end
`endif

  `GLINT_ASSERT_RESET(a_reset_values, chain_q == {WIDTH{CHAIN_RESET}})
  // The first stage samples the inputs and each later stage takes the one
  // before it, so an input change reaches sync_o exactly STAGES-1 clocks
  // after the first stage captured it.
  `GLINT_ASSERT(a_first_stage_samples, 1'b1 |=> (stage_view[0] == $past(async_i)))
  `GLINT_ASSERT(a_chain_shift, 1'b1 |=> (stage_view[STAGES-1:1] == $past(stage_view[STAGES-2:0])))

endmodule
