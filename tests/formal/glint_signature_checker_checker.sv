// glint_signature_checker_checker: the key control properties of the boot-time
// program-store signature checker, bound into glint_signature_checker. Each is
// written twice: a one-expression clocked assertion (prove_*) that SymbiYosys
// proves and concurrent SVA (sva_*) that the Verilator regression runs. The
// expectations come from the specification, kept in a cycle model of its own.
`include "glint_assert.svh"

// One-expression form, the only one read_slang accepts. The simulator runs
// it as well, so both forms are exercised by the same tests.
`define GLINT_PROVE(name, expr) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) (expr)) \
    else $error("%m: assertion %s failed", `"name`");

// The same for the wire and the reset values, which hold in reset too.
`define GLINT_PROVE_ALWAYS(name, expr) \
  name : assert property (@(posedge clk_i) (expr)) \
    else $error("%m: assertion %s failed", `"name`");

// Concurrent form that is not disabled in reset; like GLINT_ASSERT, not read
// in synthesis, which is how read_slang reads the checker for the proofs.
`ifdef SYNTHESIS
`define GLINT_ASSERT_ALWAYS(name, prop)
`else
`define GLINT_ASSERT_ALWAYS(name, prop) \
  name : assert property (@(posedge clk_i) (prop)) \
    else $error("%m: assertion %s failed", `"name`");
`endif

module glint_signature_checker_checker #(
    parameter int unsigned STORE_BYTES = 256
) (
    input logic        clk_i,
    input logic        rst_ni,
    // Ports of glint_signature_checker (its outputs arrive here as inputs).
    input logic [31:0] expected_signature_i,
    input logic [14:0] solver_address_i,
    input logic        solver_psen_n_i,
    input logic [ 7:0] solver_code_i,
    input logic        solver_rst_n_i,
    input logic [14:0] store_address_i,
    input logic        store_psen_n_i,
    input logic [ 7:0] store_code_i,
    input logic        done_i,
    input logic        pass_i,
    input logic        fail_safe_i,
    input logic [ 1:0] cause_i,
    input logic [31:0] signature_i,
    // Observation points of the specification.
    input logic [ 2:0] state_i,
    input logic [ 3:0] kat_index_i,
    input logic [ 7:0] kat_byte_i,
    input logic        kat_select_i,
    input logic [ 7:0] engine_byte_i,
    input logic        engine_step_i,
    input logic        engine_init_i,
    input logic [31:0] crc_value_i,
    input logic [ 1:0] verdict_i,
    input logic [15:0] check_bus_i,
    input logic        bus_select_i
);

  // ---------------------------------------------------------------------------
  // Figures and encodings of the specification, typed in (Sequence, Signature,
  // Unit interfaces): N = STORE_BYTES, cycle 0 the first after rst_ni rises.
  // ---------------------------------------------------------------------------

  localparam int unsigned N = STORE_BYTES;
  localparam int unsigned KAT_BYTES = 9;
  localparam int unsigned KAT_LAST_CYCLE = KAT_BYTES - 1;
  localparam int unsigned KAT_CHECK_CYCLE = KAT_BYTES;
  localparam int unsigned FIRST_READ_CYCLE = KAT_CHECK_CYCLE + 1;
  localparam int unsigned LAST_READ_CYCLE = FIRST_READ_CYCLE + N - 1;
  localparam int unsigned COMPARE_CYCLE = FIRST_READ_CYCLE + N;
  // 11 + N: the release, done_o and pass_o from this cycle (Release cycle).
  localparam int unsigned RELEASE_CYCLE = COMPARE_CYCLE + 1;
  // A known-answer failure shows from cycle 10.
  localparam int unsigned KAT_FAIL_CYCLE = KAT_CHECK_CYCLE + 1;
  // The cycle count holds here: any cycle after the release cycle.
  localparam int unsigned LATER_CYCLE = RELEASE_CYCLE + 1;
  localparam int unsigned CYCLE_W = $clog2(LATER_CYCLE + 1);

  typedef logic [CYCLE_W-1:0] cycle_t;
  typedef logic [7:0] read_address_t;
  typedef logic [14:0] code_address_t;
  typedef logic [3:0] kat_index_t;
  typedef logic [31:0] crc_t;
  typedef logic [1:0] code_t;
  typedef logic [2:0] state_code_t;
  typedef logic [7:0] byte_t;

  localparam cycle_t CYCLE_KAT_LAST = cycle_t'(KAT_LAST_CYCLE);
  localparam cycle_t CYCLE_KAT_CHECK = cycle_t'(KAT_CHECK_CYCLE);
  localparam cycle_t CYCLE_FIRST_READ = cycle_t'(FIRST_READ_CYCLE);
  localparam cycle_t CYCLE_LAST_READ = cycle_t'(LAST_READ_CYCLE);
  localparam cycle_t CYCLE_COMPARE = cycle_t'(COMPARE_CYCLE);
  localparam cycle_t CYCLE_RELEASE = cycle_t'(RELEASE_CYCLE);
  localparam cycle_t CYCLE_KAT_FAIL = cycle_t'(KAT_FAIL_CYCLE);
  localparam cycle_t CYCLE_LATER = cycle_t'(LATER_CYCLE);
  localparam cycle_t CYCLE_ONE = cycle_t'(1);

  localparam read_address_t ADDRESS_FIRST = '0;
  localparam read_address_t ADDRESS_LAST = read_address_t'(N - 1);
  localparam code_address_t CODE_ADDRESS_ZERO = '0;
  localparam code_address_t CODE_ADDRESS_LAST = code_address_t'(N - 1);
  localparam code_address_t CODE_ADDRESS_ONE = code_address_t'(1);
  localparam kat_index_t KAT_INDEX_LAST = kat_index_t'(KAT_LAST_CYCLE);
  // The check string "123456789": byte j is the ASCII digit j + 1.
  localparam byte_t KAT_CHAR_FIRST = 8'h31;
  localparam crc_t KAT_RESULT = 32'hCBF4_3926;
  localparam crc_t CRC_EMPTY = 32'h0000_0000;
  localparam crc_t SIGNATURE_NONE = 32'h0000_0000;

  localparam state_code_t SEQ_KAT = 3'd0;
  localparam state_code_t SEQ_KAT_CHECK = 3'd1;
  localparam state_code_t SEQ_READ = 3'd2;
  localparam state_code_t SEQ_COMPARE = 3'd3;
  localparam state_code_t SEQ_PASS = 3'd4;
  localparam state_code_t SEQ_FAIL = 3'd5;
  localparam code_t VERDICT_NONE = 2'd0;
  localparam code_t VERDICT_PASS = 2'd1;
  localparam code_t VERDICT_KAT = 2'd2;
  localparam code_t VERDICT_MISMATCH = 2'd3;
  localparam code_t CAUSE_NONE = 2'd0;
  localparam code_t CAUSE_KAT = 2'd1;
  localparam code_t CAUSE_MISMATCH = 2'd2;
  localparam code_t CAUSE_UNUSED = 2'd3;
  localparam logic PSEN_IDLE = 1'b1;
  localparam logic PSEN_READ = 1'b0;

`ifdef FORMAL
  // The only assumption. The specification numbers cycles from the first
  // reset release and leaves the state before it undefined: resetting the
  // block is the integrator's duty. After that first cycle rst_ni is free (a
  // reset is legal in any cycle), and so are expected_signature_i, the
  // store's byte and the solver's bus: any strap, store and solver.
  logic first_cycle_q = 1'b1;
  always_ff @(posedge clk_i) begin
    first_cycle_q <= 1'b0;
  end
  always_comb begin
    if (first_cycle_q) begin
      assume_reset_first : assume (!rst_ni);
    end
  end
`endif

  // ---------------------------------------------------------------------------
  // The cycle model (Sequence, Known-answer test, Compare, pass and fail):
  // the cycle since the latest release, and the check's outcome. The
  // verdicts read the register as the design shows it (crc_value), so the
  // control properties hold whatever the engine computes.
  // ---------------------------------------------------------------------------

  cycle_t cycle_q;
  logic   passed_q;
  logic   kat_failed_q;
  logic   mismatched_q;
  logic   kat_passed_q;
  crc_t   verdict_crc_q;
  crc_t   kat_crc_q;
  logic   checking;
  logic   failed;
  logic   in_kat;
  logic   in_kat_check;
  logic   in_read;
  logic   in_compare;
  logic   kat_right;
  logic   store_match;
  code_t  spec_verdict;

  assign failed       = kat_failed_q || mismatched_q;
  assign checking     = !passed_q && !failed;
  assign in_kat       = checking && (cycle_q <= CYCLE_KAT_LAST);
  assign in_kat_check = checking && (cycle_q == CYCLE_KAT_CHECK);
  assign in_read      = checking && (cycle_q >= CYCLE_FIRST_READ) && (cycle_q <= CYCLE_LAST_READ);
  assign in_compare   = checking && (cycle_q == CYCLE_COMPARE);
  assign kat_right    = (crc_value_i == KAT_RESULT);
  assign store_match  = (crc_value_i == expected_signature_i);

  always_comb begin
    spec_verdict = VERDICT_NONE;
    if (in_kat_check && !kat_right) begin
      spec_verdict = VERDICT_KAT;
    end else if (in_compare) begin
      spec_verdict = store_match ? VERDICT_PASS : VERDICT_MISMATCH;
    end
  end

  // What the design must show in this cycle.
  state_code_t   spec_state;
  kat_index_t    spec_kat_index;
  byte_t         spec_kat_byte;
  byte_t         spec_engine_byte;
  read_address_t spec_read_address;
  logic          spec_psen_n;
  code_address_t spec_store_address;
  logic          spec_store_psen_n;
  code_t         spec_cause;

  always_comb begin
    if (passed_q) begin
      spec_state = SEQ_PASS;
    end else if (failed) begin
      spec_state = SEQ_FAIL;
    end else if (in_kat) begin
      spec_state = SEQ_KAT;
    end else if (in_kat_check) begin
      spec_state = SEQ_KAT_CHECK;
    end else if (in_read) begin
      spec_state = SEQ_READ;
    end else begin
      spec_state = SEQ_COMPARE;
    end
  end

  // The index counts 0 .. 8 and holds at 8; byte j of the string at index j.
  assign spec_kat_index = (cycle_q >= CYCLE_KAT_LAST) ? KAT_INDEX_LAST : kat_index_t'(cycle_q);
  assign spec_kat_byte = KAT_CHAR_FIRST + byte_t'(spec_kat_index);
  // The engine folds the string in the known-answer test, the store's byte
  // otherwise (the byte mux).
  assign spec_engine_byte = in_kat ? spec_kat_byte : store_code_i;

  // Address c - 10 in the read, held at N - 1 after it; 0 before it and
  // after a known-answer failure. psen_n low exactly in the read cycles.
  // Modulo 256, exact in the read, where c - 10 is at most 255.
  read_address_t read_offset;
  assign read_offset = read_address_t'(cycle_q) - read_address_t'(CYCLE_FIRST_READ);
  always_comb begin
    if ((cycle_q < CYCLE_FIRST_READ) || kat_failed_q) begin
      spec_read_address = ADDRESS_FIRST;
    end else if (cycle_q >= CYCLE_LAST_READ) begin
      spec_read_address = ADDRESS_LAST;
    end else begin
      spec_read_address = read_offset;
    end
  end
  assign spec_psen_n = in_read ? PSEN_READ : PSEN_IDLE;

  // The store sees the checker's request until the pass, the solver's after
  // it (Code bus).
  assign spec_store_address = passed_q ? solver_address_i : code_address_t'(spec_read_address);
  assign spec_store_psen_n = passed_q ? solver_psen_n_i : spec_psen_n;

  assign spec_cause = kat_failed_q ? CAUSE_KAT : (mismatched_q ? CAUSE_MISMATCH : CAUSE_NONE);

  // A read of the store by the checker: psen_n low before the pass.
  logic check_read;
  assign check_read = !store_psen_n_i && !passed_q;

  // The status the check leaves, held until reset once done_o is high.
  typedef struct packed {
    logic  solver_rst_n;
    logic  done;
    logic  pass;
    logic  fail_safe;
    code_t cause;
    crc_t  signature;
  } status_t;

  status_t status;
  assign status = '{
          solver_rst_n: solver_rst_n_i,
          done: done_i,
          pass: pass_i,
          fail_safe: fail_safe_i,
          cause: cause_i,
          signature: signature_i
      };

  // ---------------------------------------------------------------------------
  // The checker's state: the model and the previous cycle's values that the
  // one-expression forms compare with (the twins use $past instead).
  // ---------------------------------------------------------------------------

  logic          release_prev_q;
  logic          pass_verdict_prev_q;
  logic          decided_prev_q;
  logic          done_prev_q;
  logic          select_prev_q;
  logic          check_read_prev_q;
  code_address_t store_address_prev_q;
  logic          engine_idle_prev_q;
  crc_t          crc_prev_q;
  status_t       status_prev_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle_q              <= '0;
      passed_q             <= 1'b0;
      kat_failed_q         <= 1'b0;
      mismatched_q         <= 1'b0;
      kat_passed_q         <= 1'b0;
      verdict_crc_q        <= SIGNATURE_NONE;
      kat_crc_q            <= CRC_EMPTY;
      release_prev_q       <= 1'b0;
      pass_verdict_prev_q  <= 1'b0;
      decided_prev_q       <= 1'b0;
      done_prev_q          <= 1'b0;
      select_prev_q        <= 1'b0;
      check_read_prev_q    <= 1'b0;
      store_address_prev_q <= CODE_ADDRESS_ZERO;
      engine_idle_prev_q   <= 1'b0;
      crc_prev_q           <= CRC_EMPTY;
      status_prev_q        <= '0;
    end else begin
      cycle_q              <= (cycle_q == CYCLE_LATER) ? CYCLE_LATER : cycle_q + CYCLE_ONE;
      passed_q             <= passed_q || (spec_verdict == VERDICT_PASS);
      kat_failed_q         <= kat_failed_q || (spec_verdict == VERDICT_KAT);
      mismatched_q         <= mismatched_q || (spec_verdict == VERDICT_MISMATCH);
      kat_passed_q         <= kat_passed_q || (in_kat_check && kat_right);
      verdict_crc_q        <= (spec_verdict != VERDICT_NONE) ? crc_value_i : verdict_crc_q;
      kat_crc_q            <= in_kat_check ? crc_value_i : kat_crc_q;
      release_prev_q       <= solver_rst_n_i;
      pass_verdict_prev_q  <= (verdict_i == VERDICT_PASS);
      decided_prev_q       <= (spec_verdict != VERDICT_NONE);
      done_prev_q          <= done_i;
      select_prev_q        <= bus_select_i;
      check_read_prev_q    <= check_read;
      store_address_prev_q <= store_address_i;
      engine_idle_prev_q   <= in_compare || !checking;
      crc_prev_q           <= crc_value_i;
      status_prev_q        <= status;
    end
  end

  // The model's own consistency: one outcome at most, each in its cycles
  // (the induction of every group uses it).
  logic model_consistent;
  assign model_consistent = (cycle_q <= CYCLE_LATER) &&
      ({1'b0, passed_q} + {1'b0, kat_failed_q} + {1'b0, mismatched_q} <= 2'd1) &&
      (!checking || (cycle_q <= CYCLE_COMPARE)) &&
      (!(passed_q || mismatched_q) || (cycle_q >= CYCLE_RELEASE)) &&
      (!kat_failed_q || (cycle_q >= CYCLE_KAT_FAIL)) &&
      (kat_passed_q == ((cycle_q >= CYCLE_FIRST_READ) && !kat_failed_q));

  // ---------------------------------------------------------------------------
  // 1. Sequence: the observation nets follow the specification's sequence,
  // cycle by cycle from each release (a reset mid-check restarts it), and
  // every output is at its reset value in reset. Proved in every task: the
  // other groups' induction uses these as lemmas.
  // ---------------------------------------------------------------------------

  `GLINT_PROVE(prove_seq_model, model_consistent)
  `GLINT_ASSERT(sva_seq_model, 1'b1 |-> model_consistent)

  `GLINT_PROVE(prove_seq_state, state_i == spec_state)
  `GLINT_ASSERT(sva_seq_state, 1'b1 |-> (state_i == spec_state))

  `GLINT_PROVE(prove_seq_kat_source,
               (kat_index_i == spec_kat_index) && (kat_byte_i == spec_kat_byte))
  `GLINT_ASSERT(sva_seq_kat_source,
                1'b1 |-> ((kat_index_i == spec_kat_index) && (kat_byte_i == spec_kat_byte)))

  `GLINT_PROVE(
      prove_seq_engine_controls,
      (engine_step_i == (in_kat || in_read)) && (kat_select_i == in_kat) && (engine_init_i == (in_kat_check && kat_right)) && (engine_byte_i == spec_engine_byte))
  `GLINT_ASSERT(
      sva_seq_engine_controls,
      1'b1 |-> ((engine_step_i == (in_kat || in_read)) && (kat_select_i == in_kat) && (engine_init_i == (in_kat_check && kat_right)) && (engine_byte_i == spec_engine_byte)))

  `GLINT_PROVE(prove_seq_verdict, verdict_i == spec_verdict)
  `GLINT_ASSERT(sva_seq_verdict, 1'b1 |-> (verdict_i == spec_verdict))

  `GLINT_PROVE(prove_seq_check_bus,
               check_bus_i == {code_address_t'(spec_read_address), spec_psen_n})
  `GLINT_ASSERT(sva_seq_check_bus,
                1'b1 |-> (check_bus_i == {code_address_t'(spec_read_address), spec_psen_n}))

  // Reset: every flop at its reset value (the specification's reset table)
  // as soon as rst_ni is low, without a clock edge: the proofs model the
  // asynchronous reset by the reset value on the flop's output in every
  // cycle with rst_ni low, so a flop with a synchronous reset fails here.
  logic at_reset_values;
  assign at_reset_values = (state_i == SEQ_KAT) && (kat_index_i == '0) &&
      (check_bus_i == {CODE_ADDRESS_ZERO, PSEN_IDLE}) && !bus_select_i && !solver_rst_n_i &&
      (store_address_i == CODE_ADDRESS_ZERO) && (store_psen_n_i == PSEN_IDLE) && !done_i &&
      !pass_i && !fail_safe_i && (cause_i == CAUSE_NONE) && (signature_i == SIGNATURE_NONE);

  `GLINT_PROVE_ALWAYS(prove_seq_reset_values, rst_ni || at_reset_values)
  `GLINT_ASSERT_ALWAYS(sva_seq_reset_values, !rst_ni |-> at_reset_values)

  // ---------------------------------------------------------------------------
  // 2. Release: the solver's reset is released exactly from the cycle after
  // a pass verdict, in cycle 11 + N, and only after a pass, which comes only
  // in the compare cycle with the register equal to expected_signature_i
  // after a known-answer test that left the catalogue's CBF43926h (Release
  // cycle, Compare, pass and fail).
  // ---------------------------------------------------------------------------

  `GLINT_PROVE(prove_release_exact, solver_rst_n_i == passed_q)
  `GLINT_ASSERT(sva_release_exact, 1'b1 |-> (solver_rst_n_i == passed_q))

  `GLINT_PROVE(prove_release_cycle, !solver_rst_n_i || release_prev_q || (cycle_q == CYCLE_RELEASE))
  `GLINT_ASSERT(sva_release_cycle, $rose(solver_rst_n_i) |-> (cycle_q == CYCLE_RELEASE))

  `GLINT_PROVE(prove_release_after_pass, !solver_rst_n_i || release_prev_q || pass_verdict_prev_q)
  `GLINT_ASSERT(sva_release_after_pass, $rose(solver_rst_n_i) |-> $past(verdict_i == VERDICT_PASS))

  `GLINT_PROVE(prove_release_pass_in_compare,
               (verdict_i != VERDICT_PASS) || (in_compare && kat_passed_q && store_match))
  `GLINT_ASSERT(
      sva_release_pass_in_compare,
      (verdict_i == VERDICT_PASS) |-> ((cycle_q == CYCLE_COMPARE) && (crc_value_i == expected_signature_i) && (kat_crc_q == KAT_RESULT)))

  `GLINT_PROVE(prove_release_with_pass, !solver_rst_n_i || (pass_i && !fail_safe_i))
  `GLINT_ASSERT(sva_release_with_pass, solver_rst_n_i |-> (pass_i && !fail_safe_i))

  // ---------------------------------------------------------------------------
  // 3. Status: the outputs of each outcome, pass_o and fail_safe_o never
  // both, fail_safe_o with its cause, done_o from cycle 10 or 11 + N, the
  // signature the verdict was taken on, and everything held once done_o is
  // high (Causes, Status outputs).
  // ---------------------------------------------------------------------------

  `GLINT_PROVE(
      prove_status_exact,
      (done_i == !checking) && (pass_i == passed_q) && (fail_safe_i == failed) && (cause_i == spec_cause) && (checking ? (signature_i == SIGNATURE_NONE) : (signature_i == verdict_crc_q)))
  `GLINT_ASSERT(
      sva_status_exact,
      1'b1 |-> ((done_i == !checking) && (pass_i == passed_q) && (fail_safe_i == failed) && (cause_i == spec_cause) && (checking ? (signature_i == SIGNATURE_NONE) : (signature_i == verdict_crc_q))))

  `GLINT_PROVE(
      prove_status_exclusive,
      !(pass_i && fail_safe_i) && (done_i == (pass_i || fail_safe_i)) && (cause_i != CAUSE_UNUSED) && ((cause_i != CAUSE_NONE) == fail_safe_i))
  `GLINT_ASSERT(
      sva_status_exclusive,
      1'b1 |-> (!(pass_i && fail_safe_i) && (done_i == (pass_i || fail_safe_i)) && (cause_i != CAUSE_UNUSED) && ((cause_i != CAUSE_NONE) == fail_safe_i)))

  `GLINT_PROVE(prove_status_sticky, !done_prev_q || (status == status_prev_q))
  `GLINT_ASSERT(sva_status_sticky, done_i |=> (status == $past(status)))

  `GLINT_PROVE(
      prove_status_done_cycle,
      !done_i || done_prev_q || ((cycle_q == CYCLE_KAT_FAIL) && (cause_i == CAUSE_KAT)) || ((cycle_q == CYCLE_RELEASE) && (cause_i != CAUSE_KAT)))
  `GLINT_ASSERT(
      sva_status_done_cycle,
      $rose(done_i)
      |-> (((cycle_q == CYCLE_KAT_FAIL) && (cause_i == CAUSE_KAT)) || ((cycle_q == CYCLE_RELEASE) && (cause_i != CAUSE_KAT))))

  `GLINT_PROVE(prove_status_signature_load, !decided_prev_q || (signature_i == crc_prev_q))
  `GLINT_ASSERT(sva_status_signature_load, (spec_verdict != VERDICT_NONE) |=> (signature_i == $past
                                           (crc_value_i)))

  // ---------------------------------------------------------------------------
  // 4. Code bus: the store sees the checker's request until the pass and the
  // solver's after it, the select static from then on; no store read before
  // the known-answer test has passed; the reads at 0 .. N - 1 in order, one
  // per clock; the code byte a plain wire (Code bus, Store read).
  // ---------------------------------------------------------------------------

  `GLINT_PROVE(prove_bus_exact,
               (store_address_i == spec_store_address) && (store_psen_n_i == spec_store_psen_n))
  `GLINT_ASSERT(
      sva_bus_exact,
      1'b1 |-> ((store_address_i == spec_store_address) && (store_psen_n_i == spec_store_psen_n)))

  `GLINT_PROVE(prove_bus_select, (bus_select_i == passed_q) && (solver_rst_n_i == bus_select_i))
  `GLINT_ASSERT(sva_bus_select,
                1'b1 |-> ((bus_select_i == passed_q) && (solver_rst_n_i == bus_select_i)))

  `GLINT_PROVE(prove_bus_select_static, !select_prev_q || bus_select_i)
  `GLINT_ASSERT(sva_bus_select_static, bus_select_i |=> bus_select_i)

  `GLINT_PROVE(
      prove_bus_solver_after_pass,
      !pass_i || ((store_address_i == solver_address_i) && (store_psen_n_i == solver_psen_n_i)))
  `GLINT_ASSERT(
      sva_bus_solver_after_pass,
      pass_i |-> ((store_address_i == solver_address_i) && (store_psen_n_i == solver_psen_n_i)))

  `GLINT_PROVE(prove_bus_no_read_before_kat, !check_read || kat_passed_q)
  `GLINT_ASSERT(sva_bus_no_read_before_kat, check_read |-> kat_passed_q)

  // The first read at address 0, each next one at the next address, never
  // one at or above N.
  `GLINT_PROVE(
      prove_bus_read_order,
      !check_read || ((store_address_i <= CODE_ADDRESS_LAST) && (check_read_prev_q ? (store_address_i == store_address_prev_q + CODE_ADDRESS_ONE) : (store_address_i == CODE_ADDRESS_ZERO))))
  `GLINT_ASSERT(sva_bus_read_order, check_read |-> ((store_address_i <= CODE_ADDRESS_LAST) && ($past
                                    (check_read) ? (store_address_i == $past(store_address_i)
                                    + CODE_ADDRESS_ONE) : (store_address_i == CODE_ADDRESS_ZERO))))

  // A read below N - 1 is followed by the next one, the read of N - 1 by none.
  `GLINT_PROVE(prove_bus_read_continues,
               !check_read_prev_q || (check_read == (store_address_prev_q != CODE_ADDRESS_LAST)))
  `GLINT_ASSERT(sva_bus_read_continues, check_read |=> (check_read == ($past(store_address_i)
                                        != CODE_ADDRESS_LAST)))

  `GLINT_PROVE_ALWAYS(prove_bus_code_wire, solver_code_i == store_code_i)
  `GLINT_ASSERT_ALWAYS(sva_bus_code_wire, 1'b1 |-> (solver_code_i == store_code_i))

  // ---------------------------------------------------------------------------
  // 5. Engine: the register is 00000000h in reset and in the first read
  // cycle (the init after a right known answer), and holds from the compare
  // on (CRC register, Sequence). Not in the proofs with a free register.
  // ---------------------------------------------------------------------------

  // From the second clock edge in reset: the specification's fault injection
  // releases its force on the register in reset, and the register, like a
  // stuck flop, shows its reset value only from the next edge on.
  logic rst_low_prev_q;
  logic held_in_reset;
  always_ff @(posedge clk_i) begin
    rst_low_prev_q <= !rst_ni;
  end
  assign held_in_reset = !rst_ni && rst_low_prev_q;

  `GLINT_PROVE_ALWAYS(prove_engine_reset_value, !held_in_reset || (crc_value_i == CRC_EMPTY))
  `GLINT_ASSERT_ALWAYS(sva_engine_reset_value, (!rst_ni ##1 !rst_ni) |-> (crc_value_i == CRC_EMPTY))

  `GLINT_PROVE(prove_engine_init,
               !(checking && (cycle_q == CYCLE_FIRST_READ)) || (crc_value_i == CRC_EMPTY))
  `GLINT_ASSERT(sva_engine_init,
                (checking && (cycle_q == CYCLE_FIRST_READ)) |-> (crc_value_i == CRC_EMPTY))

  `GLINT_PROVE(prove_engine_hold, !engine_idle_prev_q || (crc_value_i == crc_prev_q))
  `GLINT_ASSERT(sva_engine_hold, (in_compare || !checking) |=> $stable(crc_value_i))

`ifdef FORMAL
  // ---------------------------------------------------------------------------
  // Reachability of the antecedents, so that no proof above holds vacuously:
  // a pass and each fail cause, a solver read through the mux, and a reset
  // in the store read followed by a pass. The known-answer failure needs
  // the free register of the cover task that cuts it.
  // ---------------------------------------------------------------------------

  // Kept through reset: whether rst_ni fell in a read cycle.
  logic read_prev_any_q = 1'b0;
  logic reset_in_read_q = 1'b0;
  always_ff @(posedge clk_i) begin
    read_prev_any_q <= rst_ni && in_read;
    reset_in_read_q <= reset_in_read_q || (!rst_ni && read_prev_any_q);
  end

  cover_pass :
  cover property (@(posedge clk_i) rst_ni && (spec_verdict == VERDICT_PASS));
  cover_mismatch :
  cover property (@(posedge clk_i) rst_ni && (spec_verdict == VERDICT_MISMATCH));
  cover_kat_fail :
  cover property (@(posedge clk_i) rst_ni && (spec_verdict == VERDICT_KAT));
  cover_kat_cause :
  cover property (@(posedge clk_i) rst_ni && fail_safe_i && (cause_i == CAUSE_KAT));
  cover_mismatch_cause :
  cover property (@(posedge clk_i) rst_ni && fail_safe_i && (cause_i == CAUSE_MISMATCH));
  cover_release :
  cover property (@(posedge clk_i) rst_ni && solver_rst_n_i && !release_prev_q);
  cover_last_read :
  cover property (@(posedge clk_i) rst_ni && check_read && (store_address_i == CODE_ADDRESS_LAST));
  cover_solver_read :
  cover property (@(posedge clk_i) rst_ni && pass_i && !store_psen_n_i);
  cover_pass_after_reset_in_read :
  cover property (@(posedge clk_i) rst_ni && reset_in_read_q && (spec_verdict == VERDICT_PASS));
`endif

endmodule

`undef GLINT_PROVE
`undef GLINT_PROVE_ALWAYS
`undef GLINT_ASSERT_ALWAYS
