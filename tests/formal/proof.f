-f rtl/glint_solver.f
tests/formal/glint_solver_checker.sv
tests/formal/glint_solver_bind.sv
