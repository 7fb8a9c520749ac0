+incdir+dv/tb
+incdir+dv/b2b
dv/tb/mz_tb_if.sv
dv/tb/mz_tb_pkg.sv
dv/tb/mz_tb_clock.sv
dv/tb/mz_tb_chip.sv
dv/b2b/mz_b2b_pkg.sv
dv/b2b/mz_b2b_tb.sv
