-f rtl/glint_solver.f
-f rtl/glint_vital_driver.f
-f tests/glint_vital_driver/common/harness.f
tests/common/glint_code_store.sv
tests/common/glint_sender_bfm.sv
tests/common/glint_solver_system.sv
tests/glint_vital_driver/system/tb_glint_vital_system.sv
