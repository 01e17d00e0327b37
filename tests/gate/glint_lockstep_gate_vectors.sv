// glint_lockstep_gate_vectors: the lockstep gate-level test's vectors, for
// the Verilator run on the RTL. The program, input flits and credit holds are
// the solver's gate-level route scan on +SEED (glint_gate_vectors, whose
// instruction-set model predicts the flits); the corruption is drawn here; the
// cycle model, fed with the comparator's inputs, gives every output of every
// cycle and the trip. +VECTORS_OUT=<file> writes them all at the end for the
// netlist run in Icarus, which cannot run the models' classes.
module glint_lockstep_gate_vectors
  import glint_lockstep_gate_pkg::*;
  import glint_lockstep_model_pkg::*;
(
    input logic              clk_i,
    input logic              rst_ni,
    input int unsigned       segment_i,
    input logic              in_valid_i,
    input logic        [7:0] in_data_i,
    input logic              out_credit_i,
    input logic              selftest_req_i,
    input lsm_obs_t          primary_obs_i,
    input lsm_obs_t          shadow_obs_i
);

  // Keeps the corruption's draws apart from the scan's on one seed.
  localparam logic [31:0] SEED_SALT = 32'h10C5_7E99;
  // The requested self-test comes after the power-on one and mid-scan; the
  // corruption waits until the scan runs.
  localparam int unsigned REQUEST_MIN = 300;
  localparam int unsigned REQUEST_MAX = 1500;
  localparam int unsigned CORRUPT_MIN = 150;
  localparam int unsigned CORRUPT_MAX = 900;

  logic                [LSG_TRACE_W-1:0] vector_mem    [LSG_VECTOR_WORDS];
  // Low from before time 0, whatever the random initial state: the bench
  // waits for it.
  logic                                  loaded = 1'b0;
  glint_lockstep_model                   model;
  bit                                    trip_seen;

  // The solver's route scan: program image, input flits with their gaps,
  // predicted output flits with their credit holds. It also writes its own
  // vectors to +VECTORS_OUT at time 0; finish_vectors writes this bench's
  // over them at the end, so a run that fails first leaves no magic word of
  // this bench in the file.
  glint_gate_vectors u_scan ();

  initial begin : generate_vectors
    glint_tb_pkg::glint_rng rng;
    int unsigned            seed;
    trip_seen = 1'b0;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    foreach (vector_mem[index]) vector_mem[index] = '0;
    model = new(LSG_DELAY_CYCLES);
    // its loaded flag may start high in a random initial state; its magic
    // word is only there once its vectors are
    wait (u_scan.loaded === 1'b1 &&
          u_scan.vector_mem[glint_gate_pkg::GATE_WORD_MAGIC] === glint_gate_pkg::GATE_MAGIC);
    vector_mem[LSG_WORD_MAGIC] = LSG_MAGIC;
    vector_mem[LSG_WORD_SEED] = 64'(seed);
    vector_mem[LSG_WORD_IN_COUNT] = 64'(u_scan.vector_mem[glint_gate_pkg::GATE_WORD_IN_COUNT]);
    vector_mem[LSG_WORD_OUT_COUNT] = 64'(u_scan.vector_mem[glint_gate_pkg::GATE_WORD_OUT_COUNT]);
    vector_mem[LSG_WORD_DELAY] = 64'(LSG_DELAY_CYCLES);
    for (int unsigned index = 0; index < LSG_STORE_BYTES; index++) begin
      vector_mem[LSG_CODE_BASE+index] = 64'(u_scan.vector_mem[glint_gate_pkg::GATE_CODE_BASE+index]);
    end
    for (int unsigned index = 0; index < LSG_MAX_IN; index++) begin
      vector_mem[LSG_IN_BASE+index] = 64'(u_scan.vector_mem[glint_gate_pkg::GATE_IN_BASE+index]);
    end
    for (int unsigned index = 0; index < LSG_MAX_OUT; index++) begin
      vector_mem[LSG_OUT_BASE+index] = 64'(u_scan.vector_mem[glint_gate_pkg::GATE_OUT_BASE+index]);
    end
    rng = new(seed ^ SEED_SALT);
    vector_mem[LSG_WORD_REQUEST_CYCLE] = 64'(rng.range(REQUEST_MIN, REQUEST_MAX));
    vector_mem[LSG_WORD_CORRUPT_SIDE] = 64'(rng.range(0, 1));
    vector_mem[LSG_WORD_CORRUPT_BIT] = 64'(rng.range(0, LSM_OBS_W - 1));
    vector_mem[LSG_WORD_CORRUPT_EARLIEST] = 64'(rng.range(CORRUPT_MIN, CORRUPT_MAX));
    $display(
        "glint_lockstep_gate_vectors: seed %0d: request in cycle %0d; corruption of %s %s from cycle %0d",
        seed, vector_mem[LSG_WORD_REQUEST_CYCLE],
        vector_mem[LSG_WORD_CORRUPT_SIDE] != 0 ? "primary" : "shadow", lsm_bit_name(
        int'(vector_mem[LSG_WORD_CORRUPT_BIT])), vector_mem[LSG_WORD_CORRUPT_EARLIEST]);
    loaded = 1'b1;
  end

  function automatic lsm_inputs_t sample_inputs();
    lsm_inputs_t now;
    now = '0;
    now.rst_n = rst_ni;
    now.in_valid = in_valid_i;
    now.in_data = in_data_i;
    now.out_credit = out_credit_i;
    now.selftest_req = selftest_req_i;
    now.primary_obs = primary_obs_i;
    now.shadow_obs = shadow_obs_i;
    return now;
  endfunction

  // The cycle model, at mid-cycle as the lockstep monitor feeds it: every
  // output of the cycle into the segment's trace, and the trip cycle.
  initial begin : run_model
    lsm_outputs_t expected;
    wait (loaded === 1'b1);
    forever begin
      @(negedge clk_i);
      if (rst_ni !== 1'b1) begin
        model.reset();
        trip_seen = 1'b0;
      end
      model.evaluate(sample_inputs());
      expected = model.outputs;
      if (rst_ni === 1'b1 && model.cycle < LSG_MAX_CYCLES) begin
        vector_mem[lsg_trace_index(
            segment_i, model.cycle
        )] = lsg_trace_word(
            expected.in_credit,
            expected.out_valid,
            expected.out_data,
            expected.fail_safe,
            expected.cause,
            expected.selftest_done,
            expected.selftest_pass,
            expected.selftest_bit,
            expected.primary_rst_n,
            expected.primary_in_valid,
            expected.primary_in_data,
            expected.primary_out_credit,
            expected.shadow_rst_n,
            expected.shadow_in_valid,
            expected.shadow_in_data,
            expected.shadow_out_credit
        );
        if (model.nets.trip && !expected.fail_safe && !trip_seen &&
            segment_i == LSG_SEGMENT_TRIP) begin
          trip_seen = 1'b1;
          vector_mem[LSG_WORD_TRIP_CYCLE] = 64'(model.cycle);
          vector_mem[LSG_WORD_TRIP_CAUSE] = 64'(model.nets.trip_cause);
        end
      end
      @(posedge clk_i);
      if (rst_ni === 1'b1) model.clock_edge();
      else model.reset();
    end
  end

  // The bench's run sets the segment lengths and the corruption's cycle.
  function automatic void note_length(input int unsigned segment, input int unsigned length);
    vector_mem[LSG_WORD_LENGTH+segment] = 64'(length);
  endfunction

  function automatic void note_corruption(input int unsigned cycle);
    vector_mem[LSG_WORD_CORRUPT_CYCLE] = 64'(cycle);
  endfunction

  function automatic void finish_vectors();
    string out_path;
    if ($value$plusargs("VECTORS_OUT=%s", out_path)) begin
      $writememh(out_path, vector_mem);
      $display("glint_lockstep_gate_vectors: wrote %s", out_path);
    end
  endfunction

endmodule
