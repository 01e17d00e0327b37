-f rtl/glint_solver.f
tests/gate/tb_glint_solver_gate.sv
