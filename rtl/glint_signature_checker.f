+incdir+rtl
rtl/glint_signature_pkg.sv
rtl/glint_signature_crc32.sv
rtl/glint_signature_kat_source.sv
rtl/glint_signature_sequencer.sv
rtl/glint_signature_bus_mux.sv
rtl/glint_signature_status.sv
rtl/glint_signature_checker.sv
