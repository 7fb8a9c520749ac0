// Checker binds of the Viterbi decoder testbench

bind mz_tcs_viterbi mz_tcs_viterbi_checker u_viterbi_checker (.*);
bind mz_tcs_vit_best mz_tcs_best_checker u_best_checker (.*);
bind mz_tcs_acs mz_tcs_acs_cover u_acs_cover (.*);
bind mz_tcs_vit_best mz_tcs_best_cover u_best_cover (.*);
