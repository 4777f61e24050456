// FP32 reciprocal of the FP8 scales

module arn_app_recip #(
    parameter int unsigned TAG_W = 4
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        in_valid_i,
    input  logic            [TAG_W-1:0] in_tag_i,
    input  logic            [     31:0] in_scale_i,
    output logic                        out_valid_o,
    output logic            [TAG_W-1:0] out_tag_o,
    output arn_pkg::recip_t             out_recip_o
);

  import arn_pkg::*;

  localparam int unsigned D_W = 24;
  localparam int unsigned R_W = D_W + 2;
  localparam int unsigned DIGITS = 13;
  localparam int unsigned Q_W = 2 * DIGITS + 1;
  localparam int unsigned LZ_W = 5;
  localparam int unsigned EXP_W = RECIP_EXP_W;
  localparam logic signed [EXP_W-1:0] EXP_MAX = 127;
  localparam logic signed [EXP_W-1:0] EXP_DENORM_ONE = -127;
  localparam logic signed [EXP_W-1:0] EXP_DENORM_TWO = -128;

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic sign;
    logic nan;
    logic infinite;
    logic zero;
    logic signed [EXP_W-1:0] exp;
  } side_t;

  // Split the scale and normalize a subnormal one
  logic scale_sign;
  logic [7:0] scale_exp;
  logic [22:0] scale_man;
  logic [LZ_W-1:0] lead_zeros;
  side_t dec_side;
  logic [D_W-1:0] dec_div;

  assign scale_sign = in_scale_i[31];
  assign scale_exp  = in_scale_i[30:23];
  assign scale_man  = in_scale_i[22:0];

  always_comb begin
    lead_zeros = LZ_W'(22);
    for (int i = 0; i < 23; i++) begin
      if (scale_man[i]) lead_zeros = LZ_W'(22 - i);
    end
  end

  // The reciprocal of 1.f x 2^e is (1 / 1.f) x 2^-e, so the side exponent is -e
  always_comb begin
    dec_side.tag = in_tag_i;
    dec_side.sign = scale_sign;
    dec_side.nan = (scale_exp == 8'hFF) && (scale_man != '0);
    dec_side.infinite = (scale_exp == 8'h00) && (scale_man == '0);
    dec_side.zero = (scale_exp == 8'hFF) && (scale_man == '0);
    if (scale_exp != 8'h00) begin
      dec_side.exp = EXP_W'(127) - EXP_W'(scale_exp);
      dec_div = {1'b1, scale_man};
    end else begin
      dec_side.exp = EXP_W'(127) + EXP_W'(lead_zeros);
      dec_div = D_W'({scale_man, 1'b0} << lead_zeros);
    end
  end

  logic dec_valid_q;
  side_t dec_side_q;
  logic [D_W-1:0] dec_div_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) dec_valid_q <= 1'b0;
    else dec_valid_q <= in_valid_i;
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      dec_side_q <= dec_side;
      dec_div_q  <= dec_div;
    end
  end

  // Take the integer bit and the triple of the divisor
  logic [DIGITS:0] stage_valid_q;
  side_t [DIGITS:0] stage_side_q;
  logic [DIGITS:0][D_W-1:0] stage_div_q;
  logic [DIGITS-1:0][R_W-1:0] stage_triple_q;
  logic [DIGITS:0][R_W-1:0] stage_rem_q;
  logic [DIGITS:0][Q_W-1:0] stage_quot_q;

  logic first_bit;

  assign first_bit = (dec_div_q == D_W'(1 << (D_W - 1)));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) stage_valid_q <= '0;
    else stage_valid_q <= {stage_valid_q[DIGITS-1:0], dec_valid_q};
  end

  always_ff @(posedge clk_i) begin
    if (dec_valid_q) begin
      stage_side_q[0] <= dec_side_q;
      stage_div_q[0] <= dec_div_q;
      stage_triple_q[0] <= R_W'(dec_div_q) + R_W'({dec_div_q, 1'b0});
      stage_rem_q[0] <= first_bit ? '0 : R_W'(1 << (D_W - 1));
      stage_quot_q[0] <= Q_W'(first_bit);
    end
  end

  // Retire two quotient bits per stage against one, two and three times the divisor
  for (genvar s = 0; s < DIGITS; s++) begin : g_digit
    logic [R_W-1:0] shifted;
    logic [R_W:0] minus_one;
    logic [R_W:0] minus_two;
    logic [R_W:0] minus_three;
    logic [1:0] digit;
    logic [R_W-1:0] rem_next;

    assign shifted = {stage_rem_q[s][R_W-3:0], 2'b00};
    assign minus_one = {1'b0, shifted} - (R_W + 1)'(stage_div_q[s]);
    assign minus_two = {1'b0, shifted} - (R_W + 1)'({stage_div_q[s], 1'b0});
    assign minus_three = {1'b0, shifted} - (R_W + 1)'(stage_triple_q[s]);

    always_comb begin
      if (!minus_three[R_W]) begin
        digit = 2'd3;
        rem_next = minus_three[R_W-1:0];
      end else if (!minus_two[R_W]) begin
        digit = 2'd2;
        rem_next = minus_two[R_W-1:0];
      end else if (!minus_one[R_W]) begin
        digit = 2'd1;
        rem_next = minus_one[R_W-1:0];
      end else begin
        digit = 2'd0;
        rem_next = shifted;
      end
    end

    always_ff @(posedge clk_i) begin
      if (stage_valid_q[s]) begin
        stage_side_q[s+1] <= stage_side_q[s];
        stage_div_q[s+1]  <= stage_div_q[s];
        stage_rem_q[s+1]  <= rem_next;
        stage_quot_q[s+1] <= {stage_quot_q[s][Q_W-3:0], digit};
      end
    end

    if (s < DIGITS - 1) begin : g_triple
      always_ff @(posedge clk_i) begin
        if (stage_valid_q[s]) stage_triple_q[s+1] <= stage_triple_q[s];
      end
    end
  end

  // Normalize the quotient and pick the rounding position
  side_t last_side;
  logic [Q_W-1:0] quot;
  logic rem_nonzero;
  logic [D_W-1:0] norm_sig;
  logic norm_round;
  logic norm_sticky;
  logic signed [EXP_W-1:0] norm_exp;
  logic [1:0] denorm_shift;

  assign last_side = stage_side_q[DIGITS];
  assign quot = stage_quot_q[DIGITS];
  assign rem_nonzero = (stage_rem_q[DIGITS] != '0);

  always_comb begin
    if (quot[Q_W-1]) begin
      norm_sig = quot[Q_W-1-:D_W];
      norm_round = quot[Q_W-1-D_W];
      norm_sticky = (quot[Q_W-2-D_W:0] != '0) || rem_nonzero;
      norm_exp = last_side.exp;
    end else begin
      norm_sig = quot[Q_W-2-:D_W];
      norm_round = quot[Q_W-2-D_W];
      norm_sticky = (quot[Q_W-3-D_W:0] != '0) || rem_nonzero;
      norm_exp = last_side.exp - EXP_W'(1);
    end

    // A result below 2^-126 keeps fewer fraction bits, one per step below
    if (norm_exp == EXP_DENORM_ONE) denorm_shift = 2'd1;
    else if (norm_exp == EXP_DENORM_TWO) denorm_shift = 2'd2;
    else denorm_shift = 2'd0;
  end

  logic norm_valid_q;
  side_t norm_side_q;
  logic [D_W-1:0] norm_sig_q;
  logic norm_round_q;
  logic norm_sticky_q;
  logic [1:0] norm_shift_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) norm_valid_q <= 1'b0;
    else norm_valid_q <= stage_valid_q[DIGITS];
  end

  always_ff @(posedge clk_i) begin
    if (stage_valid_q[DIGITS]) begin
      norm_side_q <= last_side;
      norm_side_q.exp <= norm_exp;
      norm_sig_q <= norm_sig;
      norm_round_q <= norm_round;
      norm_sticky_q <= norm_sticky;
      norm_shift_q <= denorm_shift;
    end
  end

  // Round to nearest even at the kept position
  logic [D_W-1:0] keep_mask;
  logic [D_W-1:0] step;
  logic [D_W-1:0] kept;
  logic round_bit;
  logic sticky_bit;
  logic round_up;
  logic [D_W:0] rounded;
  recip_t result;

  always_comb begin
    keep_mask = '1 << norm_shift_q;
    step = D_W'(1) << norm_shift_q;
    kept = norm_sig_q & keep_mask;
    case (norm_shift_q)
      2'd1: begin
        round_bit  = norm_sig_q[0];
        sticky_bit = norm_round_q || norm_sticky_q;
      end
      2'd2: begin
        round_bit  = norm_sig_q[1];
        sticky_bit = norm_sig_q[0] || norm_round_q || norm_sticky_q;
      end
      default: begin
        round_bit  = norm_round_q;
        sticky_bit = norm_sticky_q;
      end
    endcase
    round_up = round_bit && (sticky_bit || ((kept & step) != '0));
    rounded = {1'b0, kept} + ((D_W + 1)'(round_up) << norm_shift_q);

    result.sign = norm_side_q.sign;
    result.nan = norm_side_q.nan;
    result.zero = norm_side_q.zero;
    result.infinite = norm_side_q.infinite;
    if (rounded[D_W]) begin
      result.sig = {1'b1, (D_W - 1)'(0)};
      result.exp = norm_side_q.exp + EXP_W'(1);
    end else begin
      result.sig = rounded[D_W-1:0];
      result.exp = norm_side_q.exp;
    end

    // Past the largest FP32 the reciprocal is infinite
    if (!norm_side_q.nan && !norm_side_q.zero && !norm_side_q.infinite && (result.exp > EXP_MAX)) begin
      result.infinite = 1'b1;
    end
  end

  logic out_valid_q;
  logic [TAG_W-1:0] out_tag_q;
  recip_t out_recip_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) out_valid_q <= 1'b0;
    else out_valid_q <= norm_valid_q;
  end

  always_ff @(posedge clk_i) begin
    if (norm_valid_q) begin
      out_tag_q   <= norm_side_q.tag;
      out_recip_q <= result;
    end
  end

  assign out_valid_o = out_valid_q;
  assign out_tag_o   = out_tag_q;
  assign out_recip_o = out_recip_q;

`ifndef SYNTHESIS
  a_divisor_normal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dec_valid_q && !dec_side_q.infinite |-> dec_div_q[D_W-1]);
  a_remainder_below_divisor :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      stage_valid_q[DIGITS] && !last_side.infinite |-> stage_rem_q[DIGITS] < R_W'(stage_div_q[DIGITS]));
  a_result_normal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_q && !out_recip_q.nan && !out_recip_q.zero && !out_recip_q.infinite |->
      out_recip_q.sig[D_W-1]);
`endif

endmodule
