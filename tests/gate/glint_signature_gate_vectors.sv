// glint_signature_gate_vectors: the signature checker's gate-level vectors
// from the bench's CRC-32 and cycle model, for the Verilator run: a boot cut
// by a reset, a passing boot handing the bus to a random solver, a corrupted
// store and a wrong strap, on the seed of +SEED. +VECTORS_OUT=<file> also
// writes them for the netlist run in Icarus, which cannot run the classes.
module glint_signature_gate_vectors;
  import glint_tb_pkg::glint_rng;
  import glint_signature_bench_pkg::*;
  import glint_signature_gate_pkg::*;

  localparam int unsigned STORE_BYTES = SGATE_STORE_BYTES;
  // The store's bus goes to the solver in cycle 11 + N; the verdict is taken
  // in the compare cycle before it.
  localparam int unsigned CHECK_CYCLES = RELEASE_OVERHEAD + STORE_BYTES;
  localparam int unsigned COMPARE_CYCLE = CHECK_CYCLES - 1;
  localparam int unsigned FIRST_RESET_MIN = 3;
  localparam int unsigned FIRST_RESET_MAX = 6;
  localparam int unsigned RESET_MIN = 1;
  localparam int unsigned RESET_MAX = 4;
  localparam int unsigned SOLVER_RUN_MIN = 64;
  localparam int unsigned SOLVER_RUN_MAX = 128;
  localparam int unsigned FAIL_WATCH_MIN = 40;
  localparam int unsigned FAIL_WATCH_MAX = 80;
  // A solver that reads the store after the pass must reach it this often.
  localparam int unsigned MIN_SOLVER_READS = 16;
  localparam int unsigned IMAGE_CLEAN = 0;
  localparam int unsigned IMAGE_CORRUPT = 1;
  localparam int unsigned SOLVER_ADDRESS_W = 15;

  logic                 [SGATE_WORD_BITS-1:0] vector_mem          [     SGATE_WORDS];
  logic                                       loaded;

  glint_signature_model                       model;
  glint_rng                                   rng;
  image_t                                     images              [SGATE_NUM_IMAGES];
  int unsigned                                num_cycles;
  // since the latest reset release, as the specification numbers them
  int unsigned                                boot_cycle;
  bit                                         in_reset;
  // What the model did in the latest boot, for the checks against the
  // specification's figures.
  int unsigned                                release_at;
  int unsigned                                fail_at;
  int unsigned                                first_read_at;
  bit                   [               31:0] signature_at_end;
  bit                   [                1:0] cause_at_end;
  bit                                         done_at_end;
  int unsigned                                solver_reads;
  // What the vectors hold.
  int unsigned                                passes;
  int unsigned                                mismatches;
  int unsigned                                resets_in_operation;

  function automatic void die(input string message);
    $display("TEST FAILED");
    $fatal(1, "glint_signature_gate_vectors: %s", message);
  endfunction

  // The solver's side: random bad input before the pass (a solver that
  // fetches while it should be in reset), a random bus after it, whose
  // upper address bits are zero whenever it reads (the solver's code
  // address has its upper seven bits zero).
  function automatic void solver_bus(input bit released, output bit [SOLVER_ADDRESS_W-1:0] address,
                                     output bit psen_n);
    psen_n  = rng.next() % 2 == 1;
    address = SOLVER_ADDRESS_W'(rng.next());
    if (released && !psen_n) address = SOLVER_ADDRESS_W'(rng.range(0, SGATE_IMAGE_BYTES - 1));
  endfunction

  // One cycle: the inputs applied in it, the outputs expected in it, and the
  // clock edge that ends it.
  function automatic void cycle(input bit rst_n, input bit [31:0] strap, input int unsigned image);
    logic      [ SGATE_WORD_BITS-1:0] word;
    sig_view_t                        view;
    bit        [SOLVER_ADDRESS_W-1:0] solver_address;
    bit                               solver_psen_n;
    bit        [                 7:0] idle_byte;
    bit        [SOLVER_ADDRESS_W-1:0] store_address;
    bit                               store_psen_n;
    bit        [                 7:0] code_byte;
    if (num_cycles == SGATE_MAX_CYCLES) die($sformatf("more than %0d cycles", SGATE_MAX_CYCLES));
    if (!rst_n) begin
      if (!in_reset && num_cycles != 0) resets_in_operation++;
      model.reset();
      in_reset   = 1'b1;
      boot_cycle = 0;
    end else if (in_reset) begin
      in_reset = 1'b0;
      boot_cycle = 0;
      release_at = NEVER;
      fail_at = NEVER;
      first_read_at = NEVER;
      solver_reads = 0;
    end
    view = model.view(strap);
    solver_bus(view.select, solver_address, solver_psen_n);
    idle_byte = 8'(rng.next());
    // The store sees the solver's bus once the select is high, else the
    // checker's read address (zero-extended) and psen_n.
    if (view.select) begin
      store_address = solver_address;
      store_psen_n  = solver_psen_n;
    end else begin
      store_address = SOLVER_ADDRESS_W'(view.read_address);
      store_psen_n  = view.read_psen_n;
    end
    if (store_psen_n) begin
      code_byte = idle_byte;
    end else begin
      if (store_address >= SOLVER_ADDRESS_W'(SGATE_IMAGE_BYTES))
        die($sformatf("cycle %0d reads address %0h above the store", num_cycles, store_address));
      code_byte = images[image][store_address[7:0]];
      if (view.select) solver_reads++;
    end
    if (rst_n && view.solver_rst_n && release_at == NEVER) release_at = boot_cycle;
    if (rst_n && view.fail_safe && fail_at == NEVER) fail_at = boot_cycle;
    if (rst_n && !view.select && !view.read_psen_n && first_read_at == NEVER)
      first_read_at = boot_cycle;
    if (rst_n && view.verdict == VD_PASS) passes++;
    if (rst_n && view.verdict == VD_MISMATCH) mismatches++;
    word = '0;
    word[SGATE_RST_N] = rst_n;
    word[SGATE_EXPECTED_SIGNATURE+:32] = strap;
    word[SGATE_SOLVER_ADDRESS+:SOLVER_ADDRESS_W] = solver_address;
    word[SGATE_SOLVER_PSEN_N] = solver_psen_n;
    word[SGATE_IDLE_BYTE+:8] = idle_byte;
    word[SGATE_IMAGE] = image == IMAGE_CORRUPT;
    word[SGATE_SOLVER_RST_N] = view.solver_rst_n;
    word[SGATE_STORE_ADDRESS+:SOLVER_ADDRESS_W] = store_address;
    word[SGATE_STORE_PSEN_N] = store_psen_n;
    word[SGATE_SOLVER_CODE+:8] = code_byte;
    word[SGATE_DONE] = view.done;
    word[SGATE_PASS] = view.pass;
    word[SGATE_FAIL_SAFE] = view.fail_safe;
    word[SGATE_CAUSE+:2] = view.cause;
    word[SGATE_SIGNATURE+:32] = view.signature;
    vector_mem[SGATE_CYCLE_BASE+num_cycles] = word;
    signature_at_end = view.signature;
    cause_at_end = view.cause;
    done_at_end = view.done;
    // the edge at the end of the cycle: the store's byte at the checker's
    // own read address, which the engine takes in a read cycle
    if (rst_n) begin
      model.advance(strap, images[image][view.read_address]);
      boot_cycle++;
    end
    num_cycles++;
  endfunction

  // A reset of random length; the strap is random in its first cycle and
  // the boot's own from the second, as a strap read only in the compare.
  function automatic void reset_phase(input int unsigned min_cycles, input int unsigned max_cycles,
                                      input bit [31:0] strap, input int unsigned image);
    int unsigned length;
    length = rng.range(min_cycles, max_cycles);
    cycle(1'b0, rng.next(), image);
    repeat (length - 1) cycle(1'b0, strap, image);
  endfunction

  function automatic void run(input int unsigned cycles, input bit [31:0] strap,
                              input int unsigned image);
    repeat (cycles) cycle(1'b1, strap, image);
  endfunction

  // A whole boot from the model against the specification's figures: a
  // pass releases the solver in cycle 11 + N with the store's CRC-32 as the
  // signature; a mismatch raises fail_safe_o in cycle 11 + N and never
  // releases it.
  function automatic void expect_boot(input bit pass, input bit [31:0] store_crc,
                                      input string what);
    if (first_read_at != FIRST_READ_CYCLE)
      die($sformatf(
          "%s: the model reads the store first in cycle %0d, the specification gives %0d",
          what,
          first_read_at,
          FIRST_READ_CYCLE
          ));
    if (pass) begin
      if (release_at != CHECK_CYCLES || fail_at != NEVER || signature_at_end != store_crc ||
          cause_at_end != CAUSE_NONE)
        die($sformatf(
            "%s: the model released in cycle %0d (fail-safe %0d), signature %08h; the specification gives a release in cycle %0d with %08h",
            what,
            release_at,
            fail_at,
            signature_at_end,
            CHECK_CYCLES,
            store_crc
            ));
      if (release_at > RELEASE_TARGET_256)
        die($sformatf(
            "%s: release in cycle %0d, above the target %0d", what, release_at, RELEASE_TARGET_256
            ));
      if (solver_reads < MIN_SOLVER_READS)
        die($sformatf("%s: only %0d solver reads after the pass", what, solver_reads));
    end else begin
      if (fail_at != CHECK_CYCLES || release_at != NEVER || cause_at_end != CAUSE_MISMATCH ||
          signature_at_end != store_crc || solver_reads != 0)
        die($sformatf(
            "%s: the model failed in cycle %0d with cause %0d, signature %08h, released in %0d; the specification gives a mismatch in cycle %0d with %08h",
            what,
            fail_at,
            cause_at_end,
            signature_at_end,
            release_at,
            CHECK_CYCLES,
            store_crc
            ));
    end
  endfunction

  function automatic void write_image(input int unsigned image);
    for (int unsigned addr = 0; addr < SGATE_IMAGE_BYTES; addr++) begin
      vector_mem[SGATE_IMAGE_BASE+image*SGATE_IMAGE_WORDS+addr/SGATE_BYTES_PER_WORD][(addr%SGATE_BYTES_PER_WORD)*8+:8] =
          images[image][addr];
    end
  endfunction

  initial begin : generate_vectors
    int unsigned        seed;
    string              out_path;
    string              image_kind;
    string              problems        [$];
    bit          [31:0] clean_crc;
    bit          [31:0] corrupt_crc;
    bit          [31:0] wrong_strap;
    int unsigned        corrupt_address;
    int unsigned        corrupt_bit;
    int unsigned        strap_bit;
    int unsigned        cut_cycle;
    loaded = 1'b0;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    foreach (vector_mem[index]) vector_mem[index] = '0;
    // The bench's CRC-32 against the catalogue's check value and the
    // typed-in zlib figures before it computes any expectation.
    self_test(problems);
    foreach (problems[index]) $display("ERROR %s", problems[index]);
    if (problems.size() != 0) die("the bench's CRC-32 disagrees with its known vectors");
    rng = new(seed);
    model = new(STORE_BYTES);
    num_cycles = 0;
    boot_cycle = 0;
    in_reset = 1'b1;
    passes = 0;
    mismatches = 0;
    resets_in_operation = 0;
    release_at = NEVER;
    fail_at = NEVER;
    first_read_at = NEVER;
    solver_reads = 0;
    // The clean store: the route scan on seed 1, random bytes otherwise; the
    // corrupted one differs in one bit of one signed byte.
    if (seed == 1) begin
      image_kind = "route scan";
      images[IMAGE_CLEAN] = route_scan_image();
    end else begin
      image_kind = "random bytes";
      for (int unsigned addr = 0; addr < SGATE_IMAGE_BYTES; addr++) begin
        images[IMAGE_CLEAN][addr] = 8'(rng.next());
      end
    end
    corrupt_address = rng.range(0, STORE_BYTES - 1);
    corrupt_bit = rng.range(0, 7);
    images[IMAGE_CORRUPT] = images[IMAGE_CLEAN];
    images[IMAGE_CORRUPT][corrupt_address][corrupt_bit] =
        ~images[IMAGE_CORRUPT][corrupt_address][corrupt_bit];
    clean_crc = crc_of_image(images[IMAGE_CLEAN], STORE_BYTES);
    corrupt_crc = crc_of_image(images[IMAGE_CORRUPT], STORE_BYTES);
    if (corrupt_crc == clean_crc) die("a one-bit corruption left the CRC-32 unchanged");
    strap_bit   = rng.range(0, 31);
    wrong_strap = clean_crc ^ (32'h1 << strap_bit);
    // From X: reset from time 0.
    reset_phase(FIRST_RESET_MIN, FIRST_RESET_MAX, clean_crc, IMAGE_CLEAN);
    // A boot cut by a reset anywhere from the known-answer test to the
    // compare: no verdict, and the next boot starts again from cycle 0.
    cut_cycle = rng.range(1, COMPARE_CYCLE);
    run(cut_cycle, clean_crc, IMAGE_CLEAN);
    if (done_at_end || release_at != NEVER) die("the cut boot ended before its reset");
    reset_phase(RESET_MIN, RESET_MAX, clean_crc, IMAGE_CLEAN);
    // The passing boot, then the solver's random bus through the mux.
    run(CHECK_CYCLES + rng.range(SOLVER_RUN_MIN, SOLVER_RUN_MAX), clean_crc, IMAGE_CLEAN);
    expect_boot(1'b1, clean_crc, "the clean store");
    // Two failing boots, in an order of the seed: the corrupted store with
    // the clean store's strap, and the clean store with a wrong strap bit.
    for (int unsigned round = 0; round < 2; round++) begin
      if ((round + seed) % 2 == 0) begin
        reset_phase(RESET_MIN, RESET_MAX, clean_crc, IMAGE_CORRUPT);
        run(CHECK_CYCLES + rng.range(FAIL_WATCH_MIN, FAIL_WATCH_MAX), clean_crc, IMAGE_CORRUPT);
        expect_boot(1'b0, corrupt_crc, "the corrupted store");
      end else begin
        reset_phase(RESET_MIN, RESET_MAX, wrong_strap, IMAGE_CLEAN);
        run(CHECK_CYCLES + rng.range(FAIL_WATCH_MIN, FAIL_WATCH_MAX), wrong_strap, IMAGE_CLEAN);
        expect_boot(1'b0, clean_crc, "the wrong strap");
      end
    end
    if (passes != 1 || mismatches != 2 || resets_in_operation != 3)
      die($sformatf(
          "the vectors hold %0d passes, %0d mismatches, %0d resets in operation",
          passes,
          mismatches,
          resets_in_operation
          ));
    write_image(IMAGE_CLEAN);
    write_image(IMAGE_CORRUPT);
    vector_mem[SGATE_WORD_MAGIC] = SGATE_MAGIC;
    vector_mem[SGATE_WORD_SEED] = SGATE_WORD_BITS'(seed);
    vector_mem[SGATE_WORD_CYCLES] = SGATE_WORD_BITS'(num_cycles);
    vector_mem[SGATE_WORD_PASSES] = SGATE_WORD_BITS'(passes);
    vector_mem[SGATE_WORD_MISMATCHES] = SGATE_WORD_BITS'(mismatches);
    vector_mem[SGATE_WORD_RESETS] = SGATE_WORD_BITS'(resets_in_operation);
    if ($value$plusargs("VECTORS_OUT=%s", out_path)) begin
      $writememh(out_path, vector_mem);
      $display("glint_signature_gate_vectors: wrote %s", out_path);
    end
    $display(
        "glint_signature_gate_vectors: seed %0d, %0d cycles; store CRC-32 %08h (%s), corrupted at %02h bit %0d: %08h, wrong strap %08h (bit %0d); first boot cut in cycle %0d",
        seed, num_cycles, clean_crc, image_kind, corrupt_address, corrupt_bit, corrupt_crc,
        wrong_strap, strap_bit, cut_cycle);
    loaded = 1'b1;
  end

endmodule
