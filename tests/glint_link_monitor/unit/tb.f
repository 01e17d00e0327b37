-f rtl/glint_link_monitor.f
rtl/glint_pkg.sv
-f tests/glint_link_monitor/common/harness.f
tests/glint_link_monitor/unit/glint_link_channel_driver.sv
tests/glint_link_monitor/unit/tb_glint_link_monitor.sv
