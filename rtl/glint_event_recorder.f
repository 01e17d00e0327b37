+incdir+rtl
rtl/glint_event_pkg.sv
rtl/glint_apb_slave.sv
rtl/glint_ram_macro_ports.sv
rtl/glint_ram.sv
rtl/glint_event_slots.sv
rtl/glint_event_time.sv
rtl/glint_event_builder.sv
rtl/glint_event_buffer.sv
rtl/glint_event_regs.sv
rtl/glint_event_recorder.sv
