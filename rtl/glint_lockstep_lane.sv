// glint_lockstep_lane: one compare lane of one compare group. It flips the
// self-test's injected bit, if any, in its own copy of the shadow's bits,
// XORs each bit of that copy with the group's primary bit and ORs the
// compared results into its flag.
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
    input  logic [WIDTH-1:0] inject_i,
    output logic             flag_o
);

  localparam logic [WIDTH-1:0] NO_BITS = '0;

  // The compare XORs' shadow-side inputs and their outputs, one per bit: the
  // specification's observation nets, and where a bench makes a bit blind.
  logic [WIDTH-1:0] shadow_copy;
  logic [WIDTH-1:0] diff;
  // The lane's own result. A bench that forces the flag net outside the
  // lane blinds the lane for the control unit, not for the checks below.
  logic             flag;

  // At most one bit is injected, so the copy differs from the shadow's bits
  // in that bit alone and every other bit keeps comparing real data.
  assign shadow_copy = shadow_i ^ inject_i;
  assign diff        = primary_i ^ shadow_copy;

  if (GROUP == LS_GROUP_CODE_BUS) begin : g_code_bus

    // psen_n sits just above the address in ls_code_bus_t.
    localparam int unsigned PSEN_N_BIT = LS_ADDR_W;

    ls_code_bus_t diff_bus;
    // The lane's fetch qualifier: the code byte counts only while both
    // solvers fetch, since the store drives no defined byte while psen_n is
    // high; if only one fetches, psen_n itself already differs. Each lane
    // decodes this for itself, and a walking step proves it opens.
    logic         fetch;

    assign diff_bus = diff;
    assign fetch    = !primary_i[PSEN_N_BIT] && !shadow_copy[PSEN_N_BIT];
    assign flag     = (|{diff_bus.psen_n, diff_bus.address}) || (fetch && (|diff_bus.code));

`ifndef SYNTHESIS
    // Checker only: the bits compared in this cycle, from the operands
    // themselves rather than the lane's own qualifier.
    localparam ls_code_bus_t EVERY_CYCLE = '{code: '0, psen_n: 1'b1, address: '1};
    localparam ls_code_bus_t CODE_BYTE = '{code: '1, psen_n: 1'b0, address: '0};

    logic [WIDTH-1:0] compared;

    assign compared = EVERY_CYCLE | ((!primary_i[PSEN_N_BIT] && !shadow_i[PSEN_N_BIT]) ?
        CODE_BYTE : NO_BITS);
`endif

    `GLINT_ASSERT(
        a_difference_flags,
        ((inject_i == NO_BITS) && (((primary_i ^ shadow_i) & compared) != NO_BITS)) |-> flag)

  end else begin : g_every_cycle

    assign flag = |diff;

    `GLINT_ASSERT(a_difference_flags, ((inject_i == NO_BITS) && (primary_i != shadow_i)) |-> flag)

  end

  assign flag_o = flag;

  // The checks read the operands and the lane's result, so that a bench's
  // stuck-at-0 on an XOR output or the qualifier fires neither while the
  // group has no real difference: the fault stays latent for the self-test.
  `GLINT_ASSERT(a_inject_one_hot, $onehot0(inject_i))
  `GLINT_ASSERT(a_no_false_flag, ((primary_i == shadow_i) && (inject_i == NO_BITS)) |-> !flag)

endmodule
