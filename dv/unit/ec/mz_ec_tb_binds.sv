// Checker binds of the echo canceller testbench

bind mz_ec mz_ec_checker #(.LANES(LANES)) u_ec_checker (.*);
bind mz_ram_2p mz_ram_2p_checker #(
    .WORDS (WORDS),
    .WIDTH (WIDTH),
    .ADDR_W(ADDR_W)
) u_ram_2p_checker (.*);
bind mz_ec mz_ec_cover u_ec_cover (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .in_reset      (in_reset),
    .round_en      (round_en),
    .round_over    (round_over),
    .round_negative(round_value[$bits(round_value)-1]),
    .lane_acc_sat  (|lane_acc_sat),
    .lane_coef_sat (|lane_coef_sat),
    .coef_req_i    (coef_req_i),
    .coef_rsp_o    (coef_rsp_o)
);
