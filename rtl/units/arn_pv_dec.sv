// V row decode

module arn_pv_dec #(
    parameter int unsigned DIMS    = 128,
    parameter int unsigned WORD_W  = 2048,
    parameter int unsigned VSIG_W  = 8,
    parameter int unsigned FIELD_W = 8,
    parameter int unsigned SPECIAL_W = $bits(arn_pkg::V_SPECIAL_NONE)
) (
    input  logic                             fp8_i,
    input  logic                             odd_row_i,
    input  logic [WORD_W-1:0]                word_i,
    output logic [  DIMS-1:0][   VSIG_W-1:0] sig_o,
    output logic [  DIMS-1:0]                sgn_o,
    output logic [  DIMS-1:0][  FIELD_W-1:0] exp_o,
    output logic [  DIMS-1:0][SPECIAL_W-1:0] special_o
);

  import arn_pkg::*;

  localparam int unsigned HALF_W = WORD_W / 2;
  localparam int unsigned BF16_W = 16;
  localparam int unsigned BF16_MANT_W = 7;
  localparam int unsigned FP8_W = 8;
  localparam int unsigned FP8_MANT_W = 3;
  localparam int unsigned FP8_EXP_W = 4;
  localparam int unsigned FP8_PAD_W = VSIG_W - 1 - FP8_MANT_W;

  // Exponent fields of FP8 elements rebased to the BF16 bias (127 - 7)
  localparam logic [FIELD_W-1:0] FP8_REBASE = FIELD_W'(120);
  localparam logic [FIELD_W-1:0] FP8_SUB_EXP = FIELD_W'(121);

  typedef struct packed {
    logic sign;
    logic [FIELD_W-1:0] exp;
    logic [BF16_MANT_W-1:0] mant;
  } bf16_t;

  typedef struct packed {
    logic sign;
    logic [FP8_EXP_W-1:0] exp;
    logic [FP8_MANT_W-1:0] mant;
  } fp8_t;

  logic [HALF_W-1:0] fp8_half;

  assign fp8_half = odd_row_i ? word_i[WORD_W-1:HALF_W] : word_i[HALF_W-1:0];

  // Decode V elements to significand and exponent field
  always_comb begin
    for (int d = 0; d < DIMS; d++) begin
      bf16_t bf;
      fp8_t f8;
      logic special;
      logic [FIELD_W-1:0] exp;
      bf = word_i[d*BF16_W+:BF16_W];
      f8 = fp8_half[d*FP8_W+:FP8_W];
      if (fp8_i) begin
        sgn_o[d] = f8.sign;
        sig_o[d] = {f8.exp != '0, f8.mant, FP8_PAD_W'(0)};
        exp = (f8.exp == '0) ? FP8_SUB_EXP : FIELD_W'(f8.exp) + FP8_REBASE;
        special = (f8.exp == '1) && (f8.mant == '1);
        special_o[d] = special ? V_SPECIAL_NAN : V_SPECIAL_NONE;
      end else begin
        sgn_o[d] = bf.sign;
        sig_o[d] = {bf.exp != '0, bf.mant};
        exp = (bf.exp == '0) ? FIELD_W'(1) : bf.exp;
        special = (bf.exp == '1);
        if (!special) special_o[d] = V_SPECIAL_NONE;
        else if (bf.mant != '0) special_o[d] = V_SPECIAL_NAN;
        else special_o[d] = bf.sign ? V_SPECIAL_NEG_INF : V_SPECIAL_POS_INF;
      end
      // Keep infinite and NaN elements out of the sums; they are tracked per dimension
      if (special) sig_o[d] = '0;
      exp_o[d] = (sig_o[d] == '0) ? '0 : exp;
    end
  end

endmodule
