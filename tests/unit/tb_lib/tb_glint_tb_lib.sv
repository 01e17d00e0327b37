// Self-test of the shared testbench library, without the core: emitter
// encodings and labels, the reference model on programs worked by hand from
// the specification, the generator's guarantees over many seeds, the code
// store, and both channel BFMs back to back through a credit-honouring loop.
// All randomness, the bench's and the BFMs', follows +SEED alone.
module tb_glint_tb_lib #(
    parameter int unsigned IN_CREDITS  = 4,
    parameter int unsigned OUT_CREDITS = 4
);
  import glint_tb_pkg::*;

  localparam int unsigned CLOCK_HALF_PERIOD = 5;
  localparam longint unsigned WATCHDOG_CYCLES = 400_000;
  localparam int unsigned RESET_CYCLES = 3;
  localparam int unsigned NUM_GEN_SEEDS = 300;
  localparam int unsigned GEN_STEPS = 2000;
  localparam int unsigned MAX_RUN_BETWEEN_PUSHES = 48;
  localparam int unsigned WORST_BLOCK_BYTES = 29;  // 12 two-byte, push, branch, closing SJMP
  localparam int unsigned NUM_LEGAL_OPCODES = 55;
  localparam int unsigned NUM_ILLEGAL_OPCODES = 201;
  localparam int unsigned NUM_KINDS = 13;
  localparam int unsigned STREAM_FLITS = 500;
  localparam int unsigned DELAY_FLITS = 200;
  localparam int unsigned DRAIN_FOREVER = 32'hFFFF_FFFF;
  localparam int unsigned CYCLES_PER_FLIT_LIMIT = 60;
  localparam int unsigned RANDOM_HOLD_FLITS = 300;
  localparam int unsigned GARBAGE_REPLAY_CYCLES = 32;
  localparam int unsigned REPLAY_FLITS = 120;

  // instruction kinds, in the order of the specification's table
  localparam int unsigned K_MOV_A_IMM = 0;
  localparam int unsigned K_ADDC_A_IMM = 1;
  localparam int unsigned K_MOV_RN_A = 2;
  localparam int unsigned K_MOV_A_RN = 3;
  localparam int unsigned K_ADDC_A_RN = 4;
  localparam int unsigned K_ORL_A_RN = 5;
  localparam int unsigned K_ANL_A_RN = 6;
  localparam int unsigned K_XRL_A_RN = 7;
  localparam int unsigned K_SWAP_A = 8;
  localparam int unsigned K_CLR_C = 9;
  localparam int unsigned K_SETB_C = 10;
  localparam int unsigned K_SJMP = 11;
  localparam int unsigned K_JZ = 12;

  logic clk;
  // The BFMs and the stand-in reset asynchronously; the wire recorder samples
  // the reset on the clock to log only cycles out of reset.
  /* verilator lint_off SYNCASYNCNET */
  logic rst_n;
  /* verilator lint_on SYNCASYNCNET */

  logic [14:0] cs_address;
  logic cs_psen_n;
  logic [7:0] cs_code;

  logic in_valid;
  logic [7:0] in_data;
  logic in_credit;
  logic out_valid;
  logic [7:0] out_data;
  logic out_credit;

  int unsigned seed;
  string test_name;
  int unsigned failures;
  longint unsigned cycle;

  glint_code_store code_store (
      .clk_i(clk),
      .address_i(cs_address),
      .psen_n_i(cs_psen_n),
      .code_o(cs_code)
  );

  glint_sender_bfm #(
      .IN_CREDITS(IN_CREDITS)
  ) sender (
      .clk_i(clk),
      .rst_ni(rst_n),
      .in_valid_o(in_valid),
      .in_data_o(in_data),
      .in_credit_i(in_credit)
  );

  glint_receiver_bfm #(
      .OUT_CREDITS(OUT_CREDITS)
  ) receiver (
      .clk_i(clk),
      .rst_ni(rst_n),
      .out_valid_i(out_valid),
      .out_data_i(out_data),
      .out_credit_o(out_credit)
  );

  function automatic void check(bit condition, string what);
    if (!condition) begin
      failures++;
      $display("ERROR: %s", what);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Clock, cycle count and watchdog
  // ---------------------------------------------------------------------------
  initial begin
    clk = 1'b0;
    forever #(CLOCK_HALF_PERIOD) clk = ~clk;
  end

  // ---------------------------------------------------------------------------
  // Stand-in for the core's channel ports, honouring credits at the tightest
  // the rule allows. The input side keeps the sender's credit count as the
  // specification's input port does and credits a freed slot in the next
  // cycle; the output side spends a credit pulsed in cycle t on a flit in
  // cycle t+1.
  // ---------------------------------------------------------------------------
  bit [7:0] loop_fifo[$];
  int unsigned loop_sender_credits;
  int unsigned loop_out_credits;
  logic loop_in_credit_q;
  logic loop_out_valid_q;
  logic [7:0] loop_out_data_q;
  int unsigned loop_in_overflows;
  int unsigned loop_out_overflows;
  int unsigned loop_fifo_overruns;
  int unsigned drain_budget;
  int unsigned drain_percent;
  // one-shot faults of the stand-in: an input credit pulse owed to nobody,
  // and an output flit sent with no credit in hand
  bit loop_extra_in_credit;
  bit loop_force_out_flit;
  localparam bit [7:0] FORCED_FLIT = 8'hEE;
  // The stand-in's drain decisions come from a stream of its own on +SEED.
  localparam bit [31:0] LOOP_SEED_SALT = 32'h100B_E004;
  glint_rng loop_rng;

  assign in_credit = loop_in_credit_q;
  assign out_valid = loop_out_valid_q;
  assign out_data  = loop_out_data_q;

  // Bench process: its temporaries and overflow counters update at once;
  // every wire it drives still comes from a nonblocking assignment.
  /* verilator lint_off BLKSEQ */
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loop_fifo.delete();
      loop_sender_credits <= IN_CREDITS;
      loop_out_credits <= OUT_CREDITS;
      loop_in_credit_q <= 1'b0;
      loop_out_valid_q <= 1'b0;
      loop_out_data_q <= 8'h00;
    end else begin
      int unsigned sender_credits_next;
      int unsigned out_credits_now;
      bit forward;
      sender_credits_next = loop_sender_credits + int'(loop_in_credit_q);
      out_credits_now = loop_out_credits + int'(out_credit);
      if (out_credit && loop_out_credits == OUT_CREDITS) begin
        loop_out_overflows++;
        out_credits_now = OUT_CREDITS;
      end
      // pop before push: a flit is forwarded at the earliest one cycle after it came
      forward = !loop_force_out_flit && loop_fifo.size() != 0 && drain_budget != 0 &&
          out_credits_now != 0 && loop_rng.range(0, 99) < drain_percent;
      if (forward) begin
        loop_out_data_q <= loop_fifo.pop_front();
        out_credits_now--;
        if (drain_budget != DRAIN_FOREVER) drain_budget--;
      end
      if (loop_force_out_flit) loop_out_data_q <= FORCED_FLIT;
      loop_out_valid_q <= forward || loop_force_out_flit;
      loop_in_credit_q <= forward || loop_extra_in_credit;
      loop_force_out_flit  = 1'b0;
      loop_extra_in_credit = 1'b0;
      if (in_valid) begin
        if (loop_sender_credits == 0) begin
          loop_in_overflows++;
        end else begin
          loop_fifo.push_back(in_data);
          sender_credits_next--;
        end
      end
      if (loop_fifo.size() > IN_CREDITS) loop_fifo_overruns++;
      loop_sender_credits <= sender_credits_next;
      loop_out_credits <= out_credits_now;
    end
  end
  /* verilator lint_on BLKSEQ */

  // What crossed each wire, by bench cycle, and the reset values of the BFMs.
  longint unsigned in_flit_cycle[$];
  bit [7:0] in_flit_data[$];
  longint unsigned in_credit_cycle[$];
  longint unsigned out_flit_cycle[$];
  longint unsigned out_credit_cycle[$];
  int unsigned reset_value_errors;
  int unsigned expected_sender_errors;
  int unsigned expected_receiver_errors;
  int unsigned expected_receiver_excess;

  always @(posedge clk) begin
    if (rst_n) begin
      if (in_valid) begin
        in_flit_cycle.push_back(cycle);
        in_flit_data.push_back(in_data);
      end
      if (in_credit) in_credit_cycle.push_back(cycle);
      if (out_valid) out_flit_cycle.push_back(cycle);
      if (out_credit) out_credit_cycle.push_back(cycle);
    end else if (in_valid !== 1'b0 || in_data !== 8'h00 || out_credit !== 1'b0) begin
      reset_value_errors <= reset_value_errors + 1;
    end
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("ERROR: cycle watchdog expired after %0d cycles", cycle);
      $display("TEST FAILED");
      $fatal(1, "tb_glint_tb_lib: watchdog");
    end
  end

  task automatic wait_cycles(int unsigned count);
    repeat (count) @(negedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // Independent expectations from the specification's instruction table
  // ---------------------------------------------------------------------------
  function automatic bit spec_legal(bit [7:0] opcode);
    return opcode inside {8'h74, 8'h34, 8'hC4, 8'hC3, 8'hD3, 8'h80, 8'h60,
                          [8'h38 : 8'h3F], [8'h48 : 8'h4F], [8'h58 : 8'h5F],
                          [8'h68 : 8'h6F], [8'hE8 : 8'hEF], [8'hF8 : 8'hFF]};
  endfunction

  function automatic int unsigned spec_bytes(bit [7:0] opcode);
    return (opcode inside {8'h74, 8'h34, 8'h80, 8'h60}) ? 2 : 1;
  endfunction

  function automatic int unsigned spec_kind(bit [7:0] opcode);
    if (opcode == 8'h74) return K_MOV_A_IMM;
    if (opcode == 8'h34) return K_ADDC_A_IMM;
    if (opcode inside {[8'hF8 : 8'hFF]}) return K_MOV_RN_A;
    if (opcode inside {[8'hE8 : 8'hEF]}) return K_MOV_A_RN;
    if (opcode inside {[8'h38 : 8'h3F]}) return K_ADDC_A_RN;
    if (opcode inside {[8'h48 : 8'h4F]}) return K_ORL_A_RN;
    if (opcode inside {[8'h58 : 8'h5F]}) return K_ANL_A_RN;
    if (opcode inside {[8'h68 : 8'h6F]}) return K_XRL_A_RN;
    if (opcode == 8'hC4) return K_SWAP_A;
    if (opcode == 8'hC3) return K_CLR_C;
    if (opcode == 8'hD3) return K_SETB_C;
    if (opcode == 8'h80) return K_SJMP;
    return K_JZ;
  endfunction

  // ---------------------------------------------------------------------------
  // Emitter
  // ---------------------------------------------------------------------------
  function automatic bit has_text(string text, string part);
    if (part.len() > text.len()) return 1'b0;
    for (int i = 0; i + part.len() <= text.len(); i++) begin
      if (text.substr(i, i + part.len() - 1) == part) return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic test_emitter();
    glint_program prog;
    bit [7:0] expected[$];
    bit all_fill;

    prog = new();
    all_fill = 1'b1;
    foreach (prog.image[i]) if (prog.image[i] != 8'hA5) all_fill = 1'b0;
    check(all_fill && prog.cursor == 0, "emitter: a new program is all A5h with the cursor at 00h");
    prog = new(8'h00);
    all_fill = 1'b1;
    foreach (prog.image[i]) if (prog.image[i] != 8'h00) all_fill = 1'b0;
    check(all_fill, "emitter: new(00h) fills with 00h");

    prog = new();
    prog.mov_a_imm(8'h5A);
    prog.addc_a_imm(8'hC3);
    for (int n = 0; n < 8; n++) prog.mov_rn_a(n);
    for (int n = 0; n < 8; n++) prog.mov_a_rn(n);
    for (int n = 0; n < 8; n++) prog.addc_a_rn(n);
    for (int n = 0; n < 8; n++) prog.orl_a_rn(n);
    for (int n = 0; n < 8; n++) prog.anl_a_rn(n);
    for (int n = 0; n < 8; n++) prog.xrl_a_rn(n);
    prog.swap_a();
    prog.clr_c();
    prog.setb_c();
    prog.sjmp_rel(8'h7F);
    prog.jz_rel(8'h80);
    prog.raw(8'h00);
    expected = '{
        8'h74,
        8'h5A,
        8'h34,
        8'hC3,
        8'hF8,
        8'hF9,
        8'hFA,
        8'hFB,
        8'hFC,
        8'hFD,
        8'hFE,
        8'hFF,
        8'hE8,
        8'hE9,
        8'hEA,
        8'hEB,
        8'hEC,
        8'hED,
        8'hEE,
        8'hEF,
        8'h38,
        8'h39,
        8'h3A,
        8'h3B,
        8'h3C,
        8'h3D,
        8'h3E,
        8'h3F,
        8'h48,
        8'h49,
        8'h4A,
        8'h4B,
        8'h4C,
        8'h4D,
        8'h4E,
        8'h4F,
        8'h58,
        8'h59,
        8'h5A,
        8'h5B,
        8'h5C,
        8'h5D,
        8'h5E,
        8'h5F,
        8'h68,
        8'h69,
        8'h6A,
        8'h6B,
        8'h6C,
        8'h6D,
        8'h6E,
        8'h6F,
        8'hC4,
        8'hC3,
        8'hD3,
        8'h80,
        8'h7F,
        8'h60,
        8'h80,
        8'h00,
        8'hA5
    };
    foreach (expected[i]) begin
      check(prog.image[i] == expected[i], $sformatf(
            "emitter: byte %02h is %02h, expected %02h", i, prog.image[i], expected[i]));
    end
    check(prog.cursor == expected.size() - 1, $sformatf(
          "emitter: cursor %0d after %0d bytes", prog.cursor, expected.size() - 1));
    check(prog.num_one_byte == 51 && prog.num_two_byte == 4, $sformatf(
          "emitter: counted %0d one-byte and %0d two-byte, expected 51 and 4",
          prog.num_one_byte,
          prog.num_two_byte
          ));

    // labels: forward, backward, the same address, the reach of a rel both
    // ways, and branches whose fall-through address is past FFh
    prog = new();
    prog.org('h10);
    prog.sjmp("forward");  // 10: 20h - 12h = +14
    prog.org('h20);
    prog.label("forward");
    prog.org('h30);
    prog.label("backward");
    prog.org('h40);
    prog.jz("backward");  // 40: 30h - 42h = -18
    prog.org('h50);
    prog.label("self");
    prog.sjmp("self");  // 50: -2
    prog.org('h60);
    prog.jz("far_forward");  // 60: E1h - 62h = +127
    prog.org('hE1);
    prog.label("far_forward");
    prog.org('h04);
    prog.label("far_backward");
    prog.org('h82);
    prog.sjmp("far_backward");  // 82: 04h - 84h = -128
    prog.org('hF0);
    prog.label("top");
    prog.org('hFE);
    prog.jz("top");  // FE: F0h - 100h = -16
    check(prog.cursor == 'h00, $sformatf("emitter: cursor wraps to 00h, got %02h", prog.cursor));
    check(prog.try_resolve() == 0 && prog.resolve_errors.size() == 0, $sformatf(
          "emitter: %0d errors resolving labels in reach", prog.resolve_errors.size()));
    prog.resolve();
    check(prog.image[8'h10] == 8'h80 && prog.image[8'h11] == 8'h0E, $sformatf(
          "emitter: forward label gives 80 0E, got %02h %02h", prog.image[8'h10], prog.image[8'h11]
          ));
    check(prog.image[8'h40] == 8'h60 && prog.image[8'h41] == 8'hEE, $sformatf(
          "emitter: backward label gives 60 EE, got %02h %02h", prog.image[8'h40], prog.image[8'h41]
          ));
    check(
        prog.image[8'h50] == 8'h80 && prog.image[8'h51] == 8'hFE, $sformatf(
        "emitter: branch to itself gives 80 FE, got %02h %02h", prog.image[8'h50], prog.image[8'h51]
        ));
    check(prog.image[8'h60] == 8'h60 && prog.image[8'h61] == 8'h7F, $sformatf(
          "emitter: +127 gives 60 7F, got %02h %02h", prog.image[8'h60], prog.image[8'h61]));
    check(prog.image[8'h82] == 8'h80 && prog.image[8'h83] == 8'h80, $sformatf(
          "emitter: -128 gives 80 80, got %02h %02h", prog.image[8'h82], prog.image[8'h83]));
    check(prog.image[8'hFE] == 8'h60 && prog.image[8'hFF] == 8'hF0, $sformatf(
          "emitter: branch at FEh gives 60 F0, got %02h %02h", prog.image[8'hFE], prog.image[8'hFF]
          ));
    check(prog.label_addr("top") == 'hF0 && prog.label_addr("far_backward") == 'h04,
          "emitter: label_addr returns the labelled address");
    check(prog.image[8'h70] == 8'hA5, "emitter: untouched bytes keep the fill");

    // a branch at FFh takes its rel byte from 00h
    prog = new();
    prog.org('hF0);
    prog.label("top");
    prog.org('hFF);
    prog.sjmp("top");  // FF: F0h - 101h = -17
    check(prog.cursor == 'h01, $sformatf("emitter: cursor wraps to 01h, got %02h", prog.cursor));
    prog.resolve();
    check(prog.image[8'hFF] == 8'h80 && prog.image[8'h00] == 8'hEF, $sformatf(
          "emitter: branch at FFh gives 80, EF at 00h, got %02h %02h",
          prog.image[8'hFF],
          prog.image[8'h00]
          ));

    // out of reach: +128, -129, a wrap past 00h that only a raw rel can
    // express, an undefined label; the branch in reach beside them is patched
    prog = new();
    prog.org('h10);
    prog.sjmp("plus_128");  // 10: 92h - 12h
    prog.org('h92);
    prog.label("plus_128");
    prog.org('hA0);
    prog.jz("minus_129");  // A0: 21h - A2h
    prog.org('h21);
    prog.label("minus_129");
    prog.org('h02);
    prog.sjmp("wrap_down");  // 02: F0h - 04h
    prog.org('hF0);
    prog.label("wrap_down");
    prog.org('h30);
    prog.jz("nowhere");
    prog.org('h40);
    prog.sjmp("in_reach");  // 40: C1h - 42h = +127
    prog.org('hC1);
    prog.label("in_reach");
    check(prog.try_resolve() == 4 && prog.resolve_errors.size() == 4, $sformatf(
          "emitter: %0d branches out of reach reported, expected 4", prog.resolve_errors.size()));
    if (prog.resolve_errors.size() == 4) begin
      check(has_text(prog.resolve_errors[0], "128 bytes away"), $sformatf(
            "emitter: +128 reported as '%s'", prog.resolve_errors[0]));
      check(has_text(prog.resolve_errors[1], "-129 bytes away"), $sformatf(
            "emitter: -129 reported as '%s'", prog.resolve_errors[1]));
      check(has_text(prog.resolve_errors[2], "236 bytes away"), $sformatf(
            "emitter: the wrap reported as '%s'", prog.resolve_errors[2]));
      check(has_text(prog.resolve_errors[3], "undefined label 'nowhere'"), $sformatf(
            "emitter: the undefined label reported as '%s'", prog.resolve_errors[3]));
    end
    check(
        prog.image[8'h11] == 8'h00 && prog.image[8'hA1] == 8'h00 && prog.image[8'h03] == 8'h00 &&
              prog.image[8'h31] == 8'h00,
        "emitter: an unresolved branch keeps rel 00h");
    check(prog.image[8'h40] == 8'h80 && prog.image[8'h41] == 8'h7F, $sformatf(
          "emitter: the branch in reach gives 80 7F, got %02h %02h",
          prog.image[8'h40],
          prog.image[8'h41]
          ));
  endtask

  // ---------------------------------------------------------------------------
  // Reference model on programs worked by hand
  // ---------------------------------------------------------------------------
  function automatic glint_retire_t expect_retire(
      glint_ref_model model, string what, bit [7:0] next_pc, bit [7:0] acc, bit carry, bit zero);
    glint_retire_t info;
    glint_step_e   result;
    result = model.step(info);
    check(result == STEP_RETIRED, $sformatf("model %s: retires, got %s", what, result.name()));
    check(info.next_pc == next_pc && model.get_pc() == next_pc, $sformatf(
          "model %s: next PC %02h, got %02h / %02h", what, next_pc, info.next_pc, model.get_pc()));
    check(info.acc == acc && model.get_acc() == acc, $sformatf(
          "model %s: ACC %02h, got %02h / %02h", what, acc, info.acc, model.get_acc()));
    check(info.carry == carry && model.get_c() == carry, $sformatf(
          "model %s: C %0d, got %0d / %0d", what, carry, info.carry, model.get_c()));
    check(info.zero == zero && model.get_z() == zero, $sformatf(
          "model %s: Z %0d, got %0d / %0d", what, zero, info.zero, model.get_z()));
    return info;
  endfunction

  function automatic void expect_no_retire(glint_ref_model model, string what,
                                           glint_step_e expected, bit [7:0] pc, bit [7:0] acc,
                                           bit carry, bit zero);
    glint_retire_t info;
    glint_step_e   result;
    result = model.step(info);
    check(result == expected && info.pc == pc, $sformatf(
          "model %s: %s at %02h, got %s at %02h", what, expected.name(), pc, result.name(), info.pc
          ));
    check(
        model.get_pc() == pc && model.get_acc() == acc && model.get_c() == carry &&
              model.get_z() == zero,
        $sformatf(
        "model %s: state unchanged (PC %02h ACC %02h C %0d Z %0d)",
        what,
        model.get_pc(),
        model.get_acc(),
        model.get_c(),
        model.get_z()
        ));
  endfunction

  task automatic test_model();
    glint_program prog;
    glint_ref_model model;
    glint_retire_t info;
    bit [7:0] image[256];

    // ADDC with FFh + 01h + C = 1, then carry out to zero and carry in
    prog = new();
    prog.mov_a_imm(8'hFF);  // 00
    prog.setb_c();  // 02
    prog.addc_a_imm(8'h01);  // 03
    prog.clr_c();  // 05
    prog.addc_a_imm(8'hFF);  // 06: 01 + FF + 0 = 100h
    prog.addc_a_imm(8'h7F);  // 08: 00 + 7F + 1 = 80h
    model = new();
    model.load(prog);
    check(
        model.get_pc() == 8'h00 && model.get_acc() == 8'h00 && !model.get_c() &&
              model.get_z() && model.inputs_pending() == 0,
        "model: reset state");
    info = expect_retire(model, "MOV A,#FFh", 8'h02, 8'hFF, 1'b0, 1'b0);
    check(
        info.pc == 8'h00 && info.opcode == 8'h74 && info.num_bytes == 2 && !info.popped &&
              !info.pushed && !info.is_branch && !info.taken,
        "model MOV A,#FFh: retire record");
    info = expect_retire(model, "SETB C", 8'h03, 8'hFF, 1'b1, 1'b0);
    check(info.pc == 8'h02 && info.opcode == 8'hD3 && info.num_bytes == 1,
          "model SETB C: retire record");
    void'(expect_retire(model, "ADDC A,#01h with C", 8'h05, 8'h01, 1'b1, 1'b0));
    void'(expect_retire(model, "CLR C", 8'h06, 8'h01, 1'b0, 1'b0));
    void'(expect_retire(model, "ADDC A,#FFh to zero", 8'h08, 8'h00, 1'b1, 1'b1));
    void'(expect_retire(model, "ADDC A,#7Fh carry in", 8'h0A, 8'h80, 1'b0, 1'b0));

    // the register form of the same corner
    prog = new();
    prog.mov_a_imm(8'h01);  // 00
    prog.mov_rn_a(3);  // 02
    prog.mov_a_imm(8'hFF);  // 03
    prog.setb_c();  // 05
    prog.addc_a_rn(3);  // 06
    model = new();
    model.load(prog);
    void'(expect_retire(model, "MOV A,#01h", 8'h02, 8'h01, 1'b0, 1'b0));
    void'(expect_retire(model, "MOV R3,A", 8'h03, 8'h01, 1'b0, 1'b0));
    check(model.get_r(3) == 8'h01, "model MOV R3,A: R3 = 01h");
    void'(expect_retire(model, "MOV A,#FFh", 8'h05, 8'hFF, 1'b0, 1'b0));
    void'(expect_retire(model, "SETB C", 8'h06, 8'hFF, 1'b1, 1'b0));
    void'(expect_retire(model, "ADDC A,R3 with C", 8'h07, 8'h01, 1'b1, 1'b0));

    // SWAP; SETB C leaves ACC and Z alone
    prog = new();
    prog.setb_c();  // 00
    prog.mov_a_imm(8'h3C);  // 01
    prog.swap_a();  // 03
    prog.swap_a();  // 04
    model = new();
    model.load(prog);
    void'(expect_retire(model, "SETB C at reset", 8'h01, 8'h00, 1'b1, 1'b1));
    void'(expect_retire(model, "MOV A,#3Ch", 8'h03, 8'h3C, 1'b1, 1'b0));
    void'(expect_retire(model, "SWAP A", 8'h04, 8'hC3, 1'b1, 1'b0));
    void'(expect_retire(model, "SWAP A again", 8'h05, 8'h3C, 1'b1, 1'b0));

    // logic operations
    prog = new();
    prog.mov_a_imm(8'h0F);  // 00
    prog.mov_rn_a(1);  // 02
    prog.mov_a_imm(8'h3C);  // 03
    prog.anl_a_rn(1);  // 05
    prog.orl_a_rn(1);  // 06
    prog.xrl_a_rn(1);  // 07
    prog.xrl_a_rn(1);  // 08
    prog.mov_a_imm(8'hA5);  // 09
    prog.mov_rn_a(6);  // 0B
    prog.mov_a_imm(8'h5A);  // 0C
    prog.orl_a_rn(6);  // 0E
    prog.anl_a_rn(6);  // 0F
    prog.xrl_a_rn(6);  // 10
    prog.mov_a_rn(1);  // 11
    model = new();
    model.load(prog);
    void'(expect_retire(model, "MOV A,#0Fh", 8'h02, 8'h0F, 1'b0, 1'b0));
    void'(expect_retire(model, "MOV R1,A", 8'h03, 8'h0F, 1'b0, 1'b0));
    void'(expect_retire(model, "MOV A,#3Ch", 8'h05, 8'h3C, 1'b0, 1'b0));
    void'(expect_retire(model, "ANL A,R1", 8'h06, 8'h0C, 1'b0, 1'b0));
    void'(expect_retire(model, "ORL A,R1", 8'h07, 8'h0F, 1'b0, 1'b0));
    void'(expect_retire(model, "XRL A,R1 to zero", 8'h08, 8'h00, 1'b0, 1'b1));
    void'(expect_retire(model, "XRL A,R1", 8'h09, 8'h0F, 1'b0, 1'b0));
    void'(expect_retire(model, "MOV A,#A5h", 8'h0B, 8'hA5, 1'b0, 1'b0));
    void'(expect_retire(model, "MOV R6,A", 8'h0C, 8'hA5, 1'b0, 1'b0));
    void'(expect_retire(model, "MOV A,#5Ah", 8'h0E, 8'h5A, 1'b0, 1'b0));
    void'(expect_retire(model, "ORL A,R6", 8'h0F, 8'hFF, 1'b0, 1'b0));
    void'(expect_retire(model, "ANL A,R6", 8'h10, 8'hA5, 1'b0, 1'b0));
    void'(expect_retire(model, "XRL A,R6", 8'h11, 8'h00, 1'b0, 1'b1));
    void'(expect_retire(model, "MOV A,R1", 8'h12, 8'h0F, 1'b0, 1'b0));

    // JZ taken and not taken, SJMP back to 00h
    prog = new();
    prog.mov_a_imm(8'h00);  // 00
    prog.jz_rel(8'h03);  // 02: to 07h
    prog.raw(8'hA5);  // 04..06 skipped
    prog.raw(8'hA5);
    prog.raw(8'hA5);
    prog.mov_a_imm(8'h01);  // 07
    prog.jz_rel(8'h05);  // 09: falls through to 0Bh
    prog.sjmp_rel(8'hF3);  // 0B: to 00h
    model = new();
    model.load(prog);
    void'(expect_retire(model, "MOV A,#00h", 8'h02, 8'h00, 1'b0, 1'b1));
    info = expect_retire(model, "JZ taken", 8'h07, 8'h00, 1'b0, 1'b1);
    check(info.is_branch && info.taken && info.num_bytes == 2 && info.opcode == 8'h60,
          "model JZ taken: retire record");
    void'(expect_retire(model, "MOV A,#01h", 8'h09, 8'h01, 1'b0, 1'b0));
    info = expect_retire(model, "JZ not taken", 8'h0B, 8'h01, 1'b0, 1'b0);
    check(info.is_branch && !info.taken, "model JZ not taken: retire record");
    info = expect_retire(model, "SJMP back to 00h", 8'h00, 8'h01, 1'b0, 1'b0);
    check(info.is_branch && info.taken && info.opcode == 8'h80, "model SJMP: retire record");

    // a negative rel wrapping the PC past 00h, sequential wrap at FFh, and
    // an operand taken from 00h
    prog = new();
    prog.mov_a_imm(8'h00);  // 00
    prog.jz_rel(8'hF0);  // 02: 02 + 2 - 16 = F4h
    prog.org('hF4);
    prog.mov_a_imm(8'h7E);  // F4
    prog.sjmp_rel(8'h06);  // F6: to FEh
    prog.org('hFE);
    prog.swap_a();  // FE
    prog.raw(8'h74);  // FF: MOV A,#D with D at 00h (74h)
    model = new();
    model.load(prog);
    void'(expect_retire(model, "MOV A,#00h", 8'h02, 8'h00, 1'b0, 1'b1));
    info = expect_retire(model, "JZ F0h wraps past 00h", 8'hF4, 8'h00, 1'b0, 1'b1);
    check(info.taken, "model JZ F0h: taken");
    void'(expect_retire(model, "MOV A,#7Eh", 8'hF6, 8'h7E, 1'b0, 1'b0));
    void'(expect_retire(model, "SJMP to FEh", 8'hFE, 8'h7E, 1'b0, 1'b0));
    void'(expect_retire(model, "SWAP A at FEh", 8'hFF, 8'hE7, 1'b0, 1'b0));
    info = expect_retire(model, "MOV A,#D at FFh", 8'h01, 8'h74, 1'b0, 1'b0);
    check(info.num_bytes == 2 && info.pc == 8'hFF, "model MOV A,#D at FFh: two bytes");
    expect_no_retire(model, "operand byte 00h as opcode", STEP_ILLEGAL, 8'h01, 8'h74, 1'b0, 1'b0);

    // C set through every instruction that must leave it; CLR C and SETB C
    // leave ACC and Z; ADDC carries in and out at 80h + 80h and FFh + FFh;
    // SJMP +127, JZ -128 not taken and taken
    prog = new();
    prog.setb_c();  // 00
    prog.mov_a_imm(8'h80);  // 01
    prog.mov_rn_a(4);  // 03
    prog.orl_a_rn(4);  // 04
    prog.anl_a_rn(0);  // 05
    prog.xrl_a_rn(4);  // 06
    prog.swap_a();  // 07
    prog.mov_a_rn(0);  // 08
    prog.clr_c();  // 09
    prog.mov_a_rn(4);  // 0A
    prog.setb_c();  // 0B
    prog.addc_a_rn(4);  // 0C: 80 + 80 + 1 = 101h
    prog.clr_c();  // 0D
    prog.mov_a_imm(8'h80);  // 0E
    prog.addc_a_rn(4);  // 10: 80 + 80 + 0 = 100h
    prog.mov_a_imm(8'hFF);  // 11
    prog.addc_a_imm(8'hFF);  // 13: FF + FF + 1 = 1FFh
    prog.sjmp_rel(8'h7F);  // 15: 17h + 127 = 96h
    prog.org('h96);
    prog.jz_rel(8'h80);  // 96: Z clear, falls through to 98h
    prog.mov_a_imm(8'h00);  // 98
    prog.jz_rel(8'h80);  // 9A: 9Ch - 128 = 1Ch
    prog.org('h1C);
    prog.addc_a_rn(7);  // 1C: 00 + 7F + 1 = 80h
    prog.mov_rn_a(7);  // 1D
    model = new();
    model.load(prog);
    model.give_input(8'h7F);
    void'(expect_retire(model, "SETB C", 8'h01, 8'h00, 1'b1, 1'b1));
    void'(expect_retire(model, "MOV A,#80h keeps C", 8'h03, 8'h80, 1'b1, 1'b0));
    void'(expect_retire(model, "MOV R4,A keeps C", 8'h04, 8'h80, 1'b1, 1'b0));
    check(model.get_r(4) == 8'h80, "model MOV R4,A: R4 = 80h");
    void'(expect_retire(model, "ORL A,R4 keeps C", 8'h05, 8'h80, 1'b1, 1'b0));
    void'(expect_retire(model, "ANL A,R0 keeps C", 8'h06, 8'h00, 1'b1, 1'b1));
    void'(expect_retire(model, "XRL A,R4 keeps C", 8'h07, 8'h80, 1'b1, 1'b0));
    void'(expect_retire(model, "SWAP A keeps C", 8'h08, 8'h08, 1'b1, 1'b0));
    void'(expect_retire(model, "MOV A,R0 keeps C", 8'h09, 8'h00, 1'b1, 1'b1));
    void'(expect_retire(model, "CLR C keeps Z set", 8'h0A, 8'h00, 1'b0, 1'b1));
    void'(expect_retire(model, "MOV A,R4", 8'h0B, 8'h80, 1'b0, 1'b0));
    void'(expect_retire(model, "SETB C keeps ACC and Z clear", 8'h0C, 8'h80, 1'b1, 1'b0));
    void'(expect_retire(model, "ADDC A,R4 80h+80h+1", 8'h0D, 8'h01, 1'b1, 1'b0));
    void'(expect_retire(model, "CLR C", 8'h0E, 8'h01, 1'b0, 1'b0));
    void'(expect_retire(model, "MOV A,#80h", 8'h10, 8'h80, 1'b0, 1'b0));
    void'(expect_retire(model, "ADDC A,R4 80h+80h+0", 8'h11, 8'h00, 1'b1, 1'b1));
    void'(expect_retire(model, "MOV A,#FFh", 8'h13, 8'hFF, 1'b1, 1'b0));
    void'(expect_retire(model, "ADDC A,#FFh FFh+FFh+1", 8'h15, 8'hFF, 1'b1, 1'b0));
    info = expect_retire(model, "SJMP +127", 8'h96, 8'hFF, 1'b1, 1'b0);
    check(info.is_branch && info.taken, "model SJMP +127: taken");
    info = expect_retire(model, "JZ -128 with Z clear", 8'h98, 8'hFF, 1'b1, 1'b0);
    check(info.is_branch && !info.taken, "model JZ -128 with Z clear: not taken");
    void'(expect_retire(model, "MOV A,#00h keeps C", 8'h9A, 8'h00, 1'b1, 1'b1));
    info = expect_retire(model, "JZ -128 with Z set", 8'h1C, 8'h00, 1'b1, 1'b1);
    check(info.is_branch && info.taken, "model JZ -128 with Z set: taken");
    info = expect_retire(model, "ADDC A,R7 with C in", 8'h1D, 8'h80, 1'b0, 1'b0);
    check(info.popped && info.pop_data == 8'h7F, "model ADDC A,R7: pops 7Fh");
    info = expect_retire(model, "MOV R7,A keeps C clear", 8'h1E, 8'h80, 1'b0, 1'b0);
    check(info.pushed && info.push_data == 8'h80, "model MOV R7,A: pushes 80h");

    // a branch at FFh takes rel from 00h, which is also the opcode there;
    // a taken SJMP wraps forward past FFh to 00h
    prog = new();
    prog.sjmp_rel(8'hFD);  // 00: 02h - 3 = FFh; its opcode 80h is the rel at FFh
    prog.org('hFF);
    prog.raw(8'h60);  // FF: JZ with rel 80h, 101h - 128 = 81h
    prog.org('h81);
    prog.mov_a_imm(8'h33);  // 81
    prog.jz_rel(8'h7B);  // 83: Z clear, falls through to 85h
    prog.sjmp_rel(8'h79);  // 85: 87h + 79h = 100h, wraps to 00h
    model = new();
    model.load(prog);
    void'(expect_retire(model, "SJMP -3 to FFh", 8'hFF, 8'h00, 1'b0, 1'b1));
    info = expect_retire(model, "JZ at FFh with rel from 00h", 8'h81, 8'h00, 1'b0, 1'b1);
    check(info.pc == 8'hFF && info.num_bytes == 2 && info.taken, "model JZ at FFh: retire record");
    void'(expect_retire(model, "MOV A,#33h", 8'h83, 8'h33, 1'b0, 1'b0));
    void'(expect_retire(model, "JZ not taken", 8'h85, 8'h33, 1'b0, 1'b0));
    void'(expect_retire(model, "SJMP wraps past FFh", 8'h00, 8'h33, 1'b0, 1'b0));

    // R7: pops in order, a stall without input, pushes leave ACC and Z
    prog = new();
    prog.mov_a_rn(7);  // 00
    prog.addc_a_rn(7);  // 01
    prog.orl_a_rn(7);  // 02
    prog.anl_a_rn(7);  // 03
    prog.xrl_a_rn(7);  // 04
    prog.mov_rn_a(7);  // 05
    prog.mov_rn_a(5);  // 06
    prog.mov_a_rn(7);  // 07
    prog.mov_rn_a(7);  // 08
    prog.mov_a_rn(5);  // 09
    model = new();
    model.load(prog);
    expect_no_retire(model, "MOV A,R7 with no input", STEP_WAIT_INPUT, 8'h00, 8'h00, 1'b0, 1'b1);
    model.give_input(8'h11);
    model.give_input(8'h22);
    model.give_input(8'h83);
    model.give_input(8'hF0);
    model.give_input(8'h0F);
    check(model.inputs_pending() == 5, "model: five inputs pending");
    info = expect_retire(model, "MOV A,R7", 8'h01, 8'h11, 1'b0, 1'b0);
    check(info.popped && info.pop_data == 8'h11 && !info.pushed, "model MOV A,R7: pops 11h");
    info = expect_retire(model, "ADDC A,R7", 8'h02, 8'h33, 1'b0, 1'b0);
    check(info.popped && info.pop_data == 8'h22, "model ADDC A,R7: pops 22h");
    void'(expect_retire(model, "ORL A,R7", 8'h03, 8'hB3, 1'b0, 1'b0));
    void'(expect_retire(model, "ANL A,R7", 8'h04, 8'hB0, 1'b0, 1'b0));
    info = expect_retire(model, "XRL A,R7", 8'h05, 8'hBF, 1'b0, 1'b0);
    check(info.popped && info.pop_data == 8'h0F && model.inputs_pending() == 0,
          "model XRL A,R7: pops the last input");
    info = expect_retire(model, "MOV R7,A", 8'h06, 8'hBF, 1'b0, 1'b0);
    check(info.pushed && info.push_data == 8'hBF && !info.popped, "model MOV R7,A: pushes BFh");
    void'(expect_retire(model, "MOV R5,A", 8'h07, 8'hBF, 1'b0, 1'b0));
    expect_no_retire(model, "MOV A,R7 stalls", STEP_WAIT_INPUT, 8'h07, 8'hBF, 1'b0, 1'b0);
    expect_no_retire(model, "MOV A,R7 stalls again", STEP_WAIT_INPUT, 8'h07, 8'hBF, 1'b0, 1'b0);
    model.give_input(8'h00);
    void'(expect_retire(model, "MOV A,R7 after input", 8'h08, 8'h00, 1'b0, 1'b1));
    info = expect_retire(model, "MOV R7,A with Z", 8'h09, 8'h00, 1'b0, 1'b1);
    check(info.pushed && info.push_data == 8'h00, "model MOV R7,A: pushes 00h");
    void'(expect_retire(model, "MOV A,R5", 8'h0A, 8'hBF, 1'b0, 1'b0));

    // every storage register, then reset keeps the code
    prog = new();
    for (int n = 0; n < 7; n++) begin
      prog.mov_a_imm(8'(8'h10 + n));
      prog.mov_rn_a(n);
    end
    for (int n = 0; n < 7; n++) prog.mov_a_rn(n);
    model = new();
    model.load(prog);
    for (int n = 0; n < 7; n++) begin
      void'(expect_retire(
          model, $sformatf("MOV A,#%02h", 'h10 + n), 8'(3 * n + 2), 8'(8'h10 + n), 1'b0, 1'b0
      ));
      void'(expect_retire(
          model, $sformatf("MOV R%0d,A", n), 8'(3 * n + 3), 8'(8'h10 + n), 1'b0, 1'b0
      ));
    end
    for (int n = 0; n < 7; n++) begin
      check(model.get_r(n) == 8'(8'h10 + n), $sformatf("model: R%0d = %02h", n, 'h10 + n));
    end
    for (int n = 0; n < 7; n++) begin
      void'(expect_retire(model, $sformatf("MOV A,R%0d", n), 8'('h15 + n + 1), 8'(8'h10 + n), 1'b0,
                          1'b0));
    end
    model.give_input(8'h42);
    model.reset();
    check(
        model.get_pc() == 8'h00 && model.get_acc() == 8'h00 && !model.get_c() &&
              model.get_z() && model.inputs_pending() == 0,
        "model: reset() restores the state");
    for (int n = 0; n < 7; n++) check(model.get_r(n) == 8'h00, $sformatf("model: reset R%0d", n));
    void'(expect_retire(model, "MOV A,#10h after reset", 8'h02, 8'h10, 1'b0, 1'b0));

    // load_image
    foreach (image[i]) image[i] = 8'hC3;
    image[0] = 8'hD3;
    model = new();
    model.load_image(image);
    void'(expect_retire(model, "SETB C from load_image", 8'h01, 8'h00, 1'b1, 1'b1));
    void'(expect_retire(model, "CLR C from load_image", 8'h02, 8'h00, 1'b0, 1'b1));
  endtask

  // What a legal opcode at 10h does after the prelude of the sweep below
  // (ACC = R2 = 5Ah, C = 1, Z = 0, other registers 00h, input 99h, operand
  // 00h), worked from the table by the bench's own arithmetic. A branch with
  // rel 00h goes to 12h taken or not.
  function automatic void check_prelude_effect(glint_ref_model model, glint_retire_t info,
                                               bit [7:0] opcode);
    localparam bit [7:0] PRE_ACC = 8'h5A;
    localparam bit [7:0] PRE_INPUT = 8'h99;
    bit [7:0] source;
    bit [7:0] acc;
    bit       carry;
    bit [8:0] sum;
    bit       channel;
    channel = opcode[2:0] == 3'd7;
    source  = channel ? PRE_INPUT : (opcode[2:0] == 3'd2 ? PRE_ACC : 8'h00);
    acc     = PRE_ACC;
    carry   = 1'b1;
    case (spec_kind(
        opcode
    ))
      K_MOV_A_IMM: acc = 8'h00;
      K_ADDC_A_IMM: begin
        sum   = 9'(PRE_ACC) + 9'h000 + 9'h001;
        acc   = sum[7:0];
        carry = sum[8];
      end
      K_MOV_A_RN: acc = source;
      K_ADDC_A_RN: begin
        sum   = 9'(PRE_ACC) + 9'(source) + 9'h001;
        acc   = sum[7:0];
        carry = sum[8];
      end
      K_ORL_A_RN: acc = PRE_ACC | source;
      K_ANL_A_RN: acc = PRE_ACC & source;
      K_XRL_A_RN: acc = PRE_ACC ^ source;
      K_SWAP_A: acc = 8'hA5;
      K_CLR_C: carry = 1'b0;
      default: ;
    endcase
    check(info.num_bytes == spec_bytes(opcode) && info.next_pc == 8'(8'h10 + spec_bytes(opcode)),
          $sformatf(
          "model: opcode %02h takes %0d bytes to %02h", opcode, info.num_bytes, info.next_pc));
    check(info.acc == acc && info.carry == carry && info.zero == (acc == 8'h00), $sformatf(
          "model: opcode %02h gives ACC %02h C %0d Z %0d, expected %02h %0d %0d",
          opcode,
          info.acc,
          info.carry,
          info.zero,
          acc,
          carry,
          acc == 8'h00
          ));
    check(info.popped == (channel && spec_kind(opcode) inside {[K_MOV_A_RN : K_XRL_A_RN]}),
          $sformatf("model: opcode %02h pop %0d", opcode, info.popped));
    check(info.pushed == (opcode == 8'hFF) && (!info.pushed || info.push_data == PRE_ACC),
          $sformatf("model: opcode %02h push %0d of %02h", opcode, info.pushed, info.push_data));
    check(info.is_branch == (opcode inside {8'h80, 8'h60}) && info.taken == (opcode == 8'h80),
          $sformatf("model: opcode %02h branch %0d taken %0d", opcode, info.is_branch, info.taken));
    if (spec_kind(opcode) == K_MOV_RN_A && !channel) begin
      check(model.get_r(int'(opcode[2:0])) == PRE_ACC, $sformatf(
            "model: opcode %02h writes R%0d", opcode, opcode[2:0]));
    end
  endfunction

  // Each of the 256 byte values as an opcode at 10h, after a prelude that
  // sets ACC, C and R2 and leaves one input flit.
  task automatic test_illegal_opcodes();
    glint_program prog;
    glint_ref_model model;
    glint_retire_t info;
    glint_step_e result;
    int unsigned num_legal;
    int unsigned num_illegal;
    int unsigned model_illegal;

    num_legal = 0;
    num_illegal = 0;
    model_illegal = 0;
    for (int value = 0; value < 256; value++) begin
      prog = new();
      prog.mov_a_imm(8'h5A);  // 00
      prog.mov_rn_a(2);  // 02
      prog.setb_c();  // 03
      prog.sjmp_rel(8'h0A);  // 04: to 10h
      prog.org('h10);
      prog.raw(8'(value));
      prog.raw(8'h00);
      model = new();
      model.load(prog);
      model.give_input(8'h99);
      for (int i = 0; i < 4; i++) void'(model.step(info));
      check(model.get_pc() == 8'h10, "model: prelude reaches 10h");
      result = model.step(info);
      check(result != STEP_RETIRED || (info.pc == 8'h10 && info.opcode == 8'(value)), $sformatf(
            "model: opcode %02h retire record", value));
      if (spec_legal(8'(value))) num_legal++;
      else num_illegal++;
      if (result == STEP_ILLEGAL) model_illegal++;
      if (spec_legal(8'(value))) begin
        check(result == STEP_RETIRED, $sformatf(
              "model: legal opcode %02h gives %s", value, result.name()));
        check_prelude_effect(model, info, 8'(value));
      end else begin
        check(result == STEP_ILLEGAL, $sformatf(
              "model: illegal opcode %02h gives %s", value, result.name()));
        check(
            model.get_pc() == 8'h10 && model.get_acc() == 8'h5A && model.get_c() &&
                  !model.get_z() && model.get_r(
            2) == 8'h5A && model.inputs_pending() == 1, $sformatf(
            "model: illegal opcode %02h changes nothing", value));
      end
    end
    check(num_legal == NUM_LEGAL_OPCODES && num_illegal == NUM_ILLEGAL_OPCODES, $sformatf(
          "spec list: %0d legal and %0d illegal", num_legal, num_illegal));
    check(model_illegal == NUM_ILLEGAL_OPCODES, $sformatf(
          "model: %0d opcodes illegal, expected %0d", model_illegal, NUM_ILLEGAL_OPCODES));
  endtask

  // ---------------------------------------------------------------------------
  // Generator: walk each program's control-flow graph
  // ---------------------------------------------------------------------------
  int unsigned kind_seen[NUM_KINDS];
  int unsigned reg_seen[NUM_KINDS][8];
  int unsigned forward_sjmp;
  int unsigned backward_sjmp;
  int unsigned forward_jz;
  int unsigned backward_jz;
  int unsigned worst_run;
  longint unsigned dyn_retired;
  longint unsigned dyn_pops;
  longint unsigned dyn_pushes;

  function automatic void check_generated(bit [7:0] image[256], int unsigned num_instr,
                                          string what);
    bit is_start[256];
    bit is_push[256];
    int unsigned succ[256][2];
    int unsigned num_succ[256];
    int unsigned in_degree[256];
    int unsigned run_length[256];
    int unsigned starts[$];
    int unsigned order[$];
    int unsigned ready[$];
    int unsigned addr;
    int unsigned last_addr;
    int unsigned num_non_push;
    int unsigned num_instructions;
    bit ok;

    foreach (is_start[a]) begin
      is_start[a] = 1'b0;
      is_push[a] = 1'b0;
      num_succ[a] = 0;
      in_degree[a] = 0;
      run_length[a] = 0;
    end

    // linear walk: the program is the run of legal opcodes from 00h
    addr = 0;
    last_addr = 0;
    while (addr < 256 && spec_legal(
        image[addr]
    )) begin
      is_start[addr] = 1'b1;
      is_push[addr]  = image[addr] == 8'hFF;
      starts.push_back(addr);
      last_addr = addr;
      addr += spec_bytes(image[addr]);
    end
    num_instructions = starts.size();
    check(num_instructions > 0, $sformatf("%s: empty program", what));
    if (num_instructions == 0) return;
    check(addr <= 256, $sformatf("%s: last operand beyond FFh", what));
    check(image[last_addr] == 8'h80 && 8'(last_addr + 2 + int'(image[(last_addr+1)%256])) == 8'h00,
          $sformatf(
          "%s: does not end with SJMP 00h (%02h at %02h)", what, image[last_addr], last_addr));
    check(num_instructions >= num_instr || addr > 256 - WORST_BLOCK_BYTES, $sformatf(
          "%s: %0d instructions in %0d bytes for %0d asked", what, num_instructions, addr, num_instr
          ));

    // successors; every one must be an instruction boundary
    foreach (starts[i]) begin
      int unsigned node;
      bit [7:0] opcode;
      bit [7:0] target;
      node   = starts[i];
      opcode = image[node];
      target = 8'(node + 2 + int'(image[(node+1)%256]));
      if (opcode == 8'h80) begin
        succ[node][0]  = int'(target);
        num_succ[node] = 1;
      end else if (opcode == 8'h60) begin
        succ[node][0]  = (node + 2) % 256;
        succ[node][1]  = int'(target);
        num_succ[node] = 2;
      end else begin
        succ[node][0]  = (node + spec_bytes(opcode)) % 256;
        num_succ[node] = 1;
      end
      for (int s = 0; s < int'(num_succ[node]); s++) begin
        check(is_start[succ[node][s]], $sformatf(
              "%s: %02h at %02h leads to %02h, not an instruction boundary",
              what,
              opcode,
              node,
              succ[node][s]
              ));
      end
      if (opcode inside {8'h80, 8'h60}) begin
        if (opcode == 8'h80 && int'(target) > node) forward_sjmp++;
        if (opcode == 8'h80 && int'(target) <= node) backward_sjmp++;
        if (opcode == 8'h60 && int'(target) > node) forward_jz++;
        if (opcode == 8'h60 && int'(target) <= node) backward_jz++;
      end
      kind_seen[spec_kind(opcode)]++;
      if (spec_kind(opcode) inside {[K_MOV_RN_A : K_XRL_A_RN]}) begin
        reg_seen[spec_kind(opcode)][opcode[2:0]]++;
      end
    end

    // Kahn's order of the graph without the pushes: a cycle left over is a
    // loop that never pushes
    num_non_push = 0;
    foreach (starts[i]) begin
      bit [7:0] node;
      node = 8'(starts[i]);
      if (is_push[node]) continue;
      num_non_push++;
      for (int s = 0; s < int'(num_succ[node]); s++) begin
        if (!is_push[succ[node][s]]) in_degree[succ[node][s]]++;
      end
    end
    foreach (starts[i]) begin
      if (!is_push[starts[i]] && in_degree[starts[i]] == 0) ready.push_back(starts[i]);
    end
    while (ready.size() != 0) begin
      int unsigned node;
      node = ready.pop_front();
      order.push_back(node);
      for (int s = 0; s < int'(num_succ[node]); s++) begin
        int unsigned next;
        next = succ[node][s];
        if (is_push[next]) continue;
        in_degree[next]--;
        if (in_degree[next] == 0) ready.push_back(next);
      end
    end
    ok = order.size() == num_non_push;
    check(ok, $sformatf(
          "%s: a loop without MOV R7,A (%0d of %0d ordered)", what, order.size(), num_non_push));
    if (!ok) return;

    // longest run of instructions before the next push, from every point
    for (int i = int'(order.size()) - 1; i >= 0; i--) begin
      int unsigned node;
      int unsigned longest_after;
      node = order[i];
      longest_after = 0;
      for (int s = 0; s < int'(num_succ[node]); s++) begin
        if (!is_push[succ[node][s]] && run_length[succ[node][s]] > longest_after)
          longest_after = run_length[succ[node][s]];
      end
      run_length[node] = 1 + longest_after;
      check(run_length[node] <= MAX_RUN_BETWEEN_PUSHES, $sformatf(
            "%s: %0d instructions from %02h without a push", what, run_length[node], node));
      if (run_length[node] > worst_run) worst_run = run_length[node];
    end
  endfunction

  // Run a generated program on the model with input on demand.
  function automatic void run_generated(bit [7:0] image[256], string what);
    glint_ref_model model;
    glint_retire_t info;
    glint_step_e result;
    int unsigned since_push;
    bit starts[256];
    int unsigned addr;

    foreach (starts[a]) starts[a] = 1'b0;
    addr = 0;
    while (addr < 256 && spec_legal(
        image[addr]
    )) begin
      starts[addr] = 1'b1;
      addr += spec_bytes(image[addr]);
    end
    model = new();
    model.load_image(image);
    since_push = 0;
    for (int step_count = 0; step_count < GEN_STEPS; step_count++) begin
      result = model.step(info);
      if (result == STEP_WAIT_INPUT) begin
        model.give_input(8'($urandom));
        result = model.step(info);
      end
      check(result == STEP_RETIRED, $sformatf(
            "%s: step %0d at %02h gives %s", what, step_count, model.get_pc(), result.name()));
      if (result != STEP_RETIRED) return;
      check(starts[info.pc], $sformatf("%s: retired at %02h, inside an instruction", what, info.pc
            ));
      dyn_retired++;
      if (info.popped) dyn_pops++;
      if (info.pushed) begin
        dyn_pushes++;
        since_push = 0;
      end else begin
        since_push++;
        check(since_push <= MAX_RUN_BETWEEN_PUSHES, $sformatf(
              "%s: %0d retirements without a push", what, since_push));
      end
    end
  endfunction

  task automatic test_generator();
    glint_program prog;
    glint_program again;
    glint_prog_gen gen;
    int unsigned sizes[5] = '{5, 20, 48, 100, 1000};
    int unsigned gen_seed;
    int unsigned num_different;
    bit [7:0] previous[256];
    bit same;

    foreach (kind_seen[k]) begin
      kind_seen[k] = 0;
      foreach (reg_seen[k][n]) reg_seen[k][n] = 0;
    end
    forward_sjmp = 0;
    backward_sjmp = 0;
    forward_jz = 0;
    backward_jz = 0;
    worst_run = 0;
    dyn_retired = 0;
    dyn_pops = 0;
    dyn_pushes = 0;
    num_different = 0;
    foreach (previous[a]) previous[a] = 8'h00;

    for (int index = 0; index < int'(NUM_GEN_SEEDS); index++) begin
      string what;
      gen_seed = seed * 100_003 + index;
      what = $sformatf("generator seed %0d size %0d", gen_seed, sizes[index%5]);
      prog = new();
      gen = new(gen_seed);
      gen.generate_program(prog, sizes[index%5]);
      check_generated(prog.image, sizes[index%5], what);
      run_generated(prog.image, what);

      again = new();
      gen   = new(gen_seed);
      gen.generate_program(again, sizes[index%5]);
      same = 1'b1;
      foreach (prog.image[a]) if (prog.image[a] != again.image[a]) same = 1'b0;
      check(same, $sformatf("%s: not reproducible", what));

      same = 1'b1;
      foreach (prog.image[a]) if (prog.image[a] != previous[a]) same = 1'b0;
      if (!same) num_different++;
      foreach (prog.image[a]) previous[a] = prog.image[a];
    end

    check(num_different == NUM_GEN_SEEDS, $sformatf(
          "generator: only %0d of %0d consecutive programs differ", num_different, NUM_GEN_SEEDS));
    foreach (kind_seen[k])
      check(kind_seen[k] != 0, $sformatf("generator: kind %0d never emitted", k));
    for (int k = K_MOV_RN_A; k <= K_XRL_A_RN; k++) begin
      for (int n = 0; n < 8; n++) begin
        check(reg_seen[k][n] != 0, $sformatf("generator: kind %0d never uses R%0d", k, n));
      end
    end
    check(forward_sjmp != 0 && backward_sjmp != 0 && forward_jz != 0 && backward_jz != 0, $sformatf(
          "generator: SJMP %0d fwd %0d back, JZ %0d fwd %0d back",
          forward_sjmp,
          backward_sjmp,
          forward_jz,
          backward_jz
          ));
    $display(
        "generator: %0d programs, longest run without a push %0d, %0d retired, %0d pops, %0d pushes",
        NUM_GEN_SEEDS, worst_run, dyn_retired, dyn_pops, dyn_pushes);
    $display("generator: SJMP %0d forward %0d backward, JZ %0d forward %0d backward", forward_sjmp,
             backward_sjmp, forward_jz, backward_jz);
  endtask

  // ---------------------------------------------------------------------------
  // Code store
  // ---------------------------------------------------------------------------
  // Garbage bytes of the cycles after set_seed(), of which the model draws
  // the first at its next clock edge.
  task automatic record_garbage(int unsigned garbage_seed, output bit [7:0] garbage[$]);
    garbage.delete();
    @(negedge clk);
    code_store.set_seed(garbage_seed);
    for (int i = 0; i < int'(GARBAGE_REPLAY_CYCLES); i++) begin
      @(negedge clk);
      #1;
      garbage.push_back(cs_code);
    end
  endtask

  task automatic test_code_store();
    bit [7:0] image[256];
    bit [7:0] garbage_first[$];
    bit [7:0] garbage_again[$];
    bit [7:0] garbage_other[$];
    bit [7:0] previous;
    int unsigned addr;
    int unsigned changes;
    int unsigned image_hits;
    int unsigned errors_before;

    foreach (image[i]) image[i] = 8'($urandom);
    code_store.load(image);
    cs_psen_n  = 1'b1;
    cs_address = 15'h0000;
    wait_cycles(2);
    for (int i = 0; i < 300; i++) begin
      @(negedge clk);
      cs_psen_n = 1'b0;
      addr = $urandom_range(255, 0);
      cs_address = 15'(addr);
      #1;
      check(cs_code == image[addr], $sformatf(
            "code store: byte at %02h is %02h, expected %02h", addr, cs_code, image[addr]));
      // asynchronous: a second address within the same cycle
      addr = (addr + 1 + $urandom_range(253, 0)) % 256;
      cs_address = 15'(addr);
      #1;
      check(cs_code == image[addr], $sformatf(
            "code store: byte at %02h is %02h within the cycle, expected %02h",
            addr,
            cs_code,
            image[addr]
            ));
    end

    @(negedge clk);
    cs_psen_n = 1'b1;
    #1;
    previous = cs_code;
    changes = 0;
    image_hits = 0;
    for (int i = 0; i < 64; i++) begin
      @(negedge clk);
      #1;
      if (cs_code != previous) changes++;
      if (cs_code == image[cs_address[7:0]]) image_hits++;
      previous = cs_code;
    end
    check(changes >= 56, $sformatf("code store: garbage changed in only %0d of 64 cycles", changes
          ));
    check(image_hits <= 8, $sformatf(
          "code store: garbage matched the image in %0d of 64 cycles", image_hits));

    // the garbage replays under its seed and differs under another
    record_garbage(seed, garbage_first);
    record_garbage(seed, garbage_again);
    record_garbage(seed + 1, garbage_other);
    check(garbage_first == garbage_again, "code store: the same seed replays the same garbage");
    check(garbage_first != garbage_other, "code store: another seed gives other garbage");

    foreach (image[i]) image[i] = ~image[i];
    code_store.load(image);
    @(negedge clk);
    cs_psen_n = 1'b0;
    for (int i = 0; i < 256; i++) begin
      cs_address = 15'(i);
      #1;
      check(cs_code == image[i], $sformatf("code store: reload, byte %02h", i));
    end
    @(negedge clk);
    cs_psen_n = 1'b1;
    @(negedge clk);
    check(code_store.errors() == 0, "code store: no address errors on legal fetches");

    // address bits 14:8 set: flagged on a fetch, not while psen_n_i is high
    code_store.report_errors(1'b0);
    errors_before = code_store.errors();
    cs_address = 15'h0100;
    @(negedge clk);
    check(code_store.errors() == errors_before, "code store: no flag while psen_n_i is high");
    cs_psen_n = 1'b0;
    #1;
    check(cs_code == image[0], "code store: the low eight address bits still select the byte");
    @(negedge clk);
    cs_address = 15'h4000;
    @(negedge clk);
    cs_address = 15'h00FF;
    @(negedge clk);
    cs_psen_n = 1'b1;
    @(negedge clk);
    check(code_store.errors() - errors_before == 2, $sformatf(
          "code store: %0d of 2 fetches above FFh flagged", code_store.errors() - errors_before));
    code_store.report_errors(1'b1);
  endtask

  // ---------------------------------------------------------------------------
  // Channels
  // ---------------------------------------------------------------------------
  task automatic channel_reset();
    @(negedge clk);
    #1 rst_n = 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);
    sender.set_gaps(0, 0);
    receiver.set_delays(1, 1);
    receiver.withhold(1'b0);
    receiver.withhold_random(0, 1);
    loop_extra_in_credit = 1'b0;
    loop_force_out_flit = 1'b0;
    drain_budget = DRAIN_FOREVER;
    drain_percent = 100;
    in_flit_cycle.delete();
    in_flit_data.delete();
    in_credit_cycle.delete();
    out_flit_cycle.delete();
    out_credit_cycle.delete();
    receiver.received_q.delete();
    loop_in_overflows  = 0;
    loop_out_overflows = 0;
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic wait_received(int unsigned count, string what);
    int unsigned waited;
    waited = 0;
    while (receiver.received_q.size() < count && waited < count * CYCLES_PER_FLIT_LIMIT + 100) begin
      @(negedge clk);
      waited++;
    end
    check(receiver.received_q.size() == count, $sformatf(
          "%s: %0d of %0d flits received", what, receiver.received_q.size(), count));
  endtask

  task automatic wait_credits(int unsigned count, string what);
    int unsigned waited;
    waited = 0;
    while (out_credit_cycle.size() < count && waited < count * CYCLES_PER_FLIT_LIMIT + 100) begin
      @(negedge clk);
      waited++;
    end
    check(out_credit_cycle.size() == count, $sformatf(
          "%s: %0d of %0d credits returned", what, out_credit_cycle.size(), count));
  endtask

  function automatic void check_order(bit [7:0] expected[$], string what);
    check(receiver.received_q.size() == expected.size(), $sformatf(
          "%s: %0d flits received, %0d sent", what, receiver.received_q.size(), expected.size()));
    check(in_flit_data.size() == expected.size(), $sformatf(
          "%s: %0d flits on the input wire, %0d sent", what, in_flit_data.size(), expected.size()));
    foreach (expected[i]) begin
      if (i < receiver.received_q.size()) begin
        check(receiver.received_q[i] == expected[i], $sformatf(
              "%s: flit %0d is %02h, expected %02h", what, i, receiver.received_q[i], expected[i]));
      end
      if (i < in_flit_data.size()) begin
        check(in_flit_data[i] == expected[i], $sformatf(
              "%s: input flit %0d is %02h, expected %02h", what, i, in_flit_data[i], expected[i]));
      end
    end
  endfunction

  // k-th credit answers the k-th flit, after min..max cycles, one per cycle
  function automatic void check_credit_delays(int unsigned min_delay, int unsigned max_delay,
                                              bit check_max, string what);
    longint unsigned earliest;
    longint unsigned latest;
    longint unsigned previous;
    previous = 0;
    foreach (out_credit_cycle[k]) begin
      if (k >= out_flit_cycle.size()) break;
      earliest = out_flit_cycle[k] + longint'(min_delay);
      latest   = out_flit_cycle[k] + longint'(max_delay);
      if (k > 0 && previous + 1 > earliest) earliest = previous + 1;
      if (k > 0 && previous + 1 > latest) latest = previous + 1;
      check(out_credit_cycle[k] >= earliest && (!check_max || out_credit_cycle[k] <= latest),
            $sformatf(
            "%s: credit %0d in cycle %0d for the flit of cycle %0d, window %0d..%0d",
            what,
            k,
            out_credit_cycle[k],
            out_flit_cycle[k],
            earliest,
            latest
            ));
      previous = out_credit_cycle[k];
    end
  endfunction

  bit toggler_run;

  task automatic withhold_toggler();
    while (toggler_run) begin
      wait_cycles($urandom_range(30, 5));
      receiver.withhold($urandom_range(99, 0) < 30);
    end
    receiver.withhold(1'b0);
  endtask

  task automatic test_stream();
    bit [7:0] expected[$];
    int unsigned sent_before;
    channel_reset();
    sent_before = sender.sent_count;
    sender.set_gaps(0, 3);
    receiver.set_delays(1, 6);
    drain_percent = 70;
    toggler_run   = 1'b1;
    fork
      withhold_toggler();
    join_none
    for (int i = 0; i < int'(STREAM_FLITS); i++) begin
      expected.push_back(8'($urandom));
      sender.send(expected[i]);
    end
    wait_received(STREAM_FLITS, "stream");
    toggler_run = 1'b0;
    wait_cycles(40);
    receiver.withhold(1'b0);
    wait_credits(STREAM_FLITS, "stream");
    check_order(expected, "stream");
    check(sender.sent_count - sent_before == STREAM_FLITS && sender.queued() == 0, $sformatf(
          "stream: sender sent %0d, %0d queued", sender.sent_count - sent_before, sender.queued()));
    check(
        loop_in_overflows == 0 && loop_out_overflows == 0, $sformatf(
        "stream: %0d input and %0d output credit violations", loop_in_overflows, loop_out_overflows
        ));
    check(sender.violations_sent == 0, "stream: no violation sent");
    check_credit_delays(1, 6, 1'b0, "stream");
    check(in_credit_cycle.size() == STREAM_FLITS, "stream: one input credit per flit");
  endtask

  task automatic test_sender_credit_timing();
    channel_reset();
    drain_budget = 0;
    for (int i = 0; i < int'(IN_CREDITS) + 4; i++) sender.send(8'(8'h40 + i));
    wait_cycles(20);
    check(in_flit_cycle.size() == IN_CREDITS, $sformatf(
          "sender: %0d flits on %0d credits", in_flit_cycle.size(), IN_CREDITS));
    for (int i = 1; i < int'(in_flit_cycle.size()); i++) begin
      check(in_flit_cycle[i] == in_flit_cycle[i-1] + 1, "sender: back to back with no gap");
    end
    check(sender.queued() == 4, $sformatf("sender: %0d queued, expected 4", sender.queued()));
    for (int k = 0; k < 4; k++) begin
      drain_budget = 1;
      wait_cycles(8);
      check(in_credit_cycle.size() == k + 1 && in_flit_cycle.size() == IN_CREDITS + k + 1,
            $sformatf("sender: credit %0d gives exactly one flit", k));
      if (in_credit_cycle.size() == k + 1 && in_flit_cycle.size() == IN_CREDITS + k + 1) begin
        check(in_flit_cycle[IN_CREDITS+k] == in_credit_cycle[k] + 1, $sformatf(
              "sender: flit in cycle %0d for the credit of cycle %0d, expected the next cycle",
              in_flit_cycle[IN_CREDITS+k],
              in_credit_cycle[k]
              ));
      end
    end
    for (int i = 0; i < int'(in_flit_data.size()); i++) begin
      check(in_flit_data[i] == 8'(8'h40 + i), "sender: flits in order");
    end
    check(loop_in_overflows == 0, "sender: never sends without a credit");
  endtask

  // With credits never limiting (gaps longer than the loop's round trip),
  // every gap lies in min..max.
  task automatic test_sender_gaps();
    int unsigned gap;
    int unsigned shortest;
    int unsigned longest;
    channel_reset();
    sender.set_gaps(3, 6);
    for (int i = 0; i < 100; i++) sender.send(8'(i));
    wait_received(100, "gaps 3..6");
    shortest = 32'hFFFF_FFFF;
    longest  = 0;
    for (int i = 1; i < int'(in_flit_cycle.size()); i++) begin
      gap = int'(in_flit_cycle[i] - in_flit_cycle[i-1] - 1);
      if (gap < shortest) shortest = gap;
      if (gap > longest) longest = gap;
    end
    check(shortest == 3 && longest == 6, $sformatf(
          "sender: gaps %0d..%0d with set_gaps(3, 6)", shortest, longest));
    check(loop_in_overflows == 0, "sender gaps: never without a credit");
  endtask

  task automatic test_receiver_delays();
    bit [7:0] expected[$];
    channel_reset();
    sender.set_gaps(0, 2);
    receiver.set_delays(2, 5);
    for (int i = 0; i < int'(DELAY_FLITS); i++) begin
      expected.push_back(8'($urandom));
      sender.send(expected[i]);
    end
    wait_received(DELAY_FLITS, "delays 2..5");
    wait_credits(DELAY_FLITS, "delays 2..5");
    check_order(expected, "delays 2..5");
    check_credit_delays(2, 5, 1'b1, "delays 2..5");

    // the tightest loop: a credit one cycle after its flit, spent at once
    expected.delete();
    channel_reset();
    for (int i = 0; i < int'(DELAY_FLITS); i++) begin
      expected.push_back(8'($urandom));
      sender.send(expected[i]);
    end
    wait_received(DELAY_FLITS, "delay 1");
    wait_credits(DELAY_FLITS, "delay 1");
    check_order(expected, "delay 1");
    check_credit_delays(1, 1, 1'b1, "delay 1");
    check(loop_out_overflows == 0 && receiver.errors() == 0, "delay 1: no credit errors");
  endtask

  task automatic test_withhold();
    channel_reset();
    receiver.set_delays(1, 3);
    receiver.withhold(1'b1);
    for (int i = 0; i < int'(OUT_CREDITS) + 5; i++) sender.send(8'(i));
    wait_cycles(40);
    check(receiver.received_q.size() == OUT_CREDITS && out_credit_cycle.size() == 0, $sformatf(
          "withhold: %0d flits and %0d credits while withheld",
          receiver.received_q.size(),
          out_credit_cycle.size()
          ));
    receiver.withhold(1'b0);
    wait_received(OUT_CREDITS + 5, "withhold released");
    wait_credits(OUT_CREDITS + 5, "withhold released");
    check(loop_out_overflows == 0, "withhold: no credit overflow");
  endtask

  // The receiver's own verdict on each pulse is checked against the
  // stand-in's credit count, which overflows exactly when the pulse did.
  task automatic test_extra_credit();
    longint unsigned call_cycle;
    int unsigned excess_before;
    channel_reset();
    wait_cycles(5);
    call_cycle = cycle;
    excess_before = receiver.excess_credits();
    receiver.extra_credit();
    check(!receiver.extra_was_excess(), "extra credit: no verdict before the pulse");
    wait_cycles(10);
    check(out_credit_cycle.size() == 1 && loop_out_overflows == 1, $sformatf(
          "extra credit: %0d pulses, %0d overflows with all credits home",
          out_credit_cycle.size(),
          loop_out_overflows
          ));
    if (out_credit_cycle.size() == 1) begin
      check(out_credit_cycle[0] == call_cycle + 1, $sformatf(
            "extra credit: pulse in cycle %0d, called in %0d", out_credit_cycle[0], call_cycle));
    end
    check(receiver.extra_was_excess() && receiver.excess_credits() - excess_before == 1, $sformatf(
          "extra credit with all credits home: excess %0d, %0d excess pulses counted",
          receiver.extra_was_excess(),
          receiver.excess_credits() - excess_before
          ));
    expected_receiver_excess++;

    // an extra credit while one is owed: the owed one then overflows
    channel_reset();
    excess_before = receiver.excess_credits();
    receiver.withhold(1'b1);
    sender.send(8'h77);
    wait_received(1, "extra credit while owed");
    wait_cycles(3);
    receiver.extra_credit();
    wait_cycles(5);
    check(out_credit_cycle.size() == 1 && loop_out_overflows == 0,
          "extra credit: accepted while a credit is owed");
    check(!receiver.extra_was_excess() && receiver.excess_credits() == excess_before, $sformatf(
          "extra credit while owed: excess %0d, %0d excess pulses counted, expected none",
          receiver.extra_was_excess(),
          receiver.excess_credits() - excess_before
          ));
    receiver.withhold(1'b0);
    wait_cycles(5);
    check(out_credit_cycle.size() == 2 && loop_out_overflows == 1, $sformatf(
          "extra credit: the owed credit still comes and overflows (%0d pulses, %0d overflows)",
          out_credit_cycle.size(),
          loop_out_overflows
          ));
    check(!receiver.extra_was_excess() && receiver.excess_credits() - excess_before == 1, $sformatf(
          "extra credit while owed: the owed pulse is the excess one (extra %0d, %0d counted)",
          receiver.extra_was_excess(),
          receiver.excess_credits() - excess_before
          ));
    expected_receiver_excess++;

    // All credits home and the extra pulse in the cycle of a flit: that flit
    // spent a credit the cycle before, so the pulse only refills it and the
    // flit's own credit, one cycle later, is the excess one.
    channel_reset();
    excess_before = receiver.excess_credits();
    wait_cycles(3);
    sender.send(8'h99);
    for (int i = 0; i < 10 && in_valid !== 1'b1; i++) @(negedge clk);
    // the stand-in forwards in the cycle after next, the pulse comes then
    wait_cycles(1);
    receiver.extra_credit();
    wait_cycles(6);
    check(
        out_flit_cycle.size() == 1 && out_credit_cycle.size() == 2 &&
              out_credit_cycle[0] == out_flit_cycle[0],
        $sformatf(
        "extra credit with a flit: %0d flits, %0d pulses, the first in the flit's cycle",
        out_flit_cycle.size(),
        out_credit_cycle.size()
        ));
    check(
        !receiver.extra_was_excess() && receiver.excess_credits() - excess_before == 1 &&
              loop_out_overflows == 1,
        $sformatf(
        "extra credit with a flit: excess %0d, %0d excess pulses, %0d overflows, expected 0 1 1",
        receiver.extra_was_excess(),
        receiver.excess_credits() - excess_before,
        loop_out_overflows
        ));
    expected_receiver_excess++;
  endtask

  task automatic test_violation();
    int unsigned violations_before;
    int unsigned missed_before;
    channel_reset();
    violations_before = sender.violations_sent;
    drain_budget = 0;
    for (int i = 0; i < int'(IN_CREDITS); i++) sender.send(8'(8'h60 + i));
    wait_cycles(10);
    check(in_flit_cycle.size() == IN_CREDITS && loop_in_overflows == 0,
          "violation: credits used up first");
    sender.violate_next();
    check(!sender.violation_done(), "violation: not done before the flit leaves");
    sender.send(8'hAA);
    wait_cycles(5);
    check(sender.violation_done(), "violation: done once the flit left with no credit");
    check(
        in_flit_cycle.size() == IN_CREDITS + 1 && loop_in_overflows == 1 &&
              sender.violations_sent - violations_before == 1,
        $sformatf(
        "violation: %0d flits, %0d overflows seen, %0d violations counted",
        in_flit_cycle.size(),
        loop_in_overflows,
        sender.violations_sent - violations_before
        ));
    sender.send(8'hBB);
    wait_cycles(10);
    check(sender.queued() == 1 && loop_in_overflows == 1, "violation: only one flit violates");

    // with a credit in hand the marked flit is an ordinary one, and the
    // sender says so
    channel_reset();
    violations_before = sender.violations_sent;
    missed_before = sender.violations_missed;
    $display("violation: the sender's warning on a legal marked flit follows on purpose");
    sender.violate_next();
    sender.send(8'hCC);
    wait_received(1, "violation with credit");
    check(sender.violations_sent == violations_before && loop_in_overflows == 0,
          "violation: a marked flit with a credit is not a violation");
    check(!sender.violation_done() && sender.violations_missed - missed_before == 1, $sformatf(
          "violation: a legal marked flit gives done %0d and %0d missed, expected 0 and 1",
          sender.violation_done(),
          sender.violations_missed - missed_before
          ));
  endtask

  task automatic test_reset_mid_stream();
    int unsigned sent_before;
    channel_reset();
    sent_before = sender.sent_count;
    sender.set_gaps(0, 2);
    receiver.set_delays(1, 4);
    receiver.withhold(1'b1);
    for (int i = 0; i < 20; i++) sender.send(8'(8'h80 + i));
    wait_cycles(30);
    check(receiver.received_q.size() == OUT_CREDITS && sender.queued() != 0,
          "reset: flits and owed credits in flight before reset");
    check(sender.sent_count - sent_before == IN_CREDITS + OUT_CREDITS, $sformatf(
          "reset: %0d sent before, expected %0d",
          sender.sent_count - sent_before,
          IN_CREDITS + OUT_CREDITS
          ));
    @(negedge clk);
    #2 rst_n = 1'b0;
    #1;
    check(in_valid == 1'b0 && in_data == 8'h00 && out_credit == 1'b0,
          "reset: BFM outputs low at once");
    check(sender.queued() == 0, "reset: queued flits dropped when rst_ni falls");
    sender.send(8'h5C);
    repeat (RESET_CYCLES) @(posedge clk);
    receiver.withhold(1'b0);
    drain_budget = DRAIN_FOREVER;
    in_flit_data.delete();
    in_flit_cycle.delete();
    out_credit_cycle.delete();
    receiver.received_q.delete();
    @(negedge clk);
    rst_n = 1'b1;
    wait_cycles(30);
    check(in_flit_data.size() == 1 && in_flit_data[0] == 8'h5C,
          "reset: a flit queued in reset goes out after it");
    check(receiver.received_q.size() == 1 && out_credit_cycle.size() == 1,
          "reset: owed credits were dropped, only the new one returns");

    // the sender's credits are back to IN_CREDITS
    drain_budget = 0;
    for (int i = 0; i < int'(IN_CREDITS) + 2; i++) sender.send(8'(i));
    wait_cycles(20);
    check(in_flit_data.size() == 1 + IN_CREDITS, $sformatf(
          "reset: %0d flits after reset on %0d credits", in_flit_data.size() - 1, IN_CREDITS));
  endtask

  // Random withholding: every flit arrives in order and every credit comes
  // home, some of them late; at 100 % none comes while it runs.
  task automatic test_random_withhold();
    bit [7:0] expected[$];
    int unsigned withheld_before;
    int unsigned late;
    longint unsigned previous;
    channel_reset();
    withheld_before = receiver.withheld_cycles;
    sender.set_gaps(0, 1);
    receiver.set_delays(1, 2);
    receiver.withhold_random(40, 25);
    for (int i = 0; i < int'(RANDOM_HOLD_FLITS); i++) begin
      expected.push_back(8'($urandom));
      sender.send(expected[i]);
    end
    wait_received(RANDOM_HOLD_FLITS, "random withholding");
    receiver.withhold_random(0, 1);
    wait_credits(RANDOM_HOLD_FLITS, "random withholding");
    check_order(expected, "random withholding");
    check_credit_delays(1, 2, 1'b0, "random withholding");
    late = 0;
    previous = 0;
    foreach (out_credit_cycle[k]) begin
      longint unsigned latest;
      if (k >= out_flit_cycle.size()) break;
      latest = out_flit_cycle[k] + 2;
      if (k > 0 && previous + 1 > latest) latest = previous + 1;
      if (out_credit_cycle[k] > latest) late++;
      previous = out_credit_cycle[k];
    end
    check(late != 0 && receiver.withheld_cycles != withheld_before, $sformatf(
          "random withholding: %0d late credits, %0d withheld cycles",
          late,
          receiver.withheld_cycles - withheld_before
          ));
    check(loop_out_overflows == 0 && loop_in_overflows == 0,
          "random withholding: no credit violation");
    $display(
        "channels: random withholding 40%% up to 25 cycles: %0d of %0d credits late, %0d withheld cycles, done in cycle %0d",
        late, RANDOM_HOLD_FLITS, receiver.withheld_cycles - withheld_before, cycle);

    channel_reset();
    receiver.withhold_random(100, 7);
    for (int i = 0; i < int'(OUT_CREDITS) + 3; i++) sender.send(8'(i));
    wait_cycles(60);
    check(receiver.received_q.size() == OUT_CREDITS && out_credit_cycle.size() == 0, $sformatf(
          "random withholding at 100%%: %0d flits and %0d credits",
          receiver.received_q.size(),
          out_credit_cycle.size()
          ));
    receiver.withhold_random(0, 1);
    wait_received(OUT_CREDITS + 3, "random withholding ended");
    wait_credits(OUT_CREDITS + 3, "random withholding ended");
  endtask

  // One run of random gaps, delays and withholding on a seed given to both
  // BFMs, as cycles since the release of reset. The stand-in drains at once,
  // so only the BFMs' streams shape it.
  task automatic record_replay(int unsigned replay_seed, output longint unsigned flit_times[$],
                               output longint unsigned credit_times[$]);
    longint unsigned start;
    sender.set_seed(replay_seed);
    receiver.set_seed(replay_seed);
    channel_reset();
    start = cycle;
    sender.set_gaps(0, 5);
    receiver.set_delays(1, 6);
    receiver.withhold_random(30, 10);
    for (int i = 0; i < int'(REPLAY_FLITS); i++) sender.send(8'(i));
    wait_received(REPLAY_FLITS, "replay");
    receiver.withhold_random(0, 1);
    wait_credits(REPLAY_FLITS, "replay");
    flit_times.delete();
    credit_times.delete();
    foreach (in_flit_cycle[i]) flit_times.push_back(in_flit_cycle[i] - start);
    foreach (out_credit_cycle[i]) credit_times.push_back(out_credit_cycle[i] - start);
  endtask

  // A seed handed to the BFMs replays their run to the cycle, whatever the
  // other processes drew in between; another seed gives another run.
  task automatic test_replay();
    longint unsigned flits_first  [$];
    longint unsigned credits_first[$];
    longint unsigned flits_again  [$];
    longint unsigned credits_again[$];
    longint unsigned flits_other  [$];
    longint unsigned credits_other[$];
    record_replay(seed, flits_first, credits_first);
    // draws of this process must not shift the BFMs' streams
    repeat (17) void'($urandom);
    record_replay(seed, flits_again, credits_again);
    record_replay(seed + 1, flits_other, credits_other);
    check(flits_first == flits_again && credits_first == credits_again,
          "replay: the same seed gives the same flit and credit cycles");
    check(flits_first != flits_other || credits_first != credits_other,
          "replay: another seed gives other flit and credit cycles");
    check(loop_in_overflows == 0 && loop_out_overflows == 0, "replay: no credit violation");
    if (flits_first.size() == REPLAY_FLITS && credits_first.size() == REPLAY_FLITS) begin
      $display("channels: replay of seed %0d: last flit in cycle %0d, last credit in cycle %0d",
               seed, flits_first[REPLAY_FLITS-1], credits_first[REPLAY_FLITS-1]);
    end
    // the rest of the run goes on with the bench seed's streams
    sender.set_seed(seed);
    receiver.set_seed(seed);
  endtask

  // The BFMs' own checks of the partner: an input credit beyond IN_CREDITS,
  // and an output flit with no credit given. Each is counted, not spent.
  task automatic test_partner_errors();
    int unsigned errors_before;
    channel_reset();
    sender.report_errors(1'b0);
    errors_before = sender.errors();
    drain_budget  = 0;
    wait_cycles(3);
    loop_extra_in_credit = 1'b1;
    wait_cycles(3);
    check(sender.errors() - errors_before == 1, $sformatf(
          "partner errors: %0d excess input credits counted, expected 1",
          sender.errors() - errors_before
          ));
    for (int i = 0; i < int'(IN_CREDITS) + 2; i++) sender.send(8'(8'h20 + i));
    wait_cycles(20);
    check(in_flit_cycle.size() == IN_CREDITS && loop_in_overflows == 0, $sformatf(
          "partner errors: %0d flits after an excess credit, expected %0d",
          in_flit_cycle.size(),
          IN_CREDITS
          ));
    sender.report_errors(1'b1);
    expected_sender_errors++;

    channel_reset();
    receiver.report_errors(1'b0);
    errors_before = receiver.errors();
    receiver.withhold(1'b1);
    for (int i = 0; i < int'(OUT_CREDITS); i++) sender.send(8'(8'h30 + i));
    wait_received(OUT_CREDITS, "partner errors");
    wait_cycles(2);
    loop_force_out_flit = 1'b1;
    wait_cycles(3);
    check(receiver.errors() - errors_before == 1 && receiver.received_q.size() == OUT_CREDITS + 1,
          $sformatf(
          "partner errors: %0d uncovered flits counted, %0d received",
          receiver.errors() - errors_before,
          receiver.received_q.size()
          ));
    if (receiver.received_q.size() == OUT_CREDITS + 1) begin
      check(receiver.received_q[OUT_CREDITS] == FORCED_FLIT,
            "partner errors: the uncovered flit is still taken");
    end
    receiver.withhold(1'b0);
    wait_cycles(20);
    check(out_credit_cycle.size() == OUT_CREDITS, $sformatf(
          "partner errors: %0d credits returned for %0d covered flits",
          out_credit_cycle.size(),
          OUT_CREDITS
          ));
    receiver.report_errors(1'b1);
    expected_receiver_errors++;
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "all";
    // Every stream of the run from +SEED, none from the simulator's seed:
    // this process and the ones it forks, the stand-in and each BFM.
    process::self().srandom(seed);
    sender.set_seed(seed);
    receiver.set_seed(seed);
    code_store.set_seed(seed);
    loop_rng = new(seed ^ LOOP_SEED_SALT);
    failures = 0;
    cycle = 0;
    reset_value_errors = 0;
    expected_sender_errors = 0;
    expected_receiver_errors = 0;
    expected_receiver_excess = 0;
    loop_extra_in_credit = 1'b0;
    loop_force_out_flit = 1'b0;
    loop_in_overflows = 0;
    loop_out_overflows = 0;
    loop_fifo_overruns = 0;
    drain_budget = DRAIN_FOREVER;
    drain_percent = 100;
    toggler_run = 1'b0;
    cs_psen_n = 1'b1;
    cs_address = 15'h0000;
    // a definite falling edge, so every BFM resets before the first clock
    rst_n = 1'b1;
    #1 rst_n = 1'b0;

    $display("tb_glint_tb_lib: TEST=%s SEED=%0d IN_CREDITS=%0d OUT_CREDITS=%0d", test_name, seed,
             IN_CREDITS, OUT_CREDITS);

    if (test_name inside {"all", "emitter"}) test_emitter();
    if (test_name inside {"all", "model"}) begin
      test_model();
      test_illegal_opcodes();
    end
    if (test_name inside {"all", "generator"}) test_generator();
    if (test_name inside {"all", "code_store"}) test_code_store();
    if (test_name inside {"all", "channels"}) begin
      test_stream();
      $display("channels: stream done in cycle %0d", cycle);
      test_sender_credit_timing();
      test_sender_gaps();
      test_receiver_delays();
      $display("channels: credit timing and delays done in cycle %0d", cycle);
      test_withhold();
      test_extra_credit();
      test_violation();
      test_reset_mid_stream();
      test_random_withhold();
      test_replay();
      test_partner_errors();
      check(reset_value_errors == 0, $sformatf(
            "channels: BFM outputs not at reset values in %0d reset cycles", reset_value_errors));
      check(loop_fifo_overruns == 0, "channels: loop buffer never overran");
      check(receiver.excess_credits() == expected_receiver_excess, $sformatf(
            "channels: %0d credits beyond the flits received, %0d provoked",
            receiver.excess_credits(),
            expected_receiver_excess
            ));
      check(
          sender.errors() == expected_sender_errors &&
                receiver.errors() == expected_receiver_errors,
          $sformatf(
          "channels: %0d sender and %0d receiver protocol errors, %0d and %0d provoked",
          sender.errors(),
          receiver.errors(),
          expected_sender_errors,
          expected_receiver_errors
          ));
    end
    if (!(test_name inside {"all", "emitter", "model", "generator", "code_store", "channels"})) begin
      check(1'b0, $sformatf("unknown test '%s'", test_name));
    end

    $display("tb_glint_tb_lib: %0d cycles, %0d failed checks", cycle, failures);
    if (failures == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED");
      $fatal(1, "tb_glint_tb_lib: %0d failed checks", failures);
    end
  end

endmodule
