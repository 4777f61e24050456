// FP32 multiplier, six stages

module arn_fp_mul (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          in_valid_i,
    input  logic [arn_pkg::FP32_BITS-1:0] a_i,
    input  logic [arn_pkg::FP32_BITS-1:0] b_i,
    output logic                          out_valid_o,
    output logic [arn_pkg::FP32_BITS-1:0] prod_o
);

  import arn_pkg::*;

  localparam int unsigned SIG_W = FP32_SIG_W;
  localparam int unsigned PROD_W = 2 * SIG_W;
  localparam int unsigned LEAD_W = $clog2(PROD_W);
  localparam int unsigned EXP_W = FP32_WIDE_EXP_W;
  // The leading one of a normal product sits at bit 46 or 47, so the biased
  // exponent of the leading bit is lead + exp_a + exp_b - 173. A subnormal
  // result is shifted by exp_a + exp_b - 127.
  localparam int LEAD_BIAS = FP32_BIAS + 2 * FP32_MAN_W;

  // Reduce the partial products to two carry-save rows in the first stage
  // and add them over the next two, so that no carry chain meets the operand
  // fan-out and none spans more than half the product
  localparam int unsigned CSA_ROWS = 2;
  localparam int unsigned CSA_LEVELS = 7;

  logic p1_valid_q;
  logic [CSA_ROWS-1:0][PROD_W-1:0] p1_rows_q;
  logic signed [EXP_W-1:0] p1_exp_q;
  logic p1_sign_q;
  logic p1_nan_q;
  logic p1_inf_q;

  fp32_t a;
  fp32_t b;
  logic [FP32_EXP_W-1:0] a_exp_eff;
  logic [FP32_EXP_W-1:0] b_exp_eff;
  logic a_nan;
  logic b_nan;
  logic a_inf;
  logic b_inf;
  logic a_zero;
  logic b_zero;
  logic [SIG_W-1:0] a_sig;
  logic [SIG_W-1:0] b_sig;
  logic [SIG_W-1:0][PROD_W-1:0] pp_rows;

  always_comb begin
    a         = a_i;
    b         = b_i;
    a_nan     = (a.exp == '1) && (a.man != '0);
    b_nan     = (b.exp == '1) && (b.man != '0);
    a_inf     = (a.exp == '1) && (a.man == '0);
    b_inf     = (b.exp == '1) && (b.man == '0);
    a_zero    = (a.exp == '0) && (a.man == '0);
    b_zero    = (b.exp == '0) && (b.man == '0);
    a_sig     = {a.exp != '0, a.man};
    b_sig     = {b.exp != '0, b.man};
    // Count a zero exponent field as 1
    a_exp_eff = (a.exp == '0) ? FP32_EXP_W'(1) : a.exp;
    b_exp_eff = (b.exp == '0) ? FP32_EXP_W'(1) : b.exp;
    for (int j = 0; j < SIG_W; j++) begin
      pp_rows[j] = b_sig[j] ? (PROD_W'(a_sig) << j) : '0;
    end
  end

  // Carries never leave the top bit, because the rows add up to the product
  logic [CSA_ROWS-1:0][PROD_W-1:0] csa_rows;

  arn_fp_csa #(
      .N     (SIG_W),
      .W     (PROD_W),
      .LEVELS(CSA_LEVELS),
      .OUT   (CSA_ROWS)
  ) u_csa (
      .rows_i(pp_rows),
      .rows_o(csa_rows)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p1_valid_q <= 1'b0;
    end else begin
      p1_valid_q <= in_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      p1_rows_q <= csa_rows;
      p1_exp_q  <= EXP_W'(a_exp_eff) + EXP_W'(b_exp_eff);
      p1_sign_q <= a.sign ^ b.sign;
      p1_nan_q  <= a_nan || b_nan || (a_inf && b_zero) || (b_inf && a_zero);
      p1_inf_q  <= a_inf || b_inf;
    end
  end

  // Add the low halves of the rows and keep the carry
  localparam int unsigned HALF_W = PROD_W / 2;
  logic a1_valid_q;
  logic [HALF_W:0] a1_low_q;
  logic [CSA_ROWS-1:0][HALF_W-1:0] a1_high_q;
  logic signed [EXP_W-1:0] a1_exp_q;
  logic a1_sign_q;
  logic a1_nan_q;
  logic a1_inf_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a1_valid_q <= 1'b0;
    end else begin
      a1_valid_q <= p1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (p1_valid_q) begin
      a1_low_q <= (HALF_W + 1)'(p1_rows_q[0][HALF_W-1:0]) + (HALF_W + 1)'(p1_rows_q[1][HALF_W-1:0]);
      for (int r = 0; r < CSA_ROWS; r++) begin
        a1_high_q[r] <= p1_rows_q[r][PROD_W-1:HALF_W];
      end
      a1_exp_q  <= p1_exp_q;
      a1_sign_q <= p1_sign_q;
      a1_nan_q  <= p1_nan_q;
      a1_inf_q  <= p1_inf_q;
    end
  end

  // Add the high halves with that carry
  logic s1_valid_q;
  logic [PROD_W-1:0] s1_prod_q;
  logic signed [EXP_W-1:0] s1_exp_q;
  logic s1_sign_q;
  logic s1_nan_q;
  logic s1_inf_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= a1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (a1_valid_q) begin
      s1_prod_q[HALF_W-1:0] <= a1_low_q[HALF_W-1:0];
      s1_prod_q[PROD_W-1:HALF_W] <= a1_high_q[0] + a1_high_q[1] + HALF_W'(a1_low_q[HALF_W]);
      s1_exp_q <= a1_exp_q;
      s1_sign_q <= a1_sign_q;
      s1_nan_q <= a1_nan_q;
      s1_inf_q <= a1_inf_q;
    end
  end

  // Find the leading one, and shift for a subnormal result, which does not
  // wait for it
  logic [LEAD_W-1:0] lead;
  logic lead_found;
  logic signed [EXP_W-1:0] sub_shift;
  logic [PROD_W-1:0] sub_field;
  logic sub_sticky;

  always_comb begin
    lead = '0;
    lead_found = 1'b0;
    for (int i = 0; i < PROD_W; i++) begin
      if (s1_prod_q[i]) begin
        lead = LEAD_W'(i);
        lead_found = 1'b1;
      end
    end
  end

  always_comb begin
    sub_shift  = s1_exp_q - EXP_W'(FP32_BIAS);
    sub_sticky = 1'b0;
    if (sub_shift >= EXP_W'(0)) begin
      sub_field = s1_prod_q << sub_shift;
    end else if (sub_shift <= -EXP_W'(PROD_W)) begin
      sub_field  = '0;
      sub_sticky = (s1_prod_q != '0);
    end else begin
      sub_field  = s1_prod_q >> (-sub_shift);
      sub_sticky = |(s1_prod_q & ((PROD_W'(1) << (-sub_shift)) - PROD_W'(1)));
    end
  end

  logic l1_valid_q;
  logic [PROD_W-1:0] l1_prod_q;
  logic [LEAD_W-1:0] l1_lead_q;
  logic signed [EXP_W-1:0] l1_exp_q;
  logic [PROD_W-1:0] l1_sub_field_q;
  logic l1_sub_sticky_q;
  logic l1_sign_q;
  logic l1_nan_q;
  logic l1_inf_q;
  logic l1_zero_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      l1_valid_q <= 1'b0;
    end else begin
      l1_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      l1_prod_q       <= s1_prod_q;
      l1_lead_q       <= lead;
      l1_exp_q        <= s1_exp_q + EXP_W'(lead) - EXP_W'(LEAD_BIAS);
      l1_sub_field_q  <= sub_field;
      l1_sub_sticky_q <= sub_sticky;
      l1_sign_q       <= s1_sign_q;
      l1_nan_q        <= s1_nan_q;
      l1_inf_q        <= s1_inf_q;
      l1_zero_q       <= !lead_found;
    end
  end

  // Place the significand field on top
  logic s2_valid_q;
  logic [PROD_W-1:0] s2_norm_q;
  logic signed [EXP_W-1:0] s2_exp_q;
  logic s2_sign_q;
  logic s2_nan_q;
  logic s2_inf_q;
  logic s2_zero_q;
  logic s2_sticky_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= l1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (l1_valid_q) begin
      if (l1_exp_q >= EXP_W'(1)) begin
        s2_norm_q   <= l1_prod_q << (LEAD_W'(PROD_W - 1) - l1_lead_q);
        s2_exp_q    <= l1_exp_q;
        s2_sticky_q <= 1'b0;
      end else begin
        s2_norm_q   <= l1_sub_field_q;
        s2_exp_q    <= '0;
        s2_sticky_q <= l1_sub_sticky_q;
      end
      s2_sign_q <= l1_sign_q;
      s2_nan_q  <= l1_nan_q;
      s2_inf_q  <= l1_inf_q;
      s2_zero_q <= l1_zero_q;
    end
  end

  // Round and pack
  logic [FP32_BITS-1:0] rounded;
  fp32_t infinity;

  arn_fp_round #(
      .W(PROD_W)
  ) u_round (
      .sign_i  (s2_sign_q),
      .zero_i  (s2_zero_q),
      .field_i (s2_norm_q),
      .exp_i   (s2_exp_q),
      .sticky_i(s2_sticky_q),
      .fp_o    (rounded)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_o <= 1'b0;
    end else begin
      out_valid_o <= s2_valid_q;
    end
  end

  always_comb begin
    infinity.sign = s2_sign_q;
    infinity.exp  = '1;
    infinity.man  = '0;
  end

  always_ff @(posedge clk_i) begin
    if (s2_valid_q) begin
      if (s2_nan_q) begin
        prod_o <= FP32_QNAN;
      end else if (s2_inf_q) begin
        prod_o <= infinity;
      end else begin
        prod_o <= rounded;
      end
    end
  end

`ifndef SYNTHESIS
  a_field_normal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s2_valid_q && !s2_zero_q && s2_exp_q >= EXP_W'(1) |-> s2_norm_q[PROD_W-1]);
  a_field_subnormal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s2_valid_q && !s2_zero_q && s2_exp_q == EXP_W'(0) |-> !s2_norm_q[PROD_W-1]);
`endif

endmodule
