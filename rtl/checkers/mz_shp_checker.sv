// Shaper checker
module mz_shp_checker
  import mz_pkg::*;
(
    input logic        clk_i,
    input logic        rst_ni,
    input frame_t      frame_i,
    input pair_ctl_t   ctl_cfg_i,
    input tx_sym_t     sym_i,
    input dac_wr_t     dac_wr_o,
    input shp_status_t status_o,
    input coef_req_t   coef_req_i,
    input coef_rsp_t   coef_rsp_o
);

  localparam slot_t LAST_PUSH_SLOT = SHP_PUSH_SLOT + slot_t'(DAC_PER_SYM - 1);
  localparam logic [COEF_INDEX_W-1:0] TAP_LIMIT = COEF_INDEX_W'(SHP_TAPS);

  default clocking cb @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  logic in_reset;
  logic push_slot;
  logic shp_space;
  logic space_bank;
  logic swap_due;
  logic unused_inputs;

  assign in_reset = ctl_cfg_i.in_reset;
  assign push_slot = (frame_i.slot >= SHP_PUSH_SLOT) & (frame_i.slot <= LAST_PUSH_SLOT);
  assign shp_space = (coef_req_i.space == CS_SHP0) | (coef_req_i.space == CS_SHP1);
  assign space_bank = (coef_req_i.space == CS_SHP1);
  assign swap_due = status_o.swap_pending | ctl_cfg_i.shp_swap_req;
  assign unused_inputs = ^{
    ctl_cfg_i.state,
    ctl_cfg_i.role,
    ctl_cfg_i.tx_bits,
    ctl_cfg_i.rx_bits,
    ctl_cfg_i.pre_load_req,
    ctl_cfg_i.export_ack,
    ctl_cfg_i.tx_data_next,
    sym_i.on,
    dac_wr_o.sample
  };

  // Check four DAC writes a frame
  a_write_slots :
  assert property (dac_wr_o.valid |-> push_slot && !in_reset);

  a_write_every_push_slot :
  assert property (push_slot && !in_reset |-> dac_wr_o.valid);

  // Check the bank swap
  a_bank_within_frame :
  assert property (!frame_i.last && !in_reset |=> $stable(status_o.bank));

  a_bank_swaps :
  assert property (frame_i.last && !in_reset && swap_due |=> status_o.bank != $past(status_o.bank));

  a_bank_kept :
  assert property (frame_i.last && !in_reset && !swap_due |=> $stable(status_o.bank));

  a_pending_set :
  assert property (ctl_cfg_i.shp_swap_req && !frame_i.last && !in_reset |=> status_o.swap_pending);

  a_pending_kept :
  assert property (status_o.swap_pending && !frame_i.last && !in_reset |=> status_o.swap_pending);

  a_pending_clear :
  assert property (frame_i.last |=> !status_o.swap_pending);

  a_reset_clear :
  assert property (in_reset |=> !status_o.bank && !status_o.swap_pending && !dac_wr_o.valid);

  // Check the coefficient bus
  a_done_own_space :
  assert property (coef_rsp_o.done |-> coef_req_i.valid && shp_space);

  a_done_at_once :
  assert property (coef_req_i.valid && shp_space |-> coef_rsp_o.done);

  a_other_space_quiet :
  assert property (!(coef_req_i.valid && shp_space) |-> !coef_rsp_o.err && coef_rsp_o.rdata == '0);

  a_err_zero_data :
  assert property (coef_rsp_o.err |-> coef_rsp_o.rdata == '0);

  a_err_index :
  assert property (coef_rsp_o.done && coef_req_i.index >= TAP_LIMIT |-> coef_rsp_o.err);

  a_err_bank_in_use :
  assert property (coef_rsp_o.done && coef_req_i.write && space_bank == status_o.bank |->
                   coef_rsp_o.err);

  a_err_reset :
  assert property (coef_rsp_o.done && in_reset |-> coef_rsp_o.err);

  a_read_ok :
  assert property (coef_rsp_o.done && !coef_req_i.write && !in_reset &&
                   coef_req_i.index < TAP_LIMIT |-> !coef_rsp_o.err);

  a_write_ok :
  assert property (coef_rsp_o.done && coef_req_i.write && !in_reset &&
                   coef_req_i.index < TAP_LIMIT && space_bank != status_o.bank |->
                   !coef_rsp_o.err);

  a_read_sign_extend :
  assert property (coef_rsp_o.done && !coef_rsp_o.err && !coef_req_i.write |->
                   coef_rsp_o.rdata[DATA_W-1:SHP_COEF_W-1] == '0 ||
                   coef_rsp_o.rdata[DATA_W-1:SHP_COEF_W-1] == '1);

  // Track the last accepted write
  logic wrote_q;
  coef_space_e wrote_space_q;
  logic [COEF_INDEX_W-1:0] wrote_index_q;
  logic [SHP_COEF_W-1:0] wrote_data_q;

  // The assertions are off in reset, so these flops need no reset of their own
  always_ff @(posedge clk_i) begin
    wrote_q <= coef_rsp_o.done & coef_req_i.write & ~coef_rsp_o.err;
    wrote_space_q <= coef_req_i.space;
    wrote_index_q <= coef_req_i.index;
    wrote_data_q <= coef_req_i.wdata[SHP_COEF_W-1:0];
  end

  a_write_read_back :
  assert property (wrote_q && coef_rsp_o.done && !coef_req_i.write && !coef_rsp_o.err &&
                   coef_req_i.space == wrote_space_q && coef_req_i.index == wrote_index_q |->
                   coef_rsp_o.rdata[SHP_COEF_W-1:0] == wrote_data_q);

  // Check the environment
  a_reset_ends_at_boundary :
  assert property ($fell(in_reset) |-> frame_i.slot == '0);

  a_symbol_per_frame :
  assert property (!frame_i.last && !in_reset |=> in_reset || $stable(sym_i.x));

endmodule
