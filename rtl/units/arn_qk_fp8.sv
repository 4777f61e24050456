// FP8 E4M3 to BF16

module arn_qk_fp8 (
    input  logic [ 7:0] fp8_i,
    output logic [15:0] bf16_o
);

  localparam logic [7:0] EXP_SHIFT = 8'd120;

  logic sign;
  logic [3:0] exponent;
  logic [2:0] mantissa;

  assign sign = fp8_i[7];
  assign exponent = fp8_i[6:3];
  assign mantissa = fp8_i[2:0];

  // Widen normals, normalize subnormals, keep NaN (E4M3 has no infinity)
  always_comb begin
    if (exponent == 4'hF && mantissa == 3'h7) begin
      bf16_o = {sign, 8'hFF, 7'h40};
    end else if (exponent != 4'h0) begin
      bf16_o = {sign, 8'(exponent) + EXP_SHIFT, mantissa, 4'b0};
    end else if (mantissa[2]) begin
      bf16_o = {sign, 8'd120, mantissa[1:0], 5'b0};
    end else if (mantissa[1]) begin
      bf16_o = {sign, 8'd119, mantissa[0], 6'b0};
    end else if (mantissa[0]) begin
      bf16_o = {sign, 8'd118, 7'b0};
    end else begin
      bf16_o = {sign, 15'b0};
    end
  end

endmodule
