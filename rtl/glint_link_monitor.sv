// glint_link_monitor: credit-channel link monitor, top level. A passive tap
// on one credit channel: instances and wiring of the credit model, sequence
// checker, flit timer, counters and capture, register file and APB port;
// parameter checks.
`include "glint_assert.svh"

module glint_link_monitor
  import glint_link_pkg::*;
#(
    parameter int unsigned CREDITS               = 4,
    parameter int unsigned FRAME_FLITS           = 8,
    parameter int unsigned SEQ_BITS              = 4,
    parameter int unsigned FLIT_TIMEOUT_CYCLES   = 4096,
    parameter int unsigned CREDIT_TIMEOUT_CYCLES = 4096
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   ch_valid_i,
    input  data_t                  ch_data_i,
    input  logic                   ch_credit_i,
    input  logic                   psel_i,
    input  logic                   penable_i,
    input  logic                   pwrite_i,
    input  logic  [APB_ADDR_W-1:0] paddr_i,
    input  word_t                  pwdata_i,
    output word_t                  prdata_o,
    output logic                   pready_o,
    output logic                   pslverr_o,
    output logic                   alarm_o
);

  `GLINT_STATIC_RANGE(g_credits_range, CREDITS, CREDITS_MIN, CREDITS_MAX)
  `GLINT_STATIC_RANGE(g_frame_flits_range, FRAME_FLITS, FRAME_FLITS_MIN, FRAME_FLITS_MAX)
  `GLINT_STATIC_RANGE(g_seq_bits_range, SEQ_BITS, SEQ_BITS_MIN, SEQ_BITS_MAX)
  `GLINT_STATIC_RANGE(g_flit_timeout_cycles_range, FLIT_TIMEOUT_CYCLES, TIMEOUT_CYCLES_MIN,
                      TIMEOUT_CYCLES_MAX)
  `GLINT_STATIC_RANGE(g_credit_timeout_cycles_range, CREDIT_TIMEOUT_CYCLES, TIMEOUT_CYCLES_MIN,
                      TIMEOUT_CYCLES_MAX)

  localparam int unsigned CREDIT_W = link_count_width(CREDITS);

  // The five cause strobes of the current cycle, bits as the check codes
  // (observation point).
  check_set_t                 error_strobes;
  logic        [CREDIT_W-1:0] credits;
  logic        [CREDIT_W-1:0] outstanding;
  logic                       holds_credit;
  logic                       no_credit;
  logic                       overflow;
  logic                       credit_timeout;
  logic                       header;
  logic                       sequence_error;
  logic                       flit_timeout;
  cycle_t                     cycle;
  counters_t                  counters;
  capture_t                   capture;
  logic                       clear_counters;
  logic                       clear_capture;
  logic                       reg_req;
  logic                       reg_write;
  word_index_t                reg_addr;
  word_t                      reg_wdata;
  word_t                      reg_rdata;
  logic                       reg_error;

  glint_link_credit #(
      .CREDITS              (CREDITS),
      .CREDIT_TIMEOUT_CYCLES(CREDIT_TIMEOUT_CYCLES)
  ) u_credit (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .ch_valid_i      (ch_valid_i),
      .ch_credit_i     (ch_credit_i),
      .cycle_i         (cycle),
      .credits_o       (credits),
      .outstanding_o   (outstanding),
      .holds_credit_o  (holds_credit),
      .no_credit_o     (no_credit),
      .overflow_o      (overflow),
      .credit_timeout_o(credit_timeout)
  );

  glint_link_sequence #(
      .FRAME_FLITS(FRAME_FLITS),
      .SEQ_BITS   (SEQ_BITS)
  ) u_sequence (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .ch_valid_i      (ch_valid_i),
      .ch_data_i       (ch_data_i),
      .header_o        (header),
      .sequence_error_o(sequence_error)
  );

  glint_link_flit_timer #(
      .FLIT_TIMEOUT_CYCLES(FLIT_TIMEOUT_CYCLES)
  ) u_flit_timer (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .ch_valid_i    (ch_valid_i),
      .holds_credit_i(holds_credit),
      .flit_timeout_o(flit_timeout)
  );

  always_comb begin
    error_strobes                        = NO_CHECKS;
    error_strobes[CHECK_NO_CREDIT]       = no_credit;
    error_strobes[CHECK_CREDIT_OVERFLOW] = overflow;
    error_strobes[CHECK_SEQUENCE]        = sequence_error;
    error_strobes[CHECK_FLIT_TIMEOUT]    = flit_timeout;
    error_strobes[CHECK_CREDIT_TIMEOUT]  = credit_timeout;
  end

  glint_link_counters u_counters (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .ch_valid_i      (ch_valid_i),
      .ch_data_i       (ch_data_i),
      .ch_credit_i     (ch_credit_i),
      .header_i        (header),
      .errors_i        (error_strobes),
      .clear_counters_i(clear_counters),
      .clear_capture_i (clear_capture),
      .cycle_o         (cycle),
      .counters_o      (counters),
      .capture_o       (capture)
  );

  glint_link_regs #(
      .CREDITS    (CREDITS),
      .FRAME_FLITS(FRAME_FLITS),
      .SEQ_BITS   (SEQ_BITS)
  ) u_regs (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .req_i           (reg_req),
      .write_i         (reg_write),
      .addr_i          (reg_addr),
      .wdata_i         (reg_wdata),
      .rdata_o         (reg_rdata),
      .error_o         (reg_error),
      .errors_i        (error_strobes),
      .credits_i       (credits),
      .outstanding_i   (outstanding),
      .cycle_i         (cycle),
      .counters_i      (counters),
      .capture_i       (capture),
      .clear_counters_o(clear_counters),
      .clear_capture_o (clear_capture),
      .alarm_o         (alarm_o)
  );

  glint_apb_slave #(
      .ADDR_WIDTH(APB_ADDR_W)
  ) u_apb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .psel_i   (psel_i),
      .penable_i(penable_i),
      .pwrite_i (pwrite_i),
      .paddr_i  (paddr_i),
      .pwdata_i (pwdata_i),
      .prdata_o (prdata_o),
      .pready_o (pready_o),
      .pslverr_o(pslverr_o),
      .req_o    (reg_req),
      .write_o  (reg_write),
      .addr_o   (reg_addr),
      .wdata_o  (reg_wdata),
      .rdata_i  (reg_rdata),
      .error_i  (reg_error)
  );

  // Checks that exclude each other by the credit model: no credit needs H =
  // 0, an overflow and a flit timeout H > 0 or H = CREDITS, a sequence error
  // a flit and a flit timeout none, a credit timeout an outstanding flit.
  `GLINT_ASSERT(a_no_credit_excludes_overflow, !(no_credit && overflow))
  `GLINT_ASSERT(a_no_credit_excludes_flit_timeout, !(no_credit && flit_timeout))
  `GLINT_ASSERT(a_sequence_excludes_flit_timeout, !(sequence_error && flit_timeout))
  `GLINT_ASSERT(a_overflow_excludes_credit_timeout, !(overflow && credit_timeout))
  `GLINT_ASSERT(a_flit_timeout_holds_credit, flit_timeout |-> holds_credit)
  // Every error reaches its flag and the alarm in the next cycle.
  `GLINT_ASSERT(a_alarm_follows_cause, (error_strobes & u_regs.mask_d) != NO_CHECKS |=> alarm_o)
  `GLINT_ASSERT(a_known_outputs, !$isunknown({alarm_o, pready_o, pslverr_o}))
  `GLINT_ASSERT_RESET(a_reset_values, !alarm_o && !pready_o && !pslverr_o && prdata_o == '0)

endmodule
