-f rtl/glint_solver.f
-f rtl/glint_event_recorder.f
tests/common/glint_bench_pkg.sv
tests/common/glint_tb_pkg.sv
tests/common/glint_code_store.sv
tests/common/glint_sender_bfm.sv
tests/common/glint_receiver_bfm.sv
tests/common/glint_solver_system.sv
tests/common/glint_apb_master_bfm.sv
tests/glint_event_recorder/common/glint_event_model_pkg.sv
tests/glint_event_recorder/common/glint_event_checker.sv
tests/glint_event_recorder/system/tb_glint_event_system.sv
