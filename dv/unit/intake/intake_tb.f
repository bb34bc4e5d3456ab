tb_intake.sv
