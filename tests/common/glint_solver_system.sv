// glint_solver_system: a glint_solver as the companions' system benches run
// it, with the code-store model on its code bus and the sender BFM on its
// input channel. The output channel is the bench's: a receiver BFM, or the
// companion block that takes the solver's flits and returns its credits.
module glint_solver_system #(
    parameter int unsigned IN_CREDITS  = 4,
    parameter int unsigned OUT_CREDITS = 4,
    parameter int unsigned WDOG_CYCLES = 4096
) (
    input  logic       clk_i,
    input  logic       rst_ni,
    // the input channel as the sender BFM drives it, for a bench that taps it
    output logic       in_valid_o,
    output logic [7:0] in_data_o,
    output logic       in_credit_o,
    output logic       out_valid_o,
    output logic [7:0] out_data_o,
    input  logic       out_credit_i,
    output logic       fail_safe_o
);
  logic [14:0] address;
  logic        psen_n;
  logic [ 7:0] code;

  glint_code_store u_code_store (
      .clk_i    (clk_i),
      .address_i(address),
      .psen_n_i (psen_n),
      .code_o   (code)
  );

  glint_sender_bfm #(
      .IN_CREDITS(IN_CREDITS)
  ) u_sender (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_o (in_valid_o),
      .in_data_o  (in_data_o),
      .in_credit_i(in_credit_o)
  );

  glint_solver #(
      .IN_CREDITS (IN_CREDITS),
      .OUT_CREDITS(OUT_CREDITS),
      .WDOG_CYCLES(WDOG_CYCLES)
  ) u_solver (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .address_o   (address),
      .psen_n_o    (psen_n),
      .code_i      (code),
      .in_valid_i  (in_valid_o),
      .in_data_i   (in_data_o),
      .in_credit_o (in_credit_o),
      .out_valid_o (out_valid_o),
      .out_data_o  (out_data_o),
      .out_credit_i(out_credit_i),
      .fail_safe_o (fail_safe_o)
  );

endmodule
