// tb_glint_datapath: unit bench of glint_datapath. Drives decoded
// instructions built from the bench's own reading of the instruction table and
// compares ACC, C, Z (and R0-R6 through MOV A,Rn) with an instruction-level
// model every cycle; checks the branch-target adder exhaustively.
module tb_glint_datapath;
  import glint_pkg::*;
  import tb_glint_ref_decode_pkg::*;
  import glint_bench_pkg::run_cycle_watchdog;

  localparam time CLK_HALF_PERIOD = 5ns;
  localparam int unsigned WATCHDOG_LIMIT = 400_000;
  localparam int unsigned MAX_ERROR_PRINTS = 20;
  localparam int unsigned PC_VALUES = 256;
  localparam int unsigned TRIALS_PER_OPCODE = 24;
  localparam int unsigned RANDOM_INSTRUCTIONS = 6000;
  localparam int unsigned DUMP_INTERVAL = 32;
  localparam int unsigned PERCENT = 100;
  localparam data_t BYTE_ALL_ONES = 8'hFF;
  localparam data_t BYTE_ONE = 8'h01;
  localparam data_t BYTE_MARKER = 8'h5A;

  logic           clk_i;
  logic           rst_ni;
  logic           retire_i;
  decoded_instr_t instr_i;
  data_t          imm_i;
  data_t          pop_data_i;
  pc_t            pc_base_i;
  data_t          rel_i;
  pc_t            branch_target_o;
  data_t          acc_o;
  logic           carry_o;
  logic           zero_o;

  glint_datapath dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .retire_i       (retire_i),
      .instr_i        (instr_i),
      .imm_i          (imm_i),
      .pop_data_i     (pop_data_i),
      .pc_base_i      (pc_base_i),
      .rel_i          (rel_i),
      .branch_target_o(branch_target_o),
      .acc_o          (acc_o),
      .carry_o        (carry_o),
      .zero_o         (zero_o)
  );

  // Instruction-level model of the architectural state.
  data_t       model_acc;
  logic        model_carry;
  data_t       model_regs           [STORAGE_REGISTERS];

  int unsigned error_count;
  int unsigned check_count;
  int unsigned cycle_count;
  int unsigned retire_count;
  int unsigned addc_carry_out_count;
  int unsigned zero_result_count;
  int unsigned pop_source_count;
  int unsigned seed;
  string       test_name;

  initial begin
    clk_i = 1'b0;
    forever #CLK_HALF_PERIOD clk_i = ~clk_i;
  end

  // Cycle watchdog: a hung or runaway test fails.
  initial run_cycle_watchdog(clk_i, cycle_count, WATCHDOG_LIMIT);

  // Z means ACC is zero in every cycle, not only after a retirement; checked
  // away from the edges, once the outputs have settled.
  int unsigned zero_flag_checks;
  initial begin
    zero_flag_checks = 0;
    forever begin
      @(negedge clk_i);
      zero_flag_checks++;
      if (zero_o !== (acc_o == '0)) begin
        fail_check("zero_o == (acc_o == 0) at the falling edge", 32'(zero_o), 32'(acc_o == '0));
      end
    end
  end

  task automatic fail_check(input string what, input logic [31:0] got, input logic [31:0] expected);
    error_count++;
    if (error_count <= MAX_ERROR_PRINTS) begin
      $display("ERROR: cycle %0d: %s is %0h, expected %0h", cycle_count, what, got, expected);
    end
  endtask

  task automatic check_value(input string what, input logic [31:0] got,
                             input logic [31:0] expected);
    check_count++;
    if (got !== expected) fail_check(what, got, expected);
  endtask

  function automatic data_t random_byte();
    return data_t'($urandom);
  endfunction

  // Bytes that sit on carry and zero boundaries turn up often.
  function automatic data_t random_corner_byte();
    data_t corners[5] = '{8'h00, 8'h01, 8'h7F, 8'h80, 8'hFF};
    if ($urandom_range(PERCENT - 1) < 30) return corners[$urandom_range(4)];
    return random_byte();
  endfunction

  function automatic data_t random_legal_opcode();
    data_t opcode;
    do opcode = random_byte(); while (!ref_legal(opcode));
    return opcode;
  endfunction

  function automatic data_t rn_opcode(input data_t base, input int unsigned rn);
    return data_t'(int'(base) + rn);
  endfunction

  task automatic model_reset();
    model_acc   = '0;
    model_carry = 1'b0;
    for (int i = 0; i < STORAGE_REGISTERS; i++) model_regs[i] = '0;
  endtask

  // The instruction table, step by step, from the opcode alone.
  task automatic model_execute(input data_t opcode, input data_t imm, input data_t pop_data);
    mnemonic_e         mnemonic;
    int unsigned       rn;
    data_t             source;
    logic        [8:0] sum;
    mnemonic = ref_mnemonic(opcode);
    rn       = ref_rn(opcode);
    if (mnemonic inside {MN_MOV_A_IMM, MN_ADDC_A_IMM}) source = imm;
    else if (rn == PORT_REGISTER) source = pop_data;
    else source = model_regs[rn];
    case (mnemonic)
      MN_MOV_A_IMM, MN_MOV_A_RN: model_acc = source;
      MN_ADDC_A_IMM, MN_ADDC_A_RN: begin
        sum         = {1'b0, model_acc} + {1'b0, source} + {8'b0, model_carry};
        model_acc   = sum[7:0];
        model_carry = sum[8];
        if (sum[8]) addc_carry_out_count++;
      end
      MN_ORL_A_RN:               model_acc = model_acc | source;
      MN_ANL_A_RN:               model_acc = model_acc & source;
      MN_XRL_A_RN:               model_acc = model_acc ^ source;
      MN_SWAP_A:                 model_acc = {model_acc[3:0], model_acc[7:4]};
      MN_CLR_C:                  model_carry = 1'b0;
      MN_SETB_C:                 model_carry = 1'b1;
      MN_MOV_RN_A:               if (rn != PORT_REGISTER) model_regs[rn] = model_acc;
      default:                   ;
    endcase
    if (rn == PORT_REGISTER &&
        mnemonic inside {MN_MOV_A_RN, MN_ADDC_A_RN, MN_ORL_A_RN, MN_ANL_A_RN, MN_XRL_A_RN}) begin
      pop_source_count++;
    end
  endtask

  task automatic check_state(input string where);
    check_value({where, ": acc_o"}, 32'(acc_o), 32'(model_acc));
    check_value({where, ": carry_o"}, 32'(carry_o), 32'(model_carry));
    check_value({where, ": zero_o vs model"}, 32'(zero_o), 32'(model_acc == '0));
    check_value({where, ": zero_o == (acc_o == 0)"}, 32'(zero_o), 32'(acc_o == '0));
  endtask

  task automatic check_branch_target();
    check_value("branch_target_o", 32'(branch_target_o),
                (int'(pc_base_i) + BRANCH_OFFSET + int'(rel_i)) % PC_VALUES);
  endtask

  // Fields the datapath must ignore (and the operand of an instruction that
  // takes none) are scrambled on request.
  function automatic decoded_instr_t scramble_dont_cares(input decoded_instr_t instr);
    decoded_instr_t scrambled;
    scrambled          = instr;
    scrambled.legal    = 1'($urandom);
    scrambled.two_byte = 1'($urandom);
    scrambled.branch   = branch_e'($urandom_range(2));
    scrambled.pop      = 1'($urandom);
    scrambled.push     = 1'($urandom);
    if (!ref_reads_source(instr.alu_op)) scrambled.src_sel = src_sel_e'($urandom);
    if (!instr.reg_we && !(ref_reads_source(instr.alu_op) && instr.src_sel == SRC_REG)) begin
      scrambled.reg_idx = reg_idx_t'($urandom);
    end
    return scrambled;
  endfunction

  // One executor process runs every bench cycle, so that the compiled bench
  // holds its checks once; inlined at every call site they made the build
  // take minutes.
  data_t op_opcode;
  data_t op_imm;
  data_t op_pop_data;
  logic  op_retire;
  bit    op_scramble;
  bit    op_pending;

  initial begin : executor
    int unsigned executor_seed;
    if (!$value$plusargs("SEED=%d", executor_seed)) executor_seed = 1;
    process::self().srandom(executor_seed + 1);
    op_pending = 1'b0;
    forever begin
      wait (op_pending);
      instr_i    = op_scramble ? scramble_dont_cares(ref_decode(op_opcode)) : ref_decode(op_opcode);
      imm_i      = op_imm;
      pop_data_i = op_pop_data;
      retire_i   = op_retire;
      pc_base_i  = pc_t'($urandom);
      rel_i      = random_byte();
      #1;
      check_branch_target();
      @(posedge clk_i);
      if (op_retire) begin
        model_execute(op_opcode, op_imm, op_pop_data);
        retire_count++;
      end
      #1;
      check_state($sformatf(
                  "after %s%02h retire=%0b", op_retire ? "" : "(held) ", op_opcode, op_retire));
      if (model_acc == '0) zero_result_count++;
      op_pending = 1'b0;
    end
  end

  // One cycle: drive at the start, check the comb adder, let the edge come,
  // step the model, check the flops after the edge.
  task automatic exec_op(input data_t opcode, input data_t imm, input data_t pop_data,
                         input logic retire, input bit scramble);
    op_opcode   = opcode;
    op_imm      = imm;
    op_pop_data = pop_data;
    op_retire   = retire;
    op_scramble = scramble;
    op_pending  = 1'b1;
    wait (!op_pending);
  endtask

  task automatic retire_op(input data_t opcode, input data_t imm);
    exec_op(opcode, imm, random_byte(), 1'b1, 1'b0);
  endtask

  task automatic idle_cycle();
    exec_op(random_legal_opcode(), random_byte(), random_byte(), 1'b0, 1'b1);
  endtask

  // R0-R6 are read back through MOV A,Rn; ACC is restored afterwards.
  task automatic dump_registers();
    data_t saved_acc;
    saved_acc = model_acc;
    for (int unsigned rn = 0; rn < STORAGE_REGISTERS; rn++) begin
      retire_op(rn_opcode(ENC_MOV_A_RN, rn), random_byte());
      check_value($sformatf("R%0d read back", rn), 32'(acc_o), 32'(model_regs[rn]));
    end
    retire_op(ENC_MOV_A_IMM, saved_acc);
  endtask

  task automatic set_random_state();
    for (int unsigned rn = 0; rn < STORAGE_REGISTERS; rn++) begin
      retire_op(ENC_MOV_A_IMM, random_corner_byte());
      retire_op(rn_opcode(ENC_MOV_RN_A, rn), random_byte());
    end
    retire_op(ENC_MOV_A_IMM, random_corner_byte());
    retire_op(($urandom_range(1) != 0) ? ENC_SETB_C : ENC_CLR_C, random_byte());
  endtask

  // Asserted at an arbitrary point of the cycle, released just after an edge.
  task automatic apply_reset(input int unsigned assert_offset_ns, input int unsigned hold_cycles);
    repeat (assert_offset_ns) #1ns;
    rst_ni = 1'b0;
    model_reset();
    #1;
    check_state("in reset");
    repeat (hold_cycles) begin
      @(posedge clk_i);
      #1;
      check_state("in reset");
    end
    rst_ni = 1'b1;
  endtask

  task automatic check_reset_values();
    check_value("reset ACC", 32'(acc_o), 32'h00);
    check_value("reset C", 32'(carry_o), 32'h0);
    check_value("reset Z", 32'(zero_o), 32'h1);
    idle_cycle();
    retire_op(ENC_MOV_A_IMM, BYTE_MARKER);
    for (int unsigned rn = 0; rn < STORAGE_REGISTERS; rn++) begin
      retire_op(rn_opcode(ENC_MOV_A_RN, rn), random_byte());
      check_value($sformatf("reset R%0d", rn), 32'(acc_o), 32'h00);
      retire_op(ENC_MOV_A_IMM, BYTE_MARKER);
    end
  endtask

  task automatic test_reset_values();
    check_reset_values();
    for (int trial = 0; trial < 8; trial++) begin
      set_random_state();
      repeat ($urandom_range(
          20
      ))
      exec_op(random_legal_opcode(), random_corner_byte(), random_corner_byte(), 1'b1, 1'b0);
      apply_reset($urandom_range(8), $urandom_range(1, 3));
      check_reset_values();
    end
  endtask

  task automatic test_instr_each();
    int unsigned legal_count;
    legal_count = 0;
    for (int opcode = 0; opcode < OPCODE_VALUES; opcode++) begin
      if (!ref_legal(data_t'(opcode))) continue;
      legal_count++;
      for (int trial = 0; trial < TRIALS_PER_OPCODE; trial++) begin
        if (trial % 4 == 0) set_random_state();
        exec_op(data_t'(opcode), random_corner_byte(), random_corner_byte(), 1'b1, 1'b0);
        exec_op(data_t'(opcode), random_corner_byte(), random_corner_byte(), 1'b0, 1'b0);
        if (trial % 4 == 3) dump_registers();
      end
    end
    check_value("legal opcodes in the table", legal_count, LEGAL_OPCODES);
    check_value("illegal opcodes in the table", OPCODE_VALUES - legal_count, ILLEGAL_OPCODES);
  endtask

  // ADDC with FFh + 01h + C = 1: 01h, C = 1, Z = 0; and FFh + 00h + 1 = 00h.
  task automatic expect_addc_result(input string form, input data_t acc, input logic carry,
                                    input logic zero);
    check_value({form, ": ACC"}, 32'(acc_o), 32'(acc));
    check_value({form, ": C"}, 32'(carry_o), 32'(carry));
    check_value({form, ": Z"}, 32'(zero_o), 32'(zero));
  endtask

  task automatic test_addc_ff_01_carry();
    set_random_state();
    retire_op(ENC_SETB_C, random_byte());
    retire_op(ENC_MOV_A_IMM, BYTE_ALL_ONES);
    retire_op(ENC_ADDC_A_IMM, BYTE_ONE);
    expect_addc_result("ADDC A,#01h", 8'h01, 1'b1, 1'b0);
    retire_op(ENC_MOV_A_IMM, BYTE_ALL_ONES);
    retire_op(ENC_ADDC_A_IMM, 8'h00);
    expect_addc_result("ADDC A,#00h with C", 8'h00, 1'b1, 1'b1);
    for (int unsigned rn = 0; rn < STORAGE_REGISTERS; rn++) begin
      retire_op(ENC_MOV_A_IMM, BYTE_ONE);
      retire_op(rn_opcode(ENC_MOV_RN_A, rn), random_byte());
      retire_op(ENC_MOV_A_IMM, BYTE_ALL_ONES);
      retire_op(ENC_SETB_C, random_byte());
      retire_op(rn_opcode(ENC_ADDC_A_RN, rn), random_byte());
      expect_addc_result($sformatf("ADDC A,R%0d", rn), 8'h01, 1'b1, 1'b0);
    end
    // R0-R6 now hold 01h: a marker in R6 shows that R7 takes the head data.
    retire_op(ENC_MOV_A_IMM, BYTE_MARKER);
    retire_op(rn_opcode(ENC_MOV_RN_A, STORAGE_REGISTERS - 1), random_byte());
    retire_op(ENC_MOV_A_IMM, BYTE_ALL_ONES);
    retire_op(ENC_SETB_C, random_byte());
    exec_op(rn_opcode(ENC_ADDC_A_RN, PORT_REGISTER), random_byte(), BYTE_ONE, 1'b1, 1'b0);
    expect_addc_result("ADDC A,R7", 8'h01, 1'b1, 1'b0);
    dump_registers();
  endtask

  task automatic test_no_retire();
    for (int trial = 0; trial < 8; trial++) begin
      set_random_state();
      repeat (100) idle_cycle();
      dump_registers();
    end
  endtask

  task automatic test_branch_target_all();
    retire_i = 1'b0;
    for (int base = 0; base < PC_VALUES; base++) begin
      for (int rel = 0; rel < PC_VALUES; rel++) begin
        pc_base_i = pc_t'(base);
        rel_i     = data_t'(rel);
        #1;
        check_value($sformatf("branch_target_o(%02h, %02h)", base, rel), 32'(branch_target_o),
                    (base + BRANCH_OFFSET + rel) % PC_VALUES);
      end
    end
    @(posedge clk_i);
    #1;
    check_state("after the adder sweep");
  endtask

  task automatic test_random();
    set_random_state();
    for (int step = 0; step < RANDOM_INSTRUCTIONS; step++) begin
      exec_op(random_legal_opcode(), random_corner_byte(), random_corner_byte(), $urandom_range(
              PERCENT - 1) < 80, $urandom_range(1) != 0);
      if (step % DUMP_INTERVAL == DUMP_INTERVAL - 1) dump_registers();
      if ($urandom_range(499) == 0) begin
        apply_reset($urandom_range(8), $urandom_range(1, 3));
        check_reset_values();
        set_random_state();
      end
    end
    dump_registers();
  endtask

  initial begin
    error_count = 0;
    check_count = 0;
    retire_count = 0;
    addc_carry_out_count = 0;
    zero_result_count = 0;
    pop_source_count = 0;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "all";
    $display("+SEED=%0d", seed);
    $display("+TEST=%s", test_name);
    process::self().srandom(seed);
    retire_i   = 1'b0;
    instr_i    = ref_decode(ENC_CLR_C);
    imm_i      = '0;
    pop_data_i = '0;
    pc_base_i  = '0;
    rel_i      = '0;
    rst_ni     = 1'b1;
    model_reset();
    // Reset from time zero, before the first edge, as the integrator's reset does.
    apply_reset(1, 2);
    case (test_name)
      "reset_values": test_reset_values();
      "instr_each": test_instr_each();
      "addc_ff_01_carry": test_addc_ff_01_carry();
      "no_retire": test_no_retire();
      "branch_target_all": test_branch_target_all();
      "random": test_random();
      "all": begin
        test_reset_values();
        test_instr_each();
        test_addc_ff_01_carry();
        test_no_retire();
        test_branch_target_all();
        test_random();
      end
      default: begin
        $display("ERROR: unknown test %s", test_name);
        error_count++;
      end
    endcase
    // A run that exercised nothing has not shown anything.
    if (check_count == 0) begin
      $display("ERROR: no check ran");
      error_count++;
    end
    $display("checks %0d, retired %0d, ADDC carry-outs %0d, zero results %0d, R7 sources %0d",
             check_count, retire_count, addc_carry_out_count, zero_result_count, pop_source_count);
    $display("Z == (ACC == 0) checked at %0d falling edges", zero_flag_checks);
    if (error_count == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("%0d errors", error_count);
      $display("TEST FAILED");
      $fatal(1, "test failed");
    end
  end

endmodule
