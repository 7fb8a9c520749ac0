// Coefficient windows of one pair
module mz_coef_window
  import mz_pkg::*;
  import mz_ctl_pkg::*;
#(
    parameter int unsigned LANES        = 16,
    parameter space_mask_t SPACES_BUILT = COEF_SPACES_BUILT
) (
    input  pair_req_t                 req_i,
    input  logic                      in_reset_i,
    input  snap_sel_t                 snap_wait_i,
    input  logic      [FFE_TAP_W-1:0] ffe_ref_tap_i,
    output coef_req_t                 coef_req_o,
    input  coef_rsp_t                 coef_rsp_i,
    output logic                      ready_o,
    output logic                      err_o,
    output word_t                     rdata_o
);

  offset_t                        offset;
  coef_space_e                    coef_space;
  logic        [COEF_INDEX_W-1:0] coef_index;
  logic                           coef_mapped;
  logic                           coef_ro;
  logic                           coef_ref_tap;
  logic                           coef_snap_wait;
  logic                           coef_blocked;
  offset_t                        window_base;
  offset_t                        window_end;

  assign offset = req_i.offset;

  // Find the window and the word in it
  always_comb begin
    coef_space  = CS_PRE_STAGE;
    coef_index  = '0;
    coef_mapped = 1'b0;
    for (int s = 0; s < COEF_SPACES; s++) begin
      window_base = coef_base(coef_space_e'(s));
      window_end  = window_base + offset_t'(coef_words(coef_space_e'(s), LANES) << BYTE_OFFSET_W);
      if ((offset >= window_base) && (offset < window_end)) begin
        coef_space  = coef_space_e'(s);
        coef_index  = COEF_INDEX_W'((offset - window_base) >> BYTE_OFFSET_W);
        coef_mapped = 1'b1;
      end
    end
  end

  assign coef_ro = (coef_space == CS_PRE_ACTIVE);

  // The reference tap of the equalizer is fixed by RX_FFE_REF
  assign coef_ref_tap = (coef_space == CS_FFE) & (coef_index == COEF_INDEX_W'(ffe_ref_tap_i));

  // Hold back an access to a set whose snapshot is requested but not yet in
  // force: any echo access, and reads of the equalizer and feedback sets
  assign coef_snap_wait = ((coef_space == CS_EC) & snap_wait_i[SNAP_EC_BIT]) |
                          (~req_i.write & (coef_space == CS_FFE) & snap_wait_i[SNAP_FFE_BIT]) |
                          (~req_i.write & (coef_space == CS_DFE) & snap_wait_i[SNAP_DFE_BIT]);

  // Refuse what no unit may take: unmapped or unbuilt spaces, a read-only
  // word or a pair in reset. A waiting access ends here too if the pair
  // enters reset. The units refuse writes to a bank in use themselves.
  assign coef_blocked = ~coef_mapped | ~SPACES_BUILT[coef_space] | in_reset_i |
                        (req_i.write & (coef_ro | coef_ref_tap));

  assign coef_req_o.valid = req_i.valid & ~coef_blocked & ~coef_snap_wait;
  assign coef_req_o.write = req_i.write;
  assign coef_req_o.space = coef_space;
  assign coef_req_o.index = coef_index;
  assign coef_req_o.wdata = req_i.wdata;

  assign ready_o = coef_blocked | coef_rsp_i.done;
  assign err_o = coef_blocked | coef_rsp_i.err;
  assign rdata_o = coef_rsp_i.rdata;

endmodule
