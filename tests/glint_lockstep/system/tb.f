-f rtl/glint_solver.f
-f rtl/glint_lockstep.f
tests/common/glint_bench_pkg.sv
tests/common/glint_tb_pkg.sv
tests/common/glint_code_store.sv
tests/common/glint_sender_bfm.sv
tests/common/glint_receiver_bfm.sv
tests/glint_lockstep/glint_lockstep_model_pkg.sv
tests/glint_lockstep/glint_lockstep_monitor.sv
tests/glint_lockstep/glint_lockstep_harness.sv
tests/glint_lockstep/system/tb_glint_lockstep_system.sv
