// tb_glint_ref_decode_pkg: the unit benches' own reading of the instruction
// table of the specification (mnemonics, encodings, decoded fields). It is
// written independently of the design's decoder in glint_pkg.
package tb_glint_ref_decode_pkg;
  import glint_pkg::*;

  // Each unit bench uses part of the table's constants; both benches together
  // use them all.
  /* verilator lint_off UNUSEDPARAM */
  localparam int unsigned OPCODE_VALUES = 256;
  localparam int unsigned LEGAL_OPCODES = 55;
  localparam int unsigned ILLEGAL_OPCODES = OPCODE_VALUES - LEGAL_OPCODES;
  localparam int unsigned REGISTER_COUNT = 8;
  localparam int unsigned STORAGE_REGISTERS = 7;
  localparam int unsigned PORT_REGISTER = 7;
  localparam int unsigned BRANCH_OFFSET = 2;
  /* verilator lint_on UNUSEDPARAM */

  // Encodings as the table writes them: a full byte, or a base plus n.
  localparam logic [7:0] ENC_MOV_A_IMM = 8'h74;
  localparam logic [7:0] ENC_ADDC_A_IMM = 8'h34;
  localparam logic [7:0] ENC_MOV_RN_A = 8'hF8;
  localparam logic [7:0] ENC_MOV_A_RN = 8'hE8;
  localparam logic [7:0] ENC_ADDC_A_RN = 8'h38;
  localparam logic [7:0] ENC_ORL_A_RN = 8'h48;
  localparam logic [7:0] ENC_ANL_A_RN = 8'h58;
  localparam logic [7:0] ENC_XRL_A_RN = 8'h68;
  localparam logic [7:0] ENC_SWAP_A = 8'hC4;
  localparam logic [7:0] ENC_CLR_C = 8'hC3;
  localparam logic [7:0] ENC_SETB_C = 8'hD3;
  localparam logic [7:0] ENC_SJMP = 8'h80;
  localparam logic [7:0] ENC_JZ = 8'h60;

  typedef enum int {
    MN_MOV_A_IMM,
    MN_ADDC_A_IMM,
    MN_MOV_RN_A,
    MN_MOV_A_RN,
    MN_ADDC_A_RN,
    MN_ORL_A_RN,
    MN_ANL_A_RN,
    MN_XRL_A_RN,
    MN_SWAP_A,
    MN_CLR_C,
    MN_SETB_C,
    MN_SJMP,
    MN_JZ,
    MN_ILLEGAL
  } mnemonic_e;

  function automatic bit in_rn_range(input logic [7:0] opcode, input logic [7:0] base);
    return (int'(opcode) >= int'(base)) && (int'(opcode) < int'(base) + REGISTER_COUNT);
  endfunction

  function automatic mnemonic_e ref_mnemonic(input logic [7:0] opcode);
    if (opcode == ENC_MOV_A_IMM) return MN_MOV_A_IMM;
    if (opcode == ENC_ADDC_A_IMM) return MN_ADDC_A_IMM;
    if (opcode == ENC_SWAP_A) return MN_SWAP_A;
    if (opcode == ENC_CLR_C) return MN_CLR_C;
    if (opcode == ENC_SETB_C) return MN_SETB_C;
    if (opcode == ENC_SJMP) return MN_SJMP;
    if (opcode == ENC_JZ) return MN_JZ;
    if (in_rn_range(opcode, ENC_MOV_RN_A)) return MN_MOV_RN_A;
    if (in_rn_range(opcode, ENC_MOV_A_RN)) return MN_MOV_A_RN;
    if (in_rn_range(opcode, ENC_ADDC_A_RN)) return MN_ADDC_A_RN;
    if (in_rn_range(opcode, ENC_ORL_A_RN)) return MN_ORL_A_RN;
    if (in_rn_range(opcode, ENC_ANL_A_RN)) return MN_ANL_A_RN;
    if (in_rn_range(opcode, ENC_XRL_A_RN)) return MN_XRL_A_RN;
    return MN_ILLEGAL;
  endfunction

  function automatic bit ref_legal(input logic [7:0] opcode);
    return ref_mnemonic(opcode) != MN_ILLEGAL;
  endfunction

  function automatic bit ref_two_byte(input mnemonic_e mnemonic);
    return mnemonic inside {MN_MOV_A_IMM, MN_ADDC_A_IMM, MN_SJMP, MN_JZ};
  endfunction

  // Register number n of a register form (the table's "base + n").
  function automatic int unsigned ref_rn(input logic [7:0] opcode);
    int unsigned base;
    case (ref_mnemonic(
        opcode
    ))
      MN_MOV_RN_A:  base = int'(ENC_MOV_RN_A);
      MN_MOV_A_RN:  base = int'(ENC_MOV_A_RN);
      MN_ADDC_A_RN: base = int'(ENC_ADDC_A_RN);
      MN_ORL_A_RN:  base = int'(ENC_ORL_A_RN);
      MN_ANL_A_RN:  base = int'(ENC_ANL_A_RN);
      MN_XRL_A_RN:  base = int'(ENC_XRL_A_RN);
      default:      base = int'(opcode);
    endcase
    return int'(opcode) - base;
  endfunction

  // The specification's mapping of an instruction to decoded_instr_t (unit
  // interfaces). Fields an instruction does not use are zero.
  function automatic decoded_instr_t ref_decode(input logic [7:0] opcode);
    decoded_instr_t instr;
    mnemonic_e      mnemonic;
    int unsigned    rn;
    mnemonic       = ref_mnemonic(opcode);
    rn             = ref_rn(opcode);
    instr          = '0;
    instr.branch   = BRANCH_NONE;
    instr.alu_op   = ALU_NONE;
    instr.carry_op = CARRY_KEEP;
    instr.src_sel  = SRC_REG;
    instr.legal    = (mnemonic != MN_ILLEGAL);
    instr.two_byte = ref_two_byte(mnemonic);
    case (mnemonic)
      MN_MOV_A_IMM: begin
        instr.alu_op  = ALU_MOV;
        instr.src_sel = SRC_IMM;
      end
      MN_ADDC_A_IMM: begin
        instr.alu_op   = ALU_ADDC;
        instr.carry_op = CARRY_ALU;
        instr.src_sel  = SRC_IMM;
      end
      MN_MOV_RN_A: begin
        instr.reg_idx = reg_idx_t'(rn);
        instr.reg_we  = (rn != PORT_REGISTER);
        instr.push    = (rn == PORT_REGISTER);
      end
      MN_MOV_A_RN, MN_ADDC_A_RN, MN_ORL_A_RN, MN_ANL_A_RN, MN_XRL_A_RN: begin
        instr.reg_idx = reg_idx_t'(rn);
        instr.pop     = (rn == PORT_REGISTER);
        case (mnemonic)
          MN_MOV_A_RN: instr.alu_op = ALU_MOV;
          MN_ADDC_A_RN: begin
            instr.alu_op   = ALU_ADDC;
            instr.carry_op = CARRY_ALU;
          end
          MN_ORL_A_RN: instr.alu_op = ALU_ORL;
          MN_ANL_A_RN: instr.alu_op = ALU_ANL;
          default: instr.alu_op = ALU_XRL;
        endcase
      end
      MN_SWAP_A: instr.alu_op = ALU_SWAP;
      MN_CLR_C: instr.carry_op = CARRY_CLEAR;
      MN_SETB_C: instr.carry_op = CARRY_SET;
      MN_SJMP: instr.branch = BRANCH_SJMP;
      MN_JZ: instr.branch = BRANCH_JZ;
      default: instr.legal = 1'b0;
    endcase
    return instr;
  endfunction

  // The ALU operation takes a source operand (imm, Rn or the channel head).
  function automatic bit ref_reads_source(input alu_op_e alu_op);
    return alu_op inside {ALU_MOV, ALU_ADDC, ALU_ORL, ALU_ANL, ALU_XRL};
  endfunction

  // Compares a decode with the expected one on the fields its instruction
  // uses; an illegal opcode is checked only for its legal flag.
  function automatic bit ref_instr_match(input decoded_instr_t expected,
                                         input decoded_instr_t actual);
    bit uses_reg_idx;
    if (actual.legal != expected.legal) return 1'b0;
    if (!expected.legal) return 1'b1;
    if (actual.two_byte != expected.two_byte) return 1'b0;
    if (actual.branch != expected.branch) return 1'b0;
    if (actual.alu_op != expected.alu_op) return 1'b0;
    if (actual.carry_op != expected.carry_op) return 1'b0;
    if (actual.reg_we != expected.reg_we) return 1'b0;
    if (actual.pop != expected.pop) return 1'b0;
    if (actual.push != expected.push) return 1'b0;
    if (ref_reads_source(expected.alu_op) && actual.src_sel != expected.src_sel) return 1'b0;
    uses_reg_idx = expected.reg_we ||
        (ref_reads_source(expected.alu_op) && expected.src_sel == SRC_REG);
    if (uses_reg_idx && actual.reg_idx != expected.reg_idx) return 1'b0;
    return 1'b1;
  endfunction

endpackage
