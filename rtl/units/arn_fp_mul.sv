// FP32 multiplier, five stages

module arn_fp_mul (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        in_valid_i,
    input  logic [31:0] a_i,
    input  logic [31:0] b_i,
    output logic        out_valid_o,
    output logic [31:0] prod_o
);

  localparam int unsigned SIG_W = 24;
  localparam int unsigned PROD_W = 2 * SIG_W;
  localparam int unsigned LEAD_W = $clog2(PROD_W);
  localparam logic [31:0] QNAN = 32'h7FC0_0000;

  // Multiply significands in three parts and add exponents
  localparam int unsigned PART_W = 8;
  localparam int unsigned PARTS = SIG_W / PART_W;
  localparam int unsigned PP_W = SIG_W + PART_W;
  logic p1_valid_q;
  logic [PARTS-1:0][PP_W-1:0] p1_part_q;
  logic signed [11:0] p1_exp_q;
  logic p1_sign_q;
  logic p1_nan_q;
  logic p1_inf_q;

  logic [7:0] a_exp;
  logic [7:0] b_exp;
  logic a_nan;
  logic b_nan;
  logic a_inf;
  logic b_inf;
  logic a_zero;
  logic b_zero;
  logic [SIG_W-1:0] a_sig;
  logic [SIG_W-1:0] b_sig;

  always_comb begin
    a_exp  = a_i[30:23];
    b_exp  = b_i[30:23];
    a_nan  = (a_exp == 8'hFF) && (a_i[22:0] != '0);
    b_nan  = (b_exp == 8'hFF) && (b_i[22:0] != '0);
    a_inf  = (a_exp == 8'hFF) && (a_i[22:0] == '0);
    b_inf  = (b_exp == 8'hFF) && (b_i[22:0] == '0);
    a_zero = (a_i[30:0] == '0);
    b_zero = (b_i[30:0] == '0);
    a_sig  = {a_exp != 8'h00, a_i[22:0]};
    b_sig  = {b_exp != 8'h00, b_i[22:0]};
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p1_valid_q <= 1'b0;
    end else begin
      p1_valid_q <= in_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      for (int p = 0; p < PARTS; p++) begin
        p1_part_q[p] <= PP_W'(a_sig) * PP_W'(b_sig[p*PART_W+:PART_W]);
      end
      p1_exp_q  <= 12'(a_exp == 8'h00 ? 8'd1 : a_exp) + 12'(b_exp == 8'h00 ? 8'd1 : b_exp);
      p1_sign_q <= a_i[31] ^ b_i[31];
      p1_nan_q  <= a_nan || b_nan || (a_inf && b_zero) || (b_inf && a_zero);
      p1_inf_q  <= a_inf || b_inf;
    end
  end

  // Add the parts
  logic s1_valid_q;
  logic [PROD_W-1:0] s1_prod_q;
  logic signed [11:0] s1_exp_q;
  logic s1_sign_q;
  logic s1_nan_q;
  logic s1_inf_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= p1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (p1_valid_q) begin
      s1_prod_q <= PROD_W'(p1_part_q[0]) + (PROD_W'(p1_part_q[1]) << PART_W)
          + (PROD_W'(p1_part_q[2]) << (2 * PART_W));
      s1_exp_q <= p1_exp_q;
      s1_sign_q <= p1_sign_q;
      s1_nan_q <= p1_nan_q;
      s1_inf_q <= p1_inf_q;
    end
  end

  // Find the leading one, and shift for a subnormal result, which does not
  // wait for it. The leading one of a normal product sits at bit 46 or 47, so
  // the biased exponent of the leading bit is lead + exp_a + exp_b - 173. A
  // subnormal result is shifted by exp_a + exp_b - 127.
  logic [LEAD_W-1:0] lead;
  logic lead_found;
  logic signed [11:0] sub_shift;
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
    sub_shift  = s1_exp_q - 12'sd127;
    sub_sticky = 1'b0;
    if (sub_shift >= 12'sd0) begin
      sub_field = s1_prod_q << sub_shift;
    end else if (sub_shift <= -12'(PROD_W)) begin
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
  logic signed [11:0] l1_exp_q;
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
      l1_exp_q        <= s1_exp_q + 12'(lead) - 12'sd173;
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
  logic signed [11:0] s2_exp_q;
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
      if (l1_exp_q >= 12'sd1) begin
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
  logic [31:0] rounded;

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

  always_ff @(posedge clk_i) begin
    if (s2_valid_q) begin
      if (s2_nan_q) begin
        prod_o <= QNAN;
      end else if (s2_inf_q) begin
        prod_o <= {s2_sign_q, 8'hFF, 23'b0};
      end else begin
        prod_o <= rounded;
      end
    end
  end

`ifndef SYNTHESIS
  a_field_normal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s2_valid_q && !s2_zero_q && s2_exp_q >= 12'sd1 |-> s2_norm_q[PROD_W-1]);
  a_field_subnormal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s2_valid_q && !s2_zero_q && s2_exp_q == 12'sd0 |-> !s2_norm_q[PROD_W-1]);
`endif

endmodule
