-f rtl/glint_vital_driver.f
tests/common/glint_tb_pkg.sv
tests/glint_vital_driver/common/glint_vital_model_pkg.sv
tests/gate/glint_vital_gate_pkg.sv
tests/gate/glint_vital_gate_vectors.sv
tests/gate/tb_glint_vital_driver_gate.sv
