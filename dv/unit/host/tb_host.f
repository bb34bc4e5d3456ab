tb_rb_host.sv
