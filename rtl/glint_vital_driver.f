+incdir+rtl
rtl/glint_vital_pkg.sv
rtl/glint_sync.sv
rtl/glint_vital_cmd_rx.sv
rtl/glint_vital_fresh_timer.sv
rtl/glint_vital_frame.sv
rtl/glint_vital_toggle.sv
rtl/glint_vital_readback_check.sv
rtl/glint_vital_fault_ctrl.sv
rtl/glint_vital_driver.sv
