// BF16 to FP8 E4M3 conversion of one read beat

module arn_app_cvt #(
    parameter type T = logic,
    parameter int unsigned LANES = 8
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           in_valid_i,
    input  T                               in_side_i,
    input  logic            [LANES*16-1:0] in_data_i,
    input  arn_pkg::recip_t                in_recip_i,
    output logic                           out_valid_o,
    output T                               out_side_o,
    output logic            [ LANES*8-1:0] out_data_o,
    output logic                           busy_o
);

  import arn_pkg::*;

  localparam int unsigned EXP_W = RECIP_EXP_W;
  localparam int unsigned LZ_W = 3;
  localparam int unsigned PROD_W = 32;
  localparam int unsigned HALF_W = 28;
  localparam logic signed [EXP_W-1:0] FP8_BIAS = 7;
  localparam logic signed [EXP_W-1:0] BIASED_TOP = 15;
  localparam logic signed [EXP_W-1:0] BIASED_LOW = 1;
  localparam logic signed [EXP_W-1:0] BIASED_FLOOR = -4;
  localparam logic [6:0] FP8_MAX_CODE = 7'h7E;
  localparam logic [7:0] FP8_NAN = 8'h7F;

  typedef struct packed {
    logic sign;
    logic nan;
    logic infinite;
    logic zero;
    logic signed [EXP_W-1:0] exp;
  } class_t;

  typedef struct packed {
    class_t cls;
    logic [7:0] sig;
  } lane_t;

  // Stage valids
  logic dec_valid_q;
  logic half_valid_q;
  logic mul_valid_q;
  logic out_valid_q;
  T dec_side_q;
  T half_side_q;
  T mul_side_q;
  T out_side_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dec_valid_q  <= 1'b0;
      half_valid_q <= 1'b0;
      mul_valid_q  <= 1'b0;
      out_valid_q  <= 1'b0;
    end else begin
      dec_valid_q  <= in_valid_i;
      half_valid_q <= dec_valid_q;
      mul_valid_q  <= half_valid_q;
      out_valid_q  <= mul_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i) dec_side_q <= in_side_i;
    if (dec_valid_q) half_side_q <= dec_side_q;
    if (half_valid_q) mul_side_q <= half_side_q;
    if (mul_valid_q) out_side_q <= mul_side_q;
  end

  // The reciprocal significand stays with the beat
  logic [23:0] dec_recip_sig_q;

  always_ff @(posedge clk_i) begin
    if (in_valid_i) dec_recip_sig_q <= in_recip_i.sig;
  end

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    // Decode the element and normalize a subnormal one
    logic [15:0] element;
    logic [7:0] elem_exp;
    logic [6:0] elem_man;
    logic [LZ_W-1:0] lead_zeros;
    lane_t dec;
    lane_t dec_q;

    assign element  = in_data_i[16*l+:16];
    assign elem_exp = element[14:7];
    assign elem_man = element[6:0];

    always_comb begin
      lead_zeros = LZ_W'(6);
      for (int i = 0; i < 7; i++) begin
        if (elem_man[i]) lead_zeros = LZ_W'(6 - i);
      end
    end

    always_comb begin
      dec.cls.sign = element[15] ^ in_recip_i.sign;
      dec.cls.nan = ((elem_exp == 8'hFF) && (elem_man != '0)) || in_recip_i.nan ||
          ((elem_exp == 8'h00) && (elem_man == '0) && in_recip_i.infinite) ||
          ((elem_exp == 8'hFF) && (elem_man == '0) && in_recip_i.zero);
      dec.cls.infinite = (elem_exp == 8'hFF) || in_recip_i.infinite;
      dec.cls.zero = ((elem_exp == 8'h00) && (elem_man == '0)) || in_recip_i.zero;
      if (elem_exp != 8'h00) begin
        dec.cls.exp = EXP_W'(elem_exp) - EXP_W'(127) + in_recip_i.exp;
        dec.sig = {1'b1, elem_man};
      end else begin
        dec.cls.exp = in_recip_i.exp - EXP_W'(127) - EXP_W'(lead_zeros);
        dec.sig = 8'({elem_man, 1'b0} << lead_zeros);
      end
    end

    always_ff @(posedge clk_i) begin
      if (in_valid_i) dec_q <= dec;
    end

    // Multiply the significands exactly, four element bits per half, and add the halves
    class_t half_q;
    logic [HALF_W-1:0] high_q;
    logic [HALF_W-1:0] low_q;
    class_t mul_q;
    logic [PROD_W-1:0] prod_q;

    always_ff @(posedge clk_i) begin
      if (dec_valid_q) begin
        half_q <= dec_q.cls;
        high_q <= HALF_W'(dec_q.sig[7:4]) * HALF_W'(dec_recip_sig_q);
        low_q  <= HALF_W'(dec_q.sig[3:0]) * HALF_W'(dec_recip_sig_q);
      end
      if (half_valid_q) begin
        mul_q  <= half_q;
        prod_q <= {high_q, 4'b0} + PROD_W'(low_q);
      end
    end

    // Normalize, round once to nearest even, saturate at 448
    logic signed [EXP_W-1:0] biased;
    logic [PROD_W-1:0] norm;
    logic [2:0] shift;
    logic [PROD_W+4:0] shifted;
    logic [3:0] code_exp;
    logic [2:0] code_man;
    logic round_bit;
    logic sticky_bit;
    logic [7:0] code;
    logic saturate;
    logic [7:0] byte_out;

    always_comb begin
      if (prod_q[PROD_W-1]) begin
        norm   = prod_q;
        biased = mul_q.exp + FP8_BIAS + EXP_W'(1);
      end else begin
        norm   = {prod_q[PROD_W-2:0], 1'b0};
        biased = mul_q.exp + FP8_BIAS;
      end

      // Below the normal range the value is shifted down onto the 2^-9 grid
      if (biased >= BIASED_LOW) shift = 3'd0;
      else if (biased <= BIASED_FLOOR) shift = 3'd5;
      else shift = 3'(BIASED_LOW - biased);

      shifted = {norm, 5'b0} >> shift;
      code_exp = (shift == 3'd0) ? biased[3:0] : 4'd0;
      code_man = shifted[PROD_W+3-:3];
      round_bit = shifted[PROD_W];
      sticky_bit = (shifted[PROD_W-1:0] != '0);
      code = {1'b0, code_exp, code_man} + 8'(round_bit && (sticky_bit || code_man[0]));
      saturate = (biased > BIASED_TOP) || (code > 8'(FP8_MAX_CODE));

      if (mul_q.nan) byte_out = FP8_NAN;
      else if (mul_q.infinite) byte_out = {mul_q.sign, FP8_MAX_CODE};
      else if (mul_q.zero) byte_out = {mul_q.sign, 7'h00};
      else if (saturate) byte_out = {mul_q.sign, FP8_MAX_CODE};
      else byte_out = {mul_q.sign, code[6:0]};
    end

    logic [7:0] out_q;

    always_ff @(posedge clk_i) begin
      if (mul_valid_q) out_q <= byte_out;
    end

    assign out_data_o[8*l+:8] = out_q;

`ifndef SYNTHESIS
    a_product_normal :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        mul_valid_q && !mul_q.zero && !mul_q.nan && !mul_q.infinite |-> prod_q[PROD_W-1:PROD_W-2] != '0);
`endif
  end

  assign out_valid_o = out_valid_q;
  assign out_side_o = out_side_q;
  assign busy_o = dec_valid_q || half_valid_q || mul_valid_q || out_valid_q;

`ifndef SYNTHESIS
  a_recip_normal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_valid_i && !in_recip_i.nan && !in_recip_i.infinite && !in_recip_i.zero |-> in_recip_i.sig[23]);
`endif

endmodule
