// glint_lockstep_compare: delays the primary's observation bundle by
// DELAY_CYCLES and compares it with the shadow's in two lane instances per
// compare group; each lane takes the self-test's injected bit on its own copy.
`include "glint_assert.svh"

module glint_lockstep_compare
  import glint_lockstep_pkg::*;
#(
    parameter int unsigned DELAY_CYCLES = LS_DELAY_CYCLES_DEFAULT
) (
    input  logic          clk_i,
    input  logic          rst_ni,
    input  ls_obs_t       primary_i,
    input  ls_obs_t       shadow_i,
    input  ls_obs_t       inject_mask_a_i,
    input  ls_obs_t       inject_mask_b_i,
    output ls_obs_t       primary_delayed_o,
    output ls_group_vec_t flag_a_o,
    output ls_group_vec_t flag_b_o
);

  `GLINT_STATIC_RANGE(g_delay_cycles_range, DELAY_CYCLES, LS_DELAY_CYCLES_MIN, LS_DELAY_CYCLES_MAX)

  // The stages reset to the solver's own reset outputs, so the comparison
  // is exact from cycle 0 and has no blind window while the line fills.
  glint_lockstep_delay #(
      .WIDTH       (LS_OBS_W),
      .DELAY_CYCLES(DELAY_CYCLES),
      .RESET_VALUE (LS_OBS_RESET)
  ) u_primary_delay (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(primary_i),
      .data_o(primary_delayed_o)
  );

  // The lane flags: the bench's force points, and the only path from a
  // lane's reduction to the control unit.
  logic flag_fail_safe_a;
  logic flag_fail_safe_b;
  logic flag_code_bus_a;
  logic flag_code_bus_b;
  logic flag_in_credit_a;
  logic flag_in_credit_b;
  logic flag_out_channel_a;
  logic flag_out_channel_b;

  // Two lanes per group, each a glint_lockstep_lane instance that synthesis
  // keeps as its own hierarchy, so the twins share no gate. Each XORs the
  // delayed primary's bits of its group with its own copy of the shadow's,
  // and that copy takes the lane's injected bit.
  glint_lockstep_lane #(
      .GROUP(LS_GROUP_FAIL_SAFE)
  ) u_lane_fail_safe_a (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .primary_i(primary_delayed_o.fail_safe),
      .shadow_i (shadow_i.fail_safe),
      .inject_i (inject_mask_a_i.fail_safe),
      .flag_o   (flag_fail_safe_a)
  );

  glint_lockstep_lane #(
      .GROUP(LS_GROUP_FAIL_SAFE)
  ) u_lane_fail_safe_b (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .primary_i(primary_delayed_o.fail_safe),
      .shadow_i (shadow_i.fail_safe),
      .inject_i (inject_mask_b_i.fail_safe),
      .flag_o   (flag_fail_safe_b)
  );

  glint_lockstep_lane #(
      .GROUP(LS_GROUP_CODE_BUS)
  ) u_lane_code_bus_a (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .primary_i(primary_delayed_o.code_bus),
      .shadow_i (shadow_i.code_bus),
      .inject_i (inject_mask_a_i.code_bus),
      .flag_o   (flag_code_bus_a)
  );

  glint_lockstep_lane #(
      .GROUP(LS_GROUP_CODE_BUS)
  ) u_lane_code_bus_b (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .primary_i(primary_delayed_o.code_bus),
      .shadow_i (shadow_i.code_bus),
      .inject_i (inject_mask_b_i.code_bus),
      .flag_o   (flag_code_bus_b)
  );

  glint_lockstep_lane #(
      .GROUP(LS_GROUP_IN_CREDIT)
  ) u_lane_in_credit_a (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .primary_i(primary_delayed_o.in_credit),
      .shadow_i (shadow_i.in_credit),
      .inject_i (inject_mask_a_i.in_credit),
      .flag_o   (flag_in_credit_a)
  );

  glint_lockstep_lane #(
      .GROUP(LS_GROUP_IN_CREDIT)
  ) u_lane_in_credit_b (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .primary_i(primary_delayed_o.in_credit),
      .shadow_i (shadow_i.in_credit),
      .inject_i (inject_mask_b_i.in_credit),
      .flag_o   (flag_in_credit_b)
  );

  glint_lockstep_lane #(
      .GROUP(LS_GROUP_OUT_CHANNEL)
  ) u_lane_out_channel_a (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .primary_i(primary_delayed_o.out_channel),
      .shadow_i (shadow_i.out_channel),
      .inject_i (inject_mask_a_i.out_channel),
      .flag_o   (flag_out_channel_a)
  );

  glint_lockstep_lane #(
      .GROUP(LS_GROUP_OUT_CHANNEL)
  ) u_lane_out_channel_b (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .primary_i(primary_delayed_o.out_channel),
      .shadow_i (shadow_i.out_channel),
      .inject_i (inject_mask_b_i.out_channel),
      .flag_o   (flag_out_channel_b)
  );

  assign flag_a_o[LS_GROUP_FAIL_SAFE] = flag_fail_safe_a;
  assign flag_a_o[LS_GROUP_CODE_BUS] = flag_code_bus_a;
  assign flag_a_o[LS_GROUP_IN_CREDIT] = flag_in_credit_a;
  assign flag_a_o[LS_GROUP_OUT_CHANNEL] = flag_out_channel_a;
  assign flag_b_o[LS_GROUP_FAIL_SAFE] = flag_fail_safe_b;
  assign flag_b_o[LS_GROUP_CODE_BUS] = flag_code_bus_b;
  assign flag_b_o[LS_GROUP_IN_CREDIT] = flag_in_credit_b;
  assign flag_b_o[LS_GROUP_OUT_CHANNEL] = flag_out_channel_b;

`ifndef SYNTHESIS
  // Checker only: the groups in which each lane takes an injection.
  ls_group_vec_t injected_a;
  ls_group_vec_t injected_b;

  always_comb begin
    injected_a[LS_GROUP_FAIL_SAFE]   = inject_mask_a_i.fail_safe;
    injected_a[LS_GROUP_CODE_BUS]    = |inject_mask_a_i.code_bus;
    injected_a[LS_GROUP_IN_CREDIT]   = inject_mask_a_i.in_credit;
    injected_a[LS_GROUP_OUT_CHANNEL] = |inject_mask_a_i.out_channel;
    injected_b[LS_GROUP_FAIL_SAFE]   = inject_mask_b_i.fail_safe;
    injected_b[LS_GROUP_CODE_BUS]    = |inject_mask_b_i.code_bus;
    injected_b[LS_GROUP_IN_CREDIT]   = inject_mask_b_i.in_credit;
    injected_b[LS_GROUP_OUT_CHANNEL] = |inject_mask_b_i.out_channel;
  end
`endif

  // The self-test injects one bit into one lane at a time, so every group
  // always keeps a lane on real data.
  `GLINT_ASSERT(a_one_injection, $onehot0({inject_mask_a_i, inject_mask_b_i}))
  // Twin lanes see the same operands outside an injection: a difference
  // between them is a broken lane.
  `GLINT_ASSERT(a_lanes_agree, ((flag_a_o ^ flag_b_o) & ~(injected_a | injected_b)) == '0)

endmodule
