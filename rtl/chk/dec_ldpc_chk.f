rb_dec_ldpc_chk.sv
rb_dec_ldpc_row_chk.sv
rb_dec_ldpc_code_chk.sv
rb_dec_ldpc_bind.sv
