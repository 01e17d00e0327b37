tests/common/glint_bench_pkg.sv
tests/common/glint_tb_pkg.sv
tests/glint_vital_driver/common/glint_vital_model_pkg.sv
tests/glint_vital_driver/common/glint_vital_bench_pkg.sv
tests/glint_vital_driver/common/glint_vital_field_model.sv
tests/glint_vital_driver/common/glint_vital_monitor.sv
tests/glint_vital_driver/common/glint_vital_harness.sv
