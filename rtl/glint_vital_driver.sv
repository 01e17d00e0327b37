// glint_vital_driver: pulsed vital-output driver, top level. Instances and
// wiring of the command receiver, freshness timer, slot frame, toggle
// generators, readback synchronizer and checkers and fault control; parameter
// checks.
`include "glint_assert.svh"

module glint_vital_driver
  import glint_vital_pkg::*;
#(
    parameter int unsigned NUM_OUTPUTS        = 8,
    parameter int unsigned HALF_PERIOD_CYCLES = 250,
    parameter int unsigned READBACK_CYCLES    = 8,
    parameter int unsigned REFRESH_CYCLES     = 8192,
    parameter int unsigned SENDER_CREDITS     = 4
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        cmd_valid_i,
    input  cmd_byte_t                   cmd_data_i,
    output logic                        cmd_credit_o,
    input  logic                        healthy_i,
    input  logic      [NUM_OUTPUTS-1:0] readback_i,
    input  logic                        master_readback_i,
    output logic      [NUM_OUTPUTS-1:0] drive_o,
    output logic                        master_enable_o,
    output logic                        stale_o,
    output logic      [NUM_OUTPUTS-1:0] open_fault_o,
    output logic      [NUM_OUTPUTS-1:0] stuck_on_fault_o,
    output logic                        master_open_fault_o,
    output logic                        master_stuck_on_fault_o,
    output logic                        protocol_fault_o,
    output logic                        health_lost_o
);

  // The half period must hold a slot of READBACK_CYCLES + 1 clocks for each
  // output and the master enable, so that every readback window closes
  // before another source's edge and a readback that follows the wrong drive
  // disagrees with its own.
  localparam int unsigned HALF_PERIOD_CYCLES_LOW = vital_frame_min(NUM_OUTPUTS, READBACK_CYCLES);

  `GLINT_STATIC_RANGE(g_num_outputs_range, NUM_OUTPUTS, NUM_OUTPUTS_MIN, NUM_OUTPUTS_MAX)
  `GLINT_STATIC_RANGE(g_readback_cycles_range, READBACK_CYCLES, READBACK_CYCLES_MIN,
                      READBACK_CYCLES_MAX)
  `GLINT_STATIC_RANGE(g_half_period_cycles_range, HALF_PERIOD_CYCLES, HALF_PERIOD_CYCLES_LOW,
                      HALF_PERIOD_CYCLES_MAX)
  `GLINT_STATIC_RANGE(g_refresh_cycles_range, REFRESH_CYCLES, REFRESH_CYCLES_MIN,
                      REFRESH_CYCLES_MAX)
  `GLINT_STATIC_RANGE(g_sender_credits_range, SENDER_CREDITS, SENDER_CREDITS_MIN,
                      SENDER_CREDITS_MAX)

  localparam int unsigned CREDIT_W = vital_count_width(SENDER_CREDITS);
  localparam int unsigned FRESH_W = vital_count_width(REFRESH_CYCLES);
  localparam int unsigned FRAME_W = vital_index_width(HALF_PERIOD_CYCLES);
  localparam int unsigned SETTLE_W = vital_count_width(READBACK_CYCLES);

  typedef logic [NUM_OUTPUTS-1:0] outputs_t;
  // The synchronizer's bits: the outputs' readbacks, then the master enable's.
  typedef logic [NUM_OUTPUTS:0] readbacks_t;

  localparam outputs_t NONE = '0;

  // Observation nets named by the specification; the benches read them by
  // hierarchical reference or bind.
  outputs_t                                   cmd;
  logic       [   CREDIT_W-1:0]               sender_credits;
  logic                                       flit_taken;
  logic                                       protocol_violation;
  logic       [    FRESH_W-1:0]               fresh_count;
  logic                                       expired;
  logic                                       expiry_stop;
  logic       [    FRAME_W-1:0]               frame_count;
  outputs_t                                   slot;
  logic                                       master_slot;
  outputs_t                                   readback_sync;
  logic                                       master_readback_sync;
  logic       [NUM_OUTPUTS-1:0][SETTLE_W-1:0] settle_count;
  logic       [   SETTLE_W-1:0]               master_settle_count;
  outputs_t                                   open_detect;
  outputs_t                                   stuck_on_detect;
  logic                                       master_open_detect;
  logic                                       master_stuck_on_detect;
  outputs_t                                   run;
  // The master enable runs until the first global stop, from reset release.
  logic                                       master_run;
  logic                                       stop_all;

  readbacks_t                                 readbacks;
  readbacks_t                                 readbacks_sync;

  glint_vital_cmd_rx #(
      .NUM_OUTPUTS   (NUM_OUTPUTS),
      .SENDER_CREDITS(SENDER_CREDITS)
  ) u_cmd_rx (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .cmd_valid_i         (cmd_valid_i),
      .cmd_data_i          (cmd_data_i),
      .cmd_credit_o        (cmd_credit_o),
      .expired_i           (expired),
      .cmd_o               (cmd),
      .flit_taken_o        (flit_taken),
      .protocol_violation_o(protocol_violation),
      .sender_credits_o    (sender_credits)
  );

  glint_vital_fresh_timer #(
      .REFRESH_CYCLES(REFRESH_CYCLES)
  ) u_fresh_timer (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .flit_taken_i (flit_taken),
      .expired_o    (expired),
      .fresh_count_o(fresh_count)
  );

  glint_vital_frame #(
      .NUM_OUTPUTS       (NUM_OUTPUTS),
      .HALF_PERIOD_CYCLES(HALF_PERIOD_CYCLES)
  ) u_frame (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .frame_count_o(frame_count),
      .slot_o       (slot),
      .master_slot_o(master_slot)
  );

  // healthy_i and the channel come from the sender's flops on clk_i and are
  // not synchronized: two more stages would break the one-clock stop. The
  // master enable's readback is one more bit of the same synchronizer.
  assign readbacks = {master_readback_i, readback_i};

  glint_sync #(
      .WIDTH (NUM_OUTPUTS + 1),
      .STAGES(SYNC_STAGES)
  ) u_readback_sync (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .async_i(readbacks),
      .sync_o (readbacks_sync)
  );

  assign readback_sync        = readbacks_sync[NUM_OUTPUTS-1:0];
  assign master_readback_sync = readbacks_sync[NUM_OUTPUTS];

  for (genvar output_index = 0; output_index < NUM_OUTPUTS; output_index++) begin : g_output
    readback_verdict_e verdict;

    glint_vital_toggle u_toggle (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .run_i  (run[output_index]),
        .slot_i (slot[output_index]),
        .drive_o(drive_o[output_index])
    );

    glint_vital_readback_check #(
        .READBACK_CYCLES(READBACK_CYCLES)
    ) u_readback_check (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .drive_i       (drive_o[output_index]),
        .readback_i    (readback_sync[output_index]),
        .settle_count_o(settle_count[output_index]),
        .verdict_o     (verdict)
    );

    assign open_detect[output_index]     = (verdict == RB_OPEN);
    assign stuck_on_detect[output_index] = (verdict == RB_STUCK_ON);
  end

  glint_vital_fault_ctrl #(
      .NUM_OUTPUTS(NUM_OUTPUTS)
  ) u_fault_ctrl (
      .clk_i                   (clk_i),
      .rst_ni                  (rst_ni),
      .healthy_i               (healthy_i),
      .protocol_violation_i    (protocol_violation),
      .flit_taken_i            (flit_taken),
      .expired_i               (expired),
      .cmd_i                   (cmd),
      .open_detect_i           (open_detect),
      .stuck_on_detect_i       (stuck_on_detect),
      .master_open_detect_i    (master_open_detect),
      .master_stuck_on_detect_i(master_stuck_on_detect),
      .stop_all_o              (stop_all),
      .expiry_stop_o           (expiry_stop),
      .run_o                   (run),
      .stale_o                 (stale_o),
      .protocol_fault_o        (protocol_fault_o),
      .health_lost_o           (health_lost_o),
      .open_fault_o            (open_fault_o),
      .stuck_on_fault_o        (stuck_on_fault_o),
      .master_open_fault_o     (master_open_fault_o),
      .master_stuck_on_fault_o (master_stuck_on_fault_o)
  );

  assign master_run = !stop_all;

  glint_vital_toggle u_master_toggle (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .run_i  (master_run),
      .slot_i (master_slot),
      .drive_o(master_enable_o)
  );

  // The power cut-off is checked like an output: its readback must follow
  // every edge of the master enable within the same window.
  readback_verdict_e master_verdict;

  glint_vital_readback_check #(
      .READBACK_CYCLES(READBACK_CYCLES)
  ) u_master_readback_check (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .drive_i       (master_enable_o),
      .readback_i    (master_readback_sync),
      .settle_count_o(master_settle_count),
      .verdict_o     (master_verdict)
  );

  assign master_open_detect     = (master_verdict == RB_OPEN);
  assign master_stuck_on_detect = (master_verdict == RB_STUCK_ON);

`ifndef SYNTHESIS
  logic global_fault;
  logic any_output_on;
  logic any_flag;
  assign global_fault  = health_lost_o || protocol_fault_o || (stuck_on_fault_o != NONE) ||
      master_open_fault_o || master_stuck_on_fault_o;
  assign any_output_on = (drive_o != NONE) || master_enable_o || cmd_credit_o;
  assign any_flag = global_fault || stale_o || (open_fault_o != NONE);
`endif

  // Top-level invariants of the specification.
  `GLINT_ASSERT(a_no_toggle_unhealthy, !healthy_i |=> (drive_o == NONE && !master_enable_o))
  `GLINT_ASSERT(a_global_fault_holds_off, global_fault |-> (drive_o == NONE && !master_enable_o))
  `GLINT_ASSERT(a_global_fault_sticky, global_fault |=> global_fault)
  `GLINT_ASSERT(a_stop_gives_off, stop_all |=> (drive_o == NONE && !master_enable_o))
  `GLINT_ASSERT(a_open_fault_drive_low, (drive_o & open_fault_o) == NONE)
  `GLINT_ASSERT(a_expiry_stop_gives_off, expiry_stop |=> (drive_o == NONE))
  // The stagger: every edge of a running drive, and every rise, is on its
  // own slot; the half-period check above keeps the slots at least
  // READBACK_CYCLES + 1 clocks apart.
  for (genvar output_index = 0; output_index < NUM_OUTPUTS; output_index++) begin : g_edge_check
    `GLINT_ASSERT(a_rise_on_slot, $rose(drive_o[output_index]) |-> $past(slot[output_index]))
    `GLINT_ASSERT(
        a_running_edge_on_slot,
        ($changed(drive_o[output_index]) && $past(run[output_index])) |-> $past(slot[output_index]))
  end
  `GLINT_ASSERT(a_master_rise_on_slot, $rose(master_enable_o) |-> $past(master_slot))
  `GLINT_ASSERT(a_no_credit_without_flit, cmd_credit_o |-> $past(flit_taken))
  `GLINT_ASSERT(a_known_inputs, !$isunknown({cmd_valid_i, healthy_i}))
  `GLINT_ASSERT_RESET(a_reset_values, !any_output_on && !any_flag)

endmodule
