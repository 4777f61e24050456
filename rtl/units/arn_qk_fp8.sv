// FP8 E4M3 to BF16

module arn_qk_fp8 #(
    parameter int unsigned FP8_W  = 8,
    parameter int unsigned BF16_W = 16
) (
    input  logic [ FP8_W-1:0] fp8_i,
    output logic [BF16_W-1:0] bf16_o
);

  localparam int unsigned EXP_W = 4;
  localparam int unsigned MANT_W = 3;
  localparam int unsigned BF_EXP_W = 8;
  localparam int unsigned BF_MANT_W = 7;
  localparam logic [BF_EXP_W-1:0] EXP_SHIFT = BF_EXP_W'(120);
  localparam logic [BF_MANT_W-1:0] QNAN_MANT = BF_MANT_W'(7'h40);

  typedef struct packed {
    logic sign;
    logic [EXP_W-1:0] exp;
    logic [MANT_W-1:0] mant;
  } fp8_t;

  typedef struct packed {
    logic sign;
    logic [BF_EXP_W-1:0] exp;
    logic [BF_MANT_W-1:0] mant;
  } bf16_t;

  fp8_t  in;
  bf16_t out;

  assign in = fp8_i;
  assign bf16_o = out;

  // Widen normals, normalize subnormals, keep NaN (E4M3 has no infinity)
  always_comb begin
    out.sign = in.sign;
    out.exp  = '0;
    out.mant = '0;
    if (in.exp == '1 && in.mant == '1) begin
      out.exp  = '1;
      out.mant = QNAN_MANT;
    end else if (in.exp != '0) begin
      out.exp  = BF_EXP_W'(in.exp) + EXP_SHIFT;
      out.mant = {in.mant, (BF_MANT_W - MANT_W)'(0)};
    end else if (in.mant[2]) begin
      out.exp  = EXP_SHIFT;
      out.mant = {in.mant[1:0], (BF_MANT_W - MANT_W + 1)'(0)};
    end else if (in.mant[1]) begin
      out.exp  = EXP_SHIFT - BF_EXP_W'(1);
      out.mant = {in.mant[0], (BF_MANT_W - MANT_W + 2)'(0)};
    end else if (in.mant[0]) begin
      out.exp = EXP_SHIFT - BF_EXP_W'(2);
    end
  end

endmodule
