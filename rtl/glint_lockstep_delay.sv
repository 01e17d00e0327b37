// glint_lockstep_delay: a delay line of DELAY_CYCLES flop stages of any
// width, every stage reset to RESET_VALUE; a plain wire at DELAY_CYCLES = 0.
`include "glint_assert.svh"

module glint_lockstep_delay
  import glint_lockstep_pkg::*;
#(
    parameter int unsigned             WIDTH        = 1,
    parameter int unsigned             DELAY_CYCLES = LS_DELAY_CYCLES_DEFAULT,
    parameter logic        [WIDTH-1:0] RESET_VALUE  = '0
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [WIDTH-1:0] data_i,
    output logic [WIDTH-1:0] data_o
);

  localparam int unsigned WIDTH_MIN = 1;

  `GLINT_STATIC_RANGE(g_delay_cycles_range, DELAY_CYCLES, LS_DELAY_CYCLES_MIN, LS_DELAY_CYCLES_MAX)

  // Any width is legal, so there is no upper limit to check.
  if (WIDTH < WIDTH_MIN) begin : g_width_range
    $fatal(1, "WIDTH = %0d is below its minimum %0d", WIDTH, WIDTH_MIN);
  end

  typedef logic [WIDTH-1:0] word_t;

  if (DELAY_CYCLES == 0) begin : g_wire

    assign data_o = data_i;

    `GLINT_ASSERT(a_delay_follows, data_o == data_i)

  end else begin : g_stages

    // Stage 0 takes data_i; stage DELAY_CYCLES-1 is the output. Data flops
    // are reset too: the line feeds a comparison from the first cycle, and
    // its reset value is what the other side shows in that cycle.
    word_t [DELAY_CYCLES-1:0] stage_d;
    word_t [DELAY_CYCLES-1:0] stage_q;

    always_comb begin
      stage_d[0] = data_i;
      for (int unsigned stage = 1; stage < DELAY_CYCLES; stage++) begin
        stage_d[stage] = stage_q[stage-1];
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        stage_q <= {DELAY_CYCLES{RESET_VALUE}};
      end else begin
        stage_q <= stage_d;
      end
    end

    assign data_o = stage_q[DELAY_CYCLES-1];

`ifndef SYNTHESIS
    // Checker bookkeeping only: edges with rst_ni high since the last reset,
    // saturating at DELAY_CYCLES. At that count the line holds only values
    // taken after the reset, so data_o must be data_i of DELAY_CYCLES edges
    // before.
    localparam int unsigned FILL_W = $clog2(DELAY_CYCLES + 1);
    typedef logic [FILL_W-1:0] fill_count_t;
    localparam fill_count_t FILL_EMPTY = '0;
    localparam fill_count_t FILL_ONE = fill_count_t'(1);
    localparam fill_count_t FILL_FULL = fill_count_t'(DELAY_CYCLES);

    fill_count_t fill_count_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        fill_count_q <= FILL_EMPTY;
      end else if (fill_count_q != FILL_FULL) begin
        fill_count_q <= fill_count_q + FILL_ONE;
      end
    end
`endif

    `GLINT_ASSERT_RESET(a_delay_reset, data_o == RESET_VALUE)
    `GLINT_ASSERT(a_delay_follows,
                  (fill_count_q == FILL_FULL) |-> (data_o == $past(data_i, DELAY_CYCLES)))
    `GLINT_ASSERT(a_delay_filling, (fill_count_q != FILL_FULL) |-> (data_o == RESET_VALUE))

  end

endmodule
