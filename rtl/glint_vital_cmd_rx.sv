// glint_vital_cmd_rx: command receiver of glint_vital_driver. The credit count
// of the sender, the cmd_credit_o pulse, the command register and the
// detection of a flit sent without a credit.
`include "glint_assert.svh"

module glint_vital_cmd_rx
  import glint_vital_pkg::*;
#(
    parameter int unsigned NUM_OUTPUTS    = 8,
    parameter int unsigned SENDER_CREDITS = 4,
    // Derived; not to be overridden.
    localparam int unsigned CREDIT_W = vital_count_width(SENDER_CREDITS)
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        cmd_valid_i,
    input  cmd_byte_t                   cmd_data_i,
    output logic                        cmd_credit_o,
    input  logic                        expired_i,
    output logic      [NUM_OUTPUTS-1:0] cmd_o,
    output logic                        flit_taken_o,
    output logic                        protocol_violation_o,
    output logic      [   CREDIT_W-1:0] sender_credits_o
);

  `GLINT_STATIC_RANGE(g_num_outputs_range, NUM_OUTPUTS, NUM_OUTPUTS_MIN, NUM_OUTPUTS_MAX)
  `GLINT_STATIC_RANGE(g_sender_credits_range, SENDER_CREDITS, SENDER_CREDITS_MIN,
                      SENDER_CREDITS_MAX)

  typedef logic [CREDIT_W-1:0] credit_count_t;
  typedef logic [NUM_OUTPUTS-1:0] cmd_t;

  localparam credit_count_t CREDITS_NONE = '0;
  localparam credit_count_t CREDIT_ONE = credit_count_t'(1);
  localparam credit_count_t CREDITS_FULL = credit_count_t'(SENDER_CREDITS);
  // An empty command de-energizes every output: the safe reset and expiry
  // value.
  localparam cmd_t CMD_ALL_OFF = '0;

  credit_count_t sender_credits_d;
  credit_count_t sender_credits_q;
  logic          credit_return_q;
  cmd_t          cmd_d;
  cmd_t          cmd_q;
  logic          sender_has_credit;
  logic          flit_taken;

  // Both terms look at cmd_valid_i and the credit flop only, so the stop path
  // into the drive flops is one compare and two gates deep.
  assign sender_has_credit    = (sender_credits_q != CREDITS_NONE);
  assign flit_taken           = cmd_valid_i && sender_has_credit;
  assign protocol_violation_o = cmd_valid_i && !sender_has_credit;

  // The sender spends a credit on each flit taken and regains one on each
  // cmd_credit_o pulse. A violating flit is not taken and costs nothing.
  always_comb begin
    sender_credits_d = sender_credits_q;
    unique case ({
      flit_taken, credit_return_q
    })
      2'b10:   sender_credits_d = sender_credits_q - CREDIT_ONE;
      2'b01:   sender_credits_d = sender_credits_q + CREDIT_ONE;
      default: sender_credits_d = sender_credits_q;
    endcase
  end

  // A taken flit is the fresh command even in an expiry cycle; only a quiet
  // expiry clears the register. Bits at and above NUM_OUTPUTS are dropped
  // here, so one byte format serves every board size.
  always_comb begin
    cmd_d = cmd_q;
    if (flit_taken) begin
      cmd_d = cmd_data_i[NUM_OUTPUTS-1:0];
    end else if (expired_i) begin
      cmd_d = CMD_ALL_OFF;
    end
  end

  if (NUM_OUTPUTS < CMD_W) begin : g_upper_bits
    // Command bits for outputs this build does not have are ignored by
    // design: they can only ask to energize a circuit that is not there.
    logic unused_upper_cmd_bits;
    assign unused_upper_cmd_bits = ^cmd_data_i[CMD_W-1:NUM_OUTPUTS];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sender_credits_q <= CREDITS_FULL;
      credit_return_q  <= 1'b0;
      cmd_q            <= CMD_ALL_OFF;
    end else begin
      sender_credits_q <= sender_credits_d;
      // Every taken flit frees its slot at once, so its credit goes back on
      // the next clock and the sender can stream a flit per clock.
      credit_return_q  <= flit_taken;
      cmd_q            <= cmd_d;
    end
  end

  assign cmd_credit_o     = credit_return_q;
  assign cmd_o            = cmd_q;
  assign flit_taken_o     = flit_taken;
  assign sender_credits_o = sender_credits_q;

`ifndef SYNTHESIS
  // Widened by one bit so that the sum cannot wrap.
  logic [CREDIT_W:0] credit_total;
  assign credit_total = {1'b0, sender_credits_q} + {{CREDIT_W{1'b0}}, credit_return_q};
`endif

  `GLINT_ASSERT(a_credit_after_flit, 1'b1 |=> (cmd_credit_o == $past(flit_taken_o)))
  `GLINT_ASSERT(a_credit_conservation, credit_total == (CREDIT_W + 1)'(SENDER_CREDITS))
  `GLINT_ASSERT(a_no_take_without_credit, flit_taken_o |-> sender_has_credit)
  `GLINT_ASSERT(a_taken_or_violation, cmd_valid_i == (flit_taken_o || protocol_violation_o))
  `GLINT_ASSERT(a_taken_excludes_violation, !(flit_taken_o && protocol_violation_o))
  `GLINT_ASSERT(a_cmd_changes_by_cause, !(flit_taken_o || expired_i) |=> $stable(cmd_o))
  `GLINT_ASSERT(a_cmd_loaded, flit_taken_o |=> (cmd_o == $past(cmd_data_i[NUM_OUTPUTS-1:0])))
  `GLINT_ASSERT(a_known_channel, !$isunknown(cmd_valid_i))
  `GLINT_ASSERT_RESET(a_reset_values,
                      !cmd_credit_o && cmd_o == CMD_ALL_OFF && sender_credits_q == CREDITS_FULL)

endmodule
