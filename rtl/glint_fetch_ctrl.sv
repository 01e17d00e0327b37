// glint_fetch_ctrl: fetch and control unit of glint-solver. F stage (fetch PC,
// fetch register, early branch redirect) and X stage (decode, opcode/operand
// phase, R7 stall, retire, pop and push requests, illegal-opcode detection).
`include "glint_assert.svh"

module glint_fetch_ctrl
  import glint_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    output logic           [ADDR_W-1:0] address_o,
    output logic                        psen_n_o,
    input  data_t                       code_i,
    input  logic                        zero_i,
    input  pc_t                         branch_target_i,
    output pc_t                         pc_base_o,
    output data_t                       rel_o,
    input  logic                        in_not_empty_i,
    input  logic                        out_credit_avail_i,
    input  logic                        halt_i,
    output decoded_instr_t              instr_o,
    output data_t                       imm_o,
    output logic                        retire_o,
    output pc_t                         retire_pc_o,
    output logic                        stall_o,
    output logic                        pop_o,
    output logic                        push_o,
    output logic                        illegal_opcode_o
);

  // Sequential fetch steps one byte; the 8-bit PC wraps after FFh.
  localparam pc_t PC_STEP = pc_t'(1);
  localparam data_t FETCH_REG_RESET = '0;
  localparam data_t HELD_OPCODE_RESET = '0;

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------

  ctrl_state_e state_d;
  ctrl_state_e state_q;
  // psen_n_o has its own flop so that the output comes straight from a flop.
  logic        psen_n_d;
  logic        psen_n_q;
  pc_t         fetch_pc_d;
  pc_t         fetch_pc_q;
  // Fetch register: the byte captured from code_i, whether it is valid, and
  // the address it was fetched from.
  data_t       fetch_reg_d;
  data_t       fetch_reg_q;
  logic        fetch_valid_d;
  logic        fetch_valid_q;
  pc_t         fetch_addr_d;
  pc_t         fetch_addr_q;
  // Two-byte instructions: the opcode and its address are held over the
  // operand phase, while the fetch register holds the operand.
  phase_e      phase_d;
  phase_e      phase_q;
  data_t       held_opcode_d;
  data_t       held_opcode_q;
  pc_t         held_pc_d;
  pc_t         held_pc_q;

  // ---------------------------------------------------------------------------
  // X stage: decode, stall, retire
  // ---------------------------------------------------------------------------

  logic        running;
  logic        opcode_phase;
  data_t       x_opcode;
  pc_t         x_pc;
  logic        stall;
  logic        branch_taken;
  logic        fetch_en;
  logic        retire;

  assign running = (state_q == CTRL_RUN);
  assign opcode_phase = (phase_q == PHASE_OPCODE);

  // Only opcode bytes reach the decoder: in the operand phase the held opcode
  // is decoded and the fetch register is the operand.
  assign x_opcode = opcode_phase ? fetch_reg_q : held_opcode_q;
  assign x_pc = opcode_phase ? fetch_addr_q : held_pc_q;
  assign instr_o = decode_opcode(x_opcode);

  // Built from flops only (fetch register, phase and the ports' registered
  // flags), so that it stays off the late code_i path. Only one-byte R7
  // instructions stall, so the opcode phase is the only phase that can.
  assign stall = fetch_valid_q && opcode_phase &&
      ((instr_o.pop && !in_not_empty_i) || (instr_o.push && !out_credit_avail_i));

  // The early branch decision also reads flops only (fetch register, phase
  // and the Z flop); code_i reaches the fetch PC only through the target.
  assign branch_taken = fetch_valid_q && opcode_phase &&
      ((instr_o.branch == BRANCH_SJMP) || ((instr_o.branch == BRANCH_JZ) && zero_i));

  // halt_i covers a trip detected in this cycle, so the offending instruction
  // neither retires nor lets the fetch advance.
  assign fetch_en = running && !stall && !halt_i;

  // A one-byte instruction retires in its opcode phase, a two-byte one in its
  // operand phase. An illegal opcode never retires, even if halt_i is late.
  assign retire = fetch_valid_q && running && !halt_i &&
      (!opcode_phase || (instr_o.legal && !instr_o.two_byte && !stall));

  // Gated by flops only: halt_i is computed from this output in the
  // supervisor, so using halt_i here would close a combinational loop.
  assign illegal_opcode_o = fetch_valid_q && opcode_phase && running && !instr_o.legal;

  assign retire_o = retire;
  assign retire_pc_o = x_pc;
  assign stall_o = stall;
  assign pop_o = retire && instr_o.pop;
  assign push_o = retire && instr_o.push;
  assign imm_o = fetch_reg_q;

  // Early branch: in the opcode phase of SJMP or JZ the byte on code_i is
  // rel, and the datapath adds it to the opcode address in this cycle.
  assign pc_base_o = x_pc;
  assign rel_o = code_i;

  // ---------------------------------------------------------------------------
  // F stage
  // ---------------------------------------------------------------------------

  assign address_o = {{(ADDR_W - PC_W) {1'b0}}, fetch_pc_q};
  assign psen_n_o = psen_n_q;

  always_comb begin
    fetch_pc_d    = fetch_pc_q;
    fetch_reg_d   = fetch_reg_q;
    fetch_valid_d = fetch_valid_q;
    fetch_addr_d  = fetch_addr_q;
    if (fetch_en) begin
      fetch_reg_d   = code_i;
      fetch_valid_d = 1'b1;
      fetch_addr_d  = fetch_pc_q;
      // Taken branches redirect now, so nothing on the wrong path is fetched.
      if (branch_taken) begin
        fetch_pc_d = branch_target_i;
      end else begin
        fetch_pc_d = fetch_pc_q + PC_STEP;
      end
    end
  end

  always_comb begin
    phase_d       = phase_q;
    held_opcode_d = held_opcode_q;
    held_pc_d     = held_pc_q;
    if (fetch_en && fetch_valid_q) begin
      if (!opcode_phase) begin
        phase_d = PHASE_OPCODE;
      end else if (instr_o.two_byte) begin
        phase_d       = PHASE_OPERAND;
        held_opcode_d = fetch_reg_q;
        held_pc_d     = fetch_addr_q;
      end
    end
  end

  // Run state: one start cycle with psen_n_o high after reset, then run until
  // the first halt_i; the halt lasts until reset.
  always_comb begin
    if (halt_i) begin
      state_d = CTRL_HALT;
    end else if ((state_q == CTRL_START) || (state_q == CTRL_RUN)) begin
      state_d = CTRL_RUN;
    end else begin
      // CTRL_HALT, and any corrupted encoding, stays halted: the safe side.
      state_d = CTRL_HALT;
    end
  end

  assign psen_n_d = (state_d != CTRL_RUN);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= CTRL_START;
      psen_n_q      <= 1'b1;
      fetch_pc_q    <= PC_RESET;
      fetch_reg_q   <= FETCH_REG_RESET;
      fetch_valid_q <= 1'b0;
      fetch_addr_q  <= PC_RESET;
      phase_q       <= PHASE_OPCODE;
      held_opcode_q <= HELD_OPCODE_RESET;
      held_pc_q     <= PC_RESET;
    end else begin
      state_q       <= state_d;
      psen_n_q      <= psen_n_d;
      fetch_pc_q    <= fetch_pc_d;
      fetch_reg_q   <= fetch_reg_d;
      fetch_valid_q <= fetch_valid_d;
      fetch_addr_q  <= fetch_addr_d;
      phase_q       <= phase_d;
      held_opcode_q <= held_opcode_d;
      held_pc_q     <= held_pc_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `GLINT_ASSERT_RESET(
      a_reset_values,
      (state_q == CTRL_START) && psen_n_q && !fetch_valid_q && (phase_q == PHASE_OPCODE) && (fetch_pc_q == PC_RESET) && (fetch_reg_q == FETCH_REG_RESET) && (fetch_addr_q == PC_RESET) && (held_opcode_q == HELD_OPCODE_RESET) && (held_pc_q == PC_RESET))

  // The freeze: a stalled instruction leaves the whole pipeline as it was.
  `GLINT_ASSERT(a_stall_freezes, stall |=> $stable
                                 ({fetch_pc_q, fetch_reg_q, fetch_valid_q, fetch_addr_q, phase_q,
                                   held_opcode_q, held_pc_q}))
  `GLINT_ASSERT(a_stall_holds_bus, (stall && !halt_i) |=> $stable({address_o, psen_n_o}))
  `GLINT_ASSERT(a_stall_no_effect, stall |-> !(retire || pop_o || push_o))

  // Halted, or tripping in this cycle: nothing retires, moves or loads.
  `GLINT_ASSERT(a_halt_no_retire,
                ((state_q == CTRL_HALT) || halt_i) |-> !(retire || pop_o || push_o))
  `GLINT_ASSERT(a_halt_no_load, halt_i |=> $stable
                                ({fetch_pc_q, fetch_reg_q, fetch_valid_q, fetch_addr_q, phase_q,
                                  held_opcode_q, held_pc_q}))
  `GLINT_ASSERT(a_halt_enters_halt, halt_i |=> (state_q == CTRL_HALT))
  `GLINT_ASSERT(a_halt_sticky, (state_q == CTRL_HALT) |=> (state_q == CTRL_HALT))
  `GLINT_ASSERT(a_psen_only_in_run, psen_n_o == (state_q != CTRL_RUN))

  // Channel handshakes: never pop an empty buffer, never push without credit.
  `GLINT_ASSERT(a_pop_needs_flit, pop_o |-> in_not_empty_i)
  `GLINT_ASSERT(a_push_needs_credit, push_o |-> out_credit_avail_i)

  `GLINT_ASSERT(a_illegal_never_retires, (retire && opcode_phase) |-> instr_o.legal)
  `GLINT_ASSERT(a_address_high_zero, address_o[ADDR_W-1:PC_W] == '0)

  // The early branch reads its rel byte from code_i in the opcode phase, so
  // the fetch PC must then address the byte after the opcode.
  `GLINT_ASSERT(a_fetch_follows_opcode,
                (fetch_valid_q && opcode_phase) |-> (fetch_pc_q == fetch_addr_q + PC_STEP))
  // The operand sits in the byte after its opcode (8-bit wrap), and the
  // operand phase belongs to a legal two-byte opcode.
  `GLINT_ASSERT(a_operand_follows_opcode,
                !opcode_phase |-> (fetch_valid_q && (fetch_addr_q == held_pc_q + PC_STEP)))
  `GLINT_ASSERT(a_operand_phase_two_byte, !opcode_phase |-> (instr_o.legal && instr_o.two_byte))

endmodule
