// tb_glint_lockstep_gate: gate-level test of the lockstep comparator, its
// netlist in Icarus and its RTL in Verilator, between two solvers with their
// own store copies. A clean route scan with a requested self-test, then a
// reset and one corruption that must trip: every output of every cycle must
// be the cycle model's, every flit the instruction-set model's, and every
// output known from the reset release on, started from X.
module tb_glint_lockstep_gate;
  import glint_lockstep_gate_pkg::*;

  localparam int unsigned CLK_HALF = 10;  // 20 ns, the 50 MHz clock
  // Inputs change this long after the edge, the specification's input
  // budget, so that no flop of a netlist with unit delays races the bench.
  localparam int unsigned INPUT_DELAY = 4;
  localparam int unsigned RESET_CYCLES = 4;
  localparam int unsigned DELAY_CYCLES = LSG_DELAY_CYCLES;
  localparam int unsigned RELEASE_LATENCY = DELAY_CYCLES + 1;
  // Long enough to see a stray flit after the last one.
  localparam int unsigned QUIET_CYCLES = 64;
  localparam int unsigned AFTER_TRIP_CYCLES = 40;
  // A corruption waits at most this long for its condition.
  localparam int unsigned CONDITION_LIMIT = 2000;
  localparam int unsigned MAX_ERRORS = 20;
  // The solvers are built with the default parameters.
  localparam int unsigned IN_CREDITS = 4;
  // An illegal opcode: what a store drives while its solver does not fetch.
  localparam logic [7:0] TRAP = 8'hA5;
  // Bundle bits, from the comparator's specification (The primary's bundle).
  localparam int unsigned OBS_W = 35;
  localparam int unsigned FAIL_SAFE_BIT = 0;
  localparam int unsigned OUT_VALID_BIT = 1;
  localparam int unsigned OUT_DATA_LSB = 2;
  localparam int unsigned IN_CREDIT_BIT = 10;
  localparam int unsigned ADDRESS_LSB = 11;
  localparam int unsigned PSEN_N_BIT = 26;
  localparam int unsigned CODE_LSB = 27;
  // Causes of the specification's cause register.
  localparam logic [3:0] CAUSE_PRI_FS = 4'd1;
  localparam logic [3:0] CAUSE_MM_FS = 4'd2;
  localparam logic [3:0] CAUSE_MM_CB = 4'd3;
  localparam logic [3:0] CAUSE_MM_IC = 4'd4;
  localparam logic [3:0] CAUSE_MM_OC = 4'd5;
  localparam logic [5:0] SELFTEST_BIT_NONE = 6'h3F;

  logic                          clk;
  logic                          rst_n;
  logic                          in_valid;
  logic        [            7:0] in_data;
  logic                          in_credit;
  logic                          out_valid;
  logic        [            7:0] out_data;
  logic                          out_credit;
  logic                          fail_safe;
  logic        [            3:0] cause;
  logic                          selftest_req;
  logic                          selftest_done;
  logic                          selftest_pass;
  logic        [            5:0] selftest_bit;

  // Each solver's port group.
  logic                          primary_rst_n;
  logic                          primary_in_valid;
  logic        [            7:0] primary_in_data;
  logic                          primary_out_credit;
  logic                          primary_in_credit;
  logic                          primary_out_valid;
  logic        [            7:0] primary_out_data;
  logic                          primary_fail_safe;
  logic        [           14:0] primary_address;
  logic                          primary_psen_n;
  logic        [            7:0] primary_code;
  logic                          shadow_rst_n;
  // The shadow's reset as the shadow solver receives it, a copy of
  // shadow_rst_no in the same time step: a bench net that the solver's flops
  // use asynchronously and its assertions on the clock.
  /* verilator lint_off SYNCASYNCNET */
  logic                          shadow_solver_rst_n;
  /* verilator lint_on SYNCASYNCNET */
  logic                          shadow_in_valid;
  logic        [            7:0] shadow_in_data;
  logic                          shadow_out_credit;
  logic                          shadow_in_credit;
  logic                          shadow_out_valid;
  logic        [            7:0] shadow_out_data;
  logic                          shadow_fail_safe;
  logic        [           14:0] shadow_address;
  logic                          shadow_psen_n;
  logic        [            7:0] shadow_code;

  // What each solver drives, as a bundle; what the comparator sees of it,
  // later by the input budget and with the bench's corruption mask.
  logic        [      OBS_W-1:0] primary_bundle;
  logic        [      OBS_W-1:0] shadow_bundle;
  logic        [      OBS_W-1:0] primary_late;
  logic        [      OBS_W-1:0] shadow_late;
  logic        [      OBS_W-1:0] primary_mask;
  logic        [      OBS_W-1:0] shadow_mask;
  logic        [      OBS_W-1:0] primary_seen;
  logic        [      OBS_W-1:0] shadow_seen;

  logic        [            7:0] store               [LSG_STORE_BYTES];
  logic        [            7:0] in_flits            [     LSG_MAX_IN];
  int unsigned                   send_gaps           [     LSG_MAX_IN];
  logic        [            7:0] expected_flits      [    LSG_MAX_OUT];
  int unsigned                   credit_holds        [    LSG_MAX_OUT];
  int unsigned                   credit_due          [    LSG_MAX_OUT];
  logic        [LSG_TRACE_W-1:0] trace_seen          [ LSG_MAX_CYCLES];
  // Cycles in which the primary sent a flit, not yet released.
  int unsigned                   primary_sent        [    LSG_MAX_OUT];

  int unsigned                   segment;
  int unsigned                   num_in;
  int unsigned                   num_out;
  int unsigned                   cycle_count;
  int unsigned                   error_count;
  int unsigned                   sent_count;
  int unsigned                   sender_credits;
  int unsigned                   next_send_cycle;
  int unsigned                   received_count;
  int unsigned                   returned_count;
  int unsigned                   primary_sent_count;
  int unsigned                   released_after_trip;
  logic                          fail_safe_seen;
  int unsigned                   fail_safe_cycle;
  logic                          pass_seen_last;
  int unsigned                   pass_rises;
  int unsigned                   first_pass_cycle;
  logic                          in_valid_next;
  logic        [            7:0] in_data_next;
  logic                          out_credit_next;
  string                         test_name;
  int unsigned                   seed;

  glint_lockstep_gate_vectors u_vectors (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .segment_i     (segment),
      .in_valid_i    (in_valid),
      .in_data_i     (in_data),
      .out_credit_i  (out_credit),
      .selftest_req_i(selftest_req),
      .primary_obs_i (primary_seen),
      .shadow_obs_i  (shadow_seen)
  );

  initial begin
    clk = 1'b0;
    forever #(CLK_HALF) clk = ~clk;
  end

  // Two copies of one program: asynchronous stores, the byte at address_o
  // while psen_n_o is low.
  assign primary_code = (primary_psen_n === 1'b0) ? store[primary_address[7:0]] : TRAP;
  assign shadow_code  = (shadow_psen_n === 1'b0) ? store[shadow_address[7:0]] : TRAP;

  glint_solver u_primary (
      .clk_i       (clk),
      .rst_ni      (primary_rst_n),
      .address_o   (primary_address),
      .psen_n_o    (primary_psen_n),
      .code_i      (primary_code),
      .in_valid_i  (primary_in_valid),
      .in_data_i   (primary_in_data),
      .in_credit_o (primary_in_credit),
      .out_valid_o (primary_out_valid),
      .out_data_o  (primary_out_data),
      .out_credit_i(primary_out_credit),
      .fail_safe_o (primary_fail_safe)
  );

  // rst_n wakes the copy too, so that it follows a shadow_rst_no that starts
  // low and never changes.
  always @(shadow_rst_n or rst_n) shadow_solver_rst_n <= shadow_rst_n;

  glint_solver u_shadow (
      .clk_i       (clk),
      .rst_ni      (shadow_solver_rst_n),
      .address_o   (shadow_address),
      .psen_n_o    (shadow_psen_n),
      .code_i      (shadow_code),
      .in_valid_i  (shadow_in_valid),
      .in_data_i   (shadow_in_data),
      .in_credit_o (shadow_in_credit),
      .out_valid_o (shadow_out_valid),
      .out_data_o  (shadow_out_data),
      .out_credit_i(shadow_out_credit),
      .fail_safe_o (shadow_fail_safe)
  );

  assign primary_bundle = {
    primary_code,
    primary_psen_n,
    primary_address,
    primary_in_credit,
    primary_out_data,
    primary_out_valid,
    primary_fail_safe
  };
  assign shadow_bundle = {
    shadow_code,
    shadow_psen_n,
    shadow_address,
    shadow_in_credit,
    shadow_out_data,
    shadow_out_valid,
    shadow_fail_safe
  };
  assign #(INPUT_DELAY) primary_late = primary_bundle;
  assign #(INPUT_DELAY) shadow_late = shadow_bundle;
  assign primary_seen = primary_late ^ primary_mask;
  assign shadow_seen = shadow_late ^ shadow_mask;

  // The default build, DELAY_CYCLES 2, which is what the netlist holds.
  glint_lockstep u_dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .in_valid_i          (in_valid),
      .in_data_i           (in_data),
      .in_credit_o         (in_credit),
      .out_valid_o         (out_valid),
      .out_data_o          (out_data),
      .out_credit_i        (out_credit),
      .fail_safe_o         (fail_safe),
      .cause_o             (cause),
      .selftest_req_i      (selftest_req),
      .selftest_done_o     (selftest_done),
      .selftest_pass_o     (selftest_pass),
      .selftest_bit_o      (selftest_bit),
      .primary_rst_no      (primary_rst_n),
      .primary_in_valid_o  (primary_in_valid),
      .primary_in_data_o   (primary_in_data),
      .primary_out_credit_o(primary_out_credit),
      .primary_in_credit_i (primary_seen[IN_CREDIT_BIT]),
      .primary_out_valid_i (primary_seen[OUT_VALID_BIT]),
      .primary_out_data_i  (primary_seen[OUT_DATA_LSB+:8]),
      .primary_fail_safe_i (primary_seen[FAIL_SAFE_BIT]),
      .primary_address_i   (primary_seen[ADDRESS_LSB+:15]),
      .primary_psen_n_i    (primary_seen[PSEN_N_BIT]),
      .primary_code_i      (primary_seen[CODE_LSB+:8]),
      .shadow_rst_no       (shadow_rst_n),
      .shadow_in_valid_o   (shadow_in_valid),
      .shadow_in_data_o    (shadow_in_data),
      .shadow_out_credit_o (shadow_out_credit),
      .shadow_in_credit_i  (shadow_seen[IN_CREDIT_BIT]),
      .shadow_out_valid_i  (shadow_seen[OUT_VALID_BIT]),
      .shadow_out_data_i   (shadow_seen[OUT_DATA_LSB+:8]),
      .shadow_fail_safe_i  (shadow_seen[FAIL_SAFE_BIT]),
      .shadow_address_i    (shadow_seen[ADDRESS_LSB+:15]),
      .shadow_psen_n_i     (shadow_seen[PSEN_N_BIT]),
      .shadow_code_i       (shadow_seen[CODE_LSB+:8])
  );

  function automatic void stop_failed(input string message);
    $display("TEST FAILED");
    $fatal(1, "%s", message);
  endfunction

  task automatic fail(input string message);
    error_count = error_count + 1;
    $display("ERROR in segment %0d, cycle %0d: %s", segment, cycle_count, message);
    if (error_count == MAX_ERRORS) stop_failed($sformatf("stopped after %0d errors", MAX_ERRORS));
  endtask

  function automatic logic [LSG_TRACE_W-1:0] vector_word(input int unsigned index);
    logic [LSG_TRACE_W-1:0] word;
    word = u_vectors.vector_mem[index];
    if ((^word) === 1'bx) stop_failed($sformatf("vector word %0d is unknown", index));
    return word;
  endfunction

  task automatic load_vectors();
    logic [15:0] word;
    wait (u_vectors.loaded === 1'b1);
    if (u_vectors.vector_mem[LSG_WORD_MAGIC] !== LSG_MAGIC)
      stop_failed("no vectors: the magic word is missing");
    if (vector_word(LSG_WORD_DELAY) != 64'(DELAY_CYCLES))
      stop_failed("the vectors are of another DELAY_CYCLES");
    num_in  = int'(vector_word(LSG_WORD_IN_COUNT));
    num_out = int'(vector_word(LSG_WORD_OUT_COUNT));
    if (num_in == 0 || num_in > LSG_MAX_IN || num_out == 0 || num_out > LSG_MAX_OUT)
      stop_failed($sformatf("vectors hold %0d input and %0d output flits", num_in, num_out));
    for (int unsigned index = 0; index < LSG_STORE_BYTES; index++) begin
      word = 16'(vector_word(LSG_CODE_BASE + index));
      store[index] = word[7:0];
    end
    for (int unsigned index = 0; index < num_in; index++) begin
      word = 16'(vector_word(LSG_IN_BASE + index));
      send_gaps[index] = int'(word[15:8]);
      in_flits[index] = word[7:0];
    end
    for (int unsigned index = 0; index < num_out; index++) begin
      word = 16'(vector_word(LSG_OUT_BASE + index));
      credit_holds[index] = int'(word[15:8]);
      expected_flits[index] = word[7:0];
    end
    $display(
        "tb_glint_lockstep_gate: vectors of seed %0d: %0d input flits, %0d expected output flits",
        vector_word(LSG_WORD_SEED), num_in, num_out);
  endtask

  // Every output of the comparator, as the trace word of the cycle model.
  function automatic logic [LSG_TRACE_W-1:0] outputs_now();
    return lsg_trace_word(
        in_credit,
        out_valid,
        out_data,
        fail_safe,
        cause,
        selftest_done,
        selftest_pass,
        selftest_bit,
        primary_rst_n,
        primary_in_valid,
        primary_in_data,
        primary_out_credit,
        shadow_rst_n,
        shadow_in_valid,
        shadow_in_data,
        shadow_out_credit
    );
  endfunction

  // Mid-cycle: the comparator's outputs of the cycle, which must all be
  // known; the released flits and the primary's sent ones.
  task automatic sample_cycle();
    logic        [LSG_TRACE_W-1:0] word;
    int unsigned                   index;
    word = outputs_now();
    if ((^word) === 1'bx) fail($sformatf("unknown output: %b", word));
    if (rst_n !== 1'b1) return;
    if (cycle_count < LSG_MAX_CYCLES) trace_seen[cycle_count] = word;
    if (fail_safe === 1'b1 && !fail_safe_seen) begin
      fail_safe_seen  = 1'b1;
      fail_safe_cycle = cycle_count;
    end
    if (selftest_pass === 1'b1 && !pass_seen_last) begin
      if (pass_rises == 0) first_pass_cycle = cycle_count;
      pass_rises = pass_rises + 1;
    end
    pass_seen_last = selftest_pass;
    if (out_valid === 1'b1) begin
      if (fail_safe_seen) released_after_trip = released_after_trip + 1;
      if (received_count == num_out) begin
        fail($sformatf("released flit %h beyond the %0d expected", out_data, num_out));
      end else begin
        index = received_count;
        if (out_data !== expected_flits[index])
          fail($sformatf(
               "released flit %0d is %h, expected %h", index, out_data, expected_flits[index]));
        if (index >= primary_sent_count)
          fail($sformatf("flit %0d released before the primary sent it", index));
        else if (cycle_count != primary_sent[index] + RELEASE_LATENCY)
          fail($sformatf(
               "flit %0d released in cycle %0d, the primary sent it in %0d",
               index,
               cycle_count,
               primary_sent[index]
               ));
        credit_due[index] = cycle_count + 1 + credit_holds[index];
        received_count = received_count + 1;
      end
    end
    if (primary_out_valid === 1'b1 && primary_sent_count < LSG_MAX_OUT) begin
      primary_sent[primary_sent_count] = cycle_count;
      primary_sent_count = primary_sent_count + 1;
    end
  endtask

  // The system side of the next cycle, from the outputs of the cycle just
  // ended: a sender with IN_CREDITS credits that waits each flit's gap, and
  // a receiver that returns each credit after its hold.
  task automatic plan_channels();
    if (sender_credits + (in_credit === 1'b1 ? 1 : 0) - (in_valid ? 1 : 0) > IN_CREDITS)
      fail("in_credit_o returned a credit that was never spent");
    sender_credits = sender_credits + (in_credit === 1'b1 ? 1 : 0) - (in_valid ? 1 : 0);
    in_valid_next  = 1'b0;
    in_data_next   = in_data;
    if (sent_count < num_in && cycle_count + 1 >= next_send_cycle && sender_credits > 0) begin
      in_valid_next = 1'b1;
      in_data_next = in_flits[sent_count];
      sent_count = sent_count + 1;
      if (sent_count < num_in) next_send_cycle = cycle_count + 2 + send_gaps[sent_count];
    end
    out_credit_next = 1'b0;
    if (returned_count < received_count && cycle_count + 1 >= credit_due[returned_count]) begin
      out_credit_next = 1'b1;
      returned_count  = returned_count + 1;
    end
  endtask

  task automatic start_segment(input int unsigned index);
    segment = index;
    cycle_count = 0;
    sent_count = 0;
    sender_credits = IN_CREDITS;
    next_send_cycle = send_gaps[0];
    received_count = 0;
    returned_count = 0;
    primary_sent_count = 0;
    released_after_trip = 0;
    fail_safe_seen = 1'b0;
    fail_safe_cycle = 0;
    pass_seen_last = 1'b0;
    pass_rises = 0;
    first_pass_cycle = 0;
    for (int unsigned cycle = 0; cycle < LSG_MAX_CYCLES; cycle++) trace_seen[cycle] = '0;
  endtask

  // rst_ni falls at the drive point, asynchronously, and rises at the drive
  // point RESET_CYCLES edges later, as the integrator's synchronizer makes
  // it: that cycle is cycle 0. The outputs must be known in reset too.
  task automatic apply_reset();
    rst_n = 1'b0;
    in_valid = 1'b0;
    in_data = 8'h00;
    out_credit = 1'b0;
    selftest_req = 1'b0;
    primary_mask = '0;
    shadow_mask = '0;
    repeat (RESET_CYCLES) begin
      @(negedge clk);
      sample_cycle();
      @(posedge clk);
    end
    #(INPUT_DELAY);
    rst_n = 1'b1;
  endtask

  // One cycle after the drive point: sample at mid-cycle, then the edge.
  task automatic run_cycle();
    @(negedge clk);
    sample_cycle();
    @(posedge clk);
    plan_channels();
    cycle_count = cycle_count + 1;
    #(INPUT_DELAY);
    in_valid = in_valid_next;
    in_data = in_data_next;
    out_credit = out_credit_next;
    selftest_req = 1'b0;
    primary_mask = '0;
    shadow_mask = '0;
  endtask

  // The trace of the segment against the cycle model's, cycle by cycle.
  task automatic compare_trace(input int unsigned length);
    logic        [LSG_TRACE_W-1:0] expected;
    int unsigned                   differences;
    differences = 0;
    for (int unsigned cycle = 0; cycle < length; cycle++) begin
      expected = vector_word(lsg_trace_index(segment, cycle));
      if (trace_seen[cycle] !== expected) begin
        differences = differences + 1;
        if (differences <= 5)
          $display(
              "ERROR in segment %0d, cycle %0d: outputs %h, the cycle model's %h",
              segment,
              cycle,
              trace_seen[cycle],
              expected
          );
      end
    end
    if (differences != 0) begin
      error_count = error_count + 1;
      $display("ERROR in segment %0d: %0d cycles differ from the cycle model", segment,
               differences);
    end
  endtask

  task automatic end_segment(input string what);
    int unsigned length;
    length = cycle_count;
    u_vectors.note_length(segment, length);
    if (length > LSG_MAX_CYCLES) fail($sformatf("%s: %0d cycles, too long", what, length));
    else if (vector_word(LSG_WORD_LENGTH + segment) != 64'(length))
      fail($sformatf(
           "%s: %0d cycles, the vectors' run took %0d",
           what,
           length,
           vector_word(
               LSG_WORD_LENGTH + segment
           )
           ));
    else compare_trace(length);
  endtask

  // A clean route scan over every input flit, with a self-test requested
  // mid-scan: no trip, every predicted flit released D + 1 clocks after the
  // primary sent it, and two passing self-tests.
  task automatic clean_segment();
    int unsigned quiet_left;
    int unsigned request_cycle;
    request_cycle = int'(vector_word(LSG_WORD_REQUEST_CYCLE));
    start_segment(LSG_SEGMENT_CLEAN);
    apply_reset();
    quiet_left = QUIET_CYCLES;
    while (quiet_left > 0 && cycle_count < LSG_MAX_CYCLES) begin
      if (cycle_count == request_cycle) selftest_req = 1'b1;
      run_cycle();
      if (received_count == num_out && returned_count == num_out && sent_count == num_in)
        quiet_left = quiet_left - 1;
    end
    $display(
        "clean route scan: %0d of %0d flits sent, %0d of %0d released in %0d cycles, self-test passed %0d times, first in cycle %0d",
        sent_count, num_in, received_count, num_out, cycle_count, pass_rises, first_pass_cycle);
    if (received_count != num_out) fail("not every predicted flit was released");
    if (fail_safe_seen) fail($sformatf("the clean pair failed safe in cycle %0d", fail_safe_cycle));
    if (pass_rises != 2) fail("the power-on and the requested self-test did not both pass");
    end_segment("clean route scan");
  endtask

  // Whether a bit of one side may be corrupted in this cycle, from the
  // solvers' own outputs: a code-byte bit while that side fetches, a data bit
  // with that side's flit, the primary's credit only from 1 to 0 (a credit
  // from 0 to 1 would reach the sender too).
  function automatic logic corruption_allowed(input logic primary_side, input int unsigned obs_bit);
    logic [OBS_W-1:0] bundle;
    bundle = primary_side ? primary_bundle : shadow_bundle;
    if (obs_bit >= CODE_LSB) return bundle[PSEN_N_BIT] === 1'b0;
    if (obs_bit >= OUT_DATA_LSB && obs_bit < IN_CREDIT_BIT) return bundle[OUT_VALID_BIT] === 1'b1;
    if (obs_bit == IN_CREDIT_BIT && primary_side) return bundle[IN_CREDIT_BIT] === 1'b1;
    return 1'b1;
  endfunction

  // The specification's latency table for a bit flipped in cycle c.
  function automatic logic [3:0] table_cause(input logic primary_side, input int unsigned obs_bit);
    if (obs_bit == FAIL_SAFE_BIT) return primary_side ? CAUSE_PRI_FS : CAUSE_MM_FS;
    if (obs_bit < IN_CREDIT_BIT) return CAUSE_MM_OC;
    if (obs_bit == IN_CREDIT_BIT) return CAUSE_MM_IC;
    return CAUSE_MM_CB;
  endfunction

  // The same program after a reset in operation; one bit of one side is
  // flipped for one cycle mid-scan: the trip cycle, the cause and the
  // flits before it as the cycle model has them, and nothing released after.
  task automatic trip_segment();
    logic              primary_side;
    int unsigned       obs_bit;
    int unsigned       earliest;
    int unsigned       corrupt_cycle;
    int unsigned       trip_cycle;
    int unsigned       trip_at;
    logic        [3:0] trip_cause;
    primary_side = vector_word(LSG_WORD_CORRUPT_SIDE) != 0;
    obs_bit = int'(vector_word(LSG_WORD_CORRUPT_BIT));
    earliest = int'(vector_word(LSG_WORD_CORRUPT_EARLIEST));
    if (obs_bit >= OBS_W || earliest == 0) stop_failed("the vectors name no corruption");
    start_segment(LSG_SEGMENT_TRIP);
    apply_reset();
    corrupt_cycle = 0;
    while (cycle_count < earliest + CONDITION_LIMIT) begin
      if (cycle_count >= earliest && corruption_allowed(primary_side, obs_bit)) begin
        if (primary_side) primary_mask = OBS_W'(1) << obs_bit;
        else shadow_mask = OBS_W'(1) << obs_bit;
        corrupt_cycle = cycle_count;
        run_cycle();
        break;
      end
      run_cycle();
    end
    if (corrupt_cycle == 0) stop_failed("the corruption's condition never held");
    u_vectors.note_corruption(corrupt_cycle);
    repeat (AFTER_TRIP_CYCLES) run_cycle();
    trip_cycle = int'(vector_word(LSG_WORD_TRIP_CYCLE));
    trip_cause = 4'(vector_word(LSG_WORD_TRIP_CAUSE));
    trip_at = corrupt_cycle;
    if (primary_side && obs_bit != FAIL_SAFE_BIT) trip_at = corrupt_cycle + DELAY_CYCLES;
    $display(
        "corruption of %s bundle bit %0d in cycle %0d: fail_safe_o from cycle %0d with cause %0d; the model's trip cycle %0d, cause %0d; %0d flits released before",
        primary_side ? "primary" : "shadow", obs_bit, corrupt_cycle, fail_safe_cycle, cause,
        trip_cycle, trip_cause, received_count);
    if (vector_word(LSG_WORD_CORRUPT_CYCLE) != 64'(corrupt_cycle))
      fail("the corruption came in another cycle than in the vectors' run");
    if (trip_cycle != trip_at || trip_cause != table_cause(primary_side, obs_bit))
      fail($sformatf(
           "the cycle model's trip (cycle %0d, cause %0d) is not the latency table's (%0d, %0d)",
           trip_cycle,
           trip_cause,
           trip_at,
           table_cause(
               primary_side, obs_bit
           )
           ));
    if (!fail_safe_seen || fail_safe_cycle != trip_cycle + 1)
      fail($sformatf("fail_safe_o from cycle %0d, expected %0d", fail_safe_cycle, trip_cycle + 1));
    if (cause !== trip_cause) fail($sformatf("cause_o %0d, expected %0d", cause, trip_cause));
    if (released_after_trip != 0)
      fail($sformatf("%0d flits released in fail-safe", released_after_trip));
    if (selftest_done !== 1'b1 || selftest_pass !== 1'b0 || selftest_bit !== SELFTEST_BIT_NONE)
      fail("self-test outputs after a mismatch trip");
    end_segment("corruption");
  endtask

  initial begin : run_test
    error_count = 0;
    cycle_count = 0;
    segment = 0;
    // rst_ni starts high and falls before the first edge, so that the first
    // reset is a real asserting edge whatever the flops' random start.
    rst_n = 1'b1;
    in_valid = 1'b0;
    in_data = 8'h00;
    out_credit = 1'b0;
    selftest_req = 1'b0;
    primary_mask = '0;
    shadow_mask = '0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "route_scan";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (test_name != "route_scan") stop_failed($sformatf("unknown test %s", test_name));
    $display("tb_glint_lockstep_gate: test %s, seed %0d, DELAY_CYCLES %0d", test_name, seed,
             DELAY_CYCLES);
    load_vectors();
    #(1);
    rst_n = 1'b0;
    start_segment(LSG_SEGMENT_CLEAN);
    clean_segment();
    trip_segment();
    u_vectors.finish_vectors();
    if (error_count == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      stop_failed($sformatf("%0d errors", error_count));
    end
  end

endmodule
