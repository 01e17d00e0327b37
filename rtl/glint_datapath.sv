// glint_datapath: register file R0-R6, accumulator, carry and zero flags, ALU
// and the branch-target adder of the glint-solver execute stage.
`include "glint_assert.svh"

module glint_datapath
  import glint_pkg::*;
(
    input  logic           clk_i,
    input  logic           rst_ni,
    input  logic           retire_i,
    input  decoded_instr_t instr_i,
    input  data_t          imm_i,
    input  data_t          pop_data_i,
    input  pc_t            pc_base_i,
    input  data_t          rel_i,
    output pc_t            branch_target_o,
    output data_t          acc_o,
    output logic           carry_o,
    output logic           zero_o
);

  // R0..R6 are storage; the index of R7 is the channel port.
  localparam int unsigned NUM_GP_REGS = int'(CHANNEL_REG);
  localparam logic CARRY_RESET = 1'b0;
  localparam logic ZERO_RESET = (ACC_RESET == '0);
  localparam data_t REG_RESET = '0;

  typedef data_t [NUM_GP_REGS-1:0] reg_file_t;
  typedef logic [NUM_GP_REGS-1:0] reg_mask_t;
  typedef logic [DATA_W:0] carry_sum_t;  // carry out above the byte

  reg_file_t  regs_d;
  reg_file_t  regs_q;
  data_t      acc_d;
  data_t      acc_q;
  logic       carry_d;
  logic       carry_q;
  logic       zero_d;
  logic       zero_q;

  data_t      source;
  carry_sum_t addc_sum;
  data_t      alu_result;
  logic       acc_we;
  logic       carry_we;
  reg_mask_t  reg_write_en;
  pc_t        pc_biased;

  // Source operand: immediate, R0..R6, or the input buffer head for R7.
  always_comb begin
    source = pop_data_i;
    if (instr_i.src_sel == SRC_IMM) begin
      source = imm_i;
    end else begin
      for (int unsigned idx = 0; idx < NUM_GP_REGS; idx++) begin
        if (instr_i.reg_idx == reg_idx_t'(idx)) begin
          source = regs_q[idx];
        end
      end
    end
  end

  assign addc_sum = {1'b0, acc_q} + {1'b0, source} + {{DATA_W{1'b0}}, carry_q};

  always_comb begin
    unique case (instr_i.alu_op)
      ALU_MOV:  alu_result = source;
      ALU_ADDC: alu_result = addc_sum[DATA_W-1:0];
      ALU_ORL:  alu_result = acc_q | source;
      ALU_ANL:  alu_result = acc_q & source;
      ALU_XRL:  alu_result = acc_q ^ source;
      ALU_SWAP: alu_result = {acc_q[DATA_W/2-1:0], acc_q[DATA_W-1:DATA_W/2]};
      default:  alu_result = acc_q;
    endcase
  end

  assign acc_we   = retire_i && (instr_i.alu_op != ALU_NONE);
  assign carry_we = retire_i && (instr_i.carry_op != CARRY_KEEP);

  // Z is a flop loaded with ACC from the zero-detect of the new value, so
  // that the branch decision in fetch_ctrl reads a flop.
  always_comb begin
    acc_d  = acc_q;
    zero_d = zero_q;
    if (acc_we) begin
      acc_d  = alu_result;
      zero_d = (alu_result == '0);
    end
  end

  always_comb begin
    carry_d = carry_q;
    if (carry_we) begin
      unique case (instr_i.carry_op)
        CARRY_ALU:   carry_d = addc_sum[DATA_W];
        CARRY_CLEAR: carry_d = 1'b0;
        CARRY_SET:   carry_d = 1'b1;
        default:     carry_d = carry_q;
      endcase
    end
  end

  // MOV Rn,A writes the old ACC; the decoder never sets reg_we for R7.
  always_comb begin
    regs_d = regs_q;
    for (int unsigned idx = 0; idx < NUM_GP_REGS; idx++) begin
      reg_write_en[idx] = retire_i && instr_i.reg_we && (instr_i.reg_idx == reg_idx_t'(idx));
      if (reg_write_en[idx]) begin
        regs_d[idx] = acc_q;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      regs_q  <= {NUM_GP_REGS{REG_RESET}};
      acc_q   <= ACC_RESET;
      carry_q <= CARRY_RESET;
      zero_q  <= ZERO_RESET;
    end else begin
      regs_q  <= regs_d;
      acc_q   <= acc_d;
      carry_q <= carry_d;
      zero_q  <= zero_d;
    end
  end

  // rel_i comes from code_i late in the cycle: the bias is added to the
  // opcode address first so that rel_i only passes through the final add.
  assign pc_biased       = pc_base_i + BRANCH_BIAS;
  assign branch_target_o = pc_biased + pc_t'(rel_i);

  assign acc_o           = acc_q;
  assign carry_o         = carry_q;
  assign zero_o          = zero_q;

  `GLINT_ASSERT_RESET(a_reset_acc, acc_q == ACC_RESET)
  `GLINT_ASSERT_RESET(a_reset_flags, carry_q == CARRY_RESET && zero_q == ZERO_RESET)
  `GLINT_ASSERT_RESET(a_reset_regs, regs_q == {NUM_GP_REGS{REG_RESET}})
  `GLINT_ASSERT(a_zero_is_acc_zero, zero_q == (acc_q == '0))
  `GLINT_ASSERT(a_acc_held, !retire_i |=> $stable(acc_q))
  `GLINT_ASSERT(a_flags_held, !retire_i |=> $stable({carry_q, zero_q}))
  `GLINT_ASSERT(a_regs_held, !retire_i |=> $stable(regs_q))
  `GLINT_ASSERT(a_no_reg_write_to_channel, !(instr_i.reg_we && instr_i.reg_idx == CHANNEL_REG))
  `GLINT_ASSERT(a_carry_alu_only_addc,
                !(retire_i && instr_i.carry_op == CARRY_ALU && instr_i.alu_op != ALU_ADDC))
  `GLINT_ASSERT(a_known_controls, !retire_i || !$isunknown(instr_i))

  for (genvar reg_num = 0; reg_num < NUM_GP_REGS; reg_num++) begin : g_reg_checks
    // Rn changes only by MOV Rn,A, and then takes the old ACC.
    `GLINT_ASSERT(a_reg_hold, !reg_write_en[reg_num] |=> regs_q[reg_num] == $past(regs_q[reg_num]))
    `GLINT_ASSERT(a_reg_write, reg_write_en[reg_num] |=> regs_q[reg_num] == $past(acc_q))
  end

endmodule
