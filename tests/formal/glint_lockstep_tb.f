-f tests/glint_lockstep/unit/tb.f
tests/formal/glint_lockstep_checker.sv
tests/formal/glint_lockstep_bind.sv
