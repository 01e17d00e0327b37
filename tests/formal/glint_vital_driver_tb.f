-f tests/glint_vital_driver/unit/tb.f
tests/formal/glint_vital_driver_checker.sv
tests/formal/glint_vital_driver_bind.sv
