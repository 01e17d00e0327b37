+incdir+rtl
rtl/glint_link_pkg.sv
rtl/glint_apb_slave.sv
rtl/glint_link_credit.sv
rtl/glint_link_sequence.sv
rtl/glint_link_flit_timer.sv
rtl/glint_link_counters.sv
rtl/glint_link_regs.sv
rtl/glint_link_monitor.sv
