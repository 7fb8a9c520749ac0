// Checker binds of the Viterbi decoder testbench

bind mz_tcs_viterbi mz_tcs_viterbi_checker u_viterbi_checker (.*);
bind mz_tcs_vit_best mz_tcs_best_checker u_best_checker (.*);
