dv/unit/combloop/tb_combloop.sv
