// FP8 E4M3 to BF16

module arn_qk_fp8 #(
    parameter int unsigned FP8_W  = arn_pkg::FP8_BITS,
    parameter int unsigned BF16_W = arn_pkg::BF16_BITS
) (
    input  logic [ FP8_W-1:0] fp8_i,
    output logic [BF16_W-1:0] bf16_o
);

  import arn_pkg::*;

  localparam logic [BF16_EXP_W-1:0] EXP_SHIFT = BF16_EXP_W'(BF16_BIAS - E4M3_BIAS);
  localparam logic [BF16_MAN_W-1:0] QNAN_MANT = {1'b1, (BF16_MAN_W - 1)'(0)};

  fp8_t  in;
  bf16_t out;

  assign in = fp8_i;
  assign bf16_o = out;

  // Widen normals, normalize subnormals, keep NaN (E4M3 has no infinity)
  always_comb begin
    out.sign = in.sign;
    out.exp  = '0;
    out.man  = '0;
    if (in.exp == '1 && in.man == '1) begin
      out.exp = '1;
      out.man = QNAN_MANT;
    end else if (in.exp != '0) begin
      out.exp = BF16_EXP_W'(in.exp) + EXP_SHIFT;
      out.man = {in.man, (BF16_MAN_W - E4M3_MAN_W)'(0)};
    end else if (in.man[2]) begin
      out.exp = EXP_SHIFT;
      out.man = {in.man[1:0], (BF16_MAN_W - E4M3_MAN_W + 1)'(0)};
    end else if (in.man[1]) begin
      out.exp = EXP_SHIFT - BF16_EXP_W'(1);
      out.man = {in.man[0], (BF16_MAN_W - E4M3_MAN_W + 2)'(0)};
    end else if (in.man[0]) begin
      out.exp = EXP_SHIFT - BF16_EXP_W'(2);
    end
  end

endmodule
