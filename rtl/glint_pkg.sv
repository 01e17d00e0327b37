// glint_pkg: encodings, decoded-instruction struct, enums and width helpers
// shared by every unit of the glint-solver interlock logic solver.
package glint_pkg;

  localparam int unsigned DATA_W = 8;
  localparam int unsigned PC_W = 8;
  localparam int unsigned ADDR_W = 15;
  localparam int unsigned REG_IDX_W = 3;

  typedef logic [DATA_W-1:0] data_t;
  typedef logic [PC_W-1:0] pc_t;
  typedef logic [REG_IDX_W-1:0] reg_idx_t;

  // Legal parameter ranges of glint_solver, checked at elaboration.
  localparam int unsigned IN_CREDITS_MIN = 1;
  localparam int unsigned IN_CREDITS_MAX = 16;
  localparam int unsigned OUT_CREDITS_MIN = 1;
  localparam int unsigned OUT_CREDITS_MAX = 16;
  localparam int unsigned WDOG_CYCLES_MIN = 16;
  localparam int unsigned WDOG_CYCLES_MAX = 16777216;

  // Full-byte opcodes of the Wimp51 instruction table.
  localparam data_t OP_MOV_A_IMM = 8'h74;
  localparam data_t OP_ADDC_A_IMM = 8'h34;
  localparam data_t OP_SWAP_A = 8'hC4;
  localparam data_t OP_CLR_C = 8'hC3;
  localparam data_t OP_SETB_C = 8'hD3;
  localparam data_t OP_SJMP = 8'h80;
  localparam data_t OP_JZ = 8'h60;

  // Register-form opcodes: the upper five bits name the operation and the
  // lower three select Rn.
  localparam logic [4:0] OPH_MOV_RN_A = 5'b11111;  // F8h-FFh
  localparam logic [4:0] OPH_MOV_A_RN = 5'b11101;  // E8h-EFh
  localparam logic [4:0] OPH_ADDC_A_RN = 5'b00111;  // 38h-3Fh
  localparam logic [4:0] OPH_ORL_A_RN = 5'b01001;  // 48h-4Fh
  localparam logic [4:0] OPH_ANL_A_RN = 5'b01011;  // 58h-5Fh
  localparam logic [4:0] OPH_XRL_A_RN = 5'b01101;  // 68h-6Fh

  // R7 is the channel port, not a storage register.
  localparam reg_idx_t CHANNEL_REG = 3'd7;

  // Reset values of the architectural state.
  localparam data_t ACC_RESET = 8'h00;
  localparam pc_t PC_RESET = 8'h00;

  // Branch offset: SJMP and JZ jump to (opcode address + 2 + rel) mod 256.
  localparam pc_t BRANCH_BIAS = 8'd2;

  typedef enum logic [2:0] {
    ALU_NONE,  // ACC unchanged
    ALU_MOV,   // ACC <= source
    ALU_ADDC,  // {C, ACC} <= ACC + source + C
    ALU_ORL,   // ACC <= ACC | source
    ALU_ANL,   // ACC <= ACC & source
    ALU_XRL,   // ACC <= ACC ^ source
    ALU_SWAP   // ACC <= {ACC[3:0], ACC[7:4]}
  } alu_op_e;

  typedef enum logic [1:0] {
    CARRY_KEEP,
    CARRY_ALU,
    CARRY_CLEAR,
    CARRY_SET
  } carry_op_e;

  typedef enum logic {
    SRC_REG,  // Rn, or the input buffer head for R7
    SRC_IMM   // operand byte of a two-byte instruction
  } src_sel_e;

  typedef enum logic [1:0] {
    BRANCH_NONE,
    BRANCH_SJMP,
    BRANCH_JZ
  } branch_e;

  typedef enum logic [1:0] {
    CTRL_START,  // first cycle after reset: psen_n_o still high
    CTRL_RUN,
    CTRL_HALT    // fail-safe: nothing fetched or retired until reset
  } ctrl_state_e;

  typedef enum logic {
    PHASE_OPCODE,
    PHASE_OPERAND
  } phase_e;

  // Ordered by priority when several causes trip in the same cycle.
  typedef enum logic [2:0] {
    TRIP_NONE,
    TRIP_ILLEGAL_OPCODE,
    TRIP_IN_OVERFLOW,
    TRIP_OUT_CREDIT_OVERFLOW,
    TRIP_WATCHDOG
  } trip_cause_e;

  typedef struct packed {
    logic      legal;     // one of the 55 opcodes of the table
    logic      two_byte;  // an operand byte follows the opcode
    branch_e   branch;
    alu_op_e   alu_op;    // ACC is written unless ALU_NONE
    carry_op_e carry_op;
    src_sel_e  src_sel;
    logic      reg_we;    // MOV Rn,A with n in 0..6
    reg_idx_t  reg_idx;
    logic      pop;       // reads R7: consumes the input buffer head
    logic      push;      // MOV R7,A: sends ACC as an output flit
  } decoded_instr_t;

  localparam decoded_instr_t DECODED_ILLEGAL = '{
      legal: 1'b0,
      two_byte: 1'b0,
      branch: BRANCH_NONE,
      alu_op: ALU_NONE,
      carry_op: CARRY_KEEP,
      src_sel: SRC_REG,
      reg_we: 1'b0,
      reg_idx: '0,
      pop: 1'b0,
      push: 1'b0
  };

  // Decoder of one opcode byte. Operand bytes are never passed here.
  function automatic decoded_instr_t decode_opcode(input data_t opcode);
    decoded_instr_t instr;
    reg_idx_t       idx;
    logic           reads_rn;
    idx           = opcode[REG_IDX_W-1:0];
    instr         = DECODED_ILLEGAL;
    instr.reg_idx = idx;
    reads_rn      = 1'b0;
    case (opcode)
      OP_MOV_A_IMM: begin
        instr.legal    = 1'b1;
        instr.two_byte = 1'b1;
        instr.alu_op   = ALU_MOV;
        instr.src_sel  = SRC_IMM;
      end
      OP_ADDC_A_IMM: begin
        instr.legal    = 1'b1;
        instr.two_byte = 1'b1;
        instr.alu_op   = ALU_ADDC;
        instr.carry_op = CARRY_ALU;
        instr.src_sel  = SRC_IMM;
      end
      OP_SWAP_A: begin
        instr.legal  = 1'b1;
        instr.alu_op = ALU_SWAP;
      end
      OP_CLR_C: begin
        instr.legal    = 1'b1;
        instr.carry_op = CARRY_CLEAR;
      end
      OP_SETB_C: begin
        instr.legal    = 1'b1;
        instr.carry_op = CARRY_SET;
      end
      OP_SJMP: begin
        instr.legal    = 1'b1;
        instr.two_byte = 1'b1;
        instr.branch   = BRANCH_SJMP;
      end
      OP_JZ: begin
        instr.legal    = 1'b1;
        instr.two_byte = 1'b1;
        instr.branch   = BRANCH_JZ;
      end
      default: begin
        case (opcode[DATA_W-1:REG_IDX_W])
          OPH_MOV_RN_A: begin
            instr.legal  = 1'b1;
            instr.reg_we = (idx != CHANNEL_REG);
            instr.push   = (idx == CHANNEL_REG);
          end
          OPH_MOV_A_RN: begin
            instr.legal  = 1'b1;
            instr.alu_op = ALU_MOV;
            reads_rn     = 1'b1;
          end
          OPH_ADDC_A_RN: begin
            instr.legal    = 1'b1;
            instr.alu_op   = ALU_ADDC;
            instr.carry_op = CARRY_ALU;
            reads_rn       = 1'b1;
          end
          OPH_ORL_A_RN: begin
            instr.legal  = 1'b1;
            instr.alu_op = ALU_ORL;
            reads_rn     = 1'b1;
          end
          OPH_ANL_A_RN: begin
            instr.legal  = 1'b1;
            instr.alu_op = ALU_ANL;
            reads_rn     = 1'b1;
          end
          OPH_XRL_A_RN: begin
            instr.legal  = 1'b1;
            instr.alu_op = ALU_XRL;
            reads_rn     = 1'b1;
          end
          default: begin
            instr.legal = 1'b0;
          end
        endcase
      end
    endcase
    instr.pop = reads_rn && (idx == CHANNEL_REG);
    return instr;
  endfunction

  // Width of a counter that holds 0..max_value.
  function automatic int unsigned count_width(input int unsigned max_value);
    return (max_value < 2) ? 1 : $clog2(max_value + 1);
  endfunction

  // Width of an index into depth entries (at least one bit).
  function automatic int unsigned index_width(input int unsigned depth);
    return (depth < 2) ? 1 : $clog2(depth);
  endfunction

endpackage
