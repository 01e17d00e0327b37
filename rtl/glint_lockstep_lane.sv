// glint_lockstep_lane: one compare lane of one compare group. It XORs the
// group's primary bits with its own copy of the shadow's, flips bit 0 of
// that copy while the self-test injects into it, and ORs the result into
// its flag.
`include "glint_assert.svh"

// Twin lanes compute the same function of the same operands except for the
// injection, so a flat synthesis shares their XORs and OR trees, and one
// stuck gate would blind both. A lane kept as its own hierarchy is its own
// gates: flatten leaves this module alone, and nothing optimizes across its
// boundary.
(* keep_hierarchy *)
module glint_lockstep_lane
  import glint_lockstep_pkg::*;
#(
    parameter ls_group_e GROUP = LS_GROUP_FAIL_SAFE,
    // The group's bits, as ls_obs_t lays them out, bit 0 first: fail-safe
    // and input credit are one bit each.
    localparam int unsigned SINGLE_BIT_W = 1,
    localparam int unsigned WIDTH = (GROUP == LS_GROUP_CODE_BUS) ? LS_CODE_BUS_W :
        (GROUP == LS_GROUP_OUT_CHANNEL) ? LS_OUT_CHANNEL_W : SINGLE_BIT_W
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [WIDTH-1:0] primary_i,
    input  logic [WIDTH-1:0] shadow_i,
    input  logic             inject_i,
    output logic             flag_o
);

  // The bit the self-test flips: bit 0 of every group, which is compared in
  // every cycle (fail_safe, address[0], in_credit, out valid).
  localparam logic [WIDTH-1:0] INJECT_BIT = WIDTH'(1);
  localparam logic [WIDTH-1:0] NO_BITS = '0;
  // Bits compared in every cycle: all but the code byte, which counts only
  // while both solvers fetch.
  localparam ls_code_bus_t CODE_BUS_EVERY_CYCLE = '{code: '0, psen_n: 1'b1, address: '1};
  localparam logic [WIDTH-1:0] EVERY_CYCLE =
      (GROUP == LS_GROUP_CODE_BUS) ? WIDTH'(CODE_BUS_EVERY_CYCLE) : ~NO_BITS;

  logic [WIDTH-1:0] shadow_copy;
  logic [WIDTH-1:0] diff;
  // The lane's own result. A bench that forces the flag net outside the
  // lane blinds the lane for the control unit, not for the checks below.
  logic             flag;

  assign shadow_copy = shadow_i ^ (inject_i ? INJECT_BIT : NO_BITS);
  assign diff        = primary_i ^ shadow_copy;

  if (GROUP == LS_GROUP_CODE_BUS) begin : g_code_bus

    // psen_n sits just above the address in ls_code_bus_t.
    localparam int unsigned PSEN_N_BIT = LS_ADDR_W;

    ls_code_bus_t diff_bus;
    logic         fetch;

    assign diff_bus = diff;

    // The store drives no defined byte while psen_n is high, so the code
    // byte counts only while both solvers fetch; if only one fetches, psen_n
    // itself already differs. Each lane decodes this for itself.
    assign fetch    = !primary_i[PSEN_N_BIT] && !shadow_copy[PSEN_N_BIT];
    assign flag     = (|{diff_bus.psen_n, diff_bus.address}) || (fetch && (|diff_bus.code));

  end else begin : g_every_cycle

    assign flag = |diff;

  end

  assign flag_o = flag;

  // With equal operands a lane flags exactly its own injection: what the
  // self-test relies on.
  `GLINT_ASSERT(a_equal_operands, (primary_i == shadow_i) |-> (flag == inject_i))
  // The injection never hides a difference on another bit compared in the
  // same cycle.
  `GLINT_ASSERT(a_other_bit_flags,
                (((primary_i ^ shadow_i) & EVERY_CYCLE & ~INJECT_BIT) != NO_BITS) |-> flag)

endmodule
