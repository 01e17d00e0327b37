// glint_vital_gate_vectors: the vital-output driver's gate-level vectors from
// its cycle model, for the Verilator run: commands energizing outputs
// together and apart, an open readback, a health loss, a reset in operation,
// a crossed pair of readbacks and a master enable fault, with a field that
// follows the expected drives, on the seed of +SEED. +VECTORS_OUT=<file> also
// writes them for the netlist run in Icarus, which cannot run the model's
// classes and reads the file through glint_vital_gate_vectors_icarus.sv.
module glint_vital_gate_vectors;
  import glint_tb_pkg::glint_rng;
  import glint_vital_model_pkg::*;
  import glint_vital_gate_pkg::*;

  // The driver's defaults (its specification, "Ports and parameters").
  localparam int unsigned NUM_OUTPUTS = VGATE_OUTPUTS;
  localparam int unsigned HALF_PERIOD_CYCLES = 250;
  localparam int unsigned READBACK_CYCLES = 8;
  localparam int unsigned REFRESH_CYCLES = 8192;
  localparam int unsigned SENDER_CREDITS = 4;
  localparam int unsigned NUM_LINES = NUM_OUTPUTS + 1;
  localparam int unsigned MASTER_LINE = NUM_OUTPUTS;
  localparam int unsigned RESET_CYCLES = 4;
  // A healthy line changes this many whole cycles after its circuit, so its
  // lag is 2 to 7, within the window of 8.
  localparam int unsigned LATENCY_MAX = READBACK_CYCLES - 3;
  // No forced level on a line.
  localparam int FREE = -1;

  typedef bit [NUM_LINES-1:0] line_mask_t;

  logic             [63:0] vector_mem          [     VGATE_WORDS];
  logic                    loaded;

  glint_vital_model        model;
  glint_rng                rng;
  int unsigned             num_cycles;
  // since the latest reset release, for the field's history
  int unsigned             run_cycle;
  // The field: each line reads the OR of the circuits of its wiring mask,
  // latency cycles late, unless forced low (open) or high (stuck-on).
  int unsigned             latency             [       NUM_LINES];
  line_mask_t              wiring              [       NUM_LINES];
  int                      forced              [       NUM_LINES];
  line_mask_t              history             [VGATE_MAX_CYCLES];
  // The sender: queued command bytes, one per cycle when it holds a credit.
  bit               [ 7:0] pending_q           [               $];
  int unsigned             flits_sent;
  // What the vectors hold, so that a seed that misses a case fails.
  int unsigned             edges               [       NUM_LINES];
  line_mask_t              level_seen;
  bit                      open_seen;
  bit                      health_seen;
  bit                      stuck_on_seen;
  bit                      master_fault_seen;
  int unsigned             resets_in_operation;

  function automatic void field_healthy();
    for (int unsigned line = 0; line < NUM_LINES; line++) begin
      latency[line] = rng.range(0, LATENCY_MAX);
      wiring[line]  = line_mask_t'(1) << line;
      forced[line]  = FREE;
    end
  endfunction

  function automatic line_mask_t drives_now();
    return {model.master_enable, model.drive[NUM_OUTPUTS-1:0]};
  endfunction

  function automatic bit line_level(input int unsigned line);
    line_mask_t circuits;
    if (line >= NUM_LINES) $fatal(1, "glint_vital_gate_vectors: no line %0d", line);
    if (forced[line] != FREE) return forced[line] == 1;
    if (run_cycle < latency[line]) return 1'b0;
    circuits = history[run_cycle-latency[line]];
    return (circuits & wiring[line]) != '0;
  endfunction

  // One cycle: the inputs applied in it, the outputs expected in it, and the
  // clock edge that ends it.
  function automatic void cycle(input bit rst_n, input bit healthy);
    logic       [63:0] word;
    bit                cmd_valid;
    bit         [ 7:0] cmd_data;
    line_mask_t        readback;
    if (num_cycles == VGATE_MAX_CYCLES) $fatal(1, "more than %0d cycles", VGATE_MAX_CYCLES);
    cmd_valid = 1'b0;
    cmd_data  = 8'h00;
    if (!rst_n) begin
      model.reset();
      pending_q.delete();
      run_cycle = 0;
    end else if (pending_q.size() != 0 && model.credits != 0) begin
      cmd_valid = 1'b1;
      cmd_data  = pending_q.pop_front();
      flits_sent++;
    end
    history[run_cycle] = rst_n ? drives_now() : '0;
    for (int unsigned line = 0; line < NUM_LINES; line++) begin
      readback[line] = rst_n && line_level(line);
    end
    word = '0;
    word[VGATE_RST_N] = rst_n;
    word[VGATE_CMD_VALID] = cmd_valid;
    word[VGATE_CMD_DATA+:8] = cmd_data;
    word[VGATE_HEALTHY] = healthy;
    word[VGATE_READBACK+:NUM_OUTPUTS] = readback[NUM_OUTPUTS-1:0];
    word[VGATE_MASTER_READBACK] = readback[MASTER_LINE];
    word[VGATE_CMD_CREDIT] = model.credit_pulse;
    word[VGATE_DRIVE+:NUM_OUTPUTS] = model.drive[NUM_OUTPUTS-1:0];
    word[VGATE_MASTER_ENABLE] = model.master_enable;
    word[VGATE_STALE] = model.stale;
    word[VGATE_OPEN_FAULT+:NUM_OUTPUTS] = model.open_fault[NUM_OUTPUTS-1:0];
    word[VGATE_STUCK_ON_FAULT+:NUM_OUTPUTS] = model.stuck_on_fault[NUM_OUTPUTS-1:0];
    word[VGATE_MASTER_OPEN_FAULT] = model.master_open_fault;
    word[VGATE_MASTER_STUCK_ON_FAULT] = model.master_stuck_on_fault;
    word[VGATE_PROTOCOL_FAULT] = model.protocol_fault;
    word[VGATE_HEALTH_LOST] = model.health_lost;
    vector_mem[VGATE_HEADER_WORDS+num_cycles] = word;
    // what the run shows
    for (int unsigned line = 0; line < NUM_LINES; line++) begin
      if (num_cycles != 0 && history[run_cycle][line] != level_seen[line]) edges[line]++;
    end
    level_seen = history[run_cycle];
    if (model.open_fault != '0) open_seen = 1'b1;
    if (model.health_lost) health_seen = 1'b1;
    if (model.stuck_on_fault != '0) stuck_on_seen = 1'b1;
    if (model.master_open_fault || model.master_stuck_on_fault) master_fault_seen = 1'b1;
    if (rst_n) begin
      model.step(cmd_valid, cmd_data, healthy, vm_outputs_t'(readback[NUM_OUTPUTS-1:0]),
                 readback[MASTER_LINE]);
      run_cycle++;
    end
    num_cycles++;
  endfunction

  function automatic void run(input int unsigned cycles);
    repeat (cycles) cycle(1'b1, 1'b1);
  endfunction

  // Reset for RESET_CYCLES cycles, the field healthy again after it.
  function automatic void reset_field();
    repeat (RESET_CYCLES) cycle(1'b0, 1'b1);
    field_healthy();
  endfunction

  // A command, sent as soon as the sender holds a credit.
  function automatic void command(input bit [7:0] data);
    pending_q.push_back(data);
  endfunction

  initial begin : generate_vectors
    int unsigned seed;
    string       out_path;
    int unsigned output_a;
    int unsigned output_b;
    loaded = 1'b0;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    foreach (vector_mem[index]) vector_mem[index] = '0;
    rng = new(seed);
    model = new(NUM_OUTPUTS, HALF_PERIOD_CYCLES, READBACK_CYCLES, REFRESH_CYCLES, SENDER_CREDITS);
    num_cycles = 0;
    run_cycle = 0;
    flits_sent = 0;
    level_seen = '0;
    open_seen = 1'b0;
    health_seen = 1'b0;
    stuck_on_seen = 1'b0;
    master_fault_seen = 1'b0;
    resets_in_operation = 0;
    foreach (edges[line]) edges[line] = 0;
    foreach (history[index]) history[index] = '0;
    field_healthy();
    // From X: reset from time 0.
    reset_field();
    // Commands: two outputs together, more apart, then all of them; a
    // cleared bit and its restart; refreshes of the same byte.
    run(rng.range(2, 20));
    command(8'h03);
    run(rng.range(100, 300));
    command(8'h83);
    run(rng.range(100, 300));
    command(8'hFF);
    run(2 * HALF_PERIOD_CYCLES + rng.range(0, 100));
    command(8'hF7);
    command(8'hF7);
    run(rng.range(20, 100));
    command(8'hFF);
    run(2 * HALF_PERIOD_CYCLES);
    // A readback fault: an open circuit on one output, which latches only
    // that output off.
    output_a = rng.range(0, NUM_OUTPUTS - 1);
    forced[output_a] = 0;
    run(2 * HALF_PERIOD_CYCLES);
    command(8'hFF);
    run(HALF_PERIOD_CYCLES);
    // A health loss for one cycle: everything stops until reset; flits are
    // still taken and credited.
    cycle(1'b1, 1'b0);
    run(rng.range(10, 50));
    command(8'h0F);
    command(8'hF0);
    run(HALF_PERIOD_CYCLES);
    // A reset in operation, then a crossed pair of readbacks from before
    // the commands: the stuck-on verdict on the one still low stops all.
    cycle(1'b1, 1'b1);
    reset_field();
    resets_in_operation++;
    output_a = rng.range(0, NUM_OUTPUTS - 1);
    output_b = (output_a + rng.range(1, NUM_OUTPUTS - 1)) % NUM_OUTPUTS;
    wiring[output_a] = line_mask_t'(1) << output_b;
    wiring[output_b] = line_mask_t'(1) << output_a;
    run(rng.range(2, 20));
    command((8'h01 << output_a) | (8'h01 << output_b) | 8'(rng.next() & 32'h0000_00FF));
    run(3 * HALF_PERIOD_CYCLES);
    // Another reset, and the master enable's readback open or stuck-on.
    reset_field();
    resets_in_operation++;
    forced[MASTER_LINE] = (seed % 2 == 0) ? 1 : 0;
    command(8'(rng.next()));
    command(8'h55);
    run(2 * HALF_PERIOD_CYCLES + 2 * READBACK_CYCLES);
    if (edges[MASTER_LINE] == 0 || !open_seen || !health_seen || !stuck_on_seen ||
        !master_fault_seen)
      $fatal(
          1,
          "the vectors miss a case: master edges %0d, open %b, health %b, stuck-on %b, master fault %b",
          edges[MASTER_LINE],
          open_seen,
          health_seen,
          stuck_on_seen,
          master_fault_seen
      );
    for (int unsigned line = 0; line < NUM_OUTPUTS; line++) begin
      if (edges[line] < 2) $fatal(1, "the vectors hold %0d edges of output %0d", edges[line], line);
    end
    vector_mem[VGATE_WORD_MAGIC]  = VGATE_MAGIC;
    vector_mem[VGATE_WORD_SEED]   = 64'(seed);
    vector_mem[VGATE_WORD_CYCLES] = 64'(num_cycles);
    if ($value$plusargs("VECTORS_OUT=%s", out_path)) begin
      $writememh(out_path, vector_mem);
      $display("glint_vital_gate_vectors: wrote %s", out_path);
    end
    $display(
        "glint_vital_gate_vectors: seed %0d, %0d cycles, %0d flits, %0d resets in operation, output edges %0d..%0d, master enable edges %0d",
        seed, num_cycles, flits_sent, resets_in_operation, edges.min() [0], edges.max() [0],
        edges[MASTER_LINE]);
    loaded = 1'b1;
  end

endmodule
