-f rtl/glint_solver.f
-f rtl/glint_lockstep.f
tests/common/glint_tb_pkg.sv
tests/glint_lockstep/glint_lockstep_model_pkg.sv
tests/gate/glint_gate_pkg.sv
tests/gate/glint_gate_vectors.sv
tests/gate/glint_lockstep_gate_pkg.sv
tests/gate/glint_lockstep_gate_vectors.sv
tests/gate/tb_glint_lockstep_gate.sv
