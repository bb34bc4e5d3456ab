rb_dec_pkg.sv
rb_dec_ldpc_code.sv
rb_dec_ldpc_syndrome.sv
rb_dec_ldpc_row.sv
rb_dec_ldpc.sv
