-f rtl/glint_lockstep.f
tests/formal/glint_lockstep_checker.sv
tests/formal/glint_lockstep_bind.sv
