-f tests/top/tb.f
tests/formal/glint_solver_checker.sv
tests/formal/glint_solver_bind.sv
