-f rtl/glint_signature_checker.f
tests/formal/glint_signature_checker_checker.sv
tests/formal/glint_signature_checker_bind.sv
