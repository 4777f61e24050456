// One head of the score array

module arn_qk_dot #(
    parameter arn_pkg::cfg_t CFG = arn_pkg::CFG_DEFAULT,
    parameter int unsigned   DIM = CFG.HEAD_DIM
) (
    input  logic                                                  clk_i,
    input  logic                                                  rst_ni,
    input  logic                                                  in_valid_i,
    // Operands carry a zero exponent field as 1 and their hidden bits apart.
    // Skip marks an operand that is zero, infinite or NaN.
    input  logic [               DIM-1:0][arn_pkg::BF16_BITS-1:0] q_i,
    input  logic [               DIM-1:0]                         q_hidden_i,
    input  logic [               DIM-1:0]                         q_skip_i,
    // Key at the exponent stage, and the same key two cycles later
    input  logic [               DIM-1:0][arn_pkg::BF16_BITS-1:0] k_i,
    input  logic [               DIM-1:0]                         k_skip_i,
    input  logic [               DIM-1:0][arn_pkg::BF16_BITS-1:0] k_late_i,
    input  logic [               DIM-1:0]                         k_late_hidden_i,
    input  logic [               DIM-1:0]                         k_late_skip_i,
    output logic                                                  out_valid_o,
    output logic [arn_pkg::FP32_BITS-1:0]                         score_o
);

  import arn_pkg::*;

  localparam int unsigned SIG_W = BF16_SIG_W;
  localparam int unsigned PROD_W = 2 * SIG_W;
  localparam int unsigned EXP_W = BF16_EXP_W + 1;
  // Aligned products keep 16 bits below the product, so at least 30 bits
  // lie below the leading bit of the largest normal product.
  localparam int unsigned FRAC_W = 16;
  localparam int unsigned ALIGN_W = PROD_W + FRAC_W;
  localparam int unsigned TERM_W = ALIGN_W + 1;
  localparam int unsigned SUM_W = TERM_W + $clog2(DIM);
  localparam int unsigned MAG_W = SUM_W - 1;
  localparam int unsigned LEAD_W = $clog2(MAG_W);
  localparam int unsigned NEG_W = $clog2(DIM + 1);
  // A sum S at the largest product exponent E is worth S * 2^(E - 284)
  localparam int signed EXP_BIAS = 157;
  localparam int signed SUB_BIAS = EXP_BIAS + 2;
  localparam int unsigned WIDE_EXP_W = FP32_WIDE_EXP_W;

  // Track valid beats
  localparam int unsigned STAGES = 9;
  logic [STAGES-1:0] valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[STAGES-2:0], in_valid_i};
    end
  end

  assign out_valid_o = valid_q[STAGES-1];

  // Exponent sum of one product. Zero products take exponent 0 so that they
  // never set the alignment.
  function automatic logic [EXP_W-1:0] exp_sum(logic [BF16_EXP_W-1:0] q_exp,
                                               logic [BF16_EXP_W-1:0] k_exp, logic skip);
    if (skip) begin
      return '0;
    end
    return EXP_W'(q_exp) + EXP_W'(k_exp);
  endfunction

  // View the operands by field
  bf16_t [DIM-1:0] q;
  bf16_t [DIM-1:0] k;
  bf16_t [DIM-1:0] k_late;

  assign q = q_i;
  assign k = k_i;
  assign k_late = k_late_i;

  // Add exponents and find the largest
  logic [DIM-1:0][EXP_W-1:0] m_exp_d;
  logic [EXP_W-1:0] m_max;
  logic m_nan_d;

  always_comb begin
    m_nan_d = 1'b0;
    for (int i = 0; i < DIM; i++) begin
      if (q[i].exp == '1 || k[i].exp == '1) begin
        m_nan_d = 1'b1;
      end
      m_exp_d[i] = exp_sum(q[i].exp, k[i].exp, q_skip_i[i] || k_skip_i[i]);
    end
  end

  // Count the levels of 3:2 compressors that take a number of rows down to a few
  function automatic int unsigned csa_levels(int unsigned rows, int unsigned target);
    int unsigned levels;
    levels = 0;
    while (rows > target) begin
      rows = 2 * (rows / 3) + rows % 3;
      levels++;
    end
    return levels;
  endfunction

  // Reduce exponents as a balanced tree over two stages. The products are
  // aligned in a third, where the exponent sums are formed again from the
  // delayed key instead of being carried.
  localparam int unsigned LEVELS = $clog2(DIM);
  localparam int unsigned EARLY_LEVELS = 3;
  localparam int unsigned PARTS = DIM >> EARLY_LEVELS;

  for (genvar l = 0; l < EARLY_LEVELS; l++) begin : g_max
    localparam int unsigned N = DIM >> (l + 1);
    logic [N-1:0][EXP_W-1:0] level;
    for (genvar i = 0; i < N; i++) begin : g_node
      logic [EXP_W-1:0] left;
      logic [EXP_W-1:0] right;
      if (l == 0) begin : g_leaf
        assign left  = m_exp_d[2*i];
        assign right = m_exp_d[2*i+1];
      end else begin : g_inner
        assign left  = g_max[l-1].level[2*i];
        assign right = g_max[l-1].level[2*i+1];
      end
      assign level[i] = (left > right) ? left : right;
    end
  end

  logic [PARTS-1:0][EXP_W-1:0] m_part_q;
  logic m_nan_q;

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      m_part_q <= g_max[EARLY_LEVELS-1].level;
      m_nan_q  <= m_nan_d;
    end
  end

  for (genvar l = EARLY_LEVELS; l < LEVELS; l++) begin : g_late
    localparam int unsigned N = DIM >> (l + 1);
    logic [N-1:0][EXP_W-1:0] level;
    for (genvar i = 0; i < N; i++) begin : g_node
      logic [EXP_W-1:0] left;
      logic [EXP_W-1:0] right;
      if (l == EARLY_LEVELS) begin : g_leaf
        assign left  = m_part_q[2*i];
        assign right = m_part_q[2*i+1];
      end else begin : g_inner
        assign left  = g_late[l-1].level[2*i];
        assign right = g_late[l-1].level[2*i+1];
      end
      assign level[i] = (left > right) ? left : right;
    end
  end

  assign m_max = g_late[LEVELS-1].level[0];

  logic [EXP_W-1:0] x_max_q;
  logic x_nan_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[0]) begin
      x_max_q <= m_max;
      x_nan_q <= m_nan_q;
    end
  end

  // Multiply significands and align them to the largest exponent. A negative
  // term is kept in ones' complement, and the missing ones are added with the
  // last pair of sums.
  logic [DIM-1:0][TERM_W-1:0] a_term_d;
  logic [DIM-1:0] a_sign_d;
  logic [NEG_W-1:0] a_neg_d;

  always_comb begin
    for (int i = 0; i < DIM; i++) begin
      logic [SIG_W-1:0] q_sig;
      logic [SIG_W-1:0] k_sig;
      logic [PROD_W-1:0] prod;
      logic [EXP_W-1:0] exponent;
      logic [EXP_W-1:0] distance;
      logic [ALIGN_W-1:0] mag;
      logic sign;
      q_sig = {q_hidden_i[i], q[i].man};
      k_sig = {k_late_hidden_i[i], k_late[i].man};
      prod = q_sig * k_sig;
      sign = q[i].sign ^ k_late[i].sign;
      exponent = exp_sum(q[i].exp, k_late[i].exp, q_skip_i[i] || k_late_skip_i[i]);
      distance = x_max_q - exponent;
      if (exponent == '0 || distance >= EXP_W'(ALIGN_W)) begin
        mag = '0;
      end else begin
        mag = {prod, FRAC_W'(0)} >> distance;
      end
      a_term_d[i] = sign ? ~{1'b0, mag} : {1'b0, mag};
      a_sign_d[i] = sign;
    end
  end

  // Count negative terms as a balanced tree
  for (genvar l = 0; l < LEVELS; l++) begin : g_neg
    localparam int unsigned N = DIM >> (l + 1);
    logic [N-1:0][NEG_W-1:0] level;
    for (genvar i = 0; i < N; i++) begin : g_node
      if (l == 0) begin : g_leaf
        assign level[i] = NEG_W'(a_sign_d[2*i]) + NEG_W'(a_sign_d[2*i+1]);
      end else begin : g_inner
        assign level[i] = g_neg[l-1].level[2*i] + g_neg[l-1].level[2*i+1];
      end
    end
  end

  assign a_neg_d = g_neg[LEVELS-1].level[0];

  logic [DIM-1:0][TERM_W-1:0] a_term_q;
  logic [NEG_W-1:0] a_neg_q;
  logic [EXP_W-1:0] a_max_q;
  logic a_nan_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[1]) begin
      a_term_q <= a_term_d;
      a_neg_q  <= a_neg_d;
      a_max_q  <= x_max_q;
      a_nan_q  <= x_nan_q;
    end
  end

  // Reduce the terms and the ones' complement corrections to four
  // carry-save rows
  localparam int unsigned T1_ROWS = 4;
  localparam int unsigned T1_LEVELS = csa_levels(DIM + 1, T1_ROWS);
  localparam int unsigned CSA_ROWS = 2;
  localparam int unsigned LAST_LEVELS = 2;
  logic [DIM:0][SUM_W-1:0] t1_in;
  logic [T1_ROWS-1:0][SUM_W-1:0] t1_rows;

  always_comb begin
    for (int i = 0; i < DIM; i++) begin
      t1_in[i] = SUM_W'(signed'(a_term_q[i]));
    end
    t1_in[DIM] = SUM_W'(a_neg_q);
  end

  arn_fp_csa #(
      .N     (DIM + 1),
      .W     (SUM_W),
      .LEVELS(T1_LEVELS),
      .OUT   (T1_ROWS)
  ) u_csa (
      .rows_i(t1_in),
      .rows_o(t1_rows)
  );

  logic [T1_ROWS-1:0][SUM_W-1:0] t1_q;
  logic [EXP_W-1:0] t1_max_q;
  logic t1_nan_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[2]) begin
      t1_q     <= t1_rows;
      t1_max_q <= a_max_q;
      t1_nan_q <= a_nan_q;
    end
  end

  // Reduce to two rows and add their low halves
  localparam int unsigned LOW_W = SUM_W / 2;
  localparam int unsigned HIGH_W = SUM_W - LOW_W;
  logic [CSA_ROWS-1:0][SUM_W-1:0] l1_rows;
  logic [LOW_W:0] l1_low_q;
  logic [CSA_ROWS-1:0][HIGH_W-1:0] l1_high_q;
  logic [EXP_W-1:0] l1_max_q;
  logic l1_nan_q;

  arn_fp_csa #(
      .N     (T1_ROWS),
      .W     (SUM_W),
      .LEVELS(LAST_LEVELS),
      .OUT   (CSA_ROWS)
  ) u_csa_last (
      .rows_i(t1_q),
      .rows_o(l1_rows)
  );

  always_ff @(posedge clk_i) begin
    if (valid_q[3]) begin
      l1_low_q <= (LOW_W + 1)'(l1_rows[0][LOW_W-1:0]) + (LOW_W + 1)'(l1_rows[1][LOW_W-1:0]);
      for (int r = 0; r < CSA_ROWS; r++) begin
        l1_high_q[r] <= l1_rows[r][SUM_W-1:LOW_W];
      end
      l1_max_q <= t1_max_q;
      l1_nan_q <= t1_nan_q;
    end
  end

  logic signed [SUM_W-1:0] sum_q;
  logic [EXP_W-1:0] sum_max_q;
  logic sum_nan_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[4]) begin
      sum_q[LOW_W-1:0] <= l1_low_q[LOW_W-1:0];
      sum_q[SUM_W-1:LOW_W] <= l1_high_q[0] + l1_high_q[1] + HIGH_W'(l1_low_q[LOW_W]);
      sum_max_q <= l1_max_q;
      sum_nan_q <= l1_nan_q;
    end
  end

  // Take the magnitude and find its leading one
  logic [MAG_W-1:0] n1_mag_d;
  logic [LEAD_W-1:0] n1_lead_d;
  logic n1_zero_d;

  always_comb begin
    n1_mag_d  = MAG_W'(sum_q[SUM_W-1] ? -sum_q : sum_q);
    n1_lead_d = '0;
    n1_zero_d = 1'b1;
    for (int i = 0; i < MAG_W; i++) begin
      if (n1_mag_d[i]) begin
        n1_lead_d = LEAD_W'(i);
        n1_zero_d = 1'b0;
      end
    end
  end

  logic [MAG_W-1:0] n1_mag_q;
  logic [LEAD_W-1:0] n1_lead_q;
  logic n1_zero_q;
  logic n1_sign_q;
  logic [EXP_W-1:0] n1_max_q;
  logic n1_nan_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[5]) begin
      n1_mag_q  <= n1_mag_d;
      n1_lead_q <= n1_lead_d;
      n1_zero_q <= n1_zero_d;
      n1_sign_q <= sum_q[SUM_W-1];
      n1_max_q  <= sum_max_q;
      n1_nan_q  <= sum_nan_q;
    end
  end

  // Place the significand field on top. A subnormal result is shifted by
  // max + W - 159 instead, which does not wait for the leading one.
  logic signed [WIDE_EXP_W-1:0] norm_exp;
  logic signed [WIDE_EXP_W-1:0] sub_shift;
  logic [MAG_W-1:0] sub_field;
  logic sub_sticky;

  always_comb begin
    norm_exp   = WIDE_EXP_W'(n1_lead_q) + WIDE_EXP_W'(n1_max_q) - WIDE_EXP_W'(EXP_BIAS);
    sub_shift  = WIDE_EXP_W'(n1_max_q) + WIDE_EXP_W'(MAG_W) - WIDE_EXP_W'(SUB_BIAS);
    sub_sticky = 1'b0;
    if (sub_shift >= WIDE_EXP_W'(0)) begin
      sub_field = n1_mag_q << sub_shift;
    end else if (sub_shift <= -WIDE_EXP_W'(MAG_W)) begin
      sub_field  = '0;
      sub_sticky = (n1_mag_q != '0);
    end else begin
      sub_field  = n1_mag_q >> (-sub_shift);
      sub_sticky = |(n1_mag_q & ((MAG_W'(1) << (-sub_shift)) - MAG_W'(1)));
    end
  end

  logic [MAG_W-1:0] n2_norm_q;
  logic signed [WIDE_EXP_W-1:0] n2_exp_q;
  logic n2_sticky_q;
  logic n2_zero_q;
  logic n2_sign_q;
  logic n2_nan_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[6]) begin
      if (norm_exp >= WIDE_EXP_W'(1)) begin
        n2_norm_q   <= n1_mag_q << (LEAD_W'(MAG_W - 1) - n1_lead_q);
        n2_exp_q    <= norm_exp;
        n2_sticky_q <= 1'b0;
      end else begin
        n2_norm_q   <= sub_field;
        n2_exp_q    <= '0;
        n2_sticky_q <= sub_sticky;
      end
      n2_zero_q <= n1_zero_q;
      n2_sign_q <= n1_sign_q;
      n2_nan_q  <= n1_nan_q;
    end
  end

  // Round to FP32
  logic [FP32_BITS-1:0] rounded;

  arn_fp_round #(
      .W(MAG_W)
  ) u_round (
      .sign_i  (n2_sign_q),
      .zero_i  (n2_zero_q),
      .field_i (n2_norm_q),
      .exp_i   (n2_exp_q),
      .sticky_i(n2_sticky_q),
      .fp_o    (rounded)
  );

  always_ff @(posedge clk_i) begin
    if (valid_q[7]) begin
      score_o <= n2_nan_q ? FP32_QNAN : rounded;
    end
  end

`ifndef SYNTHESIS
  // The sum of 128 aligned terms never reaches 2^39
  a_sum_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_q[5] |-> sum_q[SUM_W-1] == sum_q[SUM_W-2]);
  a_field_normal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_q[7] && !n2_zero_q && n2_exp_q >= WIDE_EXP_W'(1) |-> n2_norm_q[MAG_W-1]);
  a_field_subnormal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_q[7] && !n2_zero_q && n2_exp_q == WIDE_EXP_W'(0) |-> !n2_norm_q[MAG_W-1]);
`endif

endmodule
