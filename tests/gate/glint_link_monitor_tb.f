-f rtl/glint_link_monitor.f
tests/common/glint_tb_pkg.sv
tests/glint_link_monitor/common/glint_link_model_pkg.sv
tests/gate/glint_link_gate_pkg.sv
tests/gate/glint_link_gate_vectors.sv
tests/gate/tb_glint_link_monitor_gate.sv
