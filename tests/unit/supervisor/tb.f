tests/unit/supervisor/tb_glint_supervisor.sv
