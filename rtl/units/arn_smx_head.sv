// Running max, probability and slot sum of one head

module arn_smx_head (
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    input  logic                                             in_valid_i,
    input  arn_pkg::tok_kind_e                               in_kind_i,
    input  logic                                             in_live_i,
    input  logic                                             in_last_i,
    input  logic               [     arn_pkg::FP32_BITS-1:0] x_i,
    // Probability, ten cycles after the input
    output logic               [     arn_pkg::FP32_BITS-1:0] prob_o,
    output logic               [arn_pkg::PROB_RESCALE_W-1:0] rescale_o,
    // Slot partial, fourteen cycles after the input
    output logic               [    arn_pkg::PART_MAX_W-1:0] part_max_o,
    output logic               [     arn_pkg::FP32_BITS-1:0] part_sum_o
);

  import arn_pkg::*;

  localparam int unsigned FRAC_W = 30;
  localparam int unsigned MAG_W = 47;
  localparam int unsigned FIX_W = MAG_W + 1;
  localparam int unsigned INT_W = FIX_W - FRAC_W;
  localparam int unsigned SUM_W = 37;
  localparam int unsigned LEAD_W = $clog2(SUM_W);
  localparam int unsigned STAGES = 13;
  localparam int unsigned FLAG_STAGES = 10;
  localparam int unsigned LIVE_STAGES = 2;
  localparam int unsigned SIG_W = FP32_SIG_W;
  localparam int unsigned MAX_W = PART_MAX_W;
  localparam logic signed [MAX_W-1:0] MAX_NONE = {1'b1, (MAX_W - 1)'(0)};
  localparam logic signed [MAX_W-1:0] MAX_TOP = {1'b0, {(MAX_W - 1) {1'b1}}};
  localparam int unsigned FACTOR_W = 12;
  localparam int unsigned LN2_W = 2 * FACTOR_W;
  localparam logic [LN2_W-1:0] LN2 = LN2_W'('hB1_7218);
  localparam int unsigned INDEX_W = 8;
  localparam int unsigned REST_W = FRAC_W - INDEX_W;
  localparam int unsigned SCALED_W = 34;
  localparam int unsigned CSA_ROWS = 2;
  localparam int unsigned SHIFT_W = 8;
  localparam int SHIFT_MAX = (1 << SHIFT_W) - 1;
  localparam int RISE_MAX = (1 << PROB_RESCALE_W) - 1;
  // The exponent field of x that puts its LSB on the grid, and the one from
  // which x saturates at 2^17
  localparam logic [FP32_EXP_W-1:0] GRID_EXP = FP32_EXP_W'(FP32_BIAS + FP32_MAN_W - FRAC_W);
  localparam logic [FP32_EXP_W-1:0] SAT_EXP = FP32_EXP_W'(FP32_BIAS + INT_W - 1);
  // The sum has 30 fraction bits
  localparam int SUM_BIAS = FP32_BIAS - FRAC_W;
  localparam int unsigned WIDE_EXP_W = FP32_WIDE_EXP_W;

  // Carry beat flags
  logic [STAGES-1:0] valid_q;
  tok_kind_e [FLAG_STAGES-1:0] kind_q;
  logic [LIVE_STAGES-1:0] live_q;
  logic [FLAG_STAGES-1:0] last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[STAGES-2:0], in_valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    kind_q <= {kind_q[FLAG_STAGES-2:0], in_kind_i};
    live_q <= {live_q[0], in_live_i};
    last_q <= {last_q[FLAG_STAGES-2:0], in_last_i};
  end

  // Shift x onto a grid of 30 fraction bits
  fp32_t x;
  logic [SIG_W-1:0] x_sig;
  logic [FP32_EXP_W-1:0] x_exp_eff;
  logic [MAG_W-1:0] f1_mag_d;
  logic f1_sticky_d;

  always_comb begin
    x = x_i;
    x_sig = {x.exp != '0, x.man};
    x_exp_eff = (x.exp == '0) ? FP32_EXP_W'(1) : x.exp;
    f1_sticky_d = 1'b0;
    if (x_exp_eff >= GRID_EXP) begin
      f1_mag_d = MAG_W'(x_sig) << (x_exp_eff - GRID_EXP);
    end else begin
      f1_mag_d = MAG_W'(x_sig >> (GRID_EXP - x_exp_eff));
      f1_sticky_d = |(x_sig & ((SIG_W'(1) << (GRID_EXP - x_exp_eff)) - SIG_W'(1)));
      if (GRID_EXP - x_exp_eff >= FP32_EXP_W'(SIG_W)) begin
        f1_mag_d = '0;
        f1_sticky_d = (x_sig != '0);
      end
    end
  end

  logic [MAG_W-1:0] f1_mag_q;
  logic f1_sticky_q;
  logic f1_sign_q;
  logic f1_sat_q;
  logic f1_nan_q;

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      f1_mag_q    <= f1_mag_d;
      f1_sticky_q <= f1_sticky_d;
      f1_sign_q   <= x.sign;
      f1_sat_q    <= (x.exp >= SAT_EXP) && !(x.exp == '1 && x.man != '0);
      f1_nan_q    <= (x.exp == '1) && (x.man != '0);
    end
  end

  // Take the floor, fraction and clamped ceiling
  logic signed [FIX_W-1:0] fix;
  logic signed [INT_W-1:0] floor_d;
  logic signed [INT_W:0] ceil_full;
  logic signed [MAX_W-1:0] ceil_d;
  logic round_up;

  always_comb begin
    fix = f1_sign_q ? -signed'({1'b0, f1_mag_q}) : signed'({1'b0, f1_mag_q});
    floor_d = INT_W'(fix >>> FRAC_W);
    round_up = (fix[FRAC_W-1:0] != '0) || (!f1_sign_q && f1_sticky_q);
    ceil_full = (INT_W + 1)'(floor_d) + (INT_W + 1)'(round_up);
    if (f1_sat_q) begin
      floor_d = f1_sign_q ? {1'b1, (INT_W - 1)'(0)} : {1'b0, {(INT_W - 1) {1'b1}}};
    end
    if (f1_sat_q || ceil_full > (INT_W + 1)'(MAX_TOP) || ceil_full < (INT_W + 1)'(MAX_NONE)) begin
      ceil_d = f1_sign_q ? MAX_NONE : MAX_TOP;
    end else begin
      ceil_d = MAX_W'(ceil_full);
    end
  end

  logic signed [INT_W-1:0] f2_floor_q;
  logic [FRAC_W-1:0] f2_frac_q;
  logic signed [MAX_W-1:0] f2_ceil_q;
  logic f2_nan_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[0]) begin
      f2_floor_q <= floor_d;
      f2_frac_q  <= f1_sat_q ? '0 : fix[FRAC_W-1:0];
      f2_ceil_q  <= ceil_d;
      f2_nan_q   <= f1_nan_q;
    end
  end

  // Scale the fraction below the table index by one half of ln 2, reduced
  // to two carry-save rows that exp2 adds
  function automatic logic [CSA_ROWS-1:0][SCALED_W-1:0] scale_rows(logic [REST_W-1:0] rest,
                                                                   logic [FACTOR_W-1:0] factor);
    logic [SCALED_W-1:0] sum;
    logic [SCALED_W-1:0] carry;
    logic [SCALED_W-1:0] row;
    logic [SCALED_W-1:0] next_sum;
    sum   = '0;
    carry = '0;
    for (int k = 0; k < $bits(factor); k++) begin
      if (factor[k]) begin
        row      = SCALED_W'(rest) << k;
        next_sum = sum ^ carry ^ row;
        carry    = ((sum & carry) | (sum & row) | (carry & row)) << 1;
        sum      = next_sum;
      end
    end
    return {carry, sum};
  endfunction

  // Track the running maximum of the pass
  logic signed [MAX_W-1:0] max_q;
  logic has_max_q;
  logic signed [MAX_W-1:0] max_new;
  logic has_new;
  logic update;
  logic rises;
  logic at_max;

  // A fraction is dropped where the floor reaches the new maximum, which only
  // happens above the clamp. Both outcomes are compared beside the update.
  always_comb begin
    update  = valid_q[1] && kind_q[1] == TK_TOKEN && live_q[1] && !f2_nan_q;
    rises   = update && (!has_max_q || f2_ceil_q > max_q);
    max_new = rises ? f2_ceil_q : max_q;
    has_new = rises || has_max_q;
    at_max  = rises ? (f2_floor_q >= INT_W'(f2_ceil_q)) : (f2_floor_q >= INT_W'(max_q));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      max_q     <= MAX_NONE;
      has_max_q <= 1'b0;
    end else if (valid_q[1] && kind_q[1] == TK_JOB_START) begin
      max_q     <= MAX_NONE;
      has_max_q <= 1'b0;
    end else begin
      max_q     <= max_new;
      has_max_q <= has_new;
    end
  end

  // The distance to the maximum and the rise are taken a cycle later, off
  // the loop that updates the maximum
  logic signed [INT_W-1:0] mx_floor_q;
  logic [INDEX_W-1:0] mx_index_q;
  logic [CSA_ROWS-1:0][SCALED_W-1:0] mx_low_rows_q;
  logic [CSA_ROWS-1:0][SCALED_W-1:0] mx_high_rows_q;
  logic mx_zero_q;
  logic mx_nan_q;
  logic signed [MAX_W-1:0] mx_prev_q;
  logic mx_prev_has_q;
  logic signed [MAX_W-1:0] mx_max_q;
  logic mx_has_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[1]) begin
      mx_floor_q     <= f2_floor_q;
      mx_index_q     <= at_max ? '0 : f2_frac_q[FRAC_W-1-:INDEX_W];
      mx_low_rows_q  <= at_max ? '0 : scale_rows(f2_frac_q[REST_W-1:0], LN2[FACTOR_W-1:0]);
      mx_high_rows_q <= at_max ? '0 : scale_rows(f2_frac_q[REST_W-1:0], LN2[LN2_W-1:FACTOR_W]);
      mx_zero_q      <= !(kind_q[1] == TK_TOKEN && live_q[1]);
      mx_nan_q       <= f2_nan_q && kind_q[1] == TK_TOKEN && live_q[1];
      mx_prev_q      <= max_q;
      mx_prev_has_q  <= has_max_q && kind_q[1] != TK_JOB_START;
      mx_max_q       <= max_new;
      mx_has_q       <= has_new;
    end
  end

  logic signed [MAX_W:0] rise_full;
  logic [PROB_RESCALE_W-1:0] rise;
  logic signed [INT_W:0] y_int;
  logic [SHIFT_W-1:0] shift;

  always_comb begin
    rise_full = (MAX_W + 1)'(mx_max_q) - (MAX_W + 1)'(mx_prev_q);
    if (!mx_prev_has_q) begin
      rise = '0;
    end else if (rise_full > (MAX_W + 1)'(RISE_MAX)) begin
      rise = PROB_RESCALE_W'(RISE_MAX);
    end else begin
      rise = PROB_RESCALE_W'(rise_full);
    end
    y_int = (INT_W + 1)'(mx_floor_q) - (INT_W + 1)'(mx_max_q);
    if (y_int >= 0) begin
      shift = '0;
    end else if (y_int < -(INT_W + 1)'(SHIFT_MAX)) begin
      shift = SHIFT_W'(SHIFT_MAX);
    end else begin
      shift = SHIFT_W'(-y_int);
    end
  end

  // These reach exp2 a cycle after the fraction
  logic [SHIFT_W-1:0] sh_shift_q;
  logic sh_zero_q;
  logic sh_nan_q;
  logic [PROB_RESCALE_W-1:0] sh_rise_q;
  logic signed [MAX_W-1:0] sh_max_q;
  logic sh_has_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[2]) begin
      sh_shift_q <= shift;
      sh_zero_q  <= mx_zero_q;
      sh_nan_q   <= mx_nan_q;
      sh_rise_q  <= rise;
      sh_max_q   <= mx_max_q;
      sh_has_q   <= mx_has_q;
    end
  end

  // Take exp2 of x - M
  logic exp_valid;
  logic [FP32_BITS-1:0] prob;
  logic [FRAC_W:0] prob_fix;

  arn_smx_exp2 #(
      .SCALED_W(SCALED_W),
      .INDEX_W (INDEX_W),
      .SHIFT_W (SHIFT_W),
      .FRAC_W  (FRAC_W),
      .ROWS    (CSA_ROWS)
  ) u_exp2 (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (valid_q[2]),
      .index_i    (mx_index_q),
      .low_rows_i (mx_low_rows_q),
      .high_rows_i(mx_high_rows_q),
      .shift_i    (sh_shift_q),
      .zero_i     (sh_zero_q),
      .nan_i      (sh_nan_q),
      .out_valid_o(exp_valid),
      .prob_o     (prob),
      .prob_fix_o (prob_fix)
  );

  // Carry rescale, maximum and NaN beside the exp2 stages
  localparam int unsigned EXP_STAGES = 6;
  logic [EXP_STAGES-1:0][PROB_RESCALE_W-1:0] rise_d_q;
  logic [EXP_STAGES-1:0][MAX_W-1:0] max_d_q;
  logic [EXP_STAGES-1:0] has_d_q;
  logic [EXP_STAGES-1:0] nan_d_q;

  always_ff @(posedge clk_i) begin
    rise_d_q <= {rise_d_q[EXP_STAGES-2:0], sh_rise_q};
    max_d_q  <= {max_d_q[EXP_STAGES-2:0], sh_max_q};
    has_d_q  <= {has_d_q[EXP_STAGES-2:0], sh_has_q};
    nan_d_q  <= {nan_d_q[EXP_STAGES-2:0], sh_nan_q};
  end

  assign prob_o = prob;
  assign rescale_o = rise_d_q[EXP_STAGES-1];

  // Keep the slot sum in carry-save form, so the rescale shift and the add fit
  // one cycle. Shifting both halves separately drops at most one unit of 2^-30.
  logic [SUM_W-1:0] acc_sum_q;
  logic [SUM_W-1:0] acc_carry_q;
  logic acc_nan_q;
  logic [SUM_W-1:0] shifted_sum;
  logic [SUM_W-1:0] shifted_carry;
  logic [SUM_W-1:0] addend;
  logic [SUM_W-1:0] csa_sum;
  logic [SUM_W-1:0] csa_carry;
  logic [PROB_RESCALE_W-1:0] acc_shift;
  logic acc_token;
  logic acc_last;

  assign acc_token = exp_valid && kind_q[9] == TK_TOKEN;
  assign acc_last  = acc_token && last_q[9];
  assign acc_shift = rise_d_q[EXP_STAGES-1];

  always_comb begin
    if (acc_shift >= PROB_RESCALE_W'(SUM_W)) begin
      shifted_sum   = '0;
      shifted_carry = '0;
    end else begin
      shifted_sum   = acc_sum_q >> acc_shift;
      shifted_carry = acc_carry_q >> acc_shift;
    end
    addend = SUM_W'(prob_fix);
    csa_sum = shifted_sum ^ shifted_carry ^ addend;
    csa_carry = ((shifted_sum & shifted_carry) | (shifted_sum & addend) | (shifted_carry & addend)) << 1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_sum_q   <= '0;
      acc_carry_q <= '0;
      acc_nan_q   <= 1'b0;
    end else if (exp_valid && kind_q[9] == TK_JOB_START) begin
      acc_sum_q   <= '0;
      acc_carry_q <= '0;
      acc_nan_q   <= 1'b0;
    end else if (acc_token) begin
      acc_sum_q   <= acc_last ? '0 : csa_sum;
      acc_carry_q <= acc_last ? '0 : csa_carry;
      acc_nan_q   <= acc_last ? 1'b0 : (acc_nan_q || nan_d_q[EXP_STAGES-1]);
    end
  end

  // Close the slot
  logic [SUM_W-1:0] s1_sum_q;
  logic [SUM_W-1:0] s1_carry_q;
  logic s1_nan_q;
  logic [MAX_W-1:0] s1_max_q;

  always_ff @(posedge clk_i) begin
    if (acc_last) begin
      s1_sum_q   <= csa_sum;
      s1_carry_q <= csa_carry;
      s1_nan_q   <= acc_nan_q || nan_d_q[EXP_STAGES-1];
      s1_max_q   <= has_d_q[EXP_STAGES-1] ? max_d_q[EXP_STAGES-1] : MAX_NONE;
    end
  end

  // Add the halves, the upper one for both carries it can take
  localparam int unsigned LOW_W = SUM_W / 2;
  localparam int unsigned HIGH_W = SUM_W - LOW_W;
  logic [LOW_W:0] total_low;
  logic [HIGH_W-1:0] total_high;
  logic [HIGH_W-1:0] total_high_up;

  always_comb begin
    total_low = (LOW_W + 1)'(s1_sum_q[LOW_W-1:0]) + (LOW_W + 1)'(s1_carry_q[LOW_W-1:0]);
    total_high = s1_sum_q[SUM_W-1:LOW_W] + s1_carry_q[SUM_W-1:LOW_W];
    total_high_up = s1_sum_q[SUM_W-1:LOW_W] + s1_carry_q[SUM_W-1:LOW_W] + HIGH_W'(1);
  end

  logic [SUM_W-1:0] s2_total_q;
  logic s2_nan_q;
  logic [MAX_W-1:0] s2_max_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[10]) begin
      s2_total_q <= {total_low[LOW_W] ? total_high_up : total_high, total_low[LOW_W-1:0]};
      s2_nan_q   <= s1_nan_q;
      s2_max_q   <= s1_max_q;
    end
  end

  // Normalize the sum
  logic [LEAD_W-1:0] lead;
  logic lead_found;

  always_comb begin
    lead = '0;
    lead_found = 1'b0;
    for (int i = 0; i < SUM_W; i++) begin
      if (s2_total_q[i]) begin
        lead = LEAD_W'(i);
        lead_found = 1'b1;
      end
    end
  end

  logic [SUM_W-1:0] s3_norm_q;
  logic signed [WIDE_EXP_W-1:0] s3_exp_q;
  logic s3_zero_q;
  logic s3_nan_q;
  logic [MAX_W-1:0] s3_max_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[11]) begin
      s3_norm_q <= s2_total_q << (LEAD_W'(SUM_W - 1) - lead);
      s3_exp_q  <= WIDE_EXP_W'(lead) + WIDE_EXP_W'(SUM_BIAS);
      s3_zero_q <= !lead_found;
      s3_nan_q  <= s2_nan_q;
      s3_max_q  <= s2_max_q;
    end
  end

  logic [FP32_BITS-1:0] sum_rounded;

  arn_fp_round #(
      .W(SUM_W)
  ) u_round (
      .sign_i  (1'b0),
      .zero_i  (s3_zero_q),
      .field_i (s3_norm_q),
      .exp_i   (s3_exp_q),
      .sticky_i(1'b0),
      .fp_o    (sum_rounded)
  );

  always_ff @(posedge clk_i) begin
    if (valid_q[12]) begin
      part_sum_o <= s3_nan_q ? FP32_QNAN : sum_rounded;
      part_max_o <= s3_max_q;
    end
  end

`ifndef SYNTHESIS
  // The slot sum stays below 2^6, so the carry-save halves never overflow
  a_acc_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      acc_token |-> (csa_sum[SUM_W-1] == 1'b0) && (csa_carry[SUM_W-1] == 1'b0));
  a_max_rises :
  assert property (@(posedge clk_i) disable iff (!rst_ni) update && has_max_q |-> max_new >= max_q);
  a_exp_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni) exp_valid == valid_q[9]);
`endif

endmodule
