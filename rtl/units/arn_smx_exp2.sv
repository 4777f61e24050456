// exp2 by table and polynomial

module arn_smx_exp2 #(
    parameter int unsigned SCALED_W = 34,
    parameter int unsigned INDEX_W  = 8,
    parameter int unsigned SHIFT_W  = 8,
    parameter int unsigned FRAC_W   = 30,
    parameter int unsigned ROWS     = 2
) (
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  logic                                        in_valid_i,
    // 2^(frac - shift), frac with 30 fraction bits. The bits below the top
    // eight come scaled by ln 2, in two halves of the constant, each as two
    // carry-save rows. The shift and the flags come a cycle after the
    // fraction.
    input  logic [           INDEX_W-1:0]               index_i,
    input  logic [              ROWS-1:0][SCALED_W-1:0] low_rows_i,
    input  logic [              ROWS-1:0][SCALED_W-1:0] high_rows_i,
    input  logic [           SHIFT_W-1:0]               shift_i,
    input  logic                                        zero_i,
    input  logic                                        nan_i,
    // The probability seven cycles after the fraction, and the same value
    // with 30 fraction bits
    output logic                                        out_valid_o,
    output logic [arn_pkg::FP32_BITS-1:0]               prob_o,
    output logic [              FRAC_W:0]               prob_fix_o
);

  import arn_pkg::*;

  localparam int unsigned STAGES = 7;
  localparam logic [FP32_BITS-1:0] ONE = 32'h3F80_0000;
  // Below 2^-126 the result is flushed to zero
  localparam logic [SHIFT_W-1:0] SHIFT_MAX = SHIFT_W'(FP32_BIAS - 1);
  // The table value has 27 fraction bits
  localparam int unsigned TABLE_FRAC_W = 27;
  localparam int unsigned OP_W = TABLE_FRAC_W + 1;
  localparam int unsigned PROD_W = 2 * OP_W;
  localparam int unsigned SIG_W = FP32_SIG_W;

  logic [STAGES-1:0] valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[STAGES-2:0], in_valid_i};
    end
  end

  assign out_valid_o = valid_q[STAGES-1];

  // Carry the shift and flags beside the data
  localparam int unsigned SIDE_STAGES = 4;
  logic [SIDE_STAGES-1:0][SHIFT_W-1:0] shift_q;
  logic [SIDE_STAGES-1:0] zero_q;
  logic [SIDE_STAGES-1:0] nan_q;

  always_ff @(posedge clk_i) begin
    shift_q <= {shift_q[SIDE_STAGES-2:0], shift_i};
    zero_q  <= {zero_q[SIDE_STAGES-2:0], zero_i || (shift_i > SHIFT_MAX)};
    nan_q   <= {nan_q[SIDE_STAGES-2:0], nan_i};
  end

  // Look up the top eight bits and add the rows of the scaled rest
  logic [OP_W-1:0] table_value;

  arn_smx_exp2_rom u_rom (
      .index_i(index_i),
      .value_o(table_value)
  );

  logic [OP_W-1:0] e1_table_q;
  logic [SCALED_W-1:0] e1_low_q;
  logic [SCALED_W-1:0] e1_high_q;

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      e1_table_q <= table_value;
      e1_low_q   <= low_rows_i[0] + low_rows_i[1];
      e1_high_q  <= high_rows_i[0] + high_rows_i[1];
    end
  end

  // Form u with 40 fraction bits, and square its top bits from the high half.
  // The high rows weigh 2^12 times the low rows, and their sum has 54
  // fraction bits.
  localparam int unsigned FACTOR_W = 12;
  localparam int unsigned FULL_W = SCALED_W + FACTOR_W;
  localparam int unsigned U_W = 32;
  localparam int unsigned U_FRAC_W = 40;
  localparam int unsigned U_SHIFT = FRAC_W + 2 * FACTOR_W - U_FRAC_W;
  localparam int unsigned U_TOP_W = 14;
  localparam int unsigned SQUARE_W = 2 * U_TOP_W;
  logic [U_W-1:0] u_full;
  logic [U_TOP_W-1:0] u_top;

  always_comb begin
    u_full = U_W'(((FULL_W'(e1_high_q) << FACTOR_W) + FULL_W'(e1_low_q)) >> U_SHIFT);
    u_top  = U_TOP_W'(e1_high_q >> (SCALED_W - U_TOP_W));
  end

  logic [OP_W-1:0] e2_table_q;
  logic [U_W-1:0] e2_u_q;
  logic [SQUARE_W-1:0] e2_square_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[0]) begin
      e2_table_q  <= e1_table_q;
      e2_u_q      <= u_full;
      e2_square_q <= SQUARE_W'(u_top) * SQUARE_W'(u_top);
    end
  end

  // Evaluate d = u + u^2/2 with 27 fraction bits, so that 2^r = 1 + d. The
  // square has 44 fraction bits, so halving it and aligning it to u takes a
  // shift of five.
  localparam int unsigned D_W = 19;
  localparam int unsigned T_TOP_W = 20;
  localparam int unsigned D_SUM_W = 41;
  localparam int unsigned SQUARE_SHIFT = 5;
  localparam int unsigned D_SHIFT = U_FRAC_W - TABLE_FRAC_W;
  logic [D_W-1:0] delta;

  assign delta = D_W'((D_SUM_W'(e2_u_q) + D_SUM_W'(e2_square_q >> SQUARE_SHIFT)) >> D_SHIFT);

  logic [OP_W-1:0] e3_table_q;
  logic [ D_W-1:0] e3_delta_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[1]) begin
      e3_table_q <= e2_table_q;
      e3_delta_q <= delta;
    end
  end

  // Multiply the top of the table value by d, reduced to two carry-save rows
  localparam int unsigned PART_W = T_TOP_W + D_W;
  localparam int unsigned CSA_ROWS = 2;
  localparam int unsigned CSA_LEVELS = 6;

  logic [T_TOP_W-1:0] table_top;
  logic [D_W-1:0][PART_W-1:0] pp_rows;

  always_comb begin
    table_top = e3_table_q[OP_W-1-:T_TOP_W];
    for (int j = 0; j < D_W; j++) begin
      pp_rows[j] = e3_delta_q[j] ? (PART_W'(table_top) << j) : '0;
    end
  end

  // Carries never leave the top bit, because the rows add up to the product
  logic [CSA_ROWS-1:0][PART_W-1:0] csa_rows;

  arn_fp_csa #(
      .N     (D_W),
      .W     (PART_W),
      .LEVELS(CSA_LEVELS),
      .OUT   (CSA_ROWS)
  ) u_csa (
      .rows_i(pp_rows),
      .rows_o(csa_rows)
  );

  logic [OP_W-1:0] e4_table_q;
  logic [CSA_ROWS-1:0][PART_W-1:0] e4_rows_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[2]) begin
      e4_table_q <= e3_table_q;
      e4_rows_q  <= csa_rows;
    end
  end

  // Add table and product on a grid of 54 fraction bits. Below the table
  // only the product rows add, so their low parts are added first and the
  // rest is reduced to two rows beside them.
  localparam int unsigned TOP_SHIFT = OP_W - T_TOP_W;
  localparam int unsigned TABLE_SHIFT = TABLE_FRAC_W;
  localparam int unsigned LOW_W = TABLE_SHIFT - TOP_SHIFT;
  localparam int unsigned HIGH_W = PROD_W - TABLE_SHIFT;
  logic [HIGH_W-1:0] high_a;
  logic [HIGH_W-1:0] high_b;
  logic [HIGH_W-1:0] high_c;
  logic [LOW_W:0] e5_low_q;
  logic [HIGH_W-1:0] e5_sum_q;
  logic [HIGH_W-1:0] e5_carry_q;

  always_comb begin
    high_a = HIGH_W'(e4_table_q);
    high_b = HIGH_W'(e4_rows_q[0] >> LOW_W);
    high_c = HIGH_W'(e4_rows_q[1] >> LOW_W);
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[3]) begin
      e5_low_q   <= (LOW_W + 1)'(e4_rows_q[0][LOW_W-1:0]) + (LOW_W + 1)'(e4_rows_q[1][LOW_W-1:0]);
      e5_sum_q   <= high_a ^ high_b ^ high_c;
      e5_carry_q <= ((high_a & high_b) | (high_a & high_c) | (high_b & high_c)) << 1;
    end
  end

  // Add the high parts, normalize and gather the rounding bits. The result
  // is always normal here.
  logic [PROD_W-1:0] prod;
  logic [SIG_W-1:0] sig;
  logic guard;
  logic sticky;
  logic [FP32_EXP_W-1:0] exponent;
  logic [SHIFT_W-1:0] e5_shift;

  assign e5_shift = shift_q[SIDE_STAGES-1];

  always_comb begin
    prod = {e5_sum_q + e5_carry_q + HIGH_W'(e5_low_q[LOW_W]), e5_low_q[LOW_W-1:0], TOP_SHIFT'(0)};
    if (prod[PROD_W-1]) begin
      sig = prod[PROD_W-1-:SIG_W];
      guard = prod[PROD_W-1-SIG_W];
      sticky = |prod[PROD_W-2-SIG_W:0];
      exponent = FP32_EXP_W'(FP32_BIAS + 1) - e5_shift;
    end else begin
      sig = prod[PROD_W-2-:SIG_W];
      guard = prod[PROD_W-2-SIG_W];
      sticky = |prod[PROD_W-3-SIG_W:0];
      exponent = FP32_EXP_W'(FP32_BIAS) - e5_shift;
    end
  end

  // The shift to fixed point is taken here for both exponents that rounding
  // can give
  localparam int unsigned FIX_MAX = FRAC_W;
  logic [SIG_W-1:0] e6_sig_q;
  logic e6_up_q;
  logic [FP32_EXP_W-1:0] e6_exp_q;
  logic [FP32_EXP_W-1:0] e6_fix_shift_q;
  logic e6_zero_q;
  logic e6_nan_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[4]) begin
      e6_sig_q       <= sig;
      e6_up_q        <= guard && (sticky || sig[0]);
      e6_exp_q       <= exponent;
      e6_fix_shift_q <= FP32_EXP_W'(FP32_BIAS) - exponent;
      e6_zero_q      <= zero_q[SIDE_STAGES-1];
      e6_nan_q       <= nan_q[SIDE_STAGES-1];
    end
  end

  // Round to FP32 and convert to fixed point for the slot sums
  localparam int unsigned FIX_PAD_W = FRAC_W - FP32_MAN_W;
  logic [SIG_W:0] sig_rounded;
  fp32_t rounded;
  logic [FP32_EXP_W-1:0] fix_shift;
  logic [FRAC_W:0] fix;

  always_comb begin
    sig_rounded = {1'b0, e6_sig_q} + (SIG_W + 1)'(e6_up_q);
    fix_shift = sig_rounded[SIG_W] ? e6_fix_shift_q - FP32_EXP_W'(1) : e6_fix_shift_q;
    rounded.sign = 1'b0;
    if (e6_zero_q) begin
      rounded.exp = '0;
      rounded.man = '0;
    end else if (sig_rounded[SIG_W]) begin
      rounded.exp = e6_exp_q + FP32_EXP_W'(1);
      rounded.man = '0;
    end else begin
      rounded.exp = e6_exp_q;
      rounded.man = sig_rounded[FP32_MAN_W-1:0];
    end
    if (e6_zero_q || e6_nan_q || fix_shift > FP32_EXP_W'(FIX_MAX)) begin
      fix = '0;
    end else begin
      fix = {1'b1, rounded.man, FIX_PAD_W'(0)} >> fix_shift;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[5]) begin
      prob_o     <= e6_nan_q ? FP32_QNAN : rounded;
      prob_fix_o <= fix;
    end
  end

`ifndef SYNTHESIS
  a_normalized :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_q[5] && !e6_zero_q |-> sig_rounded[SIG_W] || sig_rounded[SIG_W-1]);
  a_prob_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_q[6] && prob_o != FP32_QNAN |-> prob_o <= ONE);
  a_fix_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_q[6] && prob_fix_o != '0 |-> prob_fix_o == ({1'b1, prob_o[FP32_MAN_W-1:0], FIX_PAD_W'(0)}
      >> (FP32_EXP_W'(FP32_BIAS) - prob_o[FP32_BITS-2-:FP32_EXP_W])));
`endif

endmodule
