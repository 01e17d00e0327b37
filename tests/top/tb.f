-f rtl/glint_solver.f
tests/common/glint_tb_pkg.sv
tests/common/glint_code_store.sv
tests/common/glint_sender_bfm.sv
tests/common/glint_receiver_bfm.sv
tests/top/glint_top_env_pkg.sv
tests/top/glint_retire_monitor.sv
tests/top/glint_out_scoreboard.sv
tests/top/tb_glint_solver.sv
tests/common/glint_decode_coverage.sv
