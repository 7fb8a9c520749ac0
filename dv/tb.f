+incdir+dv/tb
dv/tb/mz_tb_if.sv
dv/tb/mz_tb_pkg.sv
dv/tb/mz_tb_clock.sv
dv/tb/mz_tb_chip.sv
dv/tb/mz_tb.sv
