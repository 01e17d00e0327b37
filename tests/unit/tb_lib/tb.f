-f rtl/glint_solver.f
tests/common/glint_tb_pkg.sv
tests/common/glint_code_store.sv
tests/common/glint_sender_bfm.sv
tests/common/glint_receiver_bfm.sv
tests/unit/tb_lib/tb_glint_tb_lib.sv
