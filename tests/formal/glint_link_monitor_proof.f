-f rtl/glint_link_monitor.f
tests/formal/glint_link_monitor_checker.sv
tests/formal/glint_link_monitor_bind.sv
