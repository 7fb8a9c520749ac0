// Timing reference checker
module mz_regs_checker
  import mz_pkg::*;
  import mz_ctl_pkg::*;
#(
    parameter int unsigned NUM_PAIRS = 4
) (
    input logic                        clk_i,
    input logic                        rst_ni,
    input logic                        boundary_i,
    input reg_req_t                    req_i,
    input reg_rsp_t                    rsp_o,
    input pair_state_e [NUM_PAIRS-1:0] pair_state_i,
    input role_e                       role_o,
    input role_e                       role_q,
    input ref_pair_t                   ref_pair_q,
    input logic                        ref_auto_q,
    input ref_pair_t                   pll_ref_pair_o,
    input logic                        pll_ref_hold_o
);

  typedef logic [31:0] frame_number_t;

  default clocking cb @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  logic                          global_access;
  logic                          ctrl_access;
  logic                          ctrl_write;
  logic                          status_read;
  role_e                         written_role;
  ref_pair_t                     written_ref_pair;
  logic                          written_ref_auto;
  logic          [REF_PAIRS-1:0] usable;
  logic          [REF_PAIRS-1:0] usable_q;
  logic          [REF_PAIRS-1:0] candidate;
  logic          [REF_PAIRS-1:0] others_usable;
  logic                          after_boundary_q;
  role_e                         role_prev_q;
  ref_pair_t                     ref_prev_q;
  ref_pair_t                     preferred_prev_q;
  logic                          auto_prev_q;
  logic                          first_slave;
  logic                          slave_steady;
  logic                          ref_usable;
  logic                          ref_changed;
  logic                          move_now;
  logic                          moved_q;
  frame_number_t                 frames_q;
  frame_number_t                 usable_since_q   [REF_PAIRS];
  logic                          oldest_found;
  ref_pair_t                     oldest;
  logic                          lost_in_use;
  logic                          return_due;
  logic                          target_found;
  ref_pair_t                     target;

  // Decode completed CHIP_CTRL writes and CHIP_STATUS reads
  assign global_access = req_i.valid && rsp_o.ready && (req_i.addr[APB_ADDR_W-1:WINDOW_W] == '0);
  assign ctrl_access = global_access && (req_i.addr[WINDOW_W-1:0] == OFS_CHIP_CTRL);
  assign ctrl_write = ctrl_access && req_i.write && !rsp_o.err;
  assign status_read = global_access && !req_i.write &&
                       (req_i.addr[WINDOW_W-1:0] == OFS_CHIP_STATUS);
  assign written_role = role_e'(req_i.wdata[CHIP_CTRL_ROLE_BIT]);
  assign written_ref_pair = req_i.wdata[CHIP_CTRL_REF_PAIR_LSB+:REF_PAIR_W];
  assign written_ref_auto = req_i.wdata[CHIP_CTRL_REF_AUTO_BIT];

  // Mark the pairs whose timing loop runs
  always_comb begin
    usable = '0;
    for (int p = 0; p < NUM_PAIRS; p++) begin
      usable[p] = pair_state_i[p] inside {[ST_FAR_TRAIN : ST_DATA]};
    end
  end

  // Keep the values of the previous cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      after_boundary_q <= 1'b0;
      role_prev_q      <= ROLE_MASTER;
      ref_prev_q       <= '0;
      preferred_prev_q <= '0;
      auto_prev_q      <= 1'b1;
      usable_q         <= '0;
    end else begin
      after_boundary_q <= boundary_i;
      role_prev_q      <= role_o;
      ref_prev_q       <= pll_ref_pair_o;
      preferred_prev_q <= ref_pair_q;
      auto_prev_q      <= ref_auto_q;
      usable_q         <= usable;
    end
  end

  assign first_slave  = (role_o == ROLE_SLAVE) && (role_prev_q == ROLE_MASTER);
  assign slave_steady = (role_o == ROLE_SLAVE) && (role_prev_q == ROLE_SLAVE);
  assign ref_usable   = usable[pll_ref_pair_o];
  assign ref_changed  = (pll_ref_pair_o != ref_prev_q);

  // Note the boundary at which each pair last became usable
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frames_q <= '0;
    end else if (boundary_i) begin
      frames_q <= frames_q + 1'b1;
    end
  end

  for (genvar p = 0; p < REF_PAIRS; p++) begin : gen_since
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        usable_since_q[p] <= '0;
      end else if (usable[p] && !usable_q[p]) begin
        usable_since_q[p] <= frames_q;
      end
    end
  end

  // Find the candidate usable longest, the lowest-numbered on a tie
  assign candidate = usable_q & usable;

  always_comb begin
    oldest_found = 1'b0;
    oldest       = '0;
    for (int p = 0; p < REF_PAIRS; p++) begin
      if (candidate[p] && (!oldest_found || usable_since_q[p] < usable_since_q[oldest])) begin
        oldest_found = 1'b1;
        oldest       = ref_pair_t'(p);
      end
    end
  end

  // Decide the boundary as the specification does, from slot 47 and slot 0
  assign lost_in_use = !usable_q[ref_prev_q] && !usable[ref_prev_q];
  assign target_found = candidate[preferred_prev_q] || (auto_prev_q && oldest_found);
  assign target = candidate[preferred_prev_q] ? preferred_prev_q : oldest;
  assign return_due   = usable_q[ref_prev_q] && usable[ref_prev_q] &&
                        (ref_prev_q != preferred_prev_q) && candidate[preferred_prev_q];

  // Keep a move until the boundary that releases it
  assign move_now = after_boundary_q && slave_steady && ref_changed && pll_ref_hold_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      moved_q <= 1'b0;
    end else if (after_boundary_q) begin
      moved_q <= move_now;
    end
  end

  assign others_usable = usable & ~(REF_PAIRS'(1) << ref_pair_q);

  // Reset values
  a_reset_values :
  assert property (disable iff (1'b0) !rst_ni ##1 !rst_ni |->
      role_q == ROLE_MASTER && ref_pair_q == '0 && ref_auto_q && role_o == ROLE_MASTER &&
      pll_ref_pair_o == '0 && !pll_ref_hold_o)
  else $error("CHIP_CTRL or the reference outputs not at their reset values");

  // CHIP_CTRL and CHIP_STATUS
  a_ctrl_range :
  assert property (ctrl_access && req_i.write &&
                   {1'b0, written_ref_pair} >= (REF_PAIR_W + 1)'(NUM_PAIRS) |-> rsp_o.err)
  else
    $error(
        "CHIP_CTRL write with REF_PAIR %0d of %0d pairs taken",
        $sampled(
            written_ref_pair
        ),
        NUM_PAIRS
    );

  a_ctrl_write :
  assert property (ctrl_write |=> role_q == $past(
      written_role
  ) && ref_pair_q == $past(
      written_ref_pair
  ) && ref_auto_q == $past(
      written_ref_auto
  ))
  else $error("CHIP_CTRL does not read the value written");

  a_ctrl_kept :
  assert property (!ctrl_write |=> $stable(role_q) && $stable(ref_pair_q) && $stable(ref_auto_q))
  else $error("CHIP_CTRL changed without a write");

  a_status_read :
  assert property (status_read |-> !rsp_o.err &&
      rsp_o.rdata == {29'h0, pll_ref_hold_o, pll_ref_pair_o})
  else
    $error(
        "CHIP_STATUS read 0x%08h with pll_ref_pair_o %0d and pll_ref_hold_o %0d",
        $sampled(
            rsp_o.rdata
        ),
        $sampled(
            pll_ref_pair_o
        ),
        $sampled(
            pll_ref_hold_o
        )
    );

  // Role in force
  a_role_at_boundary :
  assert property (!boundary_i |=> $stable(role_o))
  else $error("role changed inside a frame");

  a_role_taken :
  assert property (boundary_i |=> role_o == role_q)
  else $error("role after the frame boundary is not CHIP_CTRL.ROLE");

  // Reference outputs
  a_ref_range :
  assert property (!$isunknown(
      {pll_ref_pair_o, pll_ref_hold_o}
  ) && int'(pll_ref_pair_o) < NUM_PAIRS)
  else $error("pll_ref_pair_o %0d not one of the %0d pairs", $sampled(pll_ref_pair_o), NUM_PAIRS);

  // Master
  a_master_hold :
  assert property (role_o == ROLE_MASTER |=> !pll_ref_hold_o)
  else $error("master chip holds the PLL");

  a_master_ref :
  assert property (role_o == ROLE_MASTER |=> pll_ref_pair_o == $past(ref_pair_q))
  else
    $error(
        "master chip shows pll_ref_pair_o %0d, REF_PAIR is %0d",
        $sampled(
            pll_ref_pair_o
        ),
        $sampled(
            preferred_prev_q
        )
    );

  a_master_ref_write :
  assert property (ctrl_write && role_o == ROLE_MASTER ##1 role_o == ROLE_MASTER |=>
      pll_ref_pair_o == $past(
      written_ref_pair, 2
  ))
  else $error("master chip does not show the REF_PAIR written two cycles before");

  // First frame of a slave after a master
  a_slave_start_ref :
  assert property (first_slave |=> pll_ref_pair_o == $past(ref_pair_q))
  else
    $error(
        "new slave shows pll_ref_pair_o %0d in slot 1, REF_PAIR is %0d",
        $sampled(
            pll_ref_pair_o
        ),
        $sampled(
            preferred_prev_q
        )
    );

  a_slave_start_hold :
  assert property (first_slave |=> pll_ref_hold_o == !usable[$past(ref_pair_q)])
  else
    $error(
        "new slave's hold in slot 1 does not show whether REF_PAIR %0d is usable",
        $sampled(
            preferred_prev_q
        )
    );

  // Slave reference, which changes only after a boundary or in the slave's first slot 1
  a_slave_ref_stable :
  assert property (role_o == ROLE_SLAVE && !boundary_i && !first_slave |=> $stable(pll_ref_pair_o))
  else $error("slave reference changed inside a frame");

  a_slave_move :
  assert property (after_boundary_q && slave_steady && lost_in_use && target_found |->
      pll_ref_pair_o == target && pll_ref_hold_o)
  else
    $error(
        "slave did not move from lost pair %0d to pair %0d with hold high",
        $sampled(
            ref_prev_q
        ),
        $sampled(
            target
        )
    );

  a_slave_move_wait :
  assert property (after_boundary_q && slave_steady && lost_in_use && !target_found |->
      pll_ref_pair_o == ref_prev_q)
  else $error("slave left lost pair %0d with no pair to take", $sampled(ref_prev_q));

  a_slave_return :
  assert property (after_boundary_q && slave_steady && return_due |->
      pll_ref_pair_o == preferred_prev_q)
  else $error("slave did not return to REF_PAIR %0d", $sampled(preferred_prev_q));

  a_slave_ref_kept :
  assert property (after_boundary_q && slave_steady && !lost_in_use && !return_due |->
      pll_ref_pair_o == ref_prev_q)
  else
    $error(
        "slave reference changed from %0d to %0d with neither a move nor a return",
        $sampled(
            ref_prev_q
        ),
        $sampled(
            pll_ref_pair_o
        )
    );

  // Slave hold
  a_slave_hold_lost :
  assert property (slave_steady && !ref_usable |-> pll_ref_hold_o)
  else $error("slave hold low while pair %0d in use is not usable", $sampled(pll_ref_pair_o));

  a_slave_hold_rise :
  assert property (slave_steady && $rose(pll_ref_hold_o) |-> !ref_usable)
  else $error("slave hold rose with pair %0d in use usable", $sampled(pll_ref_pair_o));

  a_slave_hold_fall :
  assert property (slave_steady && $fell(
      pll_ref_hold_o
  ) |-> ref_usable && (!usable_q[pll_ref_pair_o] || (after_boundary_q && moved_q)))
  else
    $error(
        "slave hold fell other than on pair %0d usable again or at a release",
        $sampled(
            pll_ref_pair_o
        )
    );

  a_slave_hold_kept :
  assert property (slave_steady && pll_ref_hold_o && ref_usable |->
      (after_boundary_q ? move_now : moved_q))
  else
    $error(
        "slave hold high on usable pair %0d outside the frame after a move",
        $sampled(
            pll_ref_pair_o
        )
    );

  // Coverage of the reference selection
  c_slave_start_last_slot :
  cover property (boundary_i && ctrl_write && role_o == ROLE_MASTER ##1 role_o == ROLE_SLAVE);
  c_slave_hold_preferred :
  cover property (slave_steady && !ref_auto_q && pll_ref_hold_o && !usable[ref_pair_q] &&
                  others_usable != '0);

endmodule
