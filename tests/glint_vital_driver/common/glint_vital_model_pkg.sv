// glint_vital_model_pkg: cycle model of the glint_vital_driver pulsed
// vital-output driver and the fault kinds of its field-circuit model. Written
// from the driver's specification alone; it shares nothing with the RTL or
// with glint_vital_pkg.
package glint_vital_model_pkg;

  // The command byte: one bit per output, whatever NUM_OUTPUTS is.
  localparam int unsigned VM_CMD_BITS = 8;
  localparam int unsigned VM_MAX_OUTPUTS = 8;

  typedef bit [VM_MAX_OUTPUTS-1:0] vm_outputs_t;

  // What a field circuit does wrong, injected per output by the benches.
  typedef enum int {
    FIELD_HEALTHY,
    FIELD_OPEN,           // readback low from the injection cycle
    FIELD_STUCK_OFF,      // no longer switches on: low from its next rising edge
    FIELD_MISSING_PULSE,  // one high half not read back, healthy again after
    FIELD_STUCK_ON,       // readback high from the injection cycle
    FIELD_CROSSED         // readback follows another output's drive
  } vm_field_fault_e;

  // Bits of a counter that holds 0..max_value.
  function automatic int unsigned vm_count_width(input int unsigned max_value);
    return (max_value < 2) ? 1 : $clog2(max_value + 1);
  endfunction

  // Bits of a counter that holds 0..depth-1.
  function automatic int unsigned vm_index_width(input int unsigned depth);
    return (depth < 2) ? 1 : $clog2(depth);
  endfunction

  // The class belongs with its package, not in a file of its own name.
  /* verilator lint_off DECLFILENAME */

  // One driver. The registered members hold the values of the cycle now
  // running; evaluate() derives that cycle's combinational nets from them and
  // from the inputs of the cycle; step() takes the clock edge that ends it,
  // with the inputs as sampled at that edge. Bits at and above num_outputs
  // stay 0 everywhere.
  class glint_vital_model;
    int unsigned num_outputs;
    int unsigned half_period;
    int unsigned readback_cycles;
    int unsigned refresh_cycles;
    int unsigned sender_credits;
    vm_outputs_t output_mask;

    // Registered state (the reset table of the specification).
    int unsigned credits;  // S, the credits the sender holds
    bit credit_pulse;  // cmd_credit_o
    vm_outputs_t cmd;
    int unsigned fresh_count;
    int unsigned phase_count[VM_MAX_OUTPUTS];
    vm_outputs_t drive;
    int unsigned master_phase_count;
    bit master_enable;
    vm_outputs_t sync_first;  // first synchronizer stage
    vm_outputs_t readback_sync;  // second stage
    vm_outputs_t previous_drive;
    int unsigned settle_age[VM_MAX_OUTPUTS];
    bit stale;
    bit protocol_fault;
    bit health_lost;
    vm_outputs_t open_fault;
    vm_outputs_t stuck_on_fault;

    // Combinational nets of the cycle now running, from evaluate().
    bit flit_taken;
    bit protocol_violation;
    bit expired;
    bit stop_all;
    int unsigned settle_count[VM_MAX_OUTPUTS];
    vm_outputs_t open_detect;
    vm_outputs_t stuck_on_detect;
    vm_outputs_t run;
    vm_outputs_t next_cmd;  // the command register after this cycle's edge

    function new(int unsigned outputs, int unsigned half_period_cycles,
                 int unsigned readback_window, int unsigned refresh_limit,
                 int unsigned credits_of_sender);
      num_outputs     = outputs;
      half_period     = half_period_cycles;
      readback_cycles = readback_window;
      refresh_cycles  = refresh_limit;
      sender_credits  = credits_of_sender;
      output_mask     = '0;
      for (int unsigned n = 0; n < num_outputs; n++) output_mask[n] = 1'b1;
      reset();
    endfunction

    // The state while rst_ni is low and in cycle 0.
    function void reset();
      credits = sender_credits;
      credit_pulse = 1'b0;
      cmd = '0;
      fresh_count = 0;
      drive = '0;
      master_phase_count = half_period - 1;
      master_enable = 1'b0;
      sync_first = '0;
      readback_sync = '0;
      previous_drive = '0;
      stale = 1'b0;
      protocol_fault = 1'b0;
      health_lost = 1'b0;
      open_fault = '0;
      stuck_on_fault = '0;
      foreach (phase_count[n]) phase_count[n] = half_period - 1;
      foreach (settle_age[n]) settle_age[n] = readback_cycles;
      evaluate(1'b0, '0, 1'b1);
    endfunction

    function void evaluate(bit cmd_valid, bit [VM_CMD_BITS-1:0] cmd_data, bit healthy);
      bit checked;
      flit_taken = cmd_valid && credits != 0;
      protocol_violation = cmd_valid && credits == 0;
      expired = fresh_count == refresh_cycles;
      open_detect = '0;
      stuck_on_detect = '0;
      foreach (settle_count[n]) begin
        settle_count[n] = 0;
        if (n < num_outputs) begin
          // An edge in this cycle opens a new window; a drive held since the
          // previous cycle ages it, up to the checked value.
          settle_count[n] = (drive[n] != previous_drive[n]) ? 0 : settle_age[n];
          checked = settle_count[n] == readback_cycles;
          open_detect[n] = checked && drive[n] && !readback_sync[n];
          stuck_on_detect[n] = checked && !drive[n] && readback_sync[n];
        end
      end
      stop_all = !healthy || protocol_violation || stuck_on_detect != '0 || health_lost ||
          protocol_fault || stuck_on_fault != '0;
      run = stop_all ? '0 : (cmd & ~open_detect & ~open_fault & output_mask);
      if (flit_taken) next_cmd = vm_outputs_t'(cmd_data) & output_mask;
      else if (expired) next_cmd = '0;
      else next_cmd = cmd;
    endfunction

    function void step(bit cmd_valid, bit [VM_CMD_BITS-1:0] cmd_data, bit healthy,
                       bit [VM_MAX_OUTPUTS-1:0] readback);
      vm_outputs_t drive_next;
      evaluate(cmd_valid, cmd_data, healthy);
      // receiver: a flit takes a credit, the pulse of this cycle gives it back
      credits = credits - int'(flit_taken) + int'(credit_pulse);
      credit_pulse = flit_taken;
      cmd = next_cmd;
      if (flit_taken) fresh_count = 0;
      else if (fresh_count < refresh_cycles) fresh_count++;
      // toggle generators: a stopped or idle output waits low at the last count
      drive_next = '0;
      for (int unsigned n = 0; n < num_outputs; n++) begin
        if (!run[n]) begin
          drive_next[n]  = 1'b0;
          phase_count[n] = half_period - 1;
        end else if (phase_count[n] == half_period - 1) begin
          drive_next[n]  = !drive[n];
          phase_count[n] = 0;
        end else begin
          drive_next[n] = drive[n];
          phase_count[n]++;
        end
      end
      if (stop_all) begin
        master_enable = 1'b0;
        master_phase_count = half_period - 1;
      end else if (master_phase_count == half_period - 1) begin
        master_enable = !master_enable;
        master_phase_count = 0;
      end else begin
        master_phase_count++;
      end
      // readback checkers and synchronizer
      for (int unsigned n = 0; n < num_outputs; n++) begin
        settle_age[n] = (settle_count[n] < readback_cycles) ? settle_count[n] + 1 : readback_cycles;
      end
      previous_drive = drive;
      drive = drive_next;
      readback_sync = sync_first;
      sync_first = vm_outputs_t'(readback) & output_mask;
      // sticky flags
      if (expired) stale = 1'b1;
      if (protocol_violation) protocol_fault = 1'b1;
      if (!healthy) health_lost = 1'b1;
      open_fault = open_fault | open_detect;
      stuck_on_fault = stuck_on_fault | stuck_on_detect;
    endfunction

    // Any latched flag that holds the global stop.
    function bit stop_latched();
      return health_lost || protocol_fault || stuck_on_fault != '0;
    endfunction

    function bit any_flag();
      return stale || stop_latched() || open_fault != '0;
    endfunction
  endclass

  /* verilator lint_on DECLFILENAME */

endpackage
