// FP32 rounding and packing

module arn_fp_round #(
    parameter int unsigned W = 48
) (
    input  logic                                       sign_i,
    input  logic                                       zero_i,
    // Significand field on top, already shifted for a subnormal result
    input  logic        [                       W-1:0] field_i,
    // Biased exponent, 0 for a subnormal result
    input  logic signed [arn_pkg::FP32_WIDE_EXP_W-1:0] exp_i,
    input  logic                                       sticky_i,
    output logic        [      arn_pkg::FP32_BITS-1:0] fp_o
);

  import arn_pkg::*;

  localparam int unsigned EXP_W = FP32_WIDE_EXP_W;
  localparam int unsigned SIG_W = FP32_SIG_W;
  localparam int unsigned REST_W = W - SIG_W;
  localparam int unsigned EXP_MAX = (1 << FP32_EXP_W) - 1;

  logic [SIG_W-1:0] sig;
  logic guard;
  logic sticky;
  logic round_up;
  logic [SIG_W:0] sig_rounded;
  logic signed [EXP_W-1:0] exp_out;
  logic [FP32_MAN_W-1:0] mant_out;
  fp32_t result;

  assign fp_o = result;

  // Round to nearest even
  always_comb begin
    sig = field_i[W-1-:SIG_W];
    guard = field_i[REST_W-1];
    sticky = sticky_i || (|field_i[REST_W-2:0]);
    round_up = guard && (sticky || sig[0]);
    sig_rounded = {1'b0, sig} + (SIG_W + 1)'(round_up);
  end

  // Pack with overflow to infinity
  always_comb begin
    if (sig_rounded[SIG_W]) begin
      exp_out  = exp_i + EXP_W'(1);
      mant_out = sig_rounded[SIG_W-1:1];
    end else if (exp_i == EXP_W'(0) && sig_rounded[SIG_W-1]) begin
      exp_out  = EXP_W'(1);
      mant_out = sig_rounded[SIG_W-2:0];
    end else begin
      exp_out  = exp_i;
      mant_out = sig_rounded[SIG_W-2:0];
    end
    result.sign = sign_i;
    if (zero_i) begin
      result.exp = '0;
      result.man = '0;
    end else if (exp_out >= EXP_W'(EXP_MAX)) begin
      result.exp = '1;
      result.man = '0;
    end else begin
      result.exp = exp_out[FP32_EXP_W-1:0];
      result.man = mant_out;
    end
  end

endmodule
