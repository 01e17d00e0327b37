// tb_glint_solver_gate: gate-level smoke bench of glint-solver. Runs a short channel
// program on the synthesized or routed netlist (default parameters), started
// from X, and checks that every control output is known from reset release
// on, that pops and pushes stall and resume as specified, and that the output
// flits leave in order with the values worked out by hand below.
module tb_glint_solver_gate;
  localparam int unsigned CLK_HALF = 10;  // 20 ns, the 50 MHz clock
  localparam int unsigned RESET_CYCLES = 4;
  localparam int unsigned BENCH_TIMEOUT = 2000;
  localparam int unsigned QUIET_CYCLES = 64;
  localparam int unsigned STORE_BYTES = 256;
  // The netlist is built with the default parameters.
  localparam int unsigned IN_CREDITS = 4;
  localparam int unsigned OUT_CREDITS = 4;
  localparam int unsigned FLIT_COUNT = 8;
  // Gaps on both channels, so that pops stall on an empty buffer and pushes
  // stall with no credit in hand; the bench sees both happen.
  localparam int unsigned SEND_PERIOD = 3;
  localparam int unsigned CREDIT_PERIOD = 16;
  // What can hold address_o: nothing, a pop on an empty buffer, a push with
  // no output credit.
  localparam int unsigned HOLD_NONE = 0;
  localparam int unsigned HOLD_POP = 1;
  localparam int unsigned HOLD_PUSH = 2;
  // An illegal opcode: the store fill and the value driven while psen_n_o is
  // high, so that a fetch off the program or a sample outside a fetch trips.
  localparam logic [7:0] TRAP = 8'hA5;

  // Encodings of the instruction table.
  localparam logic [7:0] OP_MOV_A_IMM = 8'h74;
  localparam logic [7:0] OP_ADDC_A_IMM = 8'h34;
  localparam logic [7:0] OP_MOV_R0_A = 8'hF8;
  localparam logic [7:0] OP_MOV_R7_A = 8'hFF;
  localparam logic [7:0] OP_MOV_A_R7 = 8'hEF;
  localparam logic [7:0] OP_ADDC_A_R7 = 8'h3F;
  localparam logic [7:0] OP_ORL_A_R7 = 8'h4F;
  localparam logic [7:0] OP_ANL_A_R7 = 8'h5F;
  localparam logic [7:0] OP_ORL_A_R0 = 8'h48;
  localparam logic [7:0] OP_ANL_A_R0 = 8'h58;
  localparam logic [7:0] OP_XRL_A_R7 = 8'h6F;
  localparam logic [7:0] OP_SWAP_A = 8'hC4;
  localparam logic [7:0] OP_SETB_C = 8'hD3;
  localparam logic [7:0] OP_SJMP = 8'h80;
  localparam logic [7:0] OP_JZ = 8'h60;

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

  logic        [ 7:0] store               [0:STORE_BYTES-1];
  logic        [ 7:0] in_flits            [ 0:FLIT_COUNT-1];
  logic        [ 7:0] expected_flits      [ 0:FLIT_COUNT-1];
  int unsigned        program_bytes;
  int unsigned        cycle_count;
  int unsigned        error_count;
  int unsigned        sent_count;
  int unsigned        sender_credits;
  int unsigned        received_count;
  int unsigned        credits_owed;
  int                 dut_credits;
  int unsigned        zero_credit_cycles;
  logic               out_credit_last;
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
  int unsigned        pop_stall_cycles;
  int unsigned        push_stall_cycles;
  int unsigned        pop_stalls_resumed;
  int unsigned        push_stalls_resumed;
  string              test_name;
  int unsigned        seed;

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

  task automatic emit(input logic [7:0] code_byte);
    store[program_bytes] = code_byte;
    program_bytes = program_bytes + 1;
  endtask

  // One scan per pass: pop four flits a, b, c, d and push a&b, c|a,
  // (c|a)^d and SWAP((c|a)^d + 10h + 1). A taken JZ skips a trap byte and
  // SJMP returns to 00h.
  task automatic load_program();
    for (int index = 0; index < STORE_BYTES; index++) store[index] = TRAP;
    program_bytes = 0;
    emit(OP_MOV_A_R7);  // 00: ACC = a
    emit(OP_MOV_R0_A);  // 01: R0 = a
    emit(OP_MOV_A_R7);  // 02: ACC = b
    emit(OP_ANL_A_R0);  // 03: ACC = a & b
    emit(OP_MOV_R7_A);  // 04: push
    emit(OP_MOV_A_R7);  // 05: ACC = c
    emit(OP_ORL_A_R0);  // 06: ACC = c | a
    emit(OP_MOV_R7_A);  // 07: push
    emit(OP_XRL_A_R7);  // 08: ACC = (c | a) ^ d
    emit(OP_MOV_R7_A);  // 09: push
    emit(OP_SETB_C);  // 0A: C = 1
    emit(OP_ADDC_A_IMM);  // 0B: ACC = ACC + 10h + C
    emit(8'h10);
    emit(OP_SWAP_A);  // 0D
    emit(OP_MOV_R7_A);  // 0E: push
    emit(OP_MOV_A_IMM);  // 0F: ACC = 0, Z = 1
    emit(8'h00);
    emit(OP_JZ);  // 11: taken, 11h + 2 + 01h = 14h
    emit(8'h01);
    emit(TRAP);  // 13: skipped
    emit(OP_SJMP);  // 14: 14h + 2 + EAh = 100h, wraps to 00h
    emit(8'hEA);
  endtask

  // Pass 1: a = 3Ch, b = 5Ah, c = 81h, d = FFh
  //   3Ch & 5Ah = 18h; 81h | 3Ch = BDh; BDh ^ FFh = 42h;
  //   42h + 10h + 1 = 53h, SWAP gives 35h.
  // Pass 2: a = F0h, b = 0Fh, c = 00h, d = 0Fh
  //   F0h & 0Fh = 00h; 00h | F0h = F0h; F0h ^ 0Fh = FFh;
  //   FFh + 10h + 1 = 110h, ACC = 10h (C = 1), SWAP gives 01h.
  task automatic load_flits();
    in_flits[0] = 8'h3C;
    in_flits[1] = 8'h5A;
    in_flits[2] = 8'h81;
    in_flits[3] = 8'hFF;
    in_flits[4] = 8'hF0;
    in_flits[5] = 8'h0F;
    in_flits[6] = 8'h00;
    in_flits[7] = 8'h0F;
    expected_flits[0] = 8'h18;
    expected_flits[1] = 8'hBD;
    expected_flits[2] = 8'h42;
    expected_flits[3] = 8'h35;
    expected_flits[4] = 8'h00;
    expected_flits[5] = 8'hF0;
    expected_flits[6] = 8'hFF;
    expected_flits[7] = 8'h01;
  endtask

  task automatic fail(input string message);
    error_count = error_count + 1;
    $display("ERROR at cycle %0d: %s", cycle_count, message);
  endtask

  // Every sample is taken at a rising edge and sees the values of the cycle
  // that the edge ends; every stimulus is driven for the cycle that follows.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) cycle_count <= 0;
    else cycle_count <= cycle_count + 1;
  end

  // Control outputs known from reset release on; reset values in cycle 0.
  always @(posedge clk) begin
    if (rst_n === 1'b1) begin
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
      if (fail_safe === 1'b1) fail("fail_safe_o high");
    end
  end

  // Sender with credits: starts with IN_CREDITS, spends one per flit, gains
  // one per in_credit_o pulse, and offers a flit every SEND_PERIOD cycles.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid       <= 1'b0;
      in_data        <= 8'h00;
      sent_count     <= 0;
      sender_credits <= IN_CREDITS;
    end else begin
      if (sender_credits + (in_credit ? 1 : 0) - (in_valid ? 1 : 0) > IN_CREDITS)
        fail("in_credit_o returned a credit that was never spent");
      sender_credits <= sender_credits + (in_credit ? 1 : 0) - (in_valid ? 1 : 0);
      if (sender_credits + (in_credit ? 1 : 0) - (in_valid ? 1 : 0) > 0 &&
          sent_count < FLIT_COUNT && cycle_count % SEND_PERIOD == 0) begin
        in_valid   <= 1'b1;
        in_data    <= in_flits[sent_count];
        sent_count <= sent_count + 1;
      end else begin
        in_valid <= 1'b0;
      end
    end
  end

  // Receiver: checks each flit against the expected stream and returns its
  // credit in the next cycle that is a multiple of CREDIT_PERIOD. It also
  // counts the credits the DUT holds: a flit in cycle t was pushed in cycle
  // t-1 and needed a credit pulsed in cycle t-2 or earlier.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_credit         <= 1'b0;
      out_credit_last    <= 1'b0;
      received_count     <= 0;
      credits_owed       <= 0;
      dut_credits        <= int'(OUT_CREDITS);
      zero_credit_cycles <= 0;
    end else begin
      out_credit_last <= out_credit;
      dut_credits <= dut_credits + (out_credit ? 1 : 0) - (out_valid === 1'b1 ? 1 : 0);
      if (dut_credits <= 0) zero_credit_cycles <= zero_credit_cycles + 1;
      if (out_valid === 1'b1 && dut_credits - (out_credit_last ? 1 : 0) <= 0)
        fail("output flit sent without a credit in hand");
      if (out_valid === 1'b1) begin
        if (received_count >= FLIT_COUNT) begin
          fail($sformatf("extra output flit %h", out_data));
        end else begin
          $display("cycle %0d: output flit %0d = %h (expected %h)", cycle_count, received_count,
                   out_data, expected_flits[received_count]);
          if (out_data !== expected_flits[received_count])
            fail($sformatf(
                 "output flit %0d is %h, expected %h",
                 received_count,
                 out_data,
                 expected_flits[received_count]
                 ));
        end
        received_count <= received_count + 1;
      end
      if (credits_owed + (out_valid === 1'b1 ? 1 : 0) > 0 && cycle_count % CREDIT_PERIOD == 0) begin
        out_credit   <= 1'b1;
        credits_owed <= credits_owed + (out_valid === 1'b1 ? 1 : 0) - 1;
      end else begin
        out_credit   <= 1'b0;
        credits_owed <= credits_owed + (out_valid === 1'b1 ? 1 : 0);
      end
    end
  end

  function automatic logic pops_r7(input logic [7:0] opcode);
    return opcode == OP_MOV_A_R7 || opcode == OP_ADDC_A_R7 || opcode == OP_ORL_A_R7 ||
        opcode == OP_ANL_A_R7 || opcode == OP_XRL_A_R7;
  endfunction

  // Stalls, from the ports alone. While the core runs, address_o moves on
  // every clock unless the pipeline is frozen on an R7 instruction, whose
  // single byte lies just below the held address (the specification's stall
  // diagrams); only a branch into its own rel byte would also hold it, and
  // this program has none. So address_o equal in cycles c-1 and c means cycle c-1 was
  // stalled, and then the byte below must pop on an empty buffer or push
  // with no output credit, both counted from the channel wires: occupancy =
  // IN_CREDITS - sender's credits - in_credit_o, credits in hand = the
  // bench's count less a flit on out_valid_o, which was pushed the cycle
  // before. A stall must end in the cycle after the flit or credit arrives.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_last        <= 1'b0;
      address_last        <= 15'h0000;
      hold_reason_last    <= HOLD_NONE;
      arrival_last        <= 1'b0;
      stall_open          <= 1'b0;
      stall_open_reason   <= HOLD_NONE;
      stall_open_arrival  <= 1'b0;
      stall_open_address  <= 15'h0000;
      pop_stall_cycles    <= 0;
      push_stall_cycles   <= 0;
      pop_stalls_resumed  <= 0;
      push_stalls_resumed <= 0;
    end else begin : observe_stalls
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
        if (hold_reason_last == HOLD_POP) pop_stall_cycles <= pop_stall_cycles + 1;
        if (hold_reason_last == HOLD_PUSH) push_stall_cycles <= push_stall_cycles + 1;
        stall_open         <= 1'b1;
        stall_open_reason  <= hold_reason_last;
        stall_open_arrival <= arrival_last;
        stall_open_address <= address_last;
      end else if (stall_open) begin
        if (!stall_open_arrival)
          fail($sformatf(
               "stall at address_o %h ended, but its flit or credit did not arrive in its last cycle",
               stall_open_address
               ));
        else if (stall_open_reason == HOLD_POP) pop_stalls_resumed <= pop_stalls_resumed + 1;
        else push_stalls_resumed <= push_stalls_resumed + 1;
        stall_open <= 1'b0;
      end
      running_last <= running_now;
      address_last <= address;
      if (pops_r7(below) && occupancy == 0) begin
        hold_reason_last <= HOLD_POP;
        arrival_last     <= in_valid;
      end else if (below == OP_MOV_R7_A && credits_in_hand == 0) begin
        hold_reason_last <= HOLD_PUSH;
        arrival_last     <= out_credit;
      end else begin
        hold_reason_last <= HOLD_NONE;
        arrival_last     <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (cycle_count > BENCH_TIMEOUT) begin
      $display("TEST FAILED");
      $fatal(1, "bench timeout: %0d of %0d flits after %0d cycles", received_count, FLIT_COUNT,
             cycle_count);
    end
  end

  initial begin
    error_count = 0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "gate_smoke";
    if (!$value$plusargs("SEED=%d", seed)) seed = 0;
    if (test_name != "gate_smoke") begin
      $display("TEST FAILED");
      $fatal(1, "unknown test %s", test_name);
    end
    load_program();
    load_flits();
    $display(
        "tb_glint_solver_gate: test %s, seed %0d (unused: the stimulus is fixed), %0d program bytes",
        test_name, seed, program_bytes);
    rst_n = 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);
    // Deassertion synchronous to clk_i, as the integrator's synchronizer makes it.
    @(negedge clk);
    rst_n = 1'b1;
    wait (received_count == FLIT_COUNT);
    $display("all %0d flits received by cycle %0d", FLIT_COUNT, cycle_count);
    repeat (QUIET_CYCLES) @(posedge clk);
    if (sent_count != FLIT_COUNT) fail($sformatf("%0d flits sent", sent_count));
    $display("cycles with no output credit in the DUT: %0d", zero_credit_cycles);
    $display(
        "stalls seen on the ports: %0d pop cycles, %0d pops resumed; %0d push cycles, %0d pushes resumed",
        pop_stall_cycles, pop_stalls_resumed, push_stall_cycles, push_stalls_resumed);
    if (pop_stalls_resumed == 0) fail("no pop stalled on an empty buffer and resumed");
    if (push_stalls_resumed == 0) fail("no push stalled with no output credit and resumed");
    if (sender_credits != IN_CREDITS)
      fail($sformatf("sender holds %0d credits at the end, not %0d", sender_credits, IN_CREDITS));
    if (error_count == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED");
      $fatal(1, "%0d errors", error_count);
    end
  end

endmodule
