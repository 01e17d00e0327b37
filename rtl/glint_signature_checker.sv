// glint_signature_checker: boot-time program-store signature checker, top
// level. Instances and wiring of the CRC-32 engine, known-answer source, boot
// sequencer, code-bus mux and status; the engine's byte mux, the code-byte
// feed-through and the parameter check.
`include "glint_assert.svh"

module glint_signature_checker
  import glint_signature_pkg::*;
#(
    parameter int unsigned STORE_BYTES = 256
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  crc_t             expected_signature_i,
    input  code_address_t    solver_address_i,
    input  logic             solver_psen_n_i,
    output code_byte_t       solver_code_o,
    output logic             solver_rst_no,
    output code_address_t    store_address_o,
    output logic             store_psen_n_o,
    input  code_byte_t       store_code_i,
    output logic             done_o,
    output logic             pass_o,
    output logic             fail_safe_o,
    output signature_cause_e cause_o,
    output crc_t             signature_o
);

  `GLINT_STATIC_RANGE(g_store_bytes_range, STORE_BYTES, STORE_BYTES_MIN, STORE_BYTES_MAX)

  // Observation nets named by the specification; the benches read them by
  // hierarchical reference or bind.
  seq_state_e                      state;
  logic          [KAT_INDEX_W-1:0] kat_index;
  code_byte_t                      kat_byte;
  logic                            kat_select;
  code_byte_t                      engine_byte;
  logic                            engine_step;
  logic                            engine_init;
  crc_t                            crc_value;
  verdict_e                        verdict;
  code_request_t                   check_bus;
  logic                            bus_select;

  logic                            kat_last;
  logic                            kat_advance;
  logic                            hand_over;
  code_request_t                   solver_bus;
  code_request_t                   store_bus;

  glint_signature_kat_source u_kat_source (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .advance_i  (kat_advance),
      .kat_byte_o (kat_byte),
      .kat_last_o (kat_last),
      .kat_index_o(kat_index)
  );

  // The store's byte goes straight into the engine, with no capture flop:
  // it is taken at the edge that ends its read cycle.
  assign engine_byte = kat_select ? kat_byte : store_code_i;

  glint_signature_crc32 u_crc32 (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .init_i(engine_init),
      .step_i(engine_step),
      .byte_i(engine_byte),
      .crc_o (crc_value)
  );

  glint_signature_sequencer #(
      .STORE_BYTES(STORE_BYTES)
  ) u_sequencer (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .kat_last_i          (kat_last),
      .crc_i               (crc_value),
      .expected_signature_i(expected_signature_i),
      .state_o             (state),
      .kat_advance_o       (kat_advance),
      .kat_select_o        (kat_select),
      .engine_step_o       (engine_step),
      .engine_init_o       (engine_init),
      .check_bus_o         (check_bus),
      .release_o           (solver_rst_no),
      .verdict_o           (verdict)
  );

  assign hand_over  = (verdict == VERDICT_PASS);
  assign solver_bus = '{address: solver_address_i, psen_n: solver_psen_n_i};

  glint_signature_bus_mux u_bus_mux (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .hand_over_i (hand_over),
      .check_bus_i (check_bus),
      .solver_bus_i(solver_bus),
      .store_bus_o (store_bus),
      .select_o    (bus_select)
  );

  assign store_address_o = store_bus.address;
  assign store_psen_n_o  = store_bus.psen_n;

  // A plain wire: the solver is held in reset until the pass, so the byte
  // it sees before then has no effect, and after it the code bus is the
  // solver's own with no gate added on the way back.
  assign solver_code_o   = store_code_i;

  glint_signature_status u_status (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .verdict_i  (verdict),
      .crc_i      (crc_value),
      .done_o     (done_o),
      .pass_o     (pass_o),
      .fail_safe_o(fail_safe_o),
      .cause_o    (cause_o),
      .signature_o(signature_o)
  );

`ifndef SYNTHESIS
  // The release cycle of the specification, 11 + STORE_BYTES, checked
  // against a count of the cycles since reset release.
  localparam int unsigned RELEASE_CYCLE = KAT_LENGTH + 2 + STORE_BYTES;

  int unsigned boot_cycle;
  logic        reading;
  logic        at_reset_values;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      boot_cycle <= 0;
    end else if (boot_cycle <= RELEASE_CYCLE) begin
      boot_cycle <= boot_cycle + 1;
    end
  end

  assign reading = (state == SEQ_READ);
  assign at_reset_values = !solver_rst_no && store_psen_n_o && !done_o && !pass_o && !fail_safe_o &&
                           cause_o == SIG_CAUSE_NONE;
`endif

  // Top-level invariants of the specification.
  `GLINT_ASSERT(a_release_with_select, solver_rst_no == bus_select)
  `GLINT_ASSERT(a_release_only_after_pass, solver_rst_no |-> (pass_o && !fail_safe_o))
  `GLINT_ASSERT(a_no_release_after_fail, fail_safe_o |-> !solver_rst_no)
  `GLINT_ASSERT(a_store_read_only_in_read, (!bus_select && !store_psen_n_o) |-> reading)
  `GLINT_ASSERT(a_release_cycle, $rose(solver_rst_no) |-> (boot_cycle == RELEASE_CYCLE))
  `GLINT_ASSERT(a_store_byte_known, reading |-> !$isunknown(store_code_i))
  `GLINT_ASSERT_RESET(a_reset_values, at_reset_values)

endmodule
