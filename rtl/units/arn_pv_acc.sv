// Accumulator banks

module arn_pv_acc #(
    parameter int unsigned HEADS   = 8,
    parameter int unsigned DIMS    = 128,
    parameter int unsigned BANKS   = 2,
    parameter int unsigned MAG_W   = 26,
    parameter int unsigned SHIFT_W = 6,
    parameter int unsigned ACC_W   = 48,
    parameter int unsigned RD_DIMS = 8,
    parameter int unsigned GROUP_W = 4,
    parameter int unsigned SEGMENTS = 3
) (
    input  logic                                         clk_i,
    // Shift or add into one bank, with the controls of each lane; the bank
    // select and first flag come once for each segment of the accumulator
    input  logic [  HEADS-1:0][   DIMS-1:0][SEGMENTS-1:0] bank_i,
    input  logic [  HEADS-1:0][   DIMS-1:0]              shift_i,
    input  logic [  HEADS-1:0][   DIMS-1:0]              add_i,
    input  logic [  HEADS-1:0][   DIMS-1:0][SEGMENTS-1:0] first_i,
    input  logic [  HEADS-1:0][   DIMS-1:0][SHIFT_W-1:0] shamt_i,
    // Magnitudes arrive in ones' complement when their sign is set
    input  logic [  HEADS-1:0][   DIMS-1:0][  MAG_W-1:0] mag_i,
    input  logic [  HEADS-1:0][   DIMS-1:0]              rnd_i,
    input  logic [  HEADS-1:0][   DIMS-1:0]              sgn_i,
    // Read of one group of dimensions
    input  logic [  HEADS-1:0]                           rd_bank_i,
    input  logic [        2:0]                           rd_head_i,
    input  logic [  HEADS-1:0][GROUP_W-1:0]              rd_group_i,
    output logic [RD_DIMS-1:0][  ACC_W-1:0]              rd_acc_o
);

  localparam int unsigned LANE_W = $clog2(RD_DIMS);
  localparam int unsigned GROUPS = DIMS / RD_DIMS;
  localparam int unsigned GROUP_SEL_W = (GROUPS > 1) ? $clog2(GROUPS) : 1;

  localparam int unsigned SEG_W = ACC_W / SEGMENTS;

  typedef logic [ACC_W-1:0] acc_t;
  typedef logic [SEG_W-1:0] seg_t;

  if (ACC_W % SEGMENTS != 0) begin : g_seg_check
    $error("arn_pv_acc: ACC_W must be a multiple of SEGMENTS");
  end

  acc_t acc_all[BANKS][  HEADS] [DIMS];
  acc_t head_rd[HEADS][RD_DIMS];

  for (genvar h = 0; h < HEADS; h++) begin : g_head
    for (genvar d = 0; d < DIMS; d++) begin : g_dim
      acc_t cur;
      acc_t base;
      acc_t addend;
      acc_t sum;
      acc_t shifted;
      logic [SEGMENTS-1:0] carry;

      for (genvar g = 0; g < SEGMENTS; g++) begin : g_seg_sel
        assign cur[g*SEG_W+:SEG_W] = bank_i[h][d][g] ? acc_all[1][h][d][g*SEG_W+:SEG_W]
            : acc_all[0][h][d][g*SEG_W+:SEG_W];
        assign base[g*SEG_W+:SEG_W] = first_i[h][d][g] ? '0 : cur[g*SEG_W+:SEG_W];
      end

      assign shifted = acc_t'($signed(cur) >>> shamt_i[h][d]);

      // Negate through the carry so the rounding bit costs no second adder
      assign addend = {{(ACC_W - MAG_W) {sgn_i[h][d]}}, mag_i[h][d]};
      assign carry[0] = sgn_i[h][d] ^ rnd_i[h][d];

      // Add in segments, each upper one for both carries it can take, so that
      // no carry ripples through the whole accumulator in the loop
      for (genvar g = 0; g < SEGMENTS; g++) begin : g_seg_add
        if (g + 1 < SEGMENTS) begin : g_low
          logic [SEG_W:0] plain;
          logic [SEG_W:0] plus_one;
          assign plain = (SEG_W + 1)'(base[g*SEG_W+:SEG_W]) + (SEG_W + 1)'(addend[g*SEG_W+:SEG_W]);
          assign plus_one = (SEG_W + 1)'(base[g*SEG_W+:SEG_W])
              + (SEG_W + 1)'(addend[g*SEG_W+:SEG_W]) + (SEG_W + 1)'(1);
          assign sum[g*SEG_W+:SEG_W] = carry[g] ? plus_one[SEG_W-1:0] : plain[SEG_W-1:0];
          assign carry[g+1] = carry[g] ? plus_one[SEG_W] : plain[SEG_W];
        end else begin : g_top
          seg_t plain;
          seg_t plus_one;
          assign plain = base[g*SEG_W+:SEG_W] + addend[g*SEG_W+:SEG_W];
          assign plus_one = base[g*SEG_W+:SEG_W] + addend[g*SEG_W+:SEG_W] + SEG_W'(1);
          assign sum[g*SEG_W+:SEG_W] = carry[g] ? plus_one : plain;
        end
      end

      for (genvar b = 0; b < BANKS; b++) begin : g_bank
        for (genvar g = 0; g < SEGMENTS; g++) begin : g_seg
          seg_t acc_q;
          always_ff @(posedge clk_i) begin
            if ((shift_i[h][d] || add_i[h][d]) && (bank_i[h][d][g] == 1'(b))) begin
              acc_q <= shift_i[h][d] ? shifted[g*SEG_W+:SEG_W] : sum[g*SEG_W+:SEG_W];
            end
          end
          assign acc_all[b][h][d][g*SEG_W+:SEG_W] = acc_q;
        end
      end
    end

    // Select the group inside each head with the head's own copy of the request
    always_comb begin
      for (int k = 0; k < RD_DIMS; k++) begin
        logic [GROUP_SEL_W+LANE_W-1:0] index;
        index = {GROUP_SEL_W'(rd_group_i[h]), LANE_W'(k)};
        head_rd[h][k] = acc_all[rd_bank_i[h]][h][index];
      end
    end
  end

  // Select the head that is read
  always_comb begin
    for (int k = 0; k < RD_DIMS; k++) begin
      rd_acc_o[k] = head_rd[rd_head_i][k];
    end
  end

endmodule
