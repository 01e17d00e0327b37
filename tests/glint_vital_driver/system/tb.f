-f rtl/glint_solver.f
-f rtl/glint_vital_driver.f
tests/common/glint_bench_pkg.sv
tests/common/glint_tb_pkg.sv
tests/common/glint_code_store.sv
tests/common/glint_sender_bfm.sv
tests/glint_vital_driver/common/glint_vital_model_pkg.sv
tests/glint_vital_driver/common/glint_vital_field_model.sv
tests/glint_vital_driver/common/glint_vital_monitor.sv
tests/glint_vital_driver/system/tb_glint_vital_system.sv
