rtl/mz_pkg.sv
-f rtl/mz_sim_models.f
rtl/common/mz_ram_2p.sv
rtl/common/mz_csa_mul.sv
rtl/ec/mz_ec_lane.sv
rtl/ec/mz_ec_reduce.sv
rtl/ec/mz_ec_access.sv
rtl/ec/mz_ec.sv
rtl/checkers/mz_ec_checker.sv
rtl/checkers/mz_ram_2p_checker.sv
rtl/checkers/mz_ec_cover.sv
+incdir+dv/unit/ec
dv/unit/ec/mz_ec_tb_if.sv
dv/unit/ec/mz_ec_tb_pkg.sv
dv/unit/ec/mz_ec_tb_binds.sv
dv/unit/ec/mz_ec_tb.sv
