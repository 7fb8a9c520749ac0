// Echo canceller filter and update lane
module mz_ec_lane
  import mz_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        step1_en_i,
    input  logic                        step2_en_i,
    input  logic                        step3_en_i,
    input  logic                        step4_en_i,
    input  logic signed [EC_COEF_W-1:0] coef_s1_i,
    input  sym_t                        sym_s1_i,
    input  xf_t                         mult_s1_i,
    input  delta_t                      delta_i,
    input  logic                        acc_load_s4_i,
    input  logic                        update_s4_i,
    input  logic                        replace_s4_i,
    input  logic signed [EC_COEF_W-1:0] replace_coef_s4_i,
    output logic signed [ EC_ACC_W-1:0] acc_o,
    output logic                        acc_sat_o,
    output logic signed [EC_COEF_W-1:0] coef_wr_o,
    output logic                        coef_sat_o
);

  // Filter product c x, LSB 2^-34
  localparam int unsigned FILT_PROD_W = EC_COEF_W + SYM_W;

  // Update product delta m, LSB 2^-41, rounded to the coefficient LSB
  localparam int unsigned UPD_PROD_W = DELTA_W + XF_W;
  localparam int unsigned UPD_SHIFT = 18;
  localparam int unsigned UPD_STEP_W = UPD_PROD_W - UPD_SHIFT;
  localparam int unsigned COEF_SUM_W = EC_COEF_W + 1;

  // Split of each carry-propagate addition between its stages
  localparam int unsigned FILT_LO_W = 16;
  localparam int unsigned FILT_HI_W = FILT_PROD_W - FILT_LO_W;
  localparam int unsigned UPD_HI_W = UPD_PROD_W - UPD_SHIFT;
  localparam int unsigned ACC_LO_W = 20;
  localparam int unsigned ACC_HI_W = EC_ACC_W - ACC_LO_W;

  typedef logic signed [EC_COEF_W-1:0] coef_t;
  typedef logic signed [FILT_PROD_W-1:0] filt_prod_t;
  typedef logic signed [UPD_PROD_W-1:0] upd_prod_t;
  typedef logic signed [UPD_STEP_W-1:0] upd_step_t;
  typedef logic signed [COEF_SUM_W-1:0] coef_sum_t;
  typedef logic signed [EC_ACC_W-1:0] acc_t;
  typedef logic [FILT_LO_W-1:0] filt_lo_t;
  typedef logic [FILT_HI_W-1:0] filt_hi_t;
  typedef logic [UPD_SHIFT-1:0] upd_lo_t;
  typedef logic [UPD_HI_W-1:0] upd_hi_t;
  typedef logic signed [ACC_HI_W:0] acc_hi_sum_t;

  localparam upd_lo_t UPD_ROUND_HALF = upd_lo_t'(1) << (UPD_SHIFT - 1);
  localparam coef_t COEF_MAX = coef_t'({1'b0, {(EC_COEF_W - 1) {1'b1}}});
  localparam coef_t COEF_MIN = coef_t'({1'b1, {(EC_COEF_W - 1) {1'b0}}});
  localparam acc_t ACC_MAX = acc_t'({1'b0, {(EC_ACC_W - 1) {1'b1}}});
  localparam acc_t ACC_MIN = acc_t'({1'b1, {(EC_ACC_W - 1) {1'b0}}});

  // Register the operands after the row selection
  coef_t filt_coef_s1;
  sym_t  filt_sym_s1;
  xf_t   upd_mult_s1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      filt_coef_s1 <= '0;
      filt_sym_s1  <= '0;
      upd_mult_s1  <= '0;
    end else if (step1_en_i) begin
      filt_coef_s1 <= coef_s1_i;
      filt_sym_s1  <= sym_s1_i;
      upd_mult_s1  <= mult_s1_i;
    end
  end

  // Reduce both products to a sum and a carry row, and add the low part of
  // each pair of rows, the update's with its rounding half, first multiply
  // stage
  filt_prod_t filt_sum_d;
  filt_prod_t filt_carry_d;
  upd_prod_t  upd_sum_d;
  upd_prod_t  upd_carry_d;

  mz_csa_mul #(
      .A_W(EC_COEF_W),
      .B_W(SYM_W)
  ) u_filt_mul (
      .a_i    (filt_coef_s1),
      .b_i    (filt_sym_s1),
      .sum_o  (filt_sum_d),
      .carry_o(filt_carry_d)
  );

  mz_csa_mul #(
      .A_W(DELTA_W),
      .B_W(XF_W)
  ) u_upd_mul (
      .a_i    (delta_i),
      .b_i    (upd_mult_s1),
      .sum_o  (upd_sum_d),
      .carry_o(upd_carry_d)
  );

  logic     [  FILT_LO_W:0] filt_lo_total;
  logic     [UPD_SHIFT+1:0] upd_lo_total;
  filt_lo_t                 filt_lo_s2;
  logic                     filt_lo_carry_s2;
  filt_hi_t                 filt_sum_hi_s2;
  filt_hi_t                 filt_carry_hi_s2;
  logic     [          1:0] upd_lo_carry_s2;
  upd_hi_t                  upd_sum_hi_s2;
  upd_hi_t                  upd_carry_hi_s2;
  coef_t                    coef_s2;

  assign filt_lo_total = {1'b0, filt_sum_d[FILT_LO_W-1:0]} + {1'b0, filt_carry_d[FILT_LO_W-1:0]};
  assign upd_lo_total  = {2'b0, upd_sum_d[UPD_SHIFT-1:0]} + {2'b0, upd_carry_d[UPD_SHIFT-1:0]} +
                         {2'b0, UPD_ROUND_HALF};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      filt_lo_s2       <= '0;
      filt_lo_carry_s2 <= 1'b0;
      filt_sum_hi_s2   <= '0;
      filt_carry_hi_s2 <= '0;
      upd_lo_carry_s2  <= '0;
      upd_sum_hi_s2    <= '0;
      upd_carry_hi_s2  <= '0;
      coef_s2          <= '0;
    end else if (step2_en_i) begin
      filt_lo_s2       <= filt_lo_total[FILT_LO_W-1:0];
      filt_lo_carry_s2 <= filt_lo_total[FILT_LO_W];
      filt_sum_hi_s2   <= filt_sum_d[FILT_PROD_W-1:FILT_LO_W];
      filt_carry_hi_s2 <= filt_carry_d[FILT_PROD_W-1:FILT_LO_W];
      upd_lo_carry_s2  <= upd_lo_total[UPD_SHIFT+1:UPD_SHIFT];
      upd_sum_hi_s2    <= upd_sum_d[UPD_PROD_W-1:UPD_SHIFT];
      upd_carry_hi_s2  <= upd_carry_d[UPD_PROD_W-1:UPD_SHIFT];
      coef_s2          <= filt_coef_s1;
    end
  end

  // Add the high parts with the carries of the low, second multiply stage.
  // The high part of the update is the rounded step.
  filt_hi_t   filt_hi_total;
  upd_step_t  upd_step_d;
  filt_prod_t filt_prod_s3;
  upd_step_t  upd_step_s3;
  coef_t      coef_s3;

  assign filt_hi_total = filt_sum_hi_s2 + filt_carry_hi_s2 + filt_hi_t'(filt_lo_carry_s2);
  assign upd_step_d = upd_step_t'(upd_sum_hi_s2 + upd_carry_hi_s2 + upd_hi_t'(upd_lo_carry_s2));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      filt_prod_s3 <= '0;
      upd_step_s3  <= '0;
      coef_s3      <= '0;
    end else if (step3_en_i) begin
      filt_prod_s3 <= {filt_hi_total, filt_lo_s2};
      upd_step_s3  <= upd_step_d;
      coef_s3      <= coef_s2;
    end
  end

  // Accumulate, restarting at the first row of a half. The high part is
  // formed for both carries of the low part and picked by that carry, which
  // keeps the loop to the length of the longer part.
  logic        [ACC_LO_W:0] acc_lo_total;
  acc_hi_sum_t              acc_hi_operand;
  acc_hi_sum_t              prod_hi_operand;
  acc_hi_sum_t              acc_hi_total    [2];
  logic                     acc_over_by     [2];
  acc_t                     acc_by          [2];
  logic                     acc_over;
  acc_t                     acc_d;
  acc_t                     acc_q;

  assign acc_lo_total    = {1'b0, acc_q[ACC_LO_W-1:0]} + {1'b0, filt_prod_s3[ACC_LO_W-1:0]};
  assign acc_hi_operand  = acc_hi_sum_t'($signed(acc_q[EC_ACC_W-1:ACC_LO_W]));
  assign prod_hi_operand = acc_hi_sum_t'($signed(filt_prod_s3[FILT_PROD_W-1:ACC_LO_W]));

  for (genvar carry = 0; carry < 2; carry++) begin : g_carry
    assign acc_hi_total[carry] = acc_hi_operand + prod_hi_operand + acc_hi_sum_t'(carry);
    assign acc_over_by[carry]  = (acc_hi_total[carry][ACC_HI_W] != acc_hi_total[carry][ACC_HI_W-1]);

    always_comb begin
      if (acc_over_by[carry]) begin
        acc_by[carry] = acc_hi_total[carry][ACC_HI_W] ? ACC_MIN : ACC_MAX;
      end else begin
        acc_by[carry] = {acc_hi_total[carry][ACC_HI_W-1:0], acc_lo_total[ACC_LO_W-1:0]};
      end
    end
  end

  assign acc_over = acc_lo_total[ACC_LO_W] ? acc_over_by[1] : acc_over_by[0];

  always_comb begin
    if (acc_load_s4_i) begin
      acc_d = acc_t'(filt_prod_s3);
    end else begin
      acc_d = acc_lo_total[ACC_LO_W] ? acc_by[1] : acc_by[0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_q <= '0;
    end else if (step4_en_i) begin
      acc_q <= acc_d;
    end
  end

  assign acc_o = acc_q;
  assign acc_sat_o = step4_en_i & ~acc_load_s4_i & acc_over;

  // Add the update and saturate, then pick the value written back
  coef_sum_t coef_sum;
  logic      coef_over;
  coef_t     coef_new;
  coef_t     coef_wr_d;
  coef_t     coef_wr_q;

  assign coef_sum  = coef_sum_t'(coef_s3) + coef_sum_t'(upd_step_s3);
  assign coef_over = (coef_sum[COEF_SUM_W-1] != coef_sum[COEF_SUM_W-2]);

  always_comb begin
    if (coef_over) begin
      coef_new = coef_sum[COEF_SUM_W-1] ? COEF_MIN : COEF_MAX;
    end else begin
      coef_new = coef_t'(coef_sum);
    end
  end

  always_comb begin
    if (replace_s4_i) begin
      coef_wr_d = replace_coef_s4_i;
    end else if (update_s4_i) begin
      coef_wr_d = coef_new;
    end else begin
      coef_wr_d = coef_s3;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      coef_wr_q <= '0;
    end else if (step4_en_i) begin
      coef_wr_q <= coef_wr_d;
    end
  end

  assign coef_wr_o  = coef_wr_q;
  assign coef_sat_o = step4_en_i & update_s4_i & ~replace_s4_i & coef_over;

  // Tie off the low bits of the update, which only pass their carry on
  logic unused_upd_low;

  assign unused_upd_low = ^upd_lo_total[UPD_SHIFT-1:0];

endmodule
