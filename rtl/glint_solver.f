+incdir+rtl
rtl/glint_pkg.sv
rtl/glint_fetch_ctrl.sv
rtl/glint_datapath.sv
rtl/glint_in_port.sv
rtl/glint_out_port.sv
rtl/glint_supervisor.sv
rtl/glint_solver.sv
