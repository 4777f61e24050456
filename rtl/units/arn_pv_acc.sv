// Accumulator banks

module arn_pv_acc #(
    parameter int unsigned HEADS   = 8,
    parameter int unsigned DIMS    = 128,
    parameter int unsigned BANKS   = 2,
    parameter int unsigned MAG_W   = 26,
    parameter int unsigned SHIFT_W = 6,
    parameter int unsigned ACC_W   = 48,
    parameter int unsigned RD_DIMS = 8
) (
    input  logic                                                    clk_i,
    // Shift or add into one bank
    input  logic                                                    bank_i,
    input  logic                                                    shift_i,
    input  logic                                                    add_i,
    input  logic [               HEADS-1:0]                         shift_heads_i,
    input  logic [               HEADS-1:0]                         add_heads_i,
    input  logic [               HEADS-1:0]                         first_i,
    input  logic [               HEADS-1:0][SHIFT_W-1:0]            shamt_i,
    input  logic [               HEADS-1:0][   DIMS-1:0][MAG_W-1:0] mag_i,
    input  logic [               HEADS-1:0][   DIMS-1:0]            rnd_i,
    input  logic [               HEADS-1:0][   DIMS-1:0]            sgn_i,
    // Read of one group of dimensions
    input  logic                                                    rd_bank_i,
    input  logic [       $clog2(HEADS)-1:0]                         rd_head_i,
    input  logic [$clog2(DIMS/RD_DIMS)-1:0]                         rd_group_i,
    output logic [             RD_DIMS-1:0][  ACC_W-1:0]            rd_acc_o
);

  localparam int unsigned LANE_W = $clog2(RD_DIMS);

  typedef logic [ACC_W-1:0] acc_t;

  acc_t acc_all[BANKS][HEADS][DIMS];

  for (genvar h = 0; h < HEADS; h++) begin : g_head
    logic shift_we;
    logic add_we;
    assign shift_we = shift_i && shift_heads_i[h];
    assign add_we   = add_i && add_heads_i[h];

    for (genvar d = 0; d < DIMS; d++) begin : g_dim
      acc_t cur;
      acc_t addend;
      acc_t sum;
      acc_t shifted;
      logic carry;

      assign cur = bank_i ? acc_all[1][h][d] : acc_all[0][h][d];
      assign shifted = acc_t'($signed(cur) >>> shamt_i[h]);

      // Negate through the carry so the rounding bit costs no second adder
      assign addend = {ACC_W{sgn_i[h][d]}} ^ acc_t'(mag_i[h][d]);
      assign carry = sgn_i[h][d] ^ rnd_i[h][d];
      assign sum = (first_i[h] ? '0 : cur) + addend + acc_t'(carry);

      for (genvar b = 0; b < BANKS; b++) begin : g_bank
        acc_t acc_q;
        always_ff @(posedge clk_i) begin
          if ((shift_we || add_we) && (bank_i == 1'(b))) begin
            acc_q <= shift_we ? shifted : sum;
          end
        end
        assign acc_all[b][h][d] = acc_q;
      end
    end
  end

  // Select the group that is read
  always_comb begin
    for (int k = 0; k < RD_DIMS; k++) begin
      rd_acc_o[k] = acc_all[rd_bank_i][rd_head_i][{rd_group_i, LANE_W'(k)}];
    end
  end

endmodule
