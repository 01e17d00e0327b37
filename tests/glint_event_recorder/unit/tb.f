-f rtl/glint_event_recorder.f
rtl/glint_pkg.sv
tests/common/glint_bench_pkg.sv
tests/common/glint_tb_pkg.sv
tests/common/glint_sender_bfm.sv
tests/common/glint_apb_master_bfm.sv
tests/glint_event_recorder/common/glint_event_model_pkg.sv
tests/glint_event_recorder/common/glint_event_checker.sv
tests/glint_event_recorder/unit/tb_glint_event_recorder.sv
