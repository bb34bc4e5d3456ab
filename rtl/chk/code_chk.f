rb_code_chk.sv
rb_code_ram_gen_chk.sv
rb_code_bind.sv
