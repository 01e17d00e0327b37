-f tests/glint_link_monitor/unit/tb.f
tests/formal/glint_link_monitor_checker.sv
tests/formal/glint_link_monitor_bind.sv
