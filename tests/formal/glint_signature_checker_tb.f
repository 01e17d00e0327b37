-f tests/glint_signature_checker/unit/tb.f
tests/formal/glint_signature_checker_checker.sv
tests/formal/glint_signature_checker_bind.sv
