// glint_solver: programmable interlock logic solver, top level. Instances and
// wiring of the fetch/control unit, datapath, credit ports and supervisor.
`include "glint_assert.svh"

module glint_solver
  import glint_pkg::*;
#(
    parameter int unsigned IN_CREDITS  = 4,
    parameter int unsigned OUT_CREDITS = 4,
    parameter int unsigned WDOG_CYCLES = 4096
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    output logic [ADDR_W-1:0] address_o,
    output logic              psen_n_o,
    input  logic [DATA_W-1:0] code_i,
    input  logic              in_valid_i,
    input  logic [DATA_W-1:0] in_data_i,
    output logic              in_credit_o,
    output logic              out_valid_o,
    output logic [DATA_W-1:0] out_data_o,
    input  logic              out_credit_i,
    output logic              fail_safe_o
);

  `GLINT_STATIC_RANGE(g_in_credits_range, IN_CREDITS, IN_CREDITS_MIN, IN_CREDITS_MAX)
  `GLINT_STATIC_RANGE(g_out_credits_range, OUT_CREDITS, OUT_CREDITS_MIN, OUT_CREDITS_MAX)
  `GLINT_STATIC_RANGE(g_wdog_cycles_range, WDOG_CYCLES, WDOG_CYCLES_MIN, WDOG_CYCLES_MAX)

  // Observation nets named by the specification; the testbench binds to them.
  logic           retire;
  pc_t            retire_pc;
  logic           stall;
  data_t          acc;
  logic           carry;
  logic           zero;
  trip_cause_e    trip_cause;

  decoded_instr_t instr;
  data_t          imm;
  pc_t            pc_base;
  data_t          rel;
  pc_t            branch_target;
  logic           pop;
  logic           push;
  logic           in_not_empty;
  data_t          in_head_data;
  logic           out_credit_avail;
  logic           flit_sent;
  logic           illegal_opcode;
  logic           in_overflow;
  logic           out_overflow;
  logic           halt;

  glint_fetch_ctrl u_fetch_ctrl (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .address_o         (address_o),
      .psen_n_o          (psen_n_o),
      .code_i            (code_i),
      .zero_i            (zero),
      .branch_target_i   (branch_target),
      .pc_base_o         (pc_base),
      .rel_o             (rel),
      .in_not_empty_i    (in_not_empty),
      .out_credit_avail_i(out_credit_avail),
      .halt_i            (halt),
      .instr_o           (instr),
      .imm_o             (imm),
      .retire_o          (retire),
      .retire_pc_o       (retire_pc),
      .stall_o           (stall),
      .pop_o             (pop),
      .push_o            (push),
      .illegal_opcode_o  (illegal_opcode)
  );

  glint_datapath u_datapath (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .retire_i       (retire),
      .instr_i        (instr),
      .imm_i          (imm),
      .pop_data_i     (in_head_data),
      .pc_base_i      (pc_base),
      .rel_i          (rel),
      .branch_target_o(branch_target),
      .acc_o          (acc),
      .carry_o        (carry),
      .zero_o         (zero)
  );

  glint_in_port #(
      .IN_CREDITS(IN_CREDITS)
  ) u_in_port (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (in_valid_i),
      .in_data_i  (in_data_i),
      .in_credit_o(in_credit_o),
      .pop_i      (pop),
      .not_empty_o(in_not_empty),
      .head_data_o(in_head_data),
      .overflow_o (in_overflow)
  );

  glint_out_port #(
      .OUT_CREDITS(OUT_CREDITS)
  ) u_out_port (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .push_i        (push),
      .push_data_i   (acc),
      .halt_i        (halt),
      .out_valid_o   (out_valid_o),
      .out_data_o    (out_data_o),
      .out_credit_i  (out_credit_i),
      .credit_avail_o(out_credit_avail),
      .flit_sent_o   (flit_sent),
      .overflow_o    (out_overflow)
  );

  glint_supervisor #(
      .WDOG_CYCLES(WDOG_CYCLES)
  ) u_supervisor (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .illegal_opcode_i(illegal_opcode),
      .in_overflow_i   (in_overflow),
      .out_overflow_i  (out_overflow),
      .flit_sent_i     (flit_sent),
      .halt_o          (halt),
      .fail_safe_o     (fail_safe_o),
      .trip_cause_o    (trip_cause)
  );

  // Top-level invariants of the requirements.
  `GLINT_ASSERT(a_no_flit_in_fail_safe, !(fail_safe_o && out_valid_o))
  `GLINT_ASSERT(a_fail_safe_sticky, fail_safe_o |=> fail_safe_o)
  `GLINT_ASSERT(a_address_high_zero, address_o[ADDR_W-1:PC_W] == '0)
  `GLINT_ASSERT(a_no_fetch_in_fail_safe, fail_safe_o |-> psen_n_o)
  `GLINT_ASSERT(a_no_credit_in_fail_safe, !(fail_safe_o && in_credit_o))
  `GLINT_ASSERT(a_zero_is_acc_zero, zero == (acc == '0))

endmodule
