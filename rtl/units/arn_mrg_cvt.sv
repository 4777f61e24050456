// Accumulator to BF16 lane

module arn_mrg_cvt #(
    parameter int unsigned ACC_W  = 48,
    parameter int unsigned MANT_W = 25,
    parameter int unsigned FEXP_W = 12
) (
    input  logic                                   clk_i,
    input  logic        [               ACC_W-1:0] acc_i,
    input  logic signed [  arn_pkg::ACC_EXP_W-1:0] exp_i,
    input  logic        [              MANT_W-1:0] f_mant_i,
    input  logic signed [              FEXP_W-1:0] f_exp_i,
    input  logic                                   f_sign_i,
    input  logic                                   f_zero_i,
    input  logic                                   f_nan_i,
    input  logic        [arn_pkg::V_SPECIAL_W-1:0] special_i,
    output logic        [  arn_pkg::BF16_BITS-1:0] bf16_o
);

  import arn_pkg::*;

  localparam int unsigned E_W = 20;
  localparam int unsigned LZC_W = $clog2(ACC_W + 1);
  localparam int unsigned NORM_W = 26;
  localparam int unsigned PROD_W = NORM_W + MANT_W;
  localparam int unsigned SH_W = 5;
  localparam int DENORM_MAX = (1 << SH_W) - 1;
  localparam int EXP_MAX = (1 << BF16_EXP_W) - 1;
  localparam logic signed [ACC_EXP_W-1:0] EXP_NAN = {1'b0, {(ACC_EXP_W - 1) {1'b1}}};
  localparam int unsigned INF_STAGES = 5;
  // Guard bit below the kept BF16 significand
  localparam int unsigned GUARD_BIT = NORM_W - 2 - BF16_MAN_W;

  // An infinite V element decides its dimension alone, unless the scale is zero
  logic special_inf;
  logic special_nan;
  logic inf_sign;
  logic [INF_STAGES-1:0] inf_q;
  logic [INF_STAGES-1:0] inf_sign_q;

  assign special_inf = (special_i == V_SPECIAL_POS_INF) || (special_i == V_SPECIAL_NEG_INF);
  assign special_nan = (special_i == V_SPECIAL_NAN) || (special_inf && f_zero_i);
  assign inf_sign = (special_i == V_SPECIAL_NEG_INF) ^ f_sign_i;

  always_ff @(posedge clk_i) begin
    inf_q      <= {inf_q[INF_STAGES-2:0], special_inf};
    inf_sign_q <= {inf_sign_q[INF_STAGES-2:0], inf_sign};
  end

  // Register the accumulator as it comes
  logic [ACC_W-1:0] acc1_q;
  logic sign1_q;
  logic nan1_q;
  logic zero1_q;
  logic signed [E_W-1:0] exp1_q;
  // Every lane holds its own copy of the head scale, so that synthesis does
  // not merge the eight copies into one register that drives all products
  (* keep *) logic [MANT_W-1:0] fm1_q;

  always_ff @(posedge clk_i) begin
    acc1_q  <= acc_i;
    sign1_q <= acc_i[ACC_W-1] ^ f_sign_i;
    nan1_q  <= (exp_i == EXP_NAN) || f_nan_i || special_nan;
    zero1_q <= f_zero_i;
    exp1_q  <= E_W'(exp_i) + E_W'(f_exp_i) + E_W'(ACC_W - 1);
    fm1_q   <= f_mant_i;
  end

  // Take the magnitude after the register. The accumulator comes straight
  // from the port, and its carry chain does not fit in the input's half clock.
  logic [ACC_W-1:0] mag1;
  assign mag1 = acc1_q[ACC_W-1] ? (~acc1_q + ACC_W'(1)) : acc1_q;

  // Normalize the accumulator
  logic [LZC_W-1:0] lzc;
  // Bits below the kept significand are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ACC_W-1:0] shifted;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NORM_W-1:0] norm2_q;
  logic sign2_q;
  logic nan2_q;
  logic zero2_q;
  logic signed [E_W-1:0] exp2_q;
  (* keep *) logic [MANT_W-1:0] fm2_q;

  always_comb begin
    lzc = LZC_W'(ACC_W);
    for (int i = 0; i < ACC_W; i++) begin
      if (mag1[i]) lzc = LZC_W'(ACC_W - 1 - i);
    end
  end

  assign shifted = mag1 << lzc;

  always_ff @(posedge clk_i) begin
    norm2_q <= shifted[ACC_W-1-:NORM_W];
    sign2_q <= sign1_q;
    nan2_q  <= nan1_q;
    zero2_q <= zero1_q || (acc1_q == '0);
    exp2_q  <= exp1_q - E_W'(lzc);
    fm2_q   <= fm1_q;
  end

  // Multiply by the head scale. The partial products are reduced to two
  // carry-save rows in one stage and added in the next, so that no carry
  // chain meets the fan-out of the scale bits.
  localparam int unsigned CSA_ROWS = 2;
  localparam int unsigned CSA_LEVELS = 7;

  logic [MANT_W-1:0][PROD_W-1:0] pp_rows;
  logic [CSA_ROWS-1:0][PROD_W-1:0] csa_rows;
  logic [CSA_ROWS-1:0][PROD_W-1:0] rows3_q;
  logic [PROD_W-1:0] prod4_q;
  logic sign3_q;
  logic nan3_q;
  logic zero3_q;
  logic signed [E_W-1:0] exp3_q;
  logic sign4_q;
  logic nan4_q;
  logic zero4_q;
  logic signed [E_W-1:0] exp4_q;

  always_comb begin
    for (int j = 0; j < MANT_W; j++) begin
      pp_rows[j] = fm2_q[j] ? (PROD_W'(norm2_q) << j) : '0;
    end
  end

  arn_fp_csa #(
      .N     (MANT_W),
      .W     (PROD_W),
      .LEVELS(CSA_LEVELS),
      .OUT   (CSA_ROWS)
  ) u_csa (
      .rows_i(pp_rows),
      .rows_o(csa_rows)
  );

  always_ff @(posedge clk_i) begin
    rows3_q <= csa_rows;
    sign3_q <= sign2_q;
    nan3_q  <= nan2_q;
    zero3_q <= zero2_q;
    exp3_q  <= exp2_q;
  end

  always_ff @(posedge clk_i) begin
    prod4_q <= rows3_q[0] + rows3_q[1];
    sign4_q <= sign3_q;
    nan4_q  <= nan3_q;
    zero4_q <= zero3_q;
    exp4_q  <= exp3_q;
  end

  // Normalize the product and bias the exponent
  logic [NORM_W-1:0] m5_q;
  logic signed [E_W-1:0] biased5_q;
  logic sign5_q;
  logic nan5_q;
  logic zero5_q;

  always_ff @(posedge clk_i) begin
    if (prod4_q[PROD_W-1]) begin
      m5_q <= prod4_q[PROD_W-1-:NORM_W];
      biased5_q <= exp4_q + E_W'(BF16_BIAS + 1);
    end else begin
      m5_q <= prod4_q[PROD_W-2-:NORM_W];
      biased5_q <= exp4_q + E_W'(BF16_BIAS);
    end
    sign5_q <= sign4_q;
    nan5_q  <= nan4_q;
    zero5_q <= zero4_q;
  end

  // Round to nearest even, subnormals and overflow included. The exponent
  // and significand round as one field, so a carry moves into the exponent.
  localparam int unsigned MAG_W = BF16_EXP_W + BF16_MAN_W;
  bf16_t bf16_q;

  always_ff @(posedge clk_i) begin
    logic [SH_W-1:0] denorm;
    logic [NORM_W-1:0] m;
    logic lost;
    logic guard;
    logic sticky;
    logic [BF16_EXP_W-1:0] body_exp;
    logic [MAG_W-1:0] rounded;
    bf16_t result;
    if (biased5_q >= E_W'(1)) denorm = '0;
    else if (biased5_q <= -E_W'(DENORM_MAX - 1)) denorm = SH_W'(DENORM_MAX);
    else denorm = SH_W'(E_W'(1) - biased5_q);
    m = m5_q >> denorm;
    lost = |(m5_q & ~(NORM_W'('1) << denorm));
    guard = m[GUARD_BIT];
    sticky = lost || (|m[GUARD_BIT-1:0]);
    body_exp = (biased5_q >= E_W'(1)) ? biased5_q[BF16_EXP_W-1:0] : '0;
    rounded = {body_exp, m[NORM_W-2-:BF16_MAN_W]} + MAG_W'(guard && (sticky || m[GUARD_BIT+1]));
    result.sign = sign5_q;
    {result.exp, result.man} = rounded;
    if (nan5_q) begin
      result = BF16_QNAN;
    end else if (inf_q[INF_STAGES-1]) begin
      result.sign = inf_sign_q[INF_STAGES-1];
      result.exp  = '1;
      result.man  = '0;
    end else if (zero5_q) begin
      result.exp = '0;
      result.man = '0;
    end else if (biased5_q >= E_W'(EXP_MAX)) begin
      result.exp = '1;
      result.man = '0;
    end
    bf16_q <= result;
  end

  assign bf16_o = bf16_q;

endmodule
