// Binds the property checker into every glint_signature_checker, on its ports
// and the observation points of its specification.
bind glint_signature_checker glint_signature_checker_checker #(
    .STORE_BYTES(STORE_BYTES)
) u_formal_checker (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .expected_signature_i(expected_signature_i),
    .solver_address_i    (solver_address_i),
    .solver_psen_n_i     (solver_psen_n_i),
    .solver_code_i       (solver_code_o),
    .solver_rst_n_i      (solver_rst_no),
    .store_address_i     (store_address_o),
    .store_psen_n_i      (store_psen_n_o),
    .store_code_i        (store_code_i),
    .done_i              (done_o),
    .pass_i              (pass_o),
    .fail_safe_i         (fail_safe_o),
    .cause_i             (cause_o),
    .signature_i         (signature_o),
    .state_i             (state),
    .kat_index_i         (kat_index),
    .kat_byte_i          (kat_byte),
    .kat_select_i        (kat_select),
    .engine_byte_i       (engine_byte),
    .engine_step_i       (engine_step),
    .engine_init_i       (engine_init),
    .crc_value_i         (crc_value),
    .verdict_i           (verdict),
    .check_bus_i         (check_bus),
    .bus_select_i        (bus_select)
);
