// Accumulator banks

module arn_pv_acc #(
    parameter int unsigned HEADS   = 8,
    parameter int unsigned DIMS    = 128,
    parameter int unsigned BANKS   = 2,
    parameter int unsigned MAG_W   = 26,
    parameter int unsigned SHIFT_W = 6,
    parameter int unsigned ACC_W   = 48,
    parameter int unsigned RD_DIMS = 8,
    parameter int unsigned GROUP_W = 4
) (
    input  logic                                         clk_i,
    // Shift or add into one bank, with the controls of each lane
    input  logic [  HEADS-1:0][   DIMS-1:0]              bank_i,
    input  logic [  HEADS-1:0][   DIMS-1:0]              shift_i,
    input  logic [  HEADS-1:0][   DIMS-1:0]              add_i,
    input  logic [  HEADS-1:0][   DIMS-1:0]              first_i,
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

  typedef logic [ACC_W-1:0] acc_t;

  acc_t acc_all[BANKS][  HEADS] [DIMS];
  acc_t head_rd[HEADS][RD_DIMS];

  for (genvar h = 0; h < HEADS; h++) begin : g_head
    for (genvar d = 0; d < DIMS; d++) begin : g_dim
      acc_t cur;
      acc_t addend;
      acc_t sum;
      acc_t shifted;
      logic carry;

      assign cur = bank_i[h][d] ? acc_all[1][h][d] : acc_all[0][h][d];
      assign shifted = acc_t'($signed(cur) >>> shamt_i[h][d]);

      // Negate through the carry so the rounding bit costs no second adder
      assign addend = {{(ACC_W - MAG_W) {sgn_i[h][d]}}, mag_i[h][d]};
      assign carry = sgn_i[h][d] ^ rnd_i[h][d];
      assign sum = (first_i[h][d] ? '0 : cur) + addend + acc_t'(carry);

      for (genvar b = 0; b < BANKS; b++) begin : g_bank
        acc_t acc_q;
        always_ff @(posedge clk_i) begin
          if ((shift_i[h][d] || add_i[h][d]) && (bank_i[h][d] == 1'(b))) begin
            acc_q <= shift_i[h][d] ? shifted : sum;
          end
        end
        assign acc_all[b][h][d] = acc_q;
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
