// tb_glint_signature_checker_gate: gate-level test of the program-store
// signature checker, on the synthesized and the routed netlist in Icarus and,
// in a Verilator run, on the RTL. Cycle by cycle it applies the vectors (a cut
// boot, a pass, a corrupted store, a wrong strap, a random solver bus) with a
// store model behind the checker, and compares every output with the model.
module tb_glint_signature_checker_gate;
  import glint_signature_gate_pkg::*;

  localparam int unsigned CLK_HALF = 10;  // 20 ns, the 50 MHz clock
  // Inputs change this long after the edge, within every input budget of the
  // specification, so that no flop of a netlist with unit delays races the
  // bench; outputs are compared at the falling edge, after every flop settled.
  localparam int unsigned INPUT_DELAY = 4;
  // A broken netlist repeats its error every cycle; the first few tell all.
  localparam int unsigned MAX_ERRORS = 20;
  localparam int unsigned ADDRESS_W = 15;
  localparam int unsigned READ_ADDRESS_W = 8;
  localparam int unsigned STORE_WORDS = SGATE_NUM_IMAGES * SGATE_IMAGE_BYTES;

  logic                                clk;
  logic                                rst_n;
  logic        [                 31:0] expected_signature;
  logic        [        ADDRESS_W-1:0] solver_address;
  logic                                solver_psen_n;
  logic        [                  7:0] solver_code;
  logic                                solver_rst_n;
  logic        [        ADDRESS_W-1:0] store_address;
  logic                                store_psen_n;
  logic        [                  7:0] store_code;
  logic                                done;
  logic                                pass;
  logic                                fail_safe;
  logic        [                  1:0] cause;
  logic        [                 31:0] signature;
  // The store model's inputs from the vectors: the image it holds and the
  // byte it drives while its psen_n is high.
  logic                                image_select;
  logic        [                  7:0] idle_byte;
  logic        [                  7:0] store_mem          [STORE_WORDS];
  logic        [SGATE_OUTPUT_BITS-1:0] outputs_now;
  int unsigned                         num_cycles;
  int unsigned                         error_count;
  int unsigned                         compared;
  int unsigned                         boot_cycle;
  int unsigned                         releases;
  int unsigned                         mismatches;
  int unsigned                         resets;
  int unsigned                         hand_over_cycles;
  int unsigned                         solver_reads;
  string                               test_name;
  int unsigned                         seed;

  glint_signature_gate_vectors u_vectors ();

  // The asynchronous 256-byte program store: the byte at its address while
  // psen_n is low, unknown for an address above its bytes, a fresh byte of
  // the vectors while psen_n is high.
  assign store_code = store_psen_n ? idle_byte :
      (store_address[ADDRESS_W-1:READ_ADDRESS_W] == '0) ?
      store_mem[{image_select, store_address[READ_ADDRESS_W-1:0]}] : 8'hxx;

  // The netlist has the default STORE_BYTES; the RTL takes it too.
  glint_signature_checker u_dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .expected_signature_i(expected_signature),
      .solver_address_i    (solver_address),
      .solver_psen_n_i     (solver_psen_n),
      .solver_code_o       (solver_code),
      .solver_rst_no       (solver_rst_n),
      .store_address_o     (store_address),
      .store_psen_n_o      (store_psen_n),
      .store_code_i        (store_code),
      .done_o              (done),
      .pass_o              (pass),
      .fail_safe_o         (fail_safe),
      .cause_o             (cause),
      .signature_o         (signature)
  );

  // In the order of the vector word, from SGATE_SOLVER_RST_N up.
  assign outputs_now = {
    signature, cause, fail_safe, pass, done, solver_code, store_psen_n, store_address, solver_rst_n
  };

  initial begin
    clk = 1'b0;
    forever #(CLK_HALF) clk = ~clk;
  end

  function automatic void stop_failed(input string message);
    $display("TEST FAILED");
    $fatal(1, "%s", message);
  endfunction

  task automatic fail(input int unsigned cycle_index, input string message);
    error_count = error_count + 1;
    $display("ERROR cycle %0d: %s", cycle_index, message);
    if (error_count == MAX_ERRORS) stop_failed($sformatf("stopped after %0d errors", MAX_ERRORS));
  endtask

  function automatic logic [SGATE_WORD_BITS-1:0] vector_word(input int unsigned index);
    logic [SGATE_WORD_BITS-1:0] word;
    word = u_vectors.vector_mem[index];
    if ((^word) === 1'bx) stop_failed($sformatf("vector word %0d is unknown", index));
    return word;
  endfunction

  // The two store images of the header, 16 bytes a word.
  task automatic load_store();
    logic [SGATE_WORD_BITS-1:0] word;
    for (int unsigned image = 0; image < SGATE_NUM_IMAGES; image++) begin
      for (int unsigned addr = 0; addr < SGATE_IMAGE_BYTES; addr++) begin
        word =
            vector_word(SGATE_IMAGE_BASE + image * SGATE_IMAGE_WORDS + addr / SGATE_BYTES_PER_WORD);
        store_mem[image*SGATE_IMAGE_BYTES+addr] = word[(addr%SGATE_BYTES_PER_WORD)*8+:8];
      end
    end
  endtask

  // The outputs of one cycle against the model's, each port named.
  task automatic compare(input int unsigned cycle_index, input logic [SGATE_WORD_BITS-1:0] word);
    logic [SGATE_OUTPUT_BITS-1:0] expected;
    expected = word[SGATE_SOLVER_RST_N+:SGATE_OUTPUT_BITS];
    if ((^outputs_now) === 1'bx) begin
      fail(cycle_index, $sformatf(
           "unknown output: solver_rst_no %b store_address_o %h store_psen_n_o %b solver_code_o %h done_o %b pass_o %b fail_safe_o %b cause_o %b signature_o %h",
           solver_rst_n,
           store_address,
           store_psen_n,
           solver_code,
           done,
           pass,
           fail_safe,
           cause,
           signature
           ));
    end else if (outputs_now !== expected) begin
      fail(cycle_index, $sformatf(
           "outputs differ from the model (reset %b): solver_rst_no %b/%b store_address_o %h/%h store_psen_n_o %b/%b solver_code_o %h/%h done_o %b/%b pass_o %b/%b fail_safe_o %b/%b cause_o %b/%b signature_o %h/%h (actual/expected)",
           !word[SGATE_RST_N],
           solver_rst_n,
           word[SGATE_SOLVER_RST_N],
           store_address,
           word[SGATE_STORE_ADDRESS+:ADDRESS_W],
           store_psen_n,
           word[SGATE_STORE_PSEN_N],
           solver_code,
           word[SGATE_SOLVER_CODE+:8],
           done,
           word[SGATE_DONE],
           pass,
           word[SGATE_PASS],
           fail_safe,
           word[SGATE_FAIL_SAFE],
           cause,
           word[SGATE_CAUSE+:2],
           signature,
           word[SGATE_SIGNATURE+:32]
           ));
    end
    compared = compared + 1;
  endtask

  // Checks of the specification that need no model: the code byte is the
  // store's byte, the solver's reset rises exactly in the release cycle and
  // only with a pass, and from then on the store sees the solver's bus.
  task automatic check_rules(input int unsigned cycle_index, input logic released_before,
                             input logic fail_safe_before);
    if (solver_code !== store_code)
      fail(cycle_index, $sformatf(
           "solver_code_o %h is not the store's byte %h", solver_code, store_code));
    if (solver_rst_n === 1'b1 && released_before === 1'b0) begin
      releases = releases + 1;
      $display(
          "tb_glint_signature_checker_gate: solver_rst_no rose in cycle %0d, %0d clocks after rst_ni",
          boot_cycle, boot_cycle);
      if (boot_cycle != SGATE_RELEASE_CYCLE)
        fail(cycle_index, $sformatf(
             "solver_rst_no rose in cycle %0d, the specification gives %0d",
             boot_cycle,
             SGATE_RELEASE_CYCLE
             ));
    end
    if (solver_rst_n === 1'b1) begin
      if (pass !== 1'b1 || fail_safe !== 1'b0)
        fail(cycle_index, $sformatf("solver released with pass_o %b fail_safe_o %b", pass, fail_safe
             ));
      if (store_address !== solver_address || store_psen_n !== solver_psen_n)
        fail(cycle_index, $sformatf(
             "after the pass the store sees %h/%b, the solver drives %h/%b",
             store_address,
             store_psen_n,
             solver_address,
             solver_psen_n
             ));
      hand_over_cycles = hand_over_cycles + 1;
      if (solver_psen_n === 1'b0) begin
        solver_reads = solver_reads + 1;
        if (solver_code !== store_mem[{image_select, solver_address[READ_ADDRESS_W-1:0]}])
          fail(cycle_index, $sformatf(
               "the solver reads %h at %h, the store holds %h",
               solver_code,
               solver_address,
               store_mem[{
                 image_select, solver_address[READ_ADDRESS_W-1:0]
               }]
               ));
      end
    end
    if (fail_safe === 1'b1 && fail_safe_before === 1'b0 && cause === SGATE_CAUSE_MISMATCH)
      mismatches = mismatches + 1;
  endtask

  initial begin : run_test
    logic [SGATE_WORD_BITS-1:0] word;
    logic                       released_before;
    logic                       fail_safe_before;
    error_count = 0;
    compared = 0;
    boot_cycle = 0;
    releases = 0;
    mismatches = 0;
    resets = 0;
    hand_over_cycles = 0;
    solver_reads = 0;
    // From time 0: the reset asserted, every other input unknown until the
    // first vector, every netlist flop at X until the reset acts.
    rst_n = 1'b0;
    expected_signature = 'x;
    solver_address = 'x;
    solver_psen_n = 1'bx;
    idle_byte = 'x;
    image_select = 1'b0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "gate_signature";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (test_name != "gate_signature") stop_failed($sformatf("unknown test %s", test_name));
    $display("tb_glint_signature_checker_gate: test %s, seed %0d", test_name, seed);
    wait (u_vectors.loaded === 1'b1);
    if (u_vectors.vector_mem[SGATE_WORD_MAGIC] !== SGATE_MAGIC)
      stop_failed("no vectors: the magic word is missing");
    num_cycles = int'(vector_word(SGATE_WORD_CYCLES));
    if (num_cycles == 0 || num_cycles > SGATE_MAX_CYCLES)
      stop_failed($sformatf("vectors hold %0d cycles", num_cycles));
    $display("tb_glint_signature_checker_gate: vectors of seed %0d, %0d cycles", vector_word(
             SGATE_WORD_SEED), num_cycles);
    load_store();
    released_before  = 1'b0;
    fail_safe_before = 1'b0;
    for (int unsigned index = 0; index < num_cycles; index++) begin
      word = vector_word(SGATE_CYCLE_BASE + index);
      @(posedge clk);
      #(INPUT_DELAY);
      if (!word[SGATE_RST_N]) begin
        if (index != 0 && rst_n) resets = resets + 1;
        boot_cycle = 0;
      end else if (rst_n) begin
        boot_cycle = boot_cycle + 1;
      end
      rst_n = word[SGATE_RST_N];
      expected_signature = word[SGATE_EXPECTED_SIGNATURE+:32];
      solver_address = word[SGATE_SOLVER_ADDRESS+:ADDRESS_W];
      solver_psen_n = word[SGATE_SOLVER_PSEN_N];
      idle_byte = word[SGATE_IDLE_BYTE+:8];
      image_select = word[SGATE_IMAGE];
      @(negedge clk);
      compare(index, word);
      check_rules(index, released_before, fail_safe_before);
      released_before  = solver_rst_n;
      fail_safe_before = fail_safe;
    end
    $display(
        "tb_glint_signature_checker_gate: %0d cycles compared with the model, %0d releases, %0d mismatch verdicts, %0d resets in operation, %0d cycles on the solver's bus with %0d reads; every output known in every cycle: %s",
        compared, releases, mismatches, resets, hand_over_cycles, solver_reads,
        error_count == 0 ? "yes" : "no");
    // The vectors' cases must all have shown at the ports.
    if (releases != int'(vector_word(SGATE_WORD_PASSES)) || releases == 0)
      fail(num_cycles, $sformatf(
           "%0d releases, the vectors hold %0d passes", releases, vector_word(SGATE_WORD_PASSES)));
    if (mismatches != int'(vector_word(SGATE_WORD_MISMATCHES)) || mismatches == 0)
      fail(num_cycles, $sformatf(
           "%0d mismatch fail-safes, the vectors hold %0d",
           mismatches,
           vector_word(
               SGATE_WORD_MISMATCHES
           )
           ));
    if (resets != int'(vector_word(SGATE_WORD_RESETS)) || resets == 0)
      fail(num_cycles, $sformatf(
           "%0d resets in operation, the vectors hold %0d", resets, vector_word(SGATE_WORD_RESETS)
           ));
    if (solver_reads == 0) fail(num_cycles, "no solver read reached the store after the pass");
    if (error_count == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      stop_failed($sformatf("%0d errors", error_count));
    end
  end

endmodule
