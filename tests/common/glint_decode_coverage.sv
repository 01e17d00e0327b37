// Functional coverage of the instruction decoder: one bin per row class of
// the specification's opcode map, sampled on every opcode-phase byte that X
// decodes while the core runs. Bound into glint_fetch_ctrl by the benches.
// The simulator puts no line or branch point into a package function, so these
// bins stand for the arms of glint_pkg::decode_opcode.
module glint_decode_coverage (
    input logic       clk_i,
    input logic       rst_ni,
    input logic       decode_valid_i,
    input logic [7:0] opcode_i
);

  // Encodings typed in from the specification's opcode map, not taken from
  // the package, so that a wrong package constant leaves a bin empty.
  covergroup cg_decode @(posedge clk_i iff (rst_ni && decode_valid_i));
    cp_opcode: coverpoint opcode_i {
      bins mov_a_imm = {8'h74};
      bins addc_a_imm = {8'h34};
      bins swap_a = {8'hC4};
      bins clr_c = {8'hC3};
      bins setb_c = {8'hD3};
      bins sjmp = {8'h80};
      bins jz = {8'h60};
      bins mov_rn_a = {[8'hF8 : 8'hFE]};
      bins mov_r7_a = {8'hFF};
      bins mov_a_rn = {[8'hE8 : 8'hEE]};
      bins mov_a_r7 = {8'hEF};
      bins addc_a_rn = {[8'h38 : 8'h3E]};
      bins addc_a_r7 = {8'h3F};
      bins orl_a_rn = {[8'h48 : 8'h4E]};
      bins orl_a_r7 = {8'h4F};
      bins anl_a_rn = {[8'h58 : 8'h5E]};
      bins anl_a_r7 = {8'h5F};
      bins xrl_a_rn = {[8'h68 : 8'h6E]};
      bins xrl_a_r7 = {8'h6F};
      bins illegal = default;
    }
  endgroup

  cg_decode decode_coverage = new();

endmodule

// The decoder's input is the opcode that X decodes in its opcode phase.
bind glint_fetch_ctrl glint_decode_coverage u_decode_coverage (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .decode_valid_i(fetch_valid_q && opcode_phase && running),
    .opcode_i      (x_opcode)
);
