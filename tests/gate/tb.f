-f rtl/glint_solver.f
tests/common/glint_tb_pkg.sv
tests/gate/glint_gate_pkg.sv
tests/gate/glint_gate_vectors.sv
tests/gate/tb_glint_solver_gate.sv
