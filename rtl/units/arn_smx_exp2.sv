// exp2 by table and polynomial

module arn_smx_exp2 (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        in_valid_i,
    // 2^(frac - shift), frac with 30 fraction bits
    input  logic [ 7:0] shift_i,
    input  logic [29:0] frac_i,
    input  logic        zero_i,
    input  logic        nan_i,
    output logic        out_valid_o,
    output logic [31:0] prob_o,
    // The same value with 30 fraction bits
    output logic [30:0] prob_fix_o
);

  localparam int unsigned STAGES = 7;
  localparam logic [23:0] LN2 = 24'hB1_7218;
  localparam logic [31:0] QNAN = 32'h7FC0_0000;
  localparam logic [7:0] SHIFT_MAX = 8'd126;
  // The table value has 27 fraction bits
  localparam int unsigned OP_W = 28;
  localparam int unsigned PROD_W = 2 * OP_W;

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
  logic [STAGES-3:0][7:0] shift_q;
  logic [STAGES-3:0] zero_q;
  logic [STAGES-3:0] nan_q;

  always_ff @(posedge clk_i) begin
    shift_q <= {shift_q[STAGES-4:0], shift_i};
    zero_q  <= {zero_q[STAGES-4:0], zero_i || (shift_i > SHIFT_MAX)};
    nan_q   <= {nan_q[STAGES-4:0], nan_i};
  end

  // Look up the top eight bits and scale the rest by ln 2, in two halves
  logic [OP_W-1:0] table_value;

  arn_smx_exp2_rom u_rom (
      .index_i(frac_i[29:22]),
      .value_o(table_value)
  );

  logic [OP_W-1:0] e1_table_q;
  logic [33:0] e1_low_q;
  logic [33:0] e1_high_q;

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      e1_table_q <= table_value;
      e1_low_q   <= 34'(frac_i[21:0]) * 34'(LN2[11:0]);
      e1_high_q  <= 34'(frac_i[21:0]) * 34'(LN2[23:12]);
    end
  end

  // Form u with 40 fraction bits, and square its top bits from the high half
  logic [31:0] u_full;
  logic [13:0] u_top;

  always_comb begin
    u_full = 32'(((46'(e1_high_q) << 12) + 46'(e1_low_q)) >> 14);
    u_top  = 14'(e1_high_q >> 20);
  end

  logic [OP_W-1:0] e2_table_q;
  logic [31:0] e2_u_q;
  logic [27:0] e2_square_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[0]) begin
      e2_table_q  <= e1_table_q;
      e2_u_q      <= u_full;
      e2_square_q <= 28'(u_top) * 28'(u_top);
    end
  end

  // Evaluate d = u + u^2/2 with 27 fraction bits, so that 2^r = 1 + d
  localparam int unsigned D_W = 19;
  localparam int unsigned T_TOP_W = 20;
  localparam int unsigned D_LOW_W = D_W / 2;
  logic [D_W-1:0] delta;

  assign delta = D_W'((41'(e2_u_q) + 41'(e2_square_q >> 5)) >> 13);

  logic [OP_W-1:0] e3_table_q;
  logic [ D_W-1:0] e3_delta_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[1]) begin
      e3_table_q <= e2_table_q;
      e3_delta_q <= delta;
    end
  end

  // Multiply the top of the table value by d in two halves
  localparam int unsigned PART_W = T_TOP_W + D_W;
  logic [OP_W-1:0] e4_table_q;
  logic [PART_W-1:0] e4_low_q;
  logic [PART_W-1:0] e4_high_q;
  logic [T_TOP_W-1:0] table_top;

  assign table_top = e3_table_q[OP_W-1-:T_TOP_W];

  always_ff @(posedge clk_i) begin
    if (valid_q[2]) begin
      e4_table_q <= e3_table_q;
      e4_low_q   <= PART_W'(table_top) * PART_W'(e3_delta_q[D_LOW_W-1:0]);
      e4_high_q  <= PART_W'(table_top) * PART_W'(e3_delta_q[D_W-1:D_LOW_W]);
    end
  end

  // Add table, low half and high half on a grid of 54 fraction bits
  localparam int unsigned TOP_SHIFT = OP_W - T_TOP_W;
  logic [PROD_W-1:0] e5_prod_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[3]) begin
      e5_prod_q <= (PROD_W'(e4_table_q) << 27) + (PROD_W'(e4_low_q) << TOP_SHIFT)
          + (PROD_W'(e4_high_q) << (TOP_SHIFT + D_LOW_W));
    end
  end

  // Round to FP32, the result is always normal here
  logic [23:0] sig;
  logic guard;
  logic sticky;
  logic [24:0] sig_rounded;
  logic [7:0] exponent;
  logic [31:0] rounded;
  logic [7:0] e5_shift;

  assign e5_shift = shift_q[4];

  always_comb begin
    if (e5_prod_q[PROD_W-1]) begin
      sig = e5_prod_q[PROD_W-1-:24];
      guard = e5_prod_q[PROD_W-25];
      sticky = |e5_prod_q[PROD_W-26:0];
      exponent = 8'd128 - e5_shift;
    end else begin
      sig = e5_prod_q[PROD_W-2-:24];
      guard = e5_prod_q[PROD_W-26];
      sticky = |e5_prod_q[PROD_W-27:0];
      exponent = 8'd127 - e5_shift;
    end
    sig_rounded = {1'b0, sig} + 25'(guard && (sticky || sig[0]));
    if (zero_q[4]) begin
      rounded = '0;
    end else if (sig_rounded[24]) begin
      rounded = {1'b0, exponent + 8'd1, 23'b0};
    end else begin
      rounded = {1'b0, exponent, sig_rounded[22:0]};
    end
  end

  logic [31:0] e6_prob_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[4]) begin
      e6_prob_q <= nan_q[4] ? QNAN : rounded;
    end
  end

  // Convert to fixed point for the slot sums
  logic [7:0] fix_shift;

  assign fix_shift = 8'd127 - e6_prob_q[30:23];

  always_ff @(posedge clk_i) begin
    if (valid_q[5]) begin
      prob_o <= e6_prob_q;
      if (e6_prob_q[30:23] == 8'h00 || e6_prob_q[30:23] == 8'hFF || fix_shift > 8'd30) begin
        prob_fix_o <= '0;
      end else begin
        prob_fix_o <= {1'b1, e6_prob_q[22:0], 7'b0} >> fix_shift;
      end
    end
  end

`ifndef SYNTHESIS
  a_normalized :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_q[4] && !zero_q[4] |-> sig_rounded[24] || sig_rounded[23]);
  a_prob_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_q[5] && e6_prob_q != QNAN |-> e6_prob_q <= 32'h3F80_0000);
`endif

endmodule
