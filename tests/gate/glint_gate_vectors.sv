// glint_gate_vectors: the gate-level test's vectors from the reference model,
// for the Verilator run: a route-locking scan over random input bytes, with
// random sender gaps and credit holds, on the seed of +SEED. +VECTORS_OUT=<file>
// also writes them for the netlist run in Icarus, which cannot run the
// model's classes and reads the file through icarus/glint_gate_vectors.sv.
module glint_gate_vectors;
  import glint_tb_pkg::*;
  import glint_gate_pkg::*;

  localparam int unsigned NUM_IN_FLITS = 240;
  // Far more than the scans of NUM_IN_FLITS need; reaching it means the
  // program lost its way.
  localparam int unsigned MAX_STEPS = 100000;
  // The sender alternates every SEND_PHASE flits between short gaps, which
  // keep the input buffer full, and long ones, on which pops stall.
  localparam int unsigned SEND_PHASE = 40;
  localparam int unsigned FAST_GAP_MAX = 2;
  localparam int unsigned SLOW_GAP_MIN = 6;
  localparam int unsigned SLOW_GAP_MAX = 30;
  // A long credit hold now and then spends every output credit, so that
  // pushes stall; it stays far below the watchdog limit.
  localparam int unsigned LONG_HOLD_PERCENT = 15;
  localparam int unsigned SHORT_HOLD_MAX = 6;
  localparam int unsigned LONG_HOLD_MIN = 40;
  localparam int unsigned LONG_HOLD_MAX = 150;

  logic [15:0] vector_mem[GATE_VECTOR_WORDS];
  logic        loaded;

  // Pops track, point, request, override and two checksum bytes per scan and
  // pushes three aspects; between them it runs every instruction of the
  // table, JZ both ways as the bytes fall.
  task automatic build_route_scan(input glint_program prog);
    prog.label("scan");
    prog.mov_a_rn(7);  // track circuits, 1 = clear
    prog.mov_rn_a(0);
    prog.mov_a_rn(7);  // point detection, 1 = normal
    prog.mov_rn_a(1);
    prog.mov_a_rn(7);  // route requests
    prog.anl_a_rn(0);
    prog.anl_a_rn(1);
    prog.mov_rn_a(2);
    prog.jz("r1_stop");
    prog.mov_a_imm(8'h47);
    prog.orl_a_rn(2);
    prog.sjmp("r1_send");
    prog.label("r1_stop");
    prog.mov_a_imm(8'h52);
    prog.label("r1_send");
    prog.mov_rn_a(7);
    // Routes over reverse points, with an override byte ORed in.
    prog.mov_a_imm(8'hFF);
    prog.xrl_a_rn(1);
    prog.anl_a_rn(0);
    prog.orl_a_rn(7);
    prog.swap_a();
    prog.mov_rn_a(3);
    prog.jz("r2_stop");
    prog.clr_c();
    prog.addc_a_rn(3);
    prog.addc_a_imm(8'h01);
    prog.mov_rn_a(7);
    prog.sjmp("r2_done");
    prog.label("r2_stop");
    prog.setb_c();
    prog.addc_a_imm(8'h00);
    prog.xrl_a_rn(4);
    prog.mov_rn_a(7);
    prog.label("r2_done");
    prog.mov_rn_a(4);
    // A checksum over two more bytes, folded with the carry.
    prog.xrl_a_rn(7);
    prog.addc_a_rn(7);
    prog.mov_rn_a(7);
    // Scan counter.
    prog.mov_a_rn(6);
    prog.addc_a_imm(8'h01);
    prog.mov_rn_a(6);
    prog.sjmp("scan");
    prog.resolve();
  endtask

  // Corner bytes often, so that ANL chains reach zero and ADDC carries.
  function automatic bit [7:0] pick_flit(glint_rng rng);
    int unsigned draw;
    draw = rng.range(0, 99);
    if (draw < 30) return 8'h00;
    if (draw < 60) return 8'hFF;
    return 8'(rng.next());
  endfunction

  function automatic bit [7:0] pick_gap(glint_rng rng, int unsigned index);
    if ((index / SEND_PHASE) % 2 == 1) return 8'(rng.range(SLOW_GAP_MIN, SLOW_GAP_MAX));
    return 8'(rng.range(0, FAST_GAP_MAX));
  endfunction

  function automatic bit [7:0] pick_hold(glint_rng rng);
    if (rng.range(0, 99) < LONG_HOLD_PERCENT) return 8'(rng.range(LONG_HOLD_MIN, LONG_HOLD_MAX));
    return 8'(rng.range(0, SHORT_HOLD_MAX));
  endfunction

  initial begin : generate_vectors
    glint_program         prog;
    glint_ref_model       model;
    glint_rng             rng;
    glint_retire_t        info;
    glint_step_e          result;
    int unsigned          seed;
    int unsigned          num_out;
    int unsigned          steps;
    string                out_path;
    bit             [7:0] flit;
    loaded = 1'b0;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    foreach (vector_mem[index]) vector_mem[index] = '0;
    prog = new();
    build_route_scan(prog);
    model = new();
    model.load(prog);
    rng = new(seed);
    for (int unsigned index = 0; index < NUM_IN_FLITS; index++) begin
      flit = pick_flit(rng);
      model.give_input(flit);
      vector_mem[GATE_IN_BASE+index] = {pick_gap(rng, index), flit};
    end
    // The model runs until it waits for a flit that never comes; the design
    // stalls on that same pop, after the same pushes.
    num_out = 0;
    steps   = 0;
    do begin
      result = model.step(info);
      steps++;
      if (result == STEP_RETIRED && info.pushed) begin
        if (num_out == GATE_MAX_OUT) $fatal(1, "more than %0d output flits", GATE_MAX_OUT);
        vector_mem[GATE_OUT_BASE+num_out] = {pick_hold(rng), info.push_data};
        num_out++;
      end
    end while (result == STEP_RETIRED && steps < MAX_STEPS);
    if (result != STEP_WAIT_INPUT || model.inputs_pending() != 0)
      $fatal(
          1,
          "the model stopped with %s after %0d steps, %0d flits left",
          result.name(),
          steps,
          model.inputs_pending()
      );
    vector_mem[GATE_WORD_MAGIC] = GATE_MAGIC;
    vector_mem[GATE_WORD_SEED] = 16'(seed);
    vector_mem[GATE_WORD_IN_COUNT] = 16'(NUM_IN_FLITS);
    vector_mem[GATE_WORD_OUT_COUNT] = 16'(num_out);
    for (int unsigned index = 0; index < GATE_STORE_BYTES; index++)
    vector_mem[GATE_CODE_BASE+index] = {8'h00, prog.image[index]};
    if ($value$plusargs("VECTORS_OUT=%s", out_path)) begin
      $writememh(out_path, vector_mem);
      $display("glint_gate_vectors: wrote %s", out_path);
    end
    $display("glint_gate_vectors: seed %0d, %0d input flits, %0d output flits from %0d model steps",
             seed, NUM_IN_FLITS, num_out, steps);
    loaded = 1'b1;
  end

endmodule
