-f rtl/glint_solver.f
-f rtl/glint_signature_checker.f
tests/common/glint_bench_pkg.sv
tests/common/glint_tb_pkg.sv
tests/common/glint_code_store.sv
tests/common/glint_sender_bfm.sv
tests/common/glint_receiver_bfm.sv
tests/glint_signature_checker/common/glint_signature_bench_pkg.sv
tests/glint_signature_checker/system/tb_glint_signature_system.sv
