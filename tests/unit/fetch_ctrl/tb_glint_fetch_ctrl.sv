// tb_glint_fetch_ctrl: unit bench of glint_fetch_ctrl. A 256-byte code store,
// flop-driven zero, stall and trip inputs, a supervisor-style halt, and a cycle
// model of the specification's pipeline compared with the unit every cycle.
module tb_glint_fetch_ctrl;
  import glint_pkg::*;
  import tb_glint_ref_decode_pkg::*;
  import glint_bench_pkg::run_cycle_watchdog;

  localparam time CLK_HALF_PERIOD = 5ns;
  localparam int unsigned CODE_BYTES = 256;
  localparam int unsigned TRACE_LEN = 4096;
  localparam int unsigned WATCHDOG_LIMIT = 1_000_000;
  localparam int unsigned MAX_ERROR_PRINTS = 20;
  localparam int unsigned PERCENT = 100;
  localparam int unsigned RANDOM_PROGRAMS = 40;
  localparam int unsigned RANDOM_RUN_CYCLES = 1500;
  localparam int unsigned HALT_TRIALS = 48;
  localparam int unsigned HALT_RELEASE_TRIALS = 84;
  localparam int unsigned HALT_PROBE_CYCLES = 160;
  localparam int unsigned HALT_PROBE_TRIES = 20;
  localparam int unsigned HALT_PULSE_MAX = 12;
  localparam int unsigned HALT_HOLD_MIN = 100;
  localparam int unsigned HALT_HOLD_MAX = 300;
  localparam int unsigned FIRST_X_CYCLE = 2;
  localparam int NO_CYCLE = -1;
  // Filler of unused code bytes: an illegal opcode, so a runaway fetch trips.
  localparam data_t FILL_BYTE = 8'hA5;
  localparam data_t SELF_LOOP_REL = 8'hFE;
  localparam int unsigned CHANNEL_FORMS = 6;

  typedef enum int {
    DRIVE_PLAN,
    DRIVE_RANDOM
  } drive_mode_e;

  // What X holds in a cycle, as the model sees it: the points at which a
  // halt can arrive.
  typedef enum int {
    POINT_IDLE,
    POINT_ONE_BYTE,
    POINT_TWO_BYTE_OPCODE,
    POINT_BRANCH_OPCODE,
    POINT_OPERAND,
    POINT_STALL,
    POINT_ILLEGAL
  } halt_point_e;
  localparam int unsigned HALT_POINT_KINDS = int'(POINT_ILLEGAL) + 1;

  // What the specification's pipeline holds between edges.
  typedef struct packed {
    ctrl_state_e state;
    pc_t         fetch_pc;
    data_t       fetch_reg;
    pc_t         fetch_addr;
    logic        fetch_valid;
    phase_e      phase;
    data_t       held_opcode;
    pc_t         instr_pc;
  } model_state_t;

  // What the model predicts for the current cycle.
  typedef struct packed {
    logic  x_live;        // X holds a valid instruction and the unit runs
    logic  opcode_phase;
    data_t opcode;
    pc_t   opcode_pc;
    data_t code_byte;     // the byte the code store answers at the fetch PC
    logic  psen_n;
    logic  retire;
    logic  stall;
    logic  pop;
    logic  push;
    logic  illegal;
    logic  taken;
  } model_out_t;

  logic                        clk_i;
  logic                        rst_ni;
  logic           [ADDR_W-1:0] address_o;
  logic                        psen_n_o;
  data_t                       code_i;
  logic                        zero_i;
  pc_t                         branch_target_i;
  pc_t                         pc_base_o;
  data_t                       rel_o;
  logic                        in_not_empty_i;
  logic                        out_credit_avail_i;
  logic                        halt_i;
  decoded_instr_t              instr_o;
  data_t                       imm_o;
  logic                        retire_o;
  pc_t                         retire_pc_o;
  logic                        stall_o;
  logic                        pop_o;
  logic                        push_o;
  logic                        illegal_opcode_o;

  glint_fetch_ctrl dut (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .address_o         (address_o),
      .psen_n_o          (psen_n_o),
      .code_i            (code_i),
      .zero_i            (zero_i),
      .branch_target_i   (branch_target_i),
      .pc_base_o         (pc_base_o),
      .rel_o             (rel_o),
      .in_not_empty_i    (in_not_empty_i),
      .out_credit_avail_i(out_credit_avail_i),
      .halt_i            (halt_i),
      .instr_o           (instr_o),
      .imm_o             (imm_o),
      .retire_o          (retire_o),
      .retire_pc_o       (retire_pc_o),
      .stall_o           (stall_o),
      .pop_o             (pop_o),
      .push_o            (push_o),
      .illegal_opcode_o  (illegal_opcode_o)
  );

  // ---------------------------------------------------------------- environment

  data_t code_mem       [CODE_BYTES];

  // Zero flag, buffer-not-empty, credit-available and the other trip causes
  // are flop outputs in the block, so the bench drives them from flops too.
  logic  zero_q;
  logic  not_empty_q;
  logic  credit_q;
  logic  trip_q;
  logic  fail_safe_q;
  // Off, halt_i is only this cycle's causes and falls again: the unit's own
  // contract, not the supervisor's stickiness, must then keep it halted.
  logic  halt_sticky;
  data_t garbage_q;
  logic  zero_next;
  logic  not_empty_next;
  logic  credit_next;
  logic  trip_next;
  data_t garbage_next;

  always_ff @(posedge clk_i) begin
    zero_q      <= zero_next;
    not_empty_q <= not_empty_next;
    credit_q    <= credit_next;
    trip_q      <= trip_next;
    garbage_q   <= garbage_next;
  end

  // As the supervisor: halt is a trip this cycle or the sticky fail-safe flop.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) fail_safe_q <= 1'b0;
    else if (halt_i) fail_safe_q <= 1'b1;
  end

  assign halt_i = illegal_opcode_o | trip_q | (halt_sticky & fail_safe_q);
  assign zero_i = zero_q;
  assign in_not_empty_i = not_empty_q;
  assign out_credit_avail_i = credit_q;

  // Asynchronous code store: answers while psen_n_o is low, garbage otherwise.
  assign code_i = psen_n_o ? garbage_q : code_mem[address_o[PC_W-1:0]];

  // The datapath's PC adder, written here from its definition.
  assign branch_target_i = pc_t'((int'(pc_base_o) + BRANCH_OFFSET + int'(rel_o)) % CODE_BYTES);

  // Input plans for directed tests (index: cycle), knobs for random ones.
  logic         plan_zero          [TRACE_LEN];
  logic         plan_not_empty     [TRACE_LEN];
  logic         plan_credit        [TRACE_LEN];
  logic         plan_trip          [TRACE_LEN];
  drive_mode_e  drive_mode;
  int unsigned  rand_not_empty_pct;
  int unsigned  rand_credit_pct;
  int           rand_trip_cycle;

  // ---------------------------------------------------------------- model

  model_state_t model_cur;
  model_state_t model_next;
  model_out_t   model_out;
  logic         checks_on;
  int           cycle;

  // Trace of the unit's outputs, by cycle since reset, for directed checks.
  pc_t          tr_addr            [TRACE_LEN];
  logic         tr_psen_n          [TRACE_LEN];
  logic         tr_retire          [TRACE_LEN];
  pc_t          tr_retire_pc       [TRACE_LEN];
  logic         tr_stall           [TRACE_LEN];
  logic         tr_pop             [TRACE_LEN];
  logic         tr_push            [TRACE_LEN];
  logic         tr_illegal         [TRACE_LEN];
  data_t        tr_imm             [TRACE_LEN];
  logic         tr_halt            [TRACE_LEN];
  halt_point_e  tr_point           [TRACE_LEN];
  pc_t          tr_x_pc            [TRACE_LEN];

  // Stays empty: the expectation of a strobe that must never come.
  int           no_cycles          [        $];
  int unsigned  error_count;
  int unsigned  check_count;
  int unsigned  clock_count;
  int unsigned  stat_retire;
  int unsigned  stat_stall;
  int unsigned  stat_pop;
  int unsigned  stat_push;
  int unsigned  stat_two_byte;
  int unsigned  stat_taken_sjmp;
  int unsigned  stat_taken_jz;
  int unsigned  stat_not_taken_jz;
  int unsigned  stat_illegal;
  int unsigned  stat_halt_cycles;
  int unsigned  seed;
  string        test_name;

  initial begin
    clk_i = 1'b0;
    forever #CLK_HALF_PERIOD clk_i = ~clk_i;
  end

  // Cycle watchdog: a hung or runaway test fails.
  initial run_cycle_watchdog(clk_i, clock_count, WATCHDOG_LIMIT);

  task automatic check_value(input string what, input logic [31:0] got,
                             input logic [31:0] expected);
    check_count++;
    if (got !== expected) begin
      error_count++;
      if (error_count <= MAX_ERROR_PRINTS) begin
        $display("ERROR: %0t cycle %0d: %s is %0h, expected %0h", $time, cycle, what, got,
                 expected);
      end
    end
  endtask

  task automatic report_error(input string what);
    error_count++;
    if (error_count <= MAX_ERROR_PRINTS) $display("ERROR: %0t: %s", $time, what);
  endtask

  task automatic model_reset();
    model_cur             = '0;
    model_cur.state       = CTRL_START;
    model_cur.fetch_pc    = '0;
    model_cur.fetch_valid = 1'b0;
    model_cur.phase       = PHASE_OPCODE;
    model_next            = model_cur;
  endtask

  // One cycle of the pipeline section and the unit interface, from the
  // current state and this cycle's inputs.
  task automatic model_eval();
    mnemonic_e x_mnemonic;
    logic      x_legal;
    logic      x_two_byte;
    logic      x_pop;
    logic      x_push;
    logic      fetch_enable;
    pc_t       target;
    model_out = '0;
    model_next = model_cur;
    model_out.psen_n = (model_cur.state != CTRL_RUN);
    model_out.x_live = model_cur.fetch_valid && (model_cur.state == CTRL_RUN);
    model_out.opcode_phase = (model_cur.phase == PHASE_OPCODE);
    model_out.opcode = model_out.opcode_phase ? model_cur.fetch_reg : model_cur.held_opcode;
    model_out.opcode_pc = model_out.opcode_phase ? model_cur.fetch_addr : model_cur.instr_pc;
    model_out.code_byte = code_mem[model_cur.fetch_pc];
    x_mnemonic = ref_mnemonic(model_out.opcode);
    x_legal = (x_mnemonic != MN_ILLEGAL);
    x_two_byte = ref_two_byte(x_mnemonic);
    x_pop = ref_decode(model_out.opcode).pop;
    x_push = ref_decode(model_out.opcode).push;
    target = pc_t'((int'(model_out.opcode_pc) + BRANCH_OFFSET + int'(model_out.code_byte)) %
                   CODE_BYTES);
    if (model_out.x_live && model_out.opcode_phase) begin
      model_out.illegal = !x_legal;
      model_out.stall   = (x_pop && !in_not_empty_i) || (x_push && !out_credit_avail_i);
      model_out.retire  = x_legal && !x_two_byte && !model_out.stall && !halt_i;
      model_out.taken   = (x_mnemonic == MN_SJMP) || (x_mnemonic == MN_JZ && zero_i);
    end else if (model_out.x_live) begin
      model_out.retire = !halt_i;
    end
    model_out.pop  = model_out.retire && x_pop;
    model_out.push = model_out.retire && x_push;
    fetch_enable   = (model_cur.state == CTRL_RUN) && !model_out.stall && !halt_i;
    if (fetch_enable) begin
      model_next.fetch_reg   = model_out.code_byte;
      model_next.fetch_addr  = model_cur.fetch_pc;
      model_next.fetch_valid = 1'b1;
      model_next.fetch_pc    = model_out.taken ? target : model_cur.fetch_pc + 1'b1;
      if (model_out.x_live && model_out.opcode_phase && x_legal && x_two_byte) begin
        model_next.phase       = PHASE_OPERAND;
        model_next.held_opcode = model_out.opcode;
        model_next.instr_pc    = model_out.opcode_pc;
      end else begin
        model_next.phase = PHASE_OPCODE;
      end
    end
    if (model_cur.state == CTRL_HALT || halt_i) model_next.state = CTRL_HALT;
    else model_next.state = CTRL_RUN;
  endtask

  task automatic compare_outputs();
    decoded_instr_t expected_instr;
    string          where;
    expected_instr = ref_decode(model_out.opcode);
    check_value("address_o[14:8]", 32'(address_o[ADDR_W-1:PC_W]), 32'h0);
    check_value("address_o", 32'(address_o), 32'(model_cur.fetch_pc));
    check_value("psen_n_o", 32'(psen_n_o), 32'(model_out.psen_n));
    check_value("retire_o", 32'(retire_o), 32'(model_out.retire));
    if (model_out.retire) begin
      check_value("retire_pc_o", 32'(retire_pc_o), 32'(model_out.opcode_pc));
    end
    // The stall formula names X valid only; once halted it is left open.
    if (model_cur.state != CTRL_HALT) begin
      check_value("stall_o", 32'(stall_o), 32'(model_out.stall));
    end
    check_value("pop_o", 32'(pop_o), 32'(model_out.pop));
    check_value("push_o", 32'(push_o), 32'(model_out.push));
    check_value("illegal_opcode_o", 32'(illegal_opcode_o), 32'(model_out.illegal));
    if (model_out.x_live) begin
      where = $sformatf(
          "instr_o for %02h at %02h (%s phase)",
          model_out.opcode,
          model_out.opcode_pc,
          model_out.opcode_phase ? "opcode" : "operand"
      );
      check_count++;
      if (!ref_instr_match(expected_instr, instr_o)) begin
        report_error($sformatf(
                     "cycle %0d: %s is %p, expected %p", cycle, where, instr_o, expected_instr));
      end
      if (!model_out.opcode_phase) begin
        check_value("imm_o in the operand phase", 32'(imm_o), 32'(model_cur.fetch_reg));
      end
      // pc_base_o names the opcode in X in either phase; the datapath's
      // adder uses it with rel_o in a branch's opcode phase.
      check_value("pc_base_o", 32'(pc_base_o), 32'(model_out.opcode_pc));
      if (model_out.opcode_phase && expected_instr.legal &&
          expected_instr.branch != BRANCH_NONE) begin
        check_value("rel_o in a branch's opcode phase", 32'(rel_o), 32'(model_out.code_byte));
      end
    end
  endtask

  function automatic halt_point_e model_point();
    mnemonic_e x_mnemonic;
    x_mnemonic = ref_mnemonic(model_out.opcode);
    if (!model_out.x_live) return POINT_IDLE;
    if (model_out.illegal) return POINT_ILLEGAL;
    if (!model_out.opcode_phase) return POINT_OPERAND;
    if (model_out.stall) return POINT_STALL;
    if (x_mnemonic == MN_SJMP || x_mnemonic == MN_JZ) return POINT_BRANCH_OPCODE;
    if (ref_two_byte(x_mnemonic)) return POINT_TWO_BYTE_OPCODE;
    return POINT_ONE_BYTE;
  endfunction

  task automatic record_cycle();
    mnemonic_e x_mnemonic;
    if (cycle >= 0 && cycle < TRACE_LEN) begin
      tr_halt[cycle]      = halt_i;
      tr_point[cycle]     = model_point();
      tr_x_pc[cycle]      = model_out.opcode_pc;
      tr_addr[cycle]      = address_o[PC_W-1:0];
      tr_psen_n[cycle]    = psen_n_o;
      tr_retire[cycle]    = retire_o;
      tr_retire_pc[cycle] = retire_pc_o;
      tr_stall[cycle]     = stall_o;
      tr_pop[cycle]       = pop_o;
      tr_push[cycle]      = push_o;
      tr_illegal[cycle]   = illegal_opcode_o;
      tr_imm[cycle]       = imm_o;
    end
    x_mnemonic = ref_mnemonic(model_out.opcode);
    if (model_out.retire) begin
      stat_retire++;
      if (ref_two_byte(x_mnemonic)) stat_two_byte++;
    end
    if (model_out.stall) stat_stall++;
    if (model_out.pop) stat_pop++;
    if (model_out.push) stat_push++;
    if (model_out.illegal) stat_illegal++;
    if (model_out.x_live && model_out.opcode_phase && !halt_i && !model_out.illegal) begin
      if (x_mnemonic == MN_SJMP) stat_taken_sjmp++;
      if (x_mnemonic == MN_JZ && model_out.taken) stat_taken_jz++;
      if (x_mnemonic == MN_JZ && !model_out.taken) stat_not_taken_jz++;
    end
    if (model_cur.state == CTRL_HALT) stat_halt_cycles++;
  endtask

  // Next values of the environment flops for the given cycle since reset.
  task automatic drive_cycle_inputs(input int unsigned index);
    if (drive_mode == DRIVE_PLAN) begin
      if (index < TRACE_LEN) begin
        zero_next      = plan_zero[index];
        not_empty_next = plan_not_empty[index];
        credit_next    = plan_credit[index];
        trip_next      = plan_trip[index];
      end else begin
        zero_next      = 1'($urandom);
        not_empty_next = 1'b1;
        credit_next    = 1'b1;
        trip_next      = 1'b0;
      end
    end else begin
      zero_next      = 1'($urandom);
      not_empty_next = $urandom_range(PERCENT - 1) < rand_not_empty_pct;
      credit_next    = $urandom_range(PERCENT - 1) < rand_credit_pct;
      trip_next      = (int'(index) == rand_trip_cycle);
    end
  endtask

  task automatic drive_inputs();
    garbage_next = data_t'($urandom);
    drive_cycle_inputs(rst_ni ? int'(cycle) + 1 : 0);
  endtask

  // Checks at the falling edge, when every input of the cycle is settled;
  // the model steps at the rising edge.
  initial begin : cycle_checker
    int unsigned checker_seed;
    if (!$value$plusargs("SEED=%d", checker_seed)) checker_seed = 1;
    process::self().srandom(checker_seed + 1);
    cycle = 0;
    forever begin
      // Just after the edge: a reset asserted at the edge itself has then
      // reached the unit's flops before they are compared.
      @(negedge clk_i);
      #1ps;
      if (checks_on) begin
        if (!rst_ni) begin
          model_reset();
          cycle = 0;
        end
        model_eval();
        compare_outputs();
        record_cycle();
      end
      drive_inputs();
      @(posedge clk_i);
      if (checks_on) begin
        if (!rst_ni) begin
          model_reset();
          cycle = 0;
        end else begin
          model_cur = model_next;
          cycle++;
        end
      end
    end
  end

  // ---------------------------------------------------------------- helpers

  task automatic check_reset_outputs(input string where);
    check_value({where, ": address_o"}, 32'(address_o), 32'h0);
    check_value({where, ": psen_n_o"}, 32'(psen_n_o), 32'h1);
    check_value({where, ": retire_o"}, 32'(retire_o), 32'h0);
    check_value({where, ": stall_o"}, 32'(stall_o), 32'h0);
    check_value({where, ": pop_o"}, 32'(pop_o), 32'h0);
    check_value({where, ": push_o"}, 32'(push_o), 32'h0);
    check_value({where, ": illegal_opcode_o"}, 32'(illegal_opcode_o), 32'h0);
  endtask

  // Reset asserts at an arbitrary point of the cycle (asynchronous).
  task automatic assert_reset(input int unsigned offset_ns);
    repeat (offset_ns) #1ns;
    rst_ni    = 1'b0;
    checks_on = 1'b1;
    #1ns;
    check_reset_outputs("right after reset asserts");
  endtask

  // Release just after an edge, as a reset synchronizer does: cycle 0 runs.
  task automatic release_reset(input int unsigned hold_cycles);
    // The last edge in reset loads what cycle 0 sees, whatever the plan was
    // at the last falling edge.
    drive_cycle_inputs(0);
    repeat (hold_cycles) @(posedge clk_i);
    #1ns;
    check_reset_outputs("in reset");
    rst_ni = 1'b1;
  endtask

  task automatic run_to_cycle(input int target_cycle);
    while (cycle < target_cycle) begin
      @(posedge clk_i);
      #1ns;
    end
  endtask

  task automatic plan_defaults();
    drive_mode = DRIVE_PLAN;
    for (int i = 0; i < TRACE_LEN; i++) begin
      plan_zero[i]      = 1'($urandom);
      plan_not_empty[i] = 1'b1;
      plan_credit[i]    = 1'b1;
      plan_trip[i]      = 1'b0;
    end
  endtask

  task automatic fill_code(input data_t value);
    for (int i = 0; i < CODE_BYTES; i++) code_mem[i] = value;
  endtask

  function automatic data_t random_one_byte_opcode(input int unsigned channel_pct);
    data_t channel_forms[CHANNEL_FORMS] = '{8'hEF, 8'h3F, 8'h4F, 8'h5F, 8'h6F, 8'hFF};
    data_t opcode;
    if ($urandom_range(PERCENT - 1) < channel_pct) begin
      return channel_forms[$urandom_range(CHANNEL_FORMS-1)];
    end
    do opcode = data_t'($urandom); while (!ref_legal(opcode) || ref_decode(opcode).two_byte);
    return opcode;
  endfunction

  function automatic data_t random_illegal_opcode();
    data_t opcode;
    do opcode = data_t'($urandom); while (ref_legal(opcode));
    return opcode;
  endfunction

  // A program that fills the whole store with instructions laid end to end
  // (the last one wraps to 00h) and branches only to instruction starts, so
  // that every path decodes legal opcodes. Operand bytes take any value.
  task automatic gen_closed_program(input int unsigned two_byte_pct, input int unsigned branch_pct,
                                    input int unsigned channel_pct, output int starts[$]);
    int    branch_sites[$];
    int    cursor;
    data_t opcode;
    starts = {};
    cursor = 0;
    while (cursor < CODE_BYTES) begin
      starts.push_back(cursor);
      if (cursor < CODE_BYTES - 1 && $urandom_range(PERCENT - 1) < two_byte_pct) begin
        if ($urandom_range(PERCENT - 1) < branch_pct) begin
          opcode = ($urandom_range(1) != 0) ? ENC_SJMP : ENC_JZ;
          branch_sites.push_back(cursor);
        end else begin
          opcode = ($urandom_range(1) != 0) ? ENC_MOV_A_IMM : ENC_ADDC_A_IMM;
        end
        code_mem[cursor]   = opcode;
        code_mem[cursor+1] = data_t'($urandom);
        cursor += 2;
      end else begin
        code_mem[cursor] = random_one_byte_opcode(channel_pct);
        cursor += 1;
      end
    end
    foreach (branch_sites[i]) begin
      int target;
      target = starts[$urandom_range(starts.size()-1)];
      code_mem[branch_sites[i]+1] = data_t'((target - branch_sites[i] - BRANCH_OFFSET +
                                             CODE_BYTES) % CODE_BYTES);
    end
  endtask

  task automatic expect_retires(input string test, input int last_cycle,
                                input int expected_cycles[$], input int expected_pcs[$]);
    int k;
    k = 0;
    for (int c = 0; c < last_cycle; c++) begin
      if (!tr_retire[c]) continue;
      if (k < expected_cycles.size() && expected_cycles[k] == c) begin
        check_value($sformatf("%s: retire_pc_o of the retirement in cycle %0d", test, c),
                    32'(tr_retire_pc[c]), 32'(expected_pcs[k]));
        k++;
      end else begin
        report_error($sformatf(
                     "%s: retirement in cycle %0d (pc %02h) not expected", test, c, tr_retire_pc[c]
                     ));
      end
    end
    check_count++;
    if (k != expected_cycles.size()) begin
      report_error($sformatf(
                   "%s: %0d of %0d expected retirements seen, next one in cycle %0d",
                   test,
                   k,
                   expected_cycles.size(),
                   expected_cycles[k]
                   ));
    end
  endtask

  task automatic expect_addresses(input string test, input int first_cycle, input int expected[$]);
    foreach (expected[i]) begin
      check_value($sformatf("%s: address_o in cycle %0d", test, first_cycle + i),
                  32'(tr_addr[first_cycle+i]), 32'(expected[i]));
      check_value($sformatf("%s: psen_n_o in cycle %0d", test, first_cycle + i),
                  32'(tr_psen_n[first_cycle+i]), 32'h0);
    end
  endtask

  task automatic expect_strobe_cycles(input string test, input string signal, input int last_cycle,
                                      input int expected[$]);
    int   k;
    logic value;
    k = 0;
    for (int c = 0; c < last_cycle; c++) begin
      case (signal)
        "stall_o": value = tr_stall[c];
        "pop_o":   value = tr_pop[c];
        "push_o":  value = tr_push[c];
        default:   value = tr_illegal[c];
      endcase
      if (k < expected.size() && expected[k] == c) begin
        check_value($sformatf("%s: %s in cycle %0d", test, signal, c), 32'(value), 32'h1);
        k++;
      end else begin
        check_value($sformatf("%s: %s in cycle %0d", test, signal, c), 32'(value), 32'h0);
      end
    end
  endtask

  // ---------------------------------------------------------------- tests

  // With reset asserted: release it and check the first fetches of the
  // specification's reset diagram on a program of one-byte instructions.
  task automatic check_first_fetch(input string test, input int unsigned hold_cycles);
    int cycles[$];
    int pcs[$];
    int addrs[$];
    plan_defaults();
    for (int i = 0; i < CODE_BYTES; i++) code_mem[i] = random_one_byte_opcode(0);
    release_reset(hold_cycles);
    run_to_cycle(14);
    check_value({test, ": psen_n_o in cycle 0"}, 32'(tr_psen_n[0]), 32'h1);
    check_value({test, ": address_o in cycle 0"}, 32'(tr_addr[0]), 32'h0);
    addrs = {};
    for (int c = 1; c < 13; c++) addrs.push_back(c - 1);
    expect_addresses(test, 1, addrs);
    for (int c = FIRST_X_CYCLE; c < 13; c++) begin
      cycles.push_back(c);
      pcs.push_back(c - FIRST_X_CYCLE);
    end
    expect_retires(test, 13, cycles, pcs);
  endtask

  task automatic test_reset_first_fetch();
    assert_reset(1);
    check_first_fetch("reset_first_fetch", 3);
  endtask

  task automatic test_one_byte_b2b();
    int cycles[$];
    int pcs[$];
    int addrs[$];
    int last_cycle;
    last_cycle = 2 * CODE_BYTES + 40;
    assert_reset(3);
    plan_defaults();
    for (int i = 0; i < CODE_BYTES; i++) code_mem[i] = random_one_byte_opcode(30);
    release_reset(1);
    run_to_cycle(last_cycle + 1);
    for (int c = 1; c < last_cycle; c++) addrs.push_back((c - 1) % CODE_BYTES);
    expect_addresses("one_byte_b2b", 1, addrs);
    for (int c = FIRST_X_CYCLE; c < last_cycle; c++) begin
      cycles.push_back(c);
      pcs.push_back((c - FIRST_X_CYCLE) % CODE_BYTES);
    end
    expect_retires("one_byte_b2b", last_cycle, cycles, pcs);
    $display("measured: one-byte instruction %0d clock(s)", cycles[1] - cycles[0]);
  endtask

  // 00h: CLR C, then two-byte instructions at every odd address up to FFh,
  // whose operand wraps to 00h; then round again from 01h.
  task automatic test_two_byte();
    int cycles[$];
    int pcs[$];
    int c;
    int pc;
    int last_cycle;
    int ff_cycle;
    last_cycle = 700;
    assert_reset(2);
    plan_defaults();
    code_mem[0] = ENC_CLR_C;
    for (int a = 1; a < CODE_BYTES; a += 2) begin
      // The instruction at FFh takes CLR C at 00h as its operand, which as a
      // rel would leave the sequence: only MOV and ADDC go there.
      case ((a == CODE_BYTES - 1) ? $urandom_range(
          1
      ) : $urandom_range(
          3
      ))
        0: code_mem[a] = ENC_MOV_A_IMM;
        1: code_mem[a] = ENC_ADDC_A_IMM;
        2: code_mem[a] = ENC_SJMP;
        default: code_mem[a] = ENC_JZ;
      endcase
      // A branch to the next instruction: taken or not, the flow is the same.
      if (a + 1 < CODE_BYTES) begin
        if (ref_decode(code_mem[a]).branch != BRANCH_NONE) code_mem[a+1] = 8'h00;
        else code_mem[a+1] = data_t'($urandom);
      end
    end
    release_reset(2);
    run_to_cycle(last_cycle + 1);
    cycles.push_back(FIRST_X_CYCLE);
    pcs.push_back(0);
    c = FIRST_X_CYCLE;
    pc = 1;
    ff_cycle = NO_CYCLE;
    while (c + 2 < last_cycle) begin
      c += 2;
      cycles.push_back(c);
      pcs.push_back(pc);
      if (pc == CODE_BYTES - 1) ff_cycle = c;
      pc = (pc + 2) % CODE_BYTES;
    end
    expect_retires("two_byte", last_cycle, cycles, pcs);
    if (ff_cycle == NO_CYCLE) begin
      report_error("two_byte: the instruction at FFh never retired");
    end else begin
      check_value("two_byte: operand of the instruction at FFh", 32'(tr_imm[ff_cycle]),
                  32'(ENC_CLR_C));
    end
    $display("measured: two-byte instruction %0d clock(s)", cycles[2] - cycles[1]);
  endtask

  // Taken SJMP, taken JZ, not-taken JZ, each resolved in its opcode phase;
  // the wrong-path bytes are illegal and never fetched.
  task automatic test_branches();
    int cycles[$];
    int pcs[$];
    int addrs[$];
    assert_reset(4);
    plan_defaults();
    fill_code(FILL_BYTE);
    code_mem[8'h00] = ENC_CLR_C;
    code_mem[8'h01] = ENC_SJMP;  // to 06h
    code_mem[8'h02] = 8'h03;
    code_mem[8'h06] = ENC_JZ;  // to 0Ch, taken
    code_mem[8'h07] = 8'h04;
    code_mem[8'h0C] = ENC_JZ;  // to 1Eh, not taken
    code_mem[8'h0D] = 8'h10;
    code_mem[8'h0E] = ENC_SETB_C;
    code_mem[8'h0F] = ENC_SWAP_A;
    code_mem[8'h10] = ENC_SJMP;  // to itself
    code_mem[8'h11] = SELF_LOOP_REL;
    // Z in each JZ's opcode phase decides; the opposite Z follows in its
    // operand phase, which must not matter.
    plan_zero[5] = 1'b1;
    plan_zero[6] = 1'b0;
    plan_zero[7] = 1'b0;
    plan_zero[8] = 1'b1;
    release_reset(1);
    run_to_cycle(31);
    addrs = '{'h00, 'h01, 'h02, 'h06, 'h07, 'h0C, 'h0D, 'h0E, 'h0F, 'h10, 'h11};
    for (int c = 12; c < 30; c++) addrs.push_back((c % 2 == 0) ? 'h10 : 'h11);
    expect_addresses("branches", 1, addrs);
    cycles = '{2, 4, 6, 8, 9, 10};
    pcs = '{'h00, 'h01, 'h06, 'h0C, 'h0E, 'h0F};
    for (int c = 12; c < 30; c += 2) begin
      cycles.push_back(c);
      pcs.push_back('h10);
    end
    expect_retires("branches", 30, cycles, pcs);
    expect_strobe_cycles("branches", "illegal_opcode_o", 30, no_cycles);
    $display("measured: taken SJMP %0d, taken JZ %0d, not-taken JZ %0d clock(s)",
             cycles[1] - cycles[0], cycles[2] - cycles[1], cycles[3] - cycles[2]);
  endtask

  // Backward rel past 00h (SJMP and JZ) and forward past FFh.
  task automatic test_rel_wrap_negative();
    int cycles[$];
    int pcs[$];
    int addrs[$];
    assert_reset(0);
    plan_defaults();
    fill_code(FILL_BYTE);
    code_mem[8'h00] = ENC_CLR_C;
    code_mem[8'h01] = ENC_SJMP;  // 03h - 0Fh wraps to F4h
    code_mem[8'h02] = 8'hF1;
    code_mem[8'hF4] = ENC_JZ;  // F6h + 10h wraps to 06h
    code_mem[8'hF5] = 8'h10;
    code_mem[8'h06] = ENC_CLR_C;
    code_mem[8'h07] = ENC_SJMP;
    code_mem[8'h08] = SELF_LOOP_REL;
    plan_zero[5] = 1'b1;
    release_reset(2);
    run_to_cycle(16);
    addrs = '{'h00, 'h01, 'h02, 'hF4, 'hF5, 'h06, 'h07, 'h08, 'h07, 'h08, 'h07};
    expect_addresses("rel_wrap_negative sjmp", 1, addrs);
    cycles = '{2, 4, 6, 7, 9, 11, 13};
    pcs = '{'h00, 'h01, 'hF4, 'h06, 'h07, 'h07, 'h07};
    expect_retires("rel_wrap_negative sjmp", 15, cycles, pcs);

    // JZ at 00h with rel 80h goes to 82h; SJMP back over FFh to 00h.
    assert_reset(3);
    plan_defaults();
    for (int i = 0; i < TRACE_LEN; i++) plan_zero[i] = 1'b1;
    fill_code(FILL_BYTE);
    code_mem[8'h00] = ENC_JZ;
    code_mem[8'h01] = 8'h80;
    code_mem[8'h82] = ENC_SJMP;
    code_mem[8'h83] = 8'h7C;
    release_reset(1);
    run_to_cycle(20);
    addrs = {};
    cycles = {};
    pcs = {};
    for (int c = 1; c < 19; c++) begin
      case ((c - 1) % 4)
        0: addrs.push_back('h00);
        1: addrs.push_back('h01);
        2: addrs.push_back('h82);
        default: addrs.push_back('h83);
      endcase
    end
    expect_addresses("rel_wrap_negative jz", 1, addrs);
    for (int c = 3; c < 19; c += 2) begin
      cycles.push_back(c);
      pcs.push_back((c % 4 == 3) ? 'h00 : 'h82);
    end
    expect_retires("rel_wrap_negative jz", 19, cycles, pcs);
  endtask

  // Pop and push stalls freeze fetch and resume in the first cycle in which
  // the flag is up; two-byte instructions never stall.
  task automatic test_stall();
    int cycles[$];
    int pcs[$];
    int addrs[$];
    assert_reset(5);
    plan_defaults();
    fill_code(FILL_BYTE);
    code_mem[8'h00] = ENC_CLR_C;
    code_mem[8'h01] = 8'hEF;  // MOV A,R7
    code_mem[8'h02] = 8'h3F;  // ADDC A,R7
    code_mem[8'h03] = 8'hFF;  // MOV R7,A
    code_mem[8'h04] = ENC_SETB_C;
    code_mem[8'h05] = ENC_MOV_A_IMM;
    code_mem[8'h06] = 8'h55;
    code_mem[8'h07] = 8'h4F;  // ORL A,R7
    code_mem[8'h08] = 8'hFF;  // MOV R7,A
    code_mem[8'h09] = ENC_SJMP;
    code_mem[8'h0A] = SELF_LOOP_REL;
    for (int c = 3; c <= 5; c++) plan_not_empty[c] = 1'b0;
    plan_credit[8]     = 1'b0;
    plan_credit[9]     = 1'b0;
    plan_not_empty[12] = 1'b0;
    plan_credit[12]    = 1'b0;
    plan_not_empty[13] = 1'b0;
    plan_credit[13]    = 1'b0;
    plan_not_empty[14] = 1'b0;
    plan_credit[15]    = 1'b0;
    plan_not_empty[16] = 1'b0;
    release_reset(2);
    run_to_cycle(24);
    addrs = '{
        'h00,
        'h01,
        'h02,
        'h02,
        'h02,
        'h02,
        'h03,
        'h04,
        'h04,
        'h04,
        'h05,
        'h06,
        'h07,
        'h08,
        'h08,
        'h09,
        'h0A,
        'h09
    };
    expect_addresses("stall", 1, addrs);
    cycles = '{2, 6, 7, 10, 11, 13, 15, 16, 18, 20, 22};
    pcs = '{'h00, 'h01, 'h02, 'h03, 'h04, 'h05, 'h07, 'h08, 'h09, 'h09, 'h09};
    expect_retires("stall", 23, cycles, pcs);
    expect_strobe_cycles("stall", "stall_o", 23, '{3, 4, 5, 8, 9, 14});
    expect_strobe_cycles("stall", "pop_o", 23, '{6, 7, 15});
    expect_strobe_cycles("stall", "push_o", 23, '{10, 16});
    $display("measured: pop stalled in cycles 3-5 retired in cycle %0d, push in cycle %0d",
             cycles[1], cycles[3]);
  endtask

  // Every illegal value as an opcode trips, in its opcode phase, never
  // retired; the same value as an operand (MOV, ADDC, JZ, SJMP) does not.
  task automatic test_illegal_each();
    int unsigned illegal_values;
    int          target;
    illegal_values = 0;
    for (int value = 0; value < OPCODE_VALUES; value++) begin
      if (ref_legal(data_t'(value))) continue;
      illegal_values++;
      // 00h MOV A,#v; 02h ADDC A,#v; 04h JZ v (Z clear); 06h SJMP v; v at 08h+v.
      assert_reset($urandom_range(9));
      plan_defaults();
      for (int i = 0; i < TRACE_LEN; i++) plan_zero[i] = 1'b0;
      fill_code(FILL_BYTE);
      target = (8 + value) % CODE_BYTES;
      code_mem[0] = ENC_MOV_A_IMM;
      code_mem[1] = data_t'(value);
      code_mem[2] = ENC_ADDC_A_IMM;
      code_mem[3] = data_t'(value);
      code_mem[4] = ENC_JZ;
      code_mem[5] = data_t'(value);
      code_mem[6] = ENC_SJMP;
      code_mem[7] = data_t'(value);
      code_mem[target] = data_t'(value);
      release_reset($urandom_range(1, 2));
      run_to_cycle(17);
      expect_retires($sformatf("illegal %02h after operands", value), 16, '{3, 5, 7, 9},
                     '{0, 2, 4, 6});
      expect_strobe_cycles($sformatf("illegal %02h after operands", value), "illegal_opcode_o", 16,
                           '{10});
      check_value($sformatf("illegal %02h: address_o in the trip cycle", value), 32'(tr_addr[10]),
                  32'((target + 1) % CODE_BYTES));
      check_value($sformatf("illegal %02h: psen_n_o in the trip cycle", value), 32'(tr_psen_n[10]),
                  32'h0);
      for (int c = 11; c < 16; c++) begin
        check_value($sformatf("illegal %02h: psen_n_o in cycle %0d", value, c), 32'(tr_psen_n[c]),
                    32'h1);
        check_value($sformatf("illegal %02h: address_o in cycle %0d", value, c), 32'(tr_addr[c]),
                    32'((target + 1) % CODE_BYTES));
      end

      // The same value as the very first opcode after reset.
      assert_reset($urandom_range(9));
      plan_defaults();
      fill_code(FILL_BYTE);
      code_mem[0] = data_t'(value);
      release_reset(1);
      run_to_cycle(8);
      expect_retires($sformatf("illegal %02h at 00h", value), 7, no_cycles, no_cycles);
      expect_strobe_cycles($sformatf("illegal %02h at 00h", value), "illegal_opcode_o", 7, '{2});
      for (int c = 3; c < 7; c++) begin
        check_value($sformatf("illegal %02h at 00h: psen_n_o in cycle %0d", value, c),
                    32'(tr_psen_n[c]), 32'h1);
      end
    end
    check_value("illegal opcode values tried", illegal_values, ILLEGAL_OPCODES);
  endtask

  // A trip from another cause in cycle t: no retire and no fetch from t on,
  // psen_n_o high from t + 1.
  task automatic test_halt();
    int starts[$];
    int trip_cycle;
    for (int trial = 0; trial < HALT_TRIALS; trial++) begin
      trip_cycle = (trial < 40) ? trial : $urandom_range(40, 300);
      assert_reset($urandom_range(9));
      plan_defaults();
      for (int i = 0; i < TRACE_LEN; i++) begin
        plan_not_empty[i] = $urandom_range(PERCENT - 1) < 70;
        plan_credit[i]    = $urandom_range(PERCENT - 1) < 70;
      end
      plan_trip[trip_cycle] = 1'b1;
      gen_closed_program(30, 40, 30, starts);
      release_reset($urandom_range(1, 3));
      run_to_cycle(trip_cycle + 10);
      for (int c = trip_cycle; c < trip_cycle + 9; c++) begin
        check_value($sformatf("halt at %0d: retire_o in cycle %0d", trip_cycle, c),
                    32'(tr_retire[c]), 32'h0);
        if (c > trip_cycle) begin
          check_value($sformatf("halt at %0d: psen_n_o in cycle %0d", trip_cycle, c),
                      32'(tr_psen_n[c]), 32'h1);
          check_value($sformatf("halt at %0d: address_o in cycle %0d", trip_cycle, c),
                      32'(tr_addr[c]), 32'(tr_addr[trip_cycle]));
        end
      end
      if (trip_cycle > 0) begin
        check_value($sformatf("halt at %0d: psen_n_o in the trip cycle", trip_cycle),
                    32'(tr_psen_n[trip_cycle]), 32'h0);
      end
      expect_strobe_cycles($sformatf("halt at %0d", trip_cycle), "illegal_opcode_o", trip_cycle + 9,
                           no_cycles);
    end
  endtask

  // halt_i high for one or more cycles at a chosen kind of point, then low
  // again (a trip from another cause, or the unit's own illegal opcode, with
  // no sticky fail-safe behind it): from the cycle after the first halt_i the
  // unit stays halted until reset, and after reset it fetches from 00h. A
  // probe run of the same program and plans without a trip finds the cycles
  // of each kind of point; the run with the trip is identical up to it.
  task automatic test_halt_release();
    int          starts         [               $];
    int          candidates     [               $];
    int          illegal_cycles [               $];
    int unsigned point_hits     [HALT_POINT_KINDS];
    halt_point_e point;
    halt_point_e probe_point;
    int          trip_cycle;
    int          pulse_cycles;
    int          hold_cycles;
    int          end_cycle;
    int          repulse_cycle;
    int          repulse_cycles;
    int          low_cycles;
    pc_t         illegal_pc;
    pc_t         held_address;
    string       where;
    halt_sticky = 1'b0;
    foreach (point_hits[kind]) point_hits[kind] = 0;
    for (int trial = 0; trial < HALT_RELEASE_TRIALS; trial++) begin
      point = halt_point_e'(trial % HALT_POINT_KINDS);
      candidates = {};
      for (int attempt = 0; attempt < HALT_PROBE_TRIES && candidates.size() == 0; attempt++) begin
        assert_reset($urandom_range(9));
        plan_defaults();
        for (int i = 0; i < TRACE_LEN; i++) begin
          plan_not_empty[i] = $urandom_range(PERCENT - 1) < 70;
          plan_credit[i]    = $urandom_range(PERCENT - 1) < 70;
        end
        gen_closed_program(30, 40, 30, starts);
        release_reset($urandom_range(1, 3));
        run_to_cycle(HALT_PROBE_CYCLES);
        for (int c = 0; c < HALT_PROBE_CYCLES; c++) begin
          probe_point = tr_point[c];
          // An illegal opcode goes where a legal one sits in its opcode phase.
          if (point == POINT_ILLEGAL) begin
            if (probe_point inside {POINT_ONE_BYTE, POINT_TWO_BYTE_OPCODE, POINT_BRANCH_OPCODE,
                                    POINT_STALL}) begin
              candidates.push_back(c);
            end
          end else if (probe_point == point) begin
            candidates.push_back(c);
          end
        end
      end
      if (candidates.size() == 0) begin
        report_error(
            $sformatf(
            "halt_release: no %s point in %0d probe programs", point.name(), HALT_PROBE_TRIES));
        continue;
      end
      trip_cycle = candidates[$urandom_range(candidates.size()-1)];
      if (point == POINT_ILLEGAL) begin
        // The illegal byte trips at the first visit of its address: the probe
        // run is the same up to then.
        illegal_pc = tr_x_pc[trip_cycle];
        for (int c = 0; c <= trip_cycle; c++) begin
          if (tr_point[c] != POINT_IDLE && tr_point[c] != POINT_OPERAND &&
              tr_x_pc[c] == illegal_pc) begin
            trip_cycle = c;
            break;
          end
        end
        code_mem[illegal_pc] = random_illegal_opcode();
        // illegal_opcode_o alone raises halt_i, for as long as the unit
        // decodes the byte: one cycle.
        pulse_cycles = 1;
        illegal_cycles = '{trip_cycle};
      end else begin
        pulse_cycles = ($urandom_range(1) == 0) ? 1 : $urandom_range(2, HALT_PULSE_MAX);
        for (int c = trip_cycle; c < trip_cycle + pulse_cycles; c++) plan_trip[c] = 1'b1;
        illegal_cycles = {};
      end
      hold_cycles = $urandom_range(HALT_HOLD_MIN, HALT_HOLD_MAX);
      end_cycle = trip_cycle + pulse_cycles + hold_cycles;
      // Half the trials raise halt_i once more while halted, which must
      // change nothing.
      repulse_cycle = NO_CYCLE;
      repulse_cycles = 0;
      if ($urandom_range(1) == 0) begin
        repulse_cycle =
            $urandom_range(trip_cycle + pulse_cycles + 1, end_cycle - HALT_PULSE_MAX - 1);
        repulse_cycles = $urandom_range(1, HALT_PULSE_MAX);
        for (int c = repulse_cycle; c < repulse_cycle + repulse_cycles; c++) plan_trip[c] = 1'b1;
      end
      where = $sformatf("halt_release %s at %0d", point.name(), trip_cycle);

      assert_reset($urandom_range(9));
      release_reset($urandom_range(1, 3));
      run_to_cycle(end_cycle + 1);
      check_value({where, ": kind of point in the trip cycle"}, 32'(tr_point[trip_cycle]),
                  32'(point));
      if (tr_point[trip_cycle] == point) point_hits[point]++;
      check_value({where, ": halt_i in the trip cycle"}, 32'(tr_halt[trip_cycle]), 32'h1);
      check_value({where, ": halt_i after the pulse"}, 32'(tr_halt[trip_cycle+pulse_cycles]),
                  32'h0);
      if (trip_cycle > 0) begin
        check_value({where, ": psen_n_o in the trip cycle"}, 32'(tr_psen_n[trip_cycle]), 32'h0);
      end
      held_address = tr_addr[trip_cycle];
      low_cycles   = 0;
      for (int c = trip_cycle; c <= end_cycle; c++) begin
        check_value($sformatf("%s: retire_o in cycle %0d", where, c), 32'(tr_retire[c]), 32'h0);
        check_value($sformatf("%s: pop_o in cycle %0d", where, c), 32'(tr_pop[c]), 32'h0);
        check_value($sformatf("%s: push_o in cycle %0d", where, c), 32'(tr_push[c]), 32'h0);
        if (c > trip_cycle) begin
          check_value($sformatf("%s: psen_n_o in cycle %0d", where, c), 32'(tr_psen_n[c]), 32'h1);
          check_value($sformatf("%s: address_o in cycle %0d", where, c), 32'(tr_addr[c]),
                      32'(held_address));
          if (!tr_halt[c]) low_cycles++;
        end
      end
      expect_strobe_cycles(where, "illegal_opcode_o", end_cycle + 1, illegal_cycles);
      // The release really happened: halt_i was low for most of the window.
      check_count++;
      if (low_cycles < hold_cycles - repulse_cycles) begin
        report_error(
            $sformatf(
            "%s: halt_i low in only %0d of %0d cycles", where, low_cycles, end_cycle - trip_cycle));
      end
      $display("%s: halt_i high %0d cycle(s), then %0d cycle(s) from cycle %0d; held at %02h",
               where, pulse_cycles, repulse_cycles, repulse_cycle, held_address);
      $display("%s: halt_i low in %0d of the %0d cycles after the trip cycle", where, low_cycles,
               end_cycle - trip_cycle);

      assert_reset($urandom_range(9));
      check_first_fetch({where, ", then reset"}, $urandom_range(1, 3));
    end
    halt_sticky = 1'b1;
    foreach (point_hits[kind]) begin
      point = halt_point_e'(kind);
      $display("halt_release: %0d trial(s) halted at a %s point", point_hits[kind], point.name());
      check_count++;
      if (point_hits[kind] == 0) begin
        report_error($sformatf("halt_release: no %s point", point.name()));
      end
    end
  endtask

  // Reset asserted while a pop or a push is stalled; afterwards the first
  // fetch runs as after any reset.
  task automatic test_reset_mid_stall();
    int cycles[$];
    int pcs[$];
    int addrs[$];
    for (int trial = 0; trial < 8; trial++) begin
      assert_reset($urandom_range(9));
      plan_defaults();
      fill_code(ENC_CLR_C);
      code_mem[1] = (trial % 2 == 0) ? 8'hEF : 8'hFF;
      for (int i = 0; i < TRACE_LEN; i++) begin
        plan_not_empty[i] = 1'b0;
        plan_credit[i]    = 1'b0;
      end
      release_reset(1);
      run_to_cycle(4 + trial);
      cycles = {};
      for (int c = 3; c <= 3 + trial; c++) cycles.push_back(c);
      expect_strobe_cycles("reset_mid_stall before reset", "stall_o", 4 + trial, cycles);
      expect_retires("reset_mid_stall before reset", 4 + trial, '{2}, '{0});
      check_value("reset_mid_stall: stall_o before reset", 32'(stall_o), 32'h1);
      assert_reset($urandom_range(9));
      plan_defaults();
      release_reset($urandom_range(1, 3));
      run_to_cycle(12);
      addrs = {};
      cycles = {};
      pcs = {};
      for (int c = 1; c < 11; c++) addrs.push_back(c - 1);
      for (int c = FIRST_X_CYCLE; c < 11; c++) begin
        cycles.push_back(c);
        pcs.push_back(c - FIRST_X_CYCLE);
      end
      expect_addresses("reset_mid_stall after reset", 1, addrs);
      expect_retires("reset_mid_stall after reset", 11, cycles, pcs);
      check_value("reset_mid_stall: psen_n_o in cycle 0", 32'(tr_psen_n[0]), 32'h1);
    end
  endtask

  // Random closed programs, random stall inputs and Z, occasional illegal
  // opcodes, trips and resets in operation, on the run's seed.
  task automatic test_random();
    int          starts        [$];
    int          reset_cycle;
    int unsigned pct_choices   [5] = '{100, 95, 80, 50, 20};
    int unsigned retire_before;
    retire_before = stat_retire;
    for (int program_index = 0; program_index < RANDOM_PROGRAMS; program_index++) begin
      assert_reset($urandom_range(9));
      drive_mode = DRIVE_RANDOM;
      rand_not_empty_pct = pct_choices[$urandom_range(4)];
      rand_credit_pct = pct_choices[$urandom_range(4)];
      rand_trip_cycle = ($urandom_range(3) == 0) ? $urandom_range(RANDOM_RUN_CYCLES) : NO_CYCLE;
      gen_closed_program($urandom_range(10, 50), $urandom_range(10, 60), $urandom_range(0, 40),
                         starts);
      if ($urandom_range(6) == 0)
        code_mem[starts[$urandom_range(starts.size()-1)]] = random_illegal_opcode();
      release_reset($urandom_range(1, 3));
      reset_cycle = ($urandom_range(2) == 0) ? $urandom_range(3, RANDOM_RUN_CYCLES) : NO_CYCLE;
      if (reset_cycle != NO_CYCLE) begin
        run_to_cycle(reset_cycle);
        assert_reset($urandom_range(9));
        release_reset($urandom_range(1, 3));
      end
      run_to_cycle(RANDOM_RUN_CYCLES);
    end
    if (stat_retire - retire_before < RANDOM_PROGRAMS * 100) begin
      report_error($sformatf("random: only %0d retirements", stat_retire - retire_before));
    end
  endtask

  initial begin
    error_count = 0;
    check_count = 0;
    stat_retire = 0;
    stat_stall = 0;
    stat_pop = 0;
    stat_push = 0;
    stat_two_byte = 0;
    stat_taken_sjmp = 0;
    stat_taken_jz = 0;
    stat_not_taken_jz = 0;
    stat_illegal = 0;
    stat_halt_cycles = 0;
    checks_on = 1'b0;
    halt_sticky = 1'b1;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "all";
    $display("+SEED=%0d", seed);
    $display("+TEST=%s", test_name);
    process::self().srandom(seed);
    rand_not_empty_pct = PERCENT;
    rand_credit_pct = PERCENT;
    rand_trip_cycle = NO_CYCLE;
    model_reset();
    plan_defaults();
    fill_code(FILL_BYTE);
    // The environment flops load these at the first edge, which may come
    // before the checker's first falling edge drives them.
    drive_cycle_inputs(0);
    garbage_next = '0;
    // Power-on reset, with a falling edge to act on before the first clock
    // edge: the unit's assertions never see the random state unreset.
    rst_ni = 1'b1;
    #1ns;
    rst_ni = 1'b0;
    case (test_name)
      "reset_first_fetch": test_reset_first_fetch();
      "one_byte_b2b": test_one_byte_b2b();
      "two_byte": test_two_byte();
      "branches": test_branches();
      "rel_wrap_negative": test_rel_wrap_negative();
      "stall": test_stall();
      "illegal_each": test_illegal_each();
      "halt": test_halt();
      "halt_release": test_halt_release();
      "reset_mid_stall": test_reset_mid_stall();
      "random": test_random();
      "all": begin
        test_reset_first_fetch();
        test_one_byte_b2b();
        test_two_byte();
        test_branches();
        test_rel_wrap_negative();
        test_stall();
        test_illegal_each();
        test_halt();
        test_halt_release();
        test_reset_mid_stall();
        test_random();
      end
      default: report_error($sformatf("unknown test %s", test_name));
    endcase
    if (check_count == 0) report_error("no check ran");
    $display(
        "%0d clock cycles; checks %0d; retired %0d (two-byte %0d), stall cycles %0d, pops %0d, pushes %0d",
        clock_count, check_count, stat_retire, stat_two_byte, stat_stall, stat_pop, stat_push);
    $display("taken SJMP %0d, taken JZ %0d, not-taken JZ %0d, illegal trips %0d, halted cycles %0d",
             stat_taken_sjmp, stat_taken_jz, stat_not_taken_jz, stat_illegal, stat_halt_cycles);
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
