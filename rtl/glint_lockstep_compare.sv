// glint_lockstep_compare: delays the primary's observation bundle by
// DELAY_CYCLES and compares it with the shadow's in two lanes per compare
// group; each lane takes the self-test's injection on its own copy.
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
    input  ls_group_vec_t inject_a_i,
    input  ls_group_vec_t inject_b_i,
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

  // Each lane XORs the delayed primary with its own copy of the shadow. A
  // copy differs from shadow_i only in the bit 0 of a group under self-test,
  // and that injection input is what keeps the two lanes distinct logic.
  ls_obs_t shadow_lane_a;
  ls_obs_t shadow_lane_b;
  ls_obs_t diff_lane_a;
  ls_obs_t diff_lane_b;
  logic    fetch_lane_a;
  logic    fetch_lane_b;

  // The lane flags: the bench's force points, and the only path from a
  // lane's reduction to the control unit.
  logic    flag_fail_safe_a;
  logic    flag_fail_safe_b;
  logic    flag_code_bus_a;
  logic    flag_code_bus_b;
  logic    flag_in_credit_a;
  logic    flag_in_credit_b;
  logic    flag_out_channel_a;
  logic    flag_out_channel_b;

  assign shadow_lane_a = shadow_i ^ ls_inject_mask(inject_a_i);
  assign shadow_lane_b = shadow_i ^ ls_inject_mask(inject_b_i);
  assign diff_lane_a = primary_delayed_o ^ shadow_lane_a;
  assign diff_lane_b = primary_delayed_o ^ shadow_lane_b;

  // The store drives no defined byte while psen_n is high, so the code byte
  // counts only while both solvers fetch; if only one fetches, psen_n itself
  // already differs.
  assign fetch_lane_a = !primary_delayed_o.code_bus.psen_n && !shadow_lane_a.code_bus.psen_n;
  assign fetch_lane_b = !primary_delayed_o.code_bus.psen_n && !shadow_lane_b.code_bus.psen_n;

  assign flag_fail_safe_a = diff_lane_a.fail_safe;
  assign flag_fail_safe_b = diff_lane_b.fail_safe;
  assign flag_code_bus_a = (|{diff_lane_a.code_bus.psen_n, diff_lane_a.code_bus.address}) ||
      (fetch_lane_a && (|diff_lane_a.code_bus.code));
  assign flag_code_bus_b = (|{diff_lane_b.code_bus.psen_n, diff_lane_b.code_bus.address}) ||
      (fetch_lane_b && (|diff_lane_b.code_bus.code));
  assign flag_in_credit_a = diff_lane_a.in_credit;
  assign flag_in_credit_b = diff_lane_b.in_credit;
  assign flag_out_channel_a = |diff_lane_a.out_channel;
  assign flag_out_channel_b = |diff_lane_b.out_channel;

  assign flag_a_o[LS_GROUP_FAIL_SAFE] = flag_fail_safe_a;
  assign flag_a_o[LS_GROUP_CODE_BUS] = flag_code_bus_a;
  assign flag_a_o[LS_GROUP_IN_CREDIT] = flag_in_credit_a;
  assign flag_a_o[LS_GROUP_OUT_CHANNEL] = flag_out_channel_a;
  assign flag_b_o[LS_GROUP_FAIL_SAFE] = flag_fail_safe_b;
  assign flag_b_o[LS_GROUP_CODE_BUS] = flag_code_bus_b;
  assign flag_b_o[LS_GROUP_IN_CREDIT] = flag_in_credit_b;
  assign flag_b_o[LS_GROUP_OUT_CHANNEL] = flag_out_channel_b;

  // The self-test injects into one lane of one group at a time, so every
  // group always keeps a lane on real data.
  `GLINT_ASSERT(a_one_injection, $onehot0({inject_a_i, inject_b_i}))
  // Twin lanes see the same operands outside an injection: a difference
  // between them is a broken lane.
  `GLINT_ASSERT(a_lanes_agree, ((flag_a_o ^ flag_b_o) & ~(inject_a_i | inject_b_i)) == '0)

endmodule
