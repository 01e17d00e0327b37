-f rtl/glint_vital_driver.f
rtl/glint_pkg.sv
-f tests/glint_vital_driver/common/harness.f
tests/common/glint_sender_bfm.sv
tests/glint_vital_driver/unit/tb_glint_vital_driver.sv
