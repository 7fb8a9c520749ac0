rtl/mz_pkg.sv
rtl/tcs/mz_tcs_vit_pkg.sv
rtl/tcs/mz_tcs_branch.sv
rtl/tcs/mz_tcs_acs.sv
rtl/tcs/mz_tcs_vit_best.sv
rtl/tcs/mz_tcs_vit_store.sv
rtl/tcs/mz_tcs_traceback.sv
rtl/tcs/mz_tcs_descrambler.sv
rtl/tcs/mz_tcs_viterbi.sv
rtl/checkers/mz_tcs_viterbi_checker.sv
rtl/checkers/mz_tcs_best_checker.sv
rtl/checkers/mz_tcs_acs_cover.sv
rtl/checkers/mz_tcs_best_cover.sv
+incdir+dv/unit/viterbi
dv/unit/viterbi/mz_viterbi_tb_if.sv
dv/unit/viterbi/mz_viterbi_tb_pkg.sv
dv/unit/viterbi/mz_viterbi_tb_binds.sv
dv/unit/viterbi/mz_viterbi_tb.sv
