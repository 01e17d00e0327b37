-f rtl/glint_vital_driver.f
tests/formal/glint_vital_driver_checker.sv
tests/formal/glint_vital_driver_bind.sv
