// FP32 rounding and packing

module arn_fp_round #(
    parameter int unsigned W = 48
) (
    input  logic                sign_i,
    input  logic                zero_i,
    // Significand field on top, already shifted for a subnormal result
    input  logic        [W-1:0] field_i,
    // Biased exponent, 0 for a subnormal result
    input  logic signed [ 11:0] exp_i,
    input  logic                sticky_i,
    output logic        [ 31:0] fp_o
);

  localparam int unsigned SIG_W = 24;
  localparam int unsigned REST_W = W - SIG_W;
  localparam int unsigned EXP_MAX = 255;

  logic [SIG_W-1:0] sig;
  logic guard;
  logic sticky;
  logic round_up;
  logic [SIG_W:0] sig_rounded;
  logic signed [11:0] exp_out;
  logic [22:0] mant_out;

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
      exp_out  = exp_i + 12'sd1;
      mant_out = sig_rounded[SIG_W-1:1];
    end else if (exp_i == 12'sd0 && sig_rounded[SIG_W-1]) begin
      exp_out  = 12'sd1;
      mant_out = sig_rounded[SIG_W-2:0];
    end else begin
      exp_out  = exp_i;
      mant_out = sig_rounded[SIG_W-2:0];
    end
    if (zero_i) begin
      fp_o = {sign_i, 31'b0};
    end else if (exp_out >= 12'(EXP_MAX)) begin
      fp_o = {sign_i, 8'hFF, 23'b0};
    end else begin
      fp_o = {sign_i, exp_out[7:0], mant_out};
    end
  end

endmodule
