// glint_vital_fault_ctrl: fault control of glint_vital_driver. Every sticky
// flag, the global stop of all drives and the master enable, the expiry stop
// of the drives, and the run enable of each output.
`include "glint_assert.svh"

module glint_vital_fault_ctrl
  import glint_vital_pkg::*;
#(
    parameter int unsigned NUM_OUTPUTS = 8
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   healthy_i,
    input  logic                   protocol_violation_i,
    input  logic                   flit_taken_i,
    input  logic                   expired_i,
    input  logic [NUM_OUTPUTS-1:0] cmd_i,
    input  logic [NUM_OUTPUTS-1:0] open_detect_i,
    input  logic [NUM_OUTPUTS-1:0] stuck_on_detect_i,
    input  logic                   master_open_detect_i,
    input  logic                   master_stuck_on_detect_i,
    output logic                   stop_all_o,
    output logic                   expiry_stop_o,
    output logic [NUM_OUTPUTS-1:0] run_o,
    output logic                   stale_o,
    output logic                   protocol_fault_o,
    output logic                   health_lost_o,
    output logic [NUM_OUTPUTS-1:0] open_fault_o,
    output logic [NUM_OUTPUTS-1:0] stuck_on_fault_o,
    output logic                   master_open_fault_o,
    output logic                   master_stuck_on_fault_o
);

  `GLINT_STATIC_RANGE(g_num_outputs_range, NUM_OUTPUTS, NUM_OUTPUTS_MIN, NUM_OUTPUTS_MAX)

  typedef logic [NUM_OUTPUTS-1:0] outputs_t;

  localparam outputs_t NONE = '0;

  logic     stale_d;
  logic     stale_q;
  logic     protocol_fault_d;
  logic     protocol_fault_q;
  logic     health_lost_d;
  logic     health_lost_q;
  outputs_t open_fault_d;
  outputs_t open_fault_q;
  outputs_t stuck_on_fault_d;
  outputs_t stuck_on_fault_q;
  logic     master_open_fault_d;
  logic     master_open_fault_q;
  logic     master_stuck_on_fault_d;
  logic     master_stuck_on_fault_q;
  logic     global_cause_now;
  logic     global_fault_latched;
  logic     stop_all;
  logic     expiry_stop;

  // Causes that no output going low can cure: the sender failed safe, broke
  // the credit protocol, a circuit is energized from elsewhere, or the power
  // cut-off itself does not follow the master enable. Each one stops
  // everything in its own cycle and latches, so the stop never lifts.
  assign global_cause_now = !healthy_i || protocol_violation_i || (stuck_on_detect_i != NONE) ||
      master_open_detect_i || master_stuck_on_detect_i;
  assign global_fault_latched = health_lost_q || protocol_fault_q || (stuck_on_fault_q != NONE) ||
      master_open_fault_q || master_stuck_on_fault_q;
  assign stop_all = global_cause_now || global_fault_latched;

  // A stale command stops the drives in its expiry cycle, as fast as any
  // other stop; a flit taken in that cycle is the fresh command and lifts it.
  // The cleared command register keeps the drives off from the next cycle.
  assign expiry_stop = expired_i && !flit_taken_i;

  // An open circuit is cured by its own drive going low, so it stops only
  // its output, already in the detection cycle.
  assign run_o = cmd_i & ~open_detect_i & ~open_fault_q & ~{NUM_OUTPUTS{stop_all || expiry_stop}};

  // Each flag is its own: same-cycle causes all latch, with no priority.
  always_comb begin
    stale_d                 = stale_q || expired_i;
    protocol_fault_d        = protocol_fault_q || protocol_violation_i;
    health_lost_d           = health_lost_q || !healthy_i;
    open_fault_d            = open_fault_q | open_detect_i;
    stuck_on_fault_d        = stuck_on_fault_q | stuck_on_detect_i;
    master_open_fault_d     = master_open_fault_q || master_open_detect_i;
    master_stuck_on_fault_d = master_stuck_on_fault_q || master_stuck_on_detect_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stale_q                 <= 1'b0;
      protocol_fault_q        <= 1'b0;
      health_lost_q           <= 1'b0;
      open_fault_q            <= NONE;
      stuck_on_fault_q        <= NONE;
      master_open_fault_q     <= 1'b0;
      master_stuck_on_fault_q <= 1'b0;
    end else begin
      stale_q                 <= stale_d;
      protocol_fault_q        <= protocol_fault_d;
      health_lost_q           <= health_lost_d;
      open_fault_q            <= open_fault_d;
      stuck_on_fault_q        <= stuck_on_fault_d;
      master_open_fault_q     <= master_open_fault_d;
      master_stuck_on_fault_q <= master_stuck_on_fault_d;
    end
  end

  assign stop_all_o              = stop_all;
  assign expiry_stop_o           = expiry_stop;
  assign stale_o                 = stale_q;
  assign protocol_fault_o        = protocol_fault_q;
  assign health_lost_o           = health_lost_q;
  assign open_fault_o            = open_fault_q;
  assign stuck_on_fault_o        = stuck_on_fault_q;
  assign master_open_fault_o     = master_open_fault_q;
  assign master_stuck_on_fault_o = master_stuck_on_fault_q;

`ifndef SYNTHESIS
  logic any_flag;
  assign any_flag = stale_q || protocol_fault_q || health_lost_q || (open_fault_q != NONE) ||
      (stuck_on_fault_q != NONE) || master_open_fault_q || master_stuck_on_fault_q;
`endif

  // Sticky until reset: once set, a flag stays set; each cause latches its
  // flag at the end of its cycle.
  `GLINT_ASSERT(a_stale_sticky, stale_o |=> stale_o)
  `GLINT_ASSERT(a_protocol_fault_sticky, protocol_fault_o |=> protocol_fault_o)
  `GLINT_ASSERT(a_health_lost_sticky, health_lost_o |=> health_lost_o)
  `GLINT_ASSERT(a_master_open_fault_sticky, master_open_fault_o |=> master_open_fault_o)
  `GLINT_ASSERT(a_master_stuck_on_fault_sticky, master_stuck_on_fault_o |=> master_stuck_on_fault_o)
  `GLINT_ASSERT(a_health_loss_latches, !healthy_i |=> health_lost_o)
  `GLINT_ASSERT(a_violation_latches, protocol_violation_i |=> protocol_fault_o)
  `GLINT_ASSERT(a_expiry_latches, expired_i |=> stale_o)
  `GLINT_ASSERT(a_master_open_latches, master_open_detect_i |=> master_open_fault_o)
  `GLINT_ASSERT(a_master_stuck_on_latches, master_stuck_on_detect_i |=> master_stuck_on_fault_o)
  for (genvar output_index = 0; output_index < NUM_OUTPUTS; output_index++) begin : g_flag_check
    `GLINT_ASSERT(a_open_fault_sticky, open_fault_o[output_index] |=> open_fault_o[output_index])
    `GLINT_ASSERT(a_open_latches, open_detect_i[output_index] |=> open_fault_o[output_index])
    `GLINT_ASSERT(a_stuck_on_fault_sticky,
                  stuck_on_fault_o[output_index] |=> stuck_on_fault_o[output_index])
    `GLINT_ASSERT(a_stuck_on_latches,
                  stuck_on_detect_i[output_index] |=> stuck_on_fault_o[output_index])
  end
  `GLINT_ASSERT(a_latched_global_stops, global_fault_latched |-> stop_all_o)
  `GLINT_ASSERT(a_stop_all_sticky, stop_all_o |=> stop_all_o)
  `GLINT_ASSERT(a_run_needs_cmd, (run_o & ~cmd_i) == NONE)
  `GLINT_ASSERT(a_no_run_with_open_fault, (run_o & open_fault_o) == NONE)
  `GLINT_ASSERT(a_no_run_with_open_detect, (run_o & open_detect_i) == NONE)
  `GLINT_ASSERT(a_no_run_on_stop, stop_all_o |-> (run_o == NONE))
  `GLINT_ASSERT(a_no_run_on_expiry, expiry_stop_o |-> (run_o == NONE))
  `GLINT_ASSERT(a_known_causes, !$isunknown({healthy_i, protocol_violation_i, flit_taken_i,
                                             expired_i}))
  `GLINT_ASSERT(a_known_detects, !$isunknown({open_detect_i, stuck_on_detect_i,
                                              master_open_detect_i, master_stuck_on_detect_i}))
  `GLINT_ASSERT_RESET(a_reset_values, !any_flag)

endmodule
