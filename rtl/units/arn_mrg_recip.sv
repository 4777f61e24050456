// Output scale from the softmax denominator

module arn_mrg_recip #(
    parameter int unsigned SUM_W  = 64,
    parameter int unsigned FRAC_W = 42,
    parameter int unsigned TAG_W  = 4,
    parameter int unsigned MANT_W = 25,
    parameter int unsigned EXP_W  = 12
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  logic                                 in_valid_i,
    input  logic        [             TAG_W-1:0] in_tag_i,
    input  logic        [             SUM_W-1:0] in_sum_i,
    input  logic                                 in_nan_i,
    input  logic        [arn_pkg::FP32_BITS-1:0] in_scale_i,
    output logic                                 out_valid_o,
    output logic        [             TAG_W-1:0] out_tag_o,
    output logic        [            MANT_W-1:0] out_mant_o,
    output logic signed [             EXP_W-1:0] out_exp_o,
    output logic                                 out_sign_o,
    output logic                                 out_zero_o,
    output logic                                 out_nan_o
);

  import arn_pkg::*;

  localparam int unsigned STAGES = 10;
  localparam int unsigned M_W = 28;
  localparam int unsigned SEED_W = 11;
  localparam int unsigned SEED_IDX_W = 7;
  localparam int unsigned SEEDS = 1 << SEED_IDX_W;
  localparam int unsigned LZC_W = $clog2(SUM_W + 1);
  localparam int unsigned A1_W = 24;
  localparam int unsigned R1_W = 26;
  localparam int unsigned A2_W = 32;
  localparam int unsigned R2_W = 30;
  localparam int unsigned VSIG_W = FP32_SIG_W;
  localparam int unsigned SCALE_SHIFT_W = $clog2(VSIG_W);
  // Seeds are taken at the midpoints of buckets 2^-8 wide
  localparam int unsigned MID_SCALE = 1 << (SEED_IDX_W + 1);

  // Low product bits below the kept precision are dropped on purpose
  /* verilator lint_off UNUSEDSIGNAL */

  // Seed table: 2^19 / (257 + 2i) is 2^11 over the midpoint of bucket i
  logic [SEEDS-1:0][SEED_W-1:0] seed_table;
  for (genvar i = 0; i < SEEDS; i++) begin : g_seed
    assign seed_table[i] = SEED_W'((MID_SCALE << SEED_W) / (MID_SCALE + 1 + 2 * i));
  end

  // Side data travels with every stage
  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic nan;
    logic zero;
    logic sign;
    logic signed [EXP_W-1:0] exp;
    logic [VSIG_W-1:0] vsig;
  } side_t;

  logic [STAGES-1:0] valid_q;
  side_t side_q[STAGES];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) valid_q <= '0;
    else valid_q <= {valid_q[STAGES-2:0], in_valid_i};
  end

  // Normalize the sum and split the scale
  logic [LZC_W-1:0] lzc;
  logic [SUM_W-1:0] sum_norm;
  logic [M_W-1:0] m0_q;
  side_t side_in;

  always_comb begin
    lzc = LZC_W'(SUM_W);
    for (int i = 0; i < SUM_W; i++) begin
      if (in_sum_i[i]) lzc = LZC_W'(SUM_W - 1 - i);
    end
  end

  assign sum_norm = in_sum_i << lzc;

  // Normalize a subnormal scale, whose leading one moves up to the hidden bit
  fp32_t scale;
  logic [SCALE_SHIFT_W-1:0] scale_shift;

  assign scale = in_scale_i;

  always_comb begin
    scale_shift = '0;
    for (int i = 0; i < VSIG_W - 1; i++) begin
      if (in_scale_i[i]) scale_shift = SCALE_SHIFT_W'(VSIG_W - 1 - i);
    end
  end

  always_comb begin
    int field_eff;
    field_eff = (scale.exp == '0) ? 1 - int'(scale_shift) : int'(scale.exp);
    side_in.tag = in_tag_i;
    side_in.nan = in_nan_i || (scale.exp == '1);
    side_in.zero = (in_sum_i == '0) || (scale.exp == '0 && scale.man == '0);
    side_in.sign = scale.sign;
    // Scale exponent less the sum exponent, which is SUM_W-1-FRAC_W-lzc
    side_in.exp = EXP_W'(field_eff - FP32_BIAS - (int'(SUM_W) - 1 - int'(FRAC_W)) + int'(lzc));
    side_in.vsig = (scale.exp == '0) ? ({1'b0, scale.man} << scale_shift) : {1'b1, scale.man};
  end

  always_ff @(posedge clk_i) begin
    side_q[0] <= side_in;
    m0_q <= sum_norm[SUM_W-1-:M_W];
  end

  for (genvar s = 1; s < STAGES; s++) begin : g_side
    always_ff @(posedge clk_i) side_q[s] <= side_q[s-1];
  end

  // Look up the seed
  logic [M_W-1:0] m1_q;
  logic [SEED_W-1:0] r0_q;

  always_ff @(posedge clk_i) begin
    m1_q <= m0_q;
    r0_q <= seed_table[m0_q[M_W-2-:SEED_IDX_W]];
  end

  // Form m * r0 in 1.23
  logic [M_W-1:0] m2_q;
  logic [SEED_W-1:0] r0_2_q;
  logic [A1_W-1:0] a1_q;

  always_ff @(posedge clk_i) begin
    logic [M_W+SEED_W-1:0] prod;
    prod = (M_W + SEED_W)'(m1_q) * (M_W + SEED_W)'(r0_q);
    m2_q   <= m1_q;
    r0_2_q <= r0_q;
    a1_q   <= prod[M_W+SEED_W-1-:A1_W];
  end

  // Form r1 = r0 * (2 - a1), with a ones' complement for the subtract
  logic [ M_W-1:0] m3_q;
  logic [R1_W-1:0] r1_q;

  always_ff @(posedge clk_i) begin
    logic [A1_W-1:0] t1;
    logic [SEED_W+A1_W-1:0] prod;
    t1   = ~a1_q;
    prod = (SEED_W + A1_W)'(r0_2_q) * (SEED_W + A1_W)'(t1);
    m3_q <= m2_q;
    r1_q <= prod[SEED_W+A1_W-1-:R1_W];
  end

  // The three products below reduce their partial products to two
  // carry-save rows in one cycle and add the rows in the next, so that no
  // carry chain meets the fan-out of the multiplier bits
  localparam int unsigned CSA_ROWS = 2;
  localparam int unsigned A2_PROD_W = M_W + R1_W;
  localparam int unsigned R2_PROD_W = R1_W + A2_W;
  localparam int unsigned F_PROD_W = R2_W + VSIG_W;

  // Form m * r1 in 1.31 over two cycles
  logic [R1_W-1:0][A2_PROD_W-1:0] a2_pp;
  logic [CSA_ROWS-1:0][A2_PROD_W-1:0] a2_csa;
  logic [CSA_ROWS-1:0][A2_PROD_W-1:0] a2_rows_q;
  logic [R1_W-1:0] r1_4_q;
  logic [A2_W-1:0] a2_q;
  logic [R1_W-1:0] r1_5_q;

  always_comb begin
    for (int j = 0; j < R1_W; j++) begin
      a2_pp[j] = r1_q[j] ? (A2_PROD_W'(m3_q) << j) : '0;
    end
  end

  arn_fp_csa #(
      .N     (R1_W),
      .W     (A2_PROD_W),
      .LEVELS(7),
      .OUT   (CSA_ROWS)
  ) u_a2_csa (
      .rows_i(a2_pp),
      .rows_o(a2_csa)
  );

  always_ff @(posedge clk_i) begin
    a2_rows_q <= a2_csa;
    r1_4_q    <= r1_q;
  end

  always_ff @(posedge clk_i) begin
    logic [A2_PROD_W-1:0] prod;
    prod = a2_rows_q[0] + a2_rows_q[1];
    a2_q   <= prod[A2_PROD_W-2-:A2_W];
    r1_5_q <= r1_4_q;
  end

  // Form r2 = r1 * (2 - a2) over two cycles
  logic [A2_W-1:0] t2;
  logic [R1_W-1:0][R2_PROD_W-1:0] r2_pp;
  logic [CSA_ROWS-1:0][R2_PROD_W-1:0] r2_csa;
  logic [CSA_ROWS-1:0][R2_PROD_W-1:0] r2_rows_q;
  logic [R2_W-1:0] r2_q;

  assign t2 = ~a2_q;

  always_comb begin
    for (int j = 0; j < R1_W; j++) begin
      r2_pp[j] = r1_5_q[j] ? (R2_PROD_W'(t2) << j) : '0;
    end
  end

  arn_fp_csa #(
      .N     (R1_W),
      .W     (R2_PROD_W),
      .LEVELS(7),
      .OUT   (CSA_ROWS)
  ) u_r2_csa (
      .rows_i(r2_pp),
      .rows_o(r2_csa)
  );

  always_ff @(posedge clk_i) begin
    r2_rows_q <= r2_csa;
  end

  always_ff @(posedge clk_i) begin
    logic [R2_PROD_W-1:0] prod;
    prod = r2_rows_q[0] + r2_rows_q[1];
    r2_q <= prod[R2_PROD_W-3-:R2_W];
  end

  // Apply the value scale and normalize
  logic [VSIG_W-1:0][F_PROD_W-1:0] f_pp;
  logic [CSA_ROWS-1:0][F_PROD_W-1:0] f_csa;
  logic [CSA_ROWS-1:0][F_PROD_W-1:0] f_rows_q;
  logic [MANT_W-1:0] mant_q;
  logic signed [EXP_W-1:0] exp_q;

  always_comb begin
    for (int j = 0; j < VSIG_W; j++) begin
      f_pp[j] = side_q[7].vsig[j] ? (F_PROD_W'(r2_q) << j) : '0;
    end
  end

  arn_fp_csa #(
      .N     (VSIG_W),
      .W     (F_PROD_W),
      .LEVELS(7),
      .OUT   (CSA_ROWS)
  ) u_f_csa (
      .rows_i(f_pp),
      .rows_o(f_csa)
  );

  always_ff @(posedge clk_i) begin
    f_rows_q <= f_csa;
  end

  always_ff @(posedge clk_i) begin
    logic [F_PROD_W-1:0] prod;
    prod = f_rows_q[0] + f_rows_q[1];
    if (prod[F_PROD_W-1]) begin
      mant_q <= prod[F_PROD_W-1-:MANT_W];
      exp_q  <= side_q[8].exp;
    end else begin
      mant_q <= prod[F_PROD_W-2-:MANT_W];
      exp_q  <= side_q[8].exp - EXP_W'(1);
    end
  end

  /* verilator lint_on UNUSEDSIGNAL */

  assign out_valid_o = valid_q[STAGES-1];
  assign out_tag_o   = side_q[STAGES-1].tag;
  assign out_mant_o  = mant_q;
  assign out_exp_o   = exp_q;
  assign out_sign_o  = side_q[STAGES-1].sign;
  assign out_zero_o  = side_q[STAGES-1].zero;
  assign out_nan_o   = side_q[STAGES-1].nan;

endmodule
