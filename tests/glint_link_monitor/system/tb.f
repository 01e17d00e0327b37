-f rtl/glint_solver.f
-f rtl/glint_link_monitor.f
-f tests/glint_link_monitor/common/harness.f
tests/common/glint_code_store.sv
tests/common/glint_sender_bfm.sv
tests/common/glint_receiver_bfm.sv
tests/common/glint_solver_system.sv
tests/glint_link_monitor/system/tb_glint_link_system.sv
