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
    FIELD_OPEN,            // readback low from the injection cycle
    FIELD_STUCK_OFF,       // no longer switches on: low from its next rising edge
    FIELD_MISSING_PULSE,   // one high half not read back, healthy again after
    FIELD_STUCK_ON,        // readback high from the injection cycle
    FIELD_CROSSED,         // readback follows another output's drive
    // wiring faults between two lines, from the injection cycle
    FIELD_CROSSED_PAIR,    // each of two readbacks follows the other's drive
    FIELD_SHORTED_PAIR,    // two readbacks joined: each reads the OR of both drives
    FIELD_SHORT_TO_MASTER  // a readback joined to the master enable's circuit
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
  // stay 0 everywhere. The master enable's readback is checked like an
  // output's, in members of its own.
  class glint_vital_model;
    int unsigned num_outputs;
    int unsigned half_period;
    int unsigned readback_cycles;
    int unsigned refresh_cycles;
    int unsigned sender_credits;
    vm_outputs_t output_mask;
    // The slot frame: SC clocks between slots, the master enable's at 0 and
    // output n's at (n + 1) x SC.
    int unsigned slot_cycles;

    // Registered state (the reset table of the specification).
    int unsigned credits;  // S, the credits the sender holds
    bit credit_pulse;  // cmd_credit_o
    vm_outputs_t cmd;
    int unsigned fresh_count;
    int unsigned frame_count;
    vm_outputs_t drive;
    bit master_enable;
    vm_outputs_t sync_first;  // first synchronizer stage
    vm_outputs_t readback_sync;  // second stage
    bit master_sync_first;
    bit master_readback_sync;
    vm_outputs_t previous_drive;
    bit master_previous;
    int unsigned settle_age[VM_MAX_OUTPUTS];
    int unsigned master_settle_age;
    bit stale;
    bit protocol_fault;
    bit health_lost;
    vm_outputs_t open_fault;
    vm_outputs_t stuck_on_fault;
    bit master_open_fault;
    bit master_stuck_on_fault;

    // Combinational nets of the cycle now running, from evaluate().
    bit flit_taken;
    bit protocol_violation;
    bit expired;
    bit expiry_stop;
    bit stop_all;
    vm_outputs_t slot;
    bit master_slot;
    int unsigned settle_count[VM_MAX_OUTPUTS];
    int unsigned master_settle_count;
    vm_outputs_t open_detect;
    vm_outputs_t stuck_on_detect;
    bit master_open_detect;
    bit master_stuck_on_detect;
    vm_outputs_t run;
    bit master_run;
    vm_outputs_t next_cmd;  // the command register after this cycle's edge

    function new(int unsigned outputs, int unsigned half_period_cycles,
                 int unsigned readback_window, int unsigned refresh_limit,
                 int unsigned credits_of_sender);
      num_outputs     = outputs;
      half_period     = half_period_cycles;
      readback_cycles = readback_window;
      refresh_cycles  = refresh_limit;
      sender_credits  = credits_of_sender;
      slot_cycles     = half_period / (num_outputs + 1);
      output_mask     = '0;
      for (int unsigned n = 0; n < num_outputs; n++) output_mask[n] = 1'b1;
      reset();
    endfunction

    // The frame position of output n's slot; the master enable's is 0.
    function int unsigned slot_position(int unsigned index);
      return (index + 1) * slot_cycles;
    endfunction

    // The state while rst_ni is low and in cycle 0.
    function void reset();
      credits = sender_credits;
      credit_pulse = 1'b0;
      cmd = '0;
      fresh_count = 0;
      frame_count = 0;
      drive = '0;
      master_enable = 1'b0;
      sync_first = '0;
      readback_sync = '0;
      master_sync_first = 1'b0;
      master_readback_sync = 1'b0;
      previous_drive = '0;
      master_previous = 1'b0;
      stale = 1'b0;
      protocol_fault = 1'b0;
      health_lost = 1'b0;
      open_fault = '0;
      stuck_on_fault = '0;
      master_open_fault = 1'b0;
      master_stuck_on_fault = 1'b0;
      foreach (settle_age[n]) settle_age[n] = readback_cycles;
      master_settle_age = readback_cycles;
      evaluate(1'b0, '0, 1'b1);
    endfunction

    // The window of one readback: 0 in a cycle whose drive differs from the
    // cycle before, else the age; checked at readback_cycles.
    function int unsigned window(bit level, bit level_before, int unsigned age);
      return (level != level_before) ? 0 : age;
    endfunction

    function void evaluate(bit cmd_valid, bit [VM_CMD_BITS-1:0] cmd_data, bit healthy);
      bit checked;
      flit_taken = cmd_valid && credits != 0;
      protocol_violation = cmd_valid && credits == 0;
      expired = fresh_count == refresh_cycles;
      expiry_stop = expired && !flit_taken;
      master_slot = frame_count == 0;
      slot = '0;
      open_detect = '0;
      stuck_on_detect = '0;
      foreach (settle_count[n]) begin
        settle_count[n] = 0;
        if (n < num_outputs) begin
          slot[n] = frame_count == slot_position(n);
          settle_count[n] = window(drive[n], previous_drive[n], settle_age[n]);
          checked = settle_count[n] == readback_cycles;
          open_detect[n] = checked && drive[n] && !readback_sync[n];
          stuck_on_detect[n] = checked && !drive[n] && readback_sync[n];
        end
      end
      master_settle_count = window(master_enable, master_previous, master_settle_age);
      checked = master_settle_count == readback_cycles;
      master_open_detect = checked && master_enable && !master_readback_sync;
      master_stuck_on_detect = checked && !master_enable && master_readback_sync;
      stop_all = !healthy || protocol_violation || stuck_on_detect != '0 || master_open_detect ||
          master_stuck_on_detect || stop_latched();
      master_run = !stop_all;
      run = (stop_all || expiry_stop) ? '0 : (cmd & ~open_detect & ~open_fault & output_mask);
      if (flit_taken) next_cmd = vm_outputs_t'(cmd_data) & output_mask;
      else if (expired) next_cmd = '0;
      else next_cmd = cmd;
    endfunction

    function void step(bit cmd_valid, bit [VM_CMD_BITS-1:0] cmd_data, bit healthy,
                       bit [VM_MAX_OUTPUTS-1:0] readback, bit master_readback);
      vm_outputs_t drive_next;
      evaluate(cmd_valid, cmd_data, healthy);
      // receiver: a flit takes a credit, the pulse of this cycle gives it back
      credits = credits - int'(flit_taken) + int'(credit_pulse);
      credit_pulse = flit_taken;
      cmd = next_cmd;
      if (flit_taken) fresh_count = 0;
      else if (fresh_count < refresh_cycles) fresh_count++;
      // toggle generators: a drive that runs inverts on its slot strobe, one
      // that does not run is low
      drive_next = '0;
      for (int unsigned n = 0; n < num_outputs; n++) begin
        drive_next[n] = run[n] && (slot[n] ? !drive[n] : drive[n]);
      end
      // readback checkers and synchronizer
      for (int unsigned n = 0; n < num_outputs; n++) begin
        settle_age[n] = (settle_count[n] < readback_cycles) ? settle_count[n] + 1 : readback_cycles;
      end
      master_settle_age = (master_settle_count < readback_cycles) ? master_settle_count + 1 :
          readback_cycles;
      previous_drive = drive;
      master_previous = master_enable;
      drive = drive_next;
      master_enable = master_run && (master_slot ? !master_enable : master_enable);
      frame_count = (frame_count == half_period - 1) ? 0 : frame_count + 1;
      readback_sync = sync_first;
      sync_first = vm_outputs_t'(readback) & output_mask;
      master_readback_sync = master_sync_first;
      master_sync_first = master_readback;
      // sticky flags
      if (expired) stale = 1'b1;
      if (protocol_violation) protocol_fault = 1'b1;
      if (!healthy) health_lost = 1'b1;
      open_fault = open_fault | open_detect;
      stuck_on_fault = stuck_on_fault | stuck_on_detect;
      if (master_open_detect) master_open_fault = 1'b1;
      if (master_stuck_on_detect) master_stuck_on_fault = 1'b1;
    endfunction

    // Any latched flag that holds the global stop.
    function bit stop_latched();
      return health_lost || protocol_fault || stuck_on_fault != '0 || master_open_fault ||
          master_stuck_on_fault;
    endfunction

    function bit any_flag();
      return stale || stop_latched() || open_fault != '0;
    endfunction
  endclass

  /* verilator lint_on DECLFILENAME */

endpackage
