// glint_lockstep: two-channel lockstep comparator for a primary and a shadow
// glint_solver, the shadow DELAY_CYCLES behind. Instances, bundle assembly,
// the feed-throughs, the parameter check and the block's invariants.
`include "glint_assert.svh"

module glint_lockstep
  import glint_lockstep_pkg::*;
#(
    parameter int unsigned DELAY_CYCLES = LS_DELAY_CYCLES_DEFAULT
) (
    input  logic      clk_i,
    input  logic      rst_ni,
    // System side: the solver's channel interface and fail-safe.
    input  logic      in_valid_i,
    input  ls_data_t  in_data_i,
    output logic      in_credit_o,
    output logic      out_valid_o,
    output ls_data_t  out_data_o,
    input  logic      out_credit_i,
    output logic      fail_safe_o,
    output ls_cause_e cause_o,
    input  logic      selftest_req_i,
    output logic      selftest_done_o,
    output logic      selftest_pass_o,
    output ls_bit_t   selftest_bit_o,
    // Primary port group.
    output logic      primary_rst_no,
    output logic      primary_in_valid_o,
    output ls_data_t  primary_in_data_o,
    output logic      primary_out_credit_o,
    input  logic      primary_in_credit_i,
    input  logic      primary_out_valid_i,
    input  ls_data_t  primary_out_data_i,
    input  logic      primary_fail_safe_i,
    input  ls_addr_t  primary_address_i,
    input  logic      primary_psen_n_i,
    input  ls_data_t  primary_code_i,
    // Shadow port group.
    output logic      shadow_rst_no,
    output logic      shadow_in_valid_o,
    output ls_data_t  shadow_in_data_o,
    output logic      shadow_out_credit_o,
    input  logic      shadow_in_credit_i,
    input  logic      shadow_out_valid_i,
    input  ls_data_t  shadow_out_data_i,
    input  logic      shadow_fail_safe_i,
    input  ls_addr_t  shadow_address_i,
    input  logic      shadow_psen_n_i,
    input  ls_data_t  shadow_code_i
);

  `GLINT_STATIC_RANGE(g_delay_cycles_range, DELAY_CYCLES, LS_DELAY_CYCLES_MIN, LS_DELAY_CYCLES_MAX)

  // Observation nets named by the specification; the benches read them by
  // hierarchical reference or bind.
  ls_obs_t       primary_obs;
  ls_obs_t       shadow_obs;
  ls_obs_t       primary_delayed;
  ls_group_vec_t inject_a;
  ls_group_vec_t inject_b;
  ls_obs_t       inject_mask_a;
  ls_obs_t       inject_mask_b;
  ls_group_vec_t flag_a;
  ls_group_vec_t flag_b;
  logic          trip;
  logic          selftest_check;
  logic          fetch_timeout;
  ls_bit_t       step_bit;

  ls_in_stream_t system_stream;
  ls_in_stream_t shadow_stream;

  // The primary is released with the comparator, so its cycle 0 is the
  // comparator's; the system's inputs reach it undelayed.
  assign primary_rst_no           = rst_ni;
  assign primary_in_valid_o       = in_valid_i;
  assign primary_in_data_o        = in_data_i;
  assign primary_out_credit_o     = out_credit_i;

  assign system_stream.in_valid   = in_valid_i;
  assign system_stream.in_data    = in_data_i;
  assign system_stream.out_credit = out_credit_i;

  glint_lockstep_in_delay #(
      .DELAY_CYCLES(DELAY_CYCLES)
  ) u_in_delay (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .stream_i       (system_stream),
      .shadow_stream_o(shadow_stream),
      .shadow_rst_no  (shadow_rst_no)
  );

  assign shadow_in_valid_o             = shadow_stream.in_valid;
  assign shadow_in_data_o              = shadow_stream.in_data;
  assign shadow_out_credit_o           = shadow_stream.out_credit;

  // What the comparator sees of each solver in one cycle.
  assign primary_obs.code_bus.code     = primary_code_i;
  assign primary_obs.code_bus.psen_n   = primary_psen_n_i;
  assign primary_obs.code_bus.address  = primary_address_i;
  assign primary_obs.in_credit         = primary_in_credit_i;
  assign primary_obs.out_channel.data  = primary_out_data_i;
  assign primary_obs.out_channel.valid = primary_out_valid_i;
  assign primary_obs.fail_safe         = primary_fail_safe_i;

  assign shadow_obs.code_bus.code      = shadow_code_i;
  assign shadow_obs.code_bus.psen_n    = shadow_psen_n_i;
  assign shadow_obs.code_bus.address   = shadow_address_i;
  assign shadow_obs.in_credit          = shadow_in_credit_i;
  assign shadow_obs.out_channel.data   = shadow_out_data_i;
  assign shadow_obs.out_channel.valid  = shadow_out_valid_i;
  assign shadow_obs.fail_safe          = shadow_fail_safe_i;

  glint_lockstep_compare #(
      .DELAY_CYCLES(DELAY_CYCLES)
  ) u_compare (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .primary_i        (primary_obs),
      .shadow_i         (shadow_obs),
      .inject_mask_a_i  (inject_mask_a),
      .inject_mask_b_i  (inject_mask_b),
      .primary_delayed_o(primary_delayed),
      .flag_a_o         (flag_a),
      .flag_b_o         (flag_b)
  );

  // The released flit is taken from the same delayed primary bits that were
  // compared; the primary's own fail-safe and credit enter undelayed.
  glint_lockstep_control u_control (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .flag_a_i           (flag_a),
      .flag_b_i           (flag_b),
      .inject_a_i         (inject_a),
      .inject_b_i         (inject_b),
      .check_i            (selftest_check),
      .fetch_timeout_i    (fetch_timeout),
      .step_bit_i         (step_bit),
      .primary_fail_safe_i(primary_fail_safe_i),
      .primary_in_credit_i(primary_in_credit_i),
      .release_i          (primary_delayed.out_channel),
      .trip_o             (trip),
      .fail_safe_o        (fail_safe_o),
      .cause_o            (cause_o),
      .selftest_bit_o     (selftest_bit_o),
      .out_valid_o        (out_valid_o),
      .out_data_o         (out_data_o),
      .in_credit_o        (in_credit_o)
  );

  // The sequencer's own "both fetch" decode reads the same psen_n bits the
  // code-bus lanes compare: the delayed primary's and the shadow's.
  glint_lockstep_selftest u_selftest (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .req_i           (selftest_req_i),
      .trip_i          (trip),
      .fail_safe_i     (fail_safe_o),
      .primary_psen_n_i(primary_delayed.code_bus.psen_n),
      .shadow_psen_n_i (shadow_obs.code_bus.psen_n),
      .inject_a_o      (inject_a),
      .inject_b_o      (inject_b),
      .inject_mask_a_o (inject_mask_a),
      .inject_mask_b_o (inject_mask_b),
      .check_o         (selftest_check),
      .fetch_timeout_o (fetch_timeout),
      .step_bit_o      (step_bit),
      .done_o          (selftest_done_o),
      .pass_o          (selftest_pass_o)
  );

  // Block invariants: no flit leaves unless it was compared, matched and the
  // pair was healthy in that cycle, and it carries the compared data.
  `GLINT_ASSERT(a_primary_reset, primary_rst_no == rst_ni)
  `GLINT_ASSERT(a_release_compared, out_valid_o |-> $past
                                    (primary_delayed.out_channel.valid && !trip && !fail_safe_o))
  `GLINT_ASSERT(a_release_data, out_valid_o |-> (out_data_o == $past
                                (primary_delayed.out_channel.data)))
  `GLINT_ASSERT(a_pass_healthy, selftest_pass_o |-> (!fail_safe_o && selftest_bit_o == LS_BIT_NONE))

endmodule
