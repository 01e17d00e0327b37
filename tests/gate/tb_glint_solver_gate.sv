// tb_glint_solver_gate: gate-level test of glint-solver, on the synthesized and
// the routed netlist in Icarus and on the RTL in Verilator. A route-locking
// scan over random input bytes, sender gaps and credit holds: the output flits
// must be the reference model's, in order, and every stall must end in the
// cycle after its flit or credit. Started from X, every output must be known
// from reset release on.
module tb_glint_solver_gate;
  import glint_gate_pkg::*;

  localparam int unsigned CLK_HALF = 10;  // 20 ns, the 50 MHz clock
  // Inputs change this long after the edge, the specification's channel input
  // budget, so that no flop of a netlist with unit delays races the bench.
  localparam int unsigned INPUT_DELAY = 4;
  localparam int unsigned RESET_CYCLES = 4;
  // Long enough to see a stray flit after the last one, far below the
  // watchdog limit, which the design's final pop stall would reach.
  localparam int unsigned QUIET_CYCLES = 64;
  localparam int unsigned BENCH_TIMEOUT = 100000;
  // A broken netlist repeats its error every cycle; the first few tell all.
  localparam int unsigned MAX_ERRORS = 20;
  // The netlist is built with the default parameters.
  localparam int unsigned IN_CREDITS = 4;
  localparam int unsigned OUT_CREDITS = 4;
  // An illegal opcode: the store fill and the value driven while psen_n_o is
  // high, so that a fetch off the program or a sample outside a fetch trips.
  localparam logic [7:0] TRAP = 8'hA5;
  // The one-byte R7 instructions of the instruction table, the only ones
  // that stall.
  localparam logic [7:0] OP_MOV_A_R7 = 8'hEF;
  localparam logic [7:0] OP_ADDC_A_R7 = 8'h3F;
  localparam logic [7:0] OP_ORL_A_R7 = 8'h4F;
  localparam logic [7:0] OP_ANL_A_R7 = 8'h5F;
  localparam logic [7:0] OP_XRL_A_R7 = 8'h6F;
  localparam logic [7:0] OP_MOV_R7_A = 8'hFF;
  // What can hold address_o: nothing, a pop on an empty buffer, a push with
  // no output credit.
  localparam int unsigned HOLD_NONE = 0;
  localparam int unsigned HOLD_POP = 1;
  localparam int unsigned HOLD_PUSH = 2;

  logic               clk;
  logic               rst_n;
  logic        [14:0] address;
  logic               psen_n;
  logic        [ 7:0] code;
  logic               in_valid;
  logic        [ 7:0] in_data;
  logic               in_credit;
  logic               out_valid;
  logic        [ 7:0] out_data;
  logic               out_credit;
  logic               fail_safe;

  logic        [ 7:0] store               [GATE_STORE_BYTES];
  logic        [ 7:0] in_flits            [     GATE_MAX_IN];
  int unsigned        send_gaps           [     GATE_MAX_IN];
  logic        [ 7:0] expected_flits      [    GATE_MAX_OUT];
  int unsigned        credit_holds        [    GATE_MAX_OUT];
  int unsigned        credit_due          [    GATE_MAX_OUT];
  int unsigned        num_in;
  int unsigned        num_out;
  int unsigned        cycle_count;
  int unsigned        error_count;
  int unsigned        sent_count;
  int unsigned        sender_credits;
  int unsigned        next_send_cycle;
  int unsigned        received_count;
  int unsigned        returned_count;
  // Output credits the design holds, counted from the wires: OUT_CREDITS,
  // plus every credit returned, less every flit seen.
  int                 dut_credits;
  logic               out_credit_last;
  // Cycles in which a flit was due but the sender held no credit: the input
  // buffer was full.
  int unsigned        blocked_cycles;
  // Stall observation: the previous cycle (running, address_o, why it could
  // stall, whether the flit or credit that ends that stall came in it), and
  // the stall run still open.
  logic               running_last;
  logic        [14:0] address_last;
  int unsigned        hold_reason_last;
  logic               arrival_last;
  logic               stall_open;
  int unsigned        stall_open_reason;
  logic               stall_open_arrival;
  logic        [14:0] stall_open_address;
  int unsigned        pop_stalls_resumed;
  int unsigned        push_stalls_resumed;
  logic               in_valid_next;
  logic        [ 7:0] in_data_next;
  logic               out_credit_next;
  string              test_name;
  int unsigned        seed;

  glint_gate_vectors u_vectors ();

  glint_solver u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .address_o   (address),
      .psen_n_o    (psen_n),
      .code_i      (code),
      .in_valid_i  (in_valid),
      .in_data_i   (in_data),
      .in_credit_o (in_credit),
      .out_valid_o (out_valid),
      .out_data_o  (out_data),
      .out_credit_i(out_credit),
      .fail_safe_o (fail_safe)
  );

  initial begin
    clk = 1'b0;
    forever #(CLK_HALF) clk = ~clk;
  end

  // Asynchronous program store: the byte at address_o while psen_n_o is low.
  assign code = (psen_n === 1'b0) ? store[address[7:0]] : TRAP;

  function automatic void stop_failed(input string message);
    $display("TEST FAILED");
    $fatal(1, "%s", message);
  endfunction

  task automatic fail(input string message);
    error_count = error_count + 1;
    $display("ERROR at cycle %0d: %s", cycle_count, message);
    if (error_count == MAX_ERRORS) stop_failed($sformatf("stopped after %0d errors", MAX_ERRORS));
  endtask

  function automatic logic [15:0] vector_word(input int unsigned index);
    logic [15:0] word;
    word = u_vectors.vector_mem[index];
    if ((^word) === 1'bx) stop_failed($sformatf("vector word %0d is unknown", index));
    return word;
  endfunction

  task automatic load_vectors();
    logic [15:0] word;
    wait (u_vectors.loaded === 1'b1);
    if (u_vectors.vector_mem[GATE_WORD_MAGIC] !== GATE_MAGIC)
      stop_failed("no vectors: the magic word is missing");
    num_in  = int'(vector_word(GATE_WORD_IN_COUNT));
    num_out = int'(vector_word(GATE_WORD_OUT_COUNT));
    if (num_in == 0 || num_in > GATE_MAX_IN || num_out == 0 || num_out > GATE_MAX_OUT)
      stop_failed($sformatf("vectors hold %0d input and %0d output flits", num_in, num_out));
    for (int unsigned index = 0; index < GATE_STORE_BYTES; index++) begin
      word = vector_word(GATE_CODE_BASE + index);
      store[index] = word[7:0];
    end
    for (int unsigned index = 0; index < num_in; index++) begin
      word = vector_word(GATE_IN_BASE + index);
      send_gaps[index] = int'(word[15:8]);
      in_flits[index] = word[7:0];
    end
    for (int unsigned index = 0; index < num_out; index++) begin
      word = vector_word(GATE_OUT_BASE + index);
      credit_holds[index] = int'(word[15:8]);
      expected_flits[index] = word[7:0];
    end
    $display(
        "tb_glint_solver_gate: vectors of seed %0d: %0d input flits, %0d expected output flits",
        vector_word(GATE_WORD_SEED), num_in, num_out);
  endtask

  // The values of the cycle that the edge just ended. The reset values are
  // those of the specification's port table.
  task automatic check_outputs();
    if ((^{psen_n, address, in_credit, out_valid, fail_safe, out_data}) === 1'bx)
      fail($sformatf(
           "unknown output: psen_n_o %b address_o %h in_credit_o %b out_valid_o %b fail_safe_o %b out_data_o %h",
           psen_n,
           address,
           in_credit,
           out_valid,
           fail_safe,
           out_data
           ));
    if (cycle_count == 0 && {psen_n, address, in_credit, out_valid, fail_safe, out_data} !==
        {1'b1, 15'h0000, 1'b0, 1'b0, 1'b0, 8'h00})
      fail("outputs in cycle 0 differ from the reset values");
    if (psen_n === 1'b0 && address[14:8] !== 7'h00)
      fail($sformatf("fetch at address %h, above the 256-byte store", address));
    if (fail_safe !== 1'b0) fail("fail_safe_o is not low");
  endtask

  // A flit in cycle t was pushed in cycle t-1, which needed a credit pulsed
  // in cycle t-2 or earlier. Credits go back in flit order, each hold cycles
  // after its flit.
  task automatic run_receiver();
    if (out_valid === 1'b1) begin
      if (dut_credits - (out_credit_last ? 1 : 0) <= 0)
        fail("output flit sent without a credit in hand");
      if (received_count == num_out) begin
        fail($sformatf("output flit %h beyond the %0d expected", out_data, num_out));
      end else begin
        if (out_data !== expected_flits[received_count])
          fail($sformatf(
               "output flit %0d is %h, expected %h",
               received_count,
               out_data,
               expected_flits[received_count]
               ));
        credit_due[received_count] = cycle_count + 1 + credit_holds[received_count];
        received_count = received_count + 1;
      end
    end
    dut_credits = dut_credits + (out_credit ? 1 : 0) - (out_valid === 1'b1 ? 1 : 0);
    out_credit_last = out_credit;
    out_credit_next = 1'b0;
    if (returned_count < received_count && cycle_count + 1 >= credit_due[returned_count]) begin
      out_credit_next = 1'b1;
      returned_count  = returned_count + 1;
    end
  endtask

  // Sender with credits: starts with IN_CREDITS, spends one per flit, gains
  // one per in_credit_o pulse, and waits each flit's gap after the one before.
  task automatic run_sender();
    if (sender_credits + (in_credit === 1'b1 ? 1 : 0) - (in_valid ? 1 : 0) > IN_CREDITS)
      fail("in_credit_o returned a credit that was never spent");
    sender_credits = sender_credits + (in_credit === 1'b1 ? 1 : 0) - (in_valid ? 1 : 0);
    in_valid_next  = 1'b0;
    in_data_next   = in_data;
    if (sent_count < num_in && cycle_count + 1 >= next_send_cycle) begin
      if (sender_credits > 0) begin
        in_valid_next = 1'b1;
        in_data_next = in_flits[sent_count];
        sent_count = sent_count + 1;
        if (sent_count < num_in) next_send_cycle = cycle_count + 2 + send_gaps[sent_count];
      end else begin
        blocked_cycles = blocked_cycles + 1;
      end
    end
  endtask

  function automatic logic pops_r7(input logic [7:0] opcode);
    return opcode == OP_MOV_A_R7 || opcode == OP_ADDC_A_R7 || opcode == OP_ORL_A_R7 ||
        opcode == OP_ANL_A_R7 || opcode == OP_XRL_A_R7;
  endfunction

  // Stalls, from the ports alone, before the channel counts move on to the
  // next cycle. While the core runs, address_o moves on every clock unless the
  // pipeline is frozen on an R7 instruction, whose single byte lies just below
  // the held address (the specification's stall diagrams); only a branch into
  // its own rel byte would also hold it, and the program has none. So address_o
  // equal in cycles c-1 and c means cycle c-1 was stalled, and then the byte
  // below must pop on an empty buffer or push with no output credit:
  // occupancy = IN_CREDITS - the sender's credits - in_credit_o, credits in
  // hand = the bench's count less a flit on out_valid_o, which was pushed the
  // cycle before. A stall must end in the cycle after its flit or credit.
  task automatic observe_stalls();
    logic       running_now;
    logic [7:0] below;
    int         occupancy;
    int         credits_in_hand;
    running_now = psen_n === 1'b0 && fail_safe === 1'b0;
    below = store[address[7:0]-8'd1];
    occupancy = int'(IN_CREDITS) - int'(sender_credits) - (in_credit === 1'b1 ? 1 : 0);
    credits_in_hand = dut_credits - (out_valid === 1'b1 ? 1 : 0);
    if (running_last && running_now && address === address_last) begin
      if (hold_reason_last == HOLD_NONE)
        fail($sformatf("address_o held at %h with no R7 stall to explain it", address_last));
      stall_open = 1'b1;
      stall_open_reason = hold_reason_last;
      stall_open_arrival = arrival_last;
      stall_open_address = address_last;
    end else if (stall_open) begin
      if (!stall_open_arrival)
        fail($sformatf(
             "stall at address_o %h ended, but its flit or credit did not arrive in its last cycle",
             stall_open_address
             ));
      else if (stall_open_reason == HOLD_POP) pop_stalls_resumed = pop_stalls_resumed + 1;
      else push_stalls_resumed = push_stalls_resumed + 1;
      stall_open = 1'b0;
    end
    running_last = running_now;
    address_last = address;
    if (pops_r7(below) && occupancy == 0) begin
      hold_reason_last = HOLD_POP;
      arrival_last = in_valid;
    end else if (below == OP_MOV_R7_A && credits_in_hand == 0) begin
      hold_reason_last = HOLD_PUSH;
      arrival_last = out_credit;
    end else begin
      hold_reason_last = HOLD_NONE;
      arrival_last = 1'b0;
    end
  endtask

  initial begin : run_test
    int unsigned quiet_left;
    error_count = 0;
    cycle_count = 0;
    rst_n = 1'b0;
    in_valid = 1'b0;
    in_data = 8'h00;
    out_credit = 1'b0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "route_scan";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (test_name != "route_scan") stop_failed($sformatf("unknown test %s", test_name));
    $display("tb_glint_solver_gate: test %s, seed %0d", test_name, seed);
    load_vectors();
    sent_count = 0;
    sender_credits = IN_CREDITS;
    next_send_cycle = send_gaps[0];
    received_count = 0;
    returned_count = 0;
    dut_credits = int'(OUT_CREDITS);
    out_credit_last = 1'b0;
    blocked_cycles = 0;
    running_last = 1'b0;
    address_last = 15'h0000;
    hold_reason_last = HOLD_NONE;
    arrival_last = 1'b0;
    stall_open = 1'b0;
    stall_open_reason = HOLD_NONE;
    stall_open_arrival = 1'b0;
    stall_open_address = 15'h0000;
    pop_stalls_resumed = 0;
    push_stalls_resumed = 0;
    quiet_left = QUIET_CYCLES;
    repeat (RESET_CYCLES) @(posedge clk);
    // Release synchronous to clk_i, as the integrator's synchronizer makes it.
    #(INPUT_DELAY);
    rst_n = 1'b1;
    while (quiet_left > 0) begin
      @(posedge clk);
      check_outputs();
      observe_stalls();
      run_receiver();
      run_sender();
      if (received_count == num_out && returned_count == num_out && sent_count == num_in)
        quiet_left = quiet_left - 1;
      if (cycle_count == BENCH_TIMEOUT)
        stop_failed($sformatf(
                    "bench timeout: %0d of %0d flits sent, %0d of %0d received after %0d cycles",
                    sent_count,
                    num_in,
                    received_count,
                    num_out,
                    cycle_count
                    ));
      cycle_count = cycle_count + 1;
      #(INPUT_DELAY);
      in_valid   = in_valid_next;
      in_data    = in_data_next;
      out_credit = out_credit_next;
    end
    $display("all %0d flits sent and %0d received by cycle %0d", num_in, num_out, cycle_count);
    $display(
        "%0d pop stalls and %0d push stalls resumed; %0d cycles with a flit due and no input credit",
        pop_stalls_resumed, push_stalls_resumed, blocked_cycles);
    if (sender_credits != IN_CREDITS)
      fail($sformatf("sender holds %0d credits at the end, not %0d", sender_credits, IN_CREDITS));
    if (blocked_cycles == 0) fail("the input buffer never filled up");
    if (pop_stalls_resumed == 0) fail("no pop stalled on an empty buffer and resumed");
    if (push_stalls_resumed == 0) fail("no push stalled with no output credit and resumed");
    if (error_count == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      stop_failed($sformatf("%0d errors", error_count));
    end
  end

endmodule
