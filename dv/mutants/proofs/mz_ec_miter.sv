// Echo canceller mutant miter
module mz_ec_miter
  import mz_pkg::*;
  import mz_ctl_pkg::*;
#(
    parameter int unsigned LANES = 2,
    parameter int unsigned RAM_WORD_W = 1024,
    parameter bit UPDATES_AT_PORT = 1'b1
) (
    input logic                           clk_i,
    input logic                           rst_ni,
    input pair_ctl_t                      ctl_cfg_i,
    input adapt_cfg_t                     cfg_i,
    input tx_sym_t                        sym_i,
    input rx_xf_t                         xf_i,
    input nlms_ec_step_t                  step_i,
    input coef_req_t                      coef_req_i,
    input logic          [RAM_WORD_W-1:0] ram_word,
    input logic                           boundary_i,
    input offset_t                        offset_i,
    input word_t                          wdata_i,
    input logic                           wr_i,
    input logic                           commit_i,
    input pair_state_e                    state_i,
    input logic                           in_reset_i,
    input logic                           count_clear_i,
    input nlms_status_t                   nlms_status_i,
    input logic                           guard_i,
    input logic                           snap_ec_i
);

  // Run one frame timer for both copies
  frame_t frame;
  logic [FRAME_COUNT_W-1:0] frame_count;

  mz_frame_timer u_frame_timer (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .frame_o      (frame),
      .frame_count_o(frame_count)
  );

  // Drive the unchanged and the mutated canceller alike
  ec_echo_t  gold_echo;
  ec_echo_t  gate_echo;
  ec_count_t gold_count;
  ec_count_t gate_count;
  coef_rsp_t gold_rsp;
  coef_rsp_t gate_rsp;
  ec_xf_t    gold_pass_xf;
  ec_xf_t    gate_pass_xf;

  mz_ec #(
      .LANES(LANES)
  ) u_gold (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .frame_i   (frame),
      .ctl_cfg_i (ctl_cfg_i),
      .cfg_i     (cfg_i),
      .sym_i     (sym_i),
      .xf_i      (xf_i),
      .step_i    (step_i),
      .echo_o    (gold_echo),
      .count_o   (gold_count),
      .pass_xf_o (gold_pass_xf),
      .coef_req_i(coef_req_i),
      .coef_rsp_o(gold_rsp)
  );

  mz_ec_mutant #(
      .LANES(LANES)
  ) u_gate (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .frame_i   (frame),
      .ctl_cfg_i (ctl_cfg_i),
      .cfg_i     (cfg_i),
      .sym_i     (sym_i),
      .xf_i      (xf_i),
      .step_i    (step_i),
      .echo_o    (gate_echo),
      .count_o   (gate_count),
      .pass_xf_o (gate_pass_xf),
      .coef_req_i(coef_req_i),
      .coef_rsp_o(gate_rsp)
  );

  // Feed each count stream to its own copy of the register block that reads it
  logic       gold_mapped;
  logic       gate_mapped;
  logic       gold_ro;
  logic       gate_ro;
  logic       gold_wr_err;
  logic       gate_wr_err;
  word_t      gold_rdata;
  word_t      gate_rdata;
  adapt_cfg_t gold_cfg;
  adapt_cfg_t gate_cfg;

  mz_adapt_regs u_gold_regs (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .boundary_i   (boundary_i),
      .offset_i     (offset_i),
      .wdata_i      (wdata_i),
      .wr_i         (wr_i),
      .commit_i     (commit_i),
      .state_i      (state_i),
      .in_reset_i   (in_reset_i),
      .count_clear_i(count_clear_i),
      .ec_count_i   (gold_count),
      .nlms_status_i(nlms_status_i),
      .guard_i      (guard_i),
      .snap_ec_i    (snap_ec_i),
      .mapped_o     (gold_mapped),
      .ro_o         (gold_ro),
      .wr_err_o     (gold_wr_err),
      .rdata_o      (gold_rdata),
      .cfg_o        (gold_cfg)
  );

  mz_adapt_regs u_gate_regs (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .boundary_i   (boundary_i),
      .offset_i     (offset_i),
      .wdata_i      (wdata_i),
      .wr_i         (wr_i),
      .commit_i     (commit_i),
      .state_i      (state_i),
      .in_reset_i   (in_reset_i),
      .count_clear_i(count_clear_i),
      .ec_count_i   (gate_count),
      .nlms_status_i(nlms_status_i),
      .guard_i      (guard_i),
      .snap_ec_i    (snap_ec_i),
      .mapped_o     (gate_mapped),
      .ro_o         (gate_ro),
      .wr_err_o     (gate_wr_err),
      .rdata_o      (gate_rdata),
      .cfg_o        (gate_cfg)
  );

  // Compare every output, the RAM ports and the register block in every cycle.
  // The update count is compared at the port only where UPDATES_AT_PORT is
  // set, and always through the register block that loads it.
  logic same_ports;
  logic same_ram;
  logic same_regs;
  logic same_updates;

  assign same_ports = (gold_echo == gate_echo) && (gold_rsp == gate_rsp) &&
      (gold_pass_xf == gate_pass_xf) &&
      (gold_count.valid == gate_count.valid) && (gold_count.products == gate_count.products) &&
      (gold_count.acc_sat == gate_count.acc_sat) && (gold_count.coef_sat == gate_count.coef_sat);
  assign same_ram = (u_gold.ram_rd_addr == u_gate.ram_rd_addr) &&
      (u_gold.ram_wr_en == u_gate.ram_wr_en) && (u_gold.ram_wr_addr == u_gate.ram_wr_addr) &&
      (u_gold.ram_wr_data == u_gate.ram_wr_data);
  assign same_regs = (gold_mapped == gate_mapped) && (gold_ro == gate_ro) &&
      (gold_wr_err == gate_wr_err) && (gold_rdata == gate_rdata) && (gold_cfg == gate_cfg);
  assign same_updates = !UPDATES_AT_PORT || (gold_count.updates == gate_count.updates);

  always_comb begin
    assert (same_ports && same_ram && same_regs && same_updates);
  end

endmodule
