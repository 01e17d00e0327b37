tests/common/glint_tb_pkg.sv
tests/common/glint_bench_pkg.sv
tests/common/glint_apb_master_bfm.sv
tests/glint_link_monitor/common/glint_link_model_pkg.sv
tests/glint_link_monitor/common/glint_link_bench_pkg.sv
tests/glint_link_monitor/common/glint_link_harness.sv
