rb_code_arb.sv
rb_code_rem.sv
rb_code_lfsr_gen.sv
rb_code_ram_gen.sv
rb_code_port.sv
rb_code.sv
