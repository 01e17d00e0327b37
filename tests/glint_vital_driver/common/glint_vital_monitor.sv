// glint_vital_monitor: compares every port and observation net of
// glint_vital_driver with glint_vital_model in every cycle, the model fed
// with the driver's inputs as sampled at each clock edge. The benches' harness
// instantiates it; the benches read the cycle and event records it keeps.
module glint_vital_monitor
  import glint_bench_pkg::*;
  import glint_vital_model_pkg::*;
  import glint_vital_bench_pkg::NEVER;
#(
    parameter  int unsigned NUM_OUTPUTS        = 8,
    parameter  int unsigned HALF_PERIOD_CYCLES = 250,
    parameter  int unsigned READBACK_CYCLES    = 8,
    parameter  int unsigned REFRESH_CYCLES     = 8192,
    parameter  int unsigned SENDER_CREDITS     = 4,
    // The observation nets' widths, as the specification's unit interfaces
    // give them.
    localparam int unsigned CREDIT_W           = vm_count_width(SENDER_CREDITS),
    localparam int unsigned FRESH_W            = vm_count_width(REFRESH_CYCLES),
    localparam int unsigned FRAME_W            = vm_index_width(HALF_PERIOD_CYCLES),
    localparam int unsigned SETTLE_W           = vm_count_width(READBACK_CYCLES)
) (
    input logic                                 clk_i,
    input logic                                 rst_ni,
    // ports
    input logic                                 cmd_valid_i,
    input logic [VM_CMD_BITS-1:0]               cmd_data_i,
    input logic                                 healthy_i,
    input logic [NUM_OUTPUTS-1:0]               readback_i,
    input logic                                 master_readback_i,
    input logic                                 cmd_credit_i,
    input logic [NUM_OUTPUTS-1:0]               drive_i,
    input logic                                 master_enable_i,
    input logic                                 stale_i,
    input logic [NUM_OUTPUTS-1:0]               open_fault_i,
    input logic [NUM_OUTPUTS-1:0]               stuck_on_fault_i,
    input logic                                 master_open_fault_i,
    input logic                                 master_stuck_on_fault_i,
    input logic                                 protocol_fault_i,
    input logic                                 health_lost_i,
    // observation nets
    input logic [NUM_OUTPUTS-1:0]               cmd_i,
    input logic [   CREDIT_W-1:0]               sender_credits_i,
    input logic                                 flit_taken_i,
    input logic                                 protocol_violation_i,
    input logic [    FRESH_W-1:0]               fresh_count_i,
    input logic                                 expired_i,
    input logic                                 expiry_stop_i,
    input logic [    FRAME_W-1:0]               frame_count_i,
    input logic [NUM_OUTPUTS-1:0]               slot_i,
    input logic                                 master_slot_i,
    input logic [NUM_OUTPUTS-1:0]               readback_sync_i,
    input logic                                 master_readback_sync_i,
    input logic [NUM_OUTPUTS-1:0][SETTLE_W-1:0] settle_count_i,
    input logic [   SETTLE_W-1:0]               master_settle_count_i,
    input logic [NUM_OUTPUTS-1:0]               open_detect_i,
    input logic [NUM_OUTPUTS-1:0]               stuck_on_detect_i,
    input logic                                 master_open_detect_i,
    input logic                                 master_stuck_on_detect_i,
    input logic [NUM_OUTPUTS-1:0]               run_i,
    input logic                                 master_run_i,
    input logic                                 stop_all_i
);
  // Set by the bench before the first clock edge.
  glint_bench_checker checks;
  glint_vital_model model;

  // The cycle now running, counted from the reset release (cycle 0). It
  // moves on at each mid-cycle comparison, so a bench process that runs just
  // after a clock edge reads the number of the cycle that edge started.
  int unsigned cycle;
  // The first asserting edge of rst_ni has been seen: before it the flops
  // hold their random initial state and nothing is compared.
  bit armed;
  // Compared cycles out of reset since time 0.
  int unsigned compared_cycles;
  // rst_ni has fallen since the last comparison: a short reset can lie
  // wholly between two of them, and the driver resets asynchronously.
  bit reset_pending;

  // Records since the latest reset release (NEVER when not yet seen).
  int unsigned last_flit_cycle;
  int unsigned flits_since_reset;
  int unsigned first_open_detect[NUM_OUTPUTS];
  int unsigned first_stuck_on_detect[NUM_OUTPUTS];
  int unsigned first_master_open_detect;
  int unsigned first_master_stuck_on_detect;
  int unsigned first_violation;
  int unsigned first_health_low;
  int unsigned first_stop;
  bit was_expired;
  // Since time 0.
  int unsigned flits_total;
  int unsigned credits_total;
  int unsigned edges_total;
  int unsigned event_count[string];

  function automatic void count_event(input string name);
    if (event_count.exists(name)) event_count[name]++;
    else event_count[name] = 1;
  endfunction

  function automatic int unsigned events_of(input string name);
    return event_count.exists(name) ? event_count[name] : 0;
  endfunction

  function automatic void clear_records();
    last_flit_cycle = NEVER;
    flits_since_reset = 0;
    first_violation = NEVER;
    first_health_low = NEVER;
    first_stop = NEVER;
    first_master_open_detect = NEVER;
    first_master_stuck_on_detect = NEVER;
    was_expired = 1'b0;
    foreach (first_open_detect[n]) begin
      first_open_detect[n] = NEVER;
      first_stuck_on_detect[n] = NEVER;
    end
  endfunction

  initial begin
    model = new(NUM_OUTPUTS, HALF_PERIOD_CYCLES, READBACK_CYCLES, REFRESH_CYCLES, SENDER_CREDITS);
    cycle = 0;
    armed = 1'b0;
    reset_pending = 1'b0;
    compared_cycles = 0;
    flits_total = 0;
    credits_total = 0;
    edges_total = 0;
    clear_records();
  end

  // A counter of output index (or of no output, index NEVER), named only
  // when it mismatches: the comparison runs every cycle.
  function automatic void check_count(input string name, input int unsigned index,
                                      input logic [31:0] actual, input int unsigned expected);
    checks.check_count++;
    if (actual !== expected) begin
      checks.report_mismatch(index == NEVER ? name : $sformatf("%s[%0d]", name, index), $isunknown(
                             actual) ? "unknown" : $sformatf("%0d", actual), $sformatf(
                             "%0d", expected));
    end
  endfunction

  function automatic void check_vector(input string name, input logic [VM_MAX_OUTPUTS-1:0] actual,
                                       input vm_outputs_t expected);
    checks.check_count++;
    for (int unsigned n = 0; n < NUM_OUTPUTS; n++) begin
      if (actual[n] !== expected[n]) begin
        checks.report_mismatch(name, $sformatf("%b", actual[NUM_OUTPUTS-1:0]), $sformatf(
                               "%b", expected[NUM_OUTPUTS-1:0]));
        break;
      end
    end
  endfunction

  function automatic logic [VM_MAX_OUTPUTS-1:0] widen(input logic [NUM_OUTPUTS-1:0] value);
    logic [VM_MAX_OUTPUTS-1:0] wide;
    wide = '0;
    wide[NUM_OUTPUTS-1:0] = value;
    return wide;
  endfunction

  // The ports and every registered observation net, in reset and out of it.
  function automatic void compare_state();
    checks.check_bit("cmd_credit_o", cmd_credit_i, model.credit_pulse);
    check_vector("drive_o", widen(drive_i), model.drive);
    checks.check_bit("master_enable_o", master_enable_i, model.master_enable);
    checks.check_bit("stale_o", stale_i, model.stale);
    check_vector("open_fault_o", widen(open_fault_i), model.open_fault);
    check_vector("stuck_on_fault_o", widen(stuck_on_fault_i), model.stuck_on_fault);
    checks.check_bit("master_open_fault_o", master_open_fault_i, model.master_open_fault);
    checks.check_bit("master_stuck_on_fault_o", master_stuck_on_fault_i,
                     model.master_stuck_on_fault);
    checks.check_bit("protocol_fault_o", protocol_fault_i, model.protocol_fault);
    checks.check_bit("health_lost_o", health_lost_i, model.health_lost);
    check_vector("cmd", widen(cmd_i), model.cmd);
    check_count("sender_credits", NEVER, 32'(sender_credits_i), model.credits);
    check_count("fresh_count", NEVER, 32'(fresh_count_i), model.fresh_count);
    checks.check_bit("expired", expired_i, model.expired);
    check_vector("readback_sync", widen(readback_sync_i), model.readback_sync);
    checks.check_bit("master_readback_sync", master_readback_sync_i, model.master_readback_sync);
    check_count("frame_count", NEVER, 32'(frame_count_i), model.frame_count);
    check_vector("slot", widen(slot_i), model.slot);
    checks.check_bit("master_slot", master_slot_i, model.master_slot);
    for (int unsigned n = 0; n < NUM_OUTPUTS; n++) begin
      check_count("settle_count", n, 32'(settle_count_i[n]), model.settle_count[n]);
    end
    check_count("master_settle_count", NEVER, 32'(master_settle_count_i),
                model.master_settle_count);
    check_vector("open_detect", widen(open_detect_i), model.open_detect);
    check_vector("stuck_on_detect", widen(stuck_on_detect_i), model.stuck_on_detect);
    checks.check_bit("master_open_detect", master_open_detect_i, model.master_open_detect);
    checks.check_bit("master_stuck_on_detect", master_stuck_on_detect_i,
                     model.master_stuck_on_detect);
  endfunction

  // The nets that follow cmd_valid_i and healthy_i combinationally. In reset
  // the specification gives their effect (nothing is taken, nothing runs),
  // not their value, so they are compared out of reset only.
  function automatic void compare_input_nets();
    checks.check_bit("flit_taken", flit_taken_i, model.flit_taken);
    checks.check_bit("protocol_violation", protocol_violation_i, model.protocol_violation);
    checks.check_bit("stop_all", stop_all_i, model.stop_all);
    checks.check_bit("expiry_stop", expiry_stop_i, model.expiry_stop);
    check_vector("run", widen(run_i), model.run);
    checks.check_bit("master_run", master_run_i, model.master_run);
  endfunction

  function automatic void record_cycle();
    if (model.flit_taken) begin
      last_flit_cycle = cycle;
      flits_since_reset++;
      flits_total++;
    end
    if (model.credit_pulse) credits_total++;
    if (model.protocol_violation && first_violation == NEVER) first_violation = cycle;
    if (healthy_i !== 1'b1 && first_health_low == NEVER) first_health_low = cycle;
    if (model.stop_all && first_stop == NEVER) first_stop = cycle;
    // The expiry cycle is the first of a run of expired cycles.
    if (model.expired && !was_expired) count_event("expiry");
    was_expired = model.expired;
    for (int unsigned n = 0; n < NUM_OUTPUTS; n++) begin
      if (model.open_detect[n] && first_open_detect[n] == NEVER) first_open_detect[n] = cycle;
      if (model.stuck_on_detect[n] && first_stuck_on_detect[n] == NEVER) begin
        first_stuck_on_detect[n] = cycle;
      end
      if (model.settle_count[n] == 0) edges_total++;
    end
    if (model.master_open_detect && first_master_open_detect == NEVER) begin
      first_master_open_detect = cycle;
    end
    if (model.master_stuck_on_detect && first_master_stuck_on_detect == NEVER) begin
      first_master_stuck_on_detect = cycle;
    end
    if (model.master_settle_count == 0) edges_total++;
    if (model.master_open_detect) count_event("master_open_detect");
    if (model.master_stuck_on_detect) count_event("master_stuck_on_detect");
    if (model.expiry_stop) count_event("expiry_stop");
    if (model.open_detect != '0) count_event("open_detect");
    if (model.stuck_on_detect != '0) count_event("stuck_on_detect");
    if (model.protocol_violation) count_event("protocol_violation");
    if (healthy_i !== 1'b1) count_event("health_low");
    if (model.flit_taken && model.stop_all) count_event("flit_after_stop");
  endfunction

  // Bench process: the flags are read by the comparison process at once.
  /* verilator lint_off BLKSEQ */
  always @(negedge rst_ni) begin
    reset_pending = 1'b1;
    armed = 1'b1;
  end
  /* verilator lint_on BLKSEQ */

  initial begin
    forever begin
      @(negedge clk_i);
      if (checks == null) continue;
      checks.start_cycle(cycle);
      if (rst_ni === 1'b1 && reset_pending) begin
        // released again since the last comparison: this is cycle 0
        model.reset();
        clear_records();
        cycle = 0;
      end
      reset_pending = 1'b0;
      if (rst_ni !== 1'b1) begin
        if (rst_ni === 1'b0) armed = 1'b1;
        model.reset();
        clear_records();
        cycle = 0;
        if (armed) begin
          model.evaluate(cmd_valid_i === 1'b1, cmd_data_i, healthy_i === 1'b1);
          compare_state();
        end
      end else if (armed) begin
        model.evaluate(cmd_valid_i === 1'b1, cmd_data_i, healthy_i === 1'b1);
        compare_state();
        compare_input_nets();
        record_cycle();
        model.step(cmd_valid_i === 1'b1, cmd_data_i, healthy_i === 1'b1, vm_outputs_t'(widen(
                   readback_i)), master_readback_i === 1'b1);
        compared_cycles++;
        cycle++;
      end
    end
  end

endmodule
