// Denominator merge and output scales

module arn_mrg_fac #(
    parameter int unsigned HEADS = 8,
    parameter int unsigned SUM_W = 64,
    parameter int unsigned FRAC_W = 42,
    parameter int unsigned MANT_W = 25,
    parameter int unsigned FEXP_W = 12,
    parameter int unsigned SETS = 2,
    parameter int unsigned SCALE_W = arn_pkg::FP32_BITS,
    parameter type factor_t = logic
) (
    input  logic                                                          clk_i,
    input  logic                                                          rst_ni,
    // Slot partials
    input  logic                                                          part_valid_i,
    output logic                                                          part_ready_o,
    input  arn_pkg::part_t                                                part_i,
    // The oldest pass without scales
    input  logic                                                          pass_valid_i,
    input  logic              [arn_pkg::JOB_W-1:0]                        pass_slot_i,
    input  arn_pkg::pass_id_t                                             pass_i,
    input  logic              [       SCALE_W-1:0]                        pass_scale_i,
    output logic                                                          pass_done_o,
    // Factor sets, read and freed by the output side
    input  logic                                                          set_rd_i,
    input  logic                                                          set_free_i,
    output logic              [          SETS-1:0]                        set_ready_o,
    output logic              [          SETS-1:0][arn_pkg::STATUS_W-1:0] set_status_o,
    output factor_t           [          SETS-1:0][            HEADS-1:0] factors_o
);

  import arn_pkg::*;

  // One head still takes a one-bit index
  localparam int unsigned HEAD_W = (HEADS > 1) ? $clog2(HEADS) : 1;

  // Factor set and head of a scale in flight
  typedef struct packed {
    logic set;
    logic [HEAD_W-1:0] head;
  } tag_t;

  // Merge denominators
  logic fin_valid;
  logic fin_ready;
  logic [HEADS-1:0][SUM_W-1:0] fin_sum;
  logic [HEADS-1:0] fin_nan;
  logic [JOB_W-1:0] fin_job;
  pass_id_t fin_pass;
  logic [STATUS_W-1:0] fin_status;

  // Take partials through a skid buffer, so that their conversion to fixed
  // point starts from registers
  logic part_valid;
  logic part_ready;
  part_t part;

  arn_skid #(
      .T(part_t)
  ) u_part_in (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (part_valid_i),
      .in_ready_o (part_ready_o),
      .in_data_i  (part_i),
      .out_valid_o(part_valid),
      .out_ready_i(part_ready),
      .out_data_o (part)
  );

  arn_mrg_sum #(
      .HEADS (HEADS),
      .SUM_W (SUM_W),
      .FRAC_W(FRAC_W)
  ) u_sum (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .part_valid_i(part_valid),
      .part_ready_o(part_ready),
      .part_i      (part),
      .fin_valid_o (fin_valid),
      .fin_ready_i (fin_ready),
      .fin_sum_o   (fin_sum),
      .fin_nan_o   (fin_nan),
      .fin_job_o   (fin_job),
      .fin_pass_o  (fin_pass),
      .fin_status_o(fin_status)
  );

  // Two factor sets, so one pass computes while the previous one writes
  factor_t [SETS-1:0][HEADS-1:0] factors_q;
  logic [SETS-1:0] set_busy_q;
  logic [SETS-1:0] set_ready_q;
  logic [SETS-1:0][STATUS_W-1:0] set_status_q;
  logic set_wr_q;
  logic stream_q;
  logic [HEAD_W-1:0] stream_head_q;
  logic stream_start;
  logic stream_last;

  logic recip_valid;
  tag_t recip_tag;
  tag_t stream_tag;
  logic [MANT_W-1:0] recip_mant;
  logic signed [FEXP_W-1:0] recip_exp;
  logic recip_sign;
  logic recip_zero;
  logic recip_nan;

  assign stream_start = !stream_q && fin_valid && pass_valid_i && !set_busy_q[set_wr_q];
  assign stream_last = stream_q && (stream_head_q == HEAD_W'(HEADS - 1));
  assign fin_ready = stream_last;
  assign pass_done_o = stream_last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stream_q <= 1'b0;
      stream_head_q <= '0;
      set_wr_q <= 1'b0;
      set_busy_q <= '0;
      set_ready_q <= '0;
      set_status_q <= '0;
    end else begin
      if (stream_start) begin
        stream_q <= 1'b1;
        stream_head_q <= '0;
        set_busy_q[set_wr_q] <= 1'b1;
        set_status_q[set_wr_q] <= fin_status;
      end else if (stream_last) begin
        stream_q <= 1'b0;
        set_wr_q <= !set_wr_q;
      end else if (stream_q) begin
        stream_head_q <= stream_head_q + 1'b1;
      end
      if (recip_valid && (recip_tag.head == HEAD_W'(HEADS - 1))) begin
        set_ready_q[recip_tag.set] <= 1'b1;
      end
      if (set_free_i) begin
        set_busy_q[set_rd_i]  <= 1'b0;
        set_ready_q[set_rd_i] <= 1'b0;
      end
    end
  end

  assign set_ready_o  = set_ready_q;
  assign set_status_o = set_status_q;

  // Compute the output scale of each head
  always_comb begin
    stream_tag.set  = set_wr_q;
    stream_tag.head = stream_head_q;
  end

  arn_mrg_recip #(
      .SUM_W (SUM_W),
      .FRAC_W(FRAC_W),
      .TAG_W ($bits(tag_t)),
      .MANT_W(MANT_W),
      .EXP_W (FEXP_W)
  ) u_recip (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (stream_q),
      .in_tag_i   (stream_tag),
      .in_sum_i   (fin_sum[stream_head_q]),
      .in_nan_i   (fin_nan[stream_head_q]),
      .in_scale_i (pass_scale_i),
      .out_valid_o(recip_valid),
      .out_tag_o  (recip_tag),
      .out_mant_o (recip_mant),
      .out_exp_o  (recip_exp),
      .out_sign_o (recip_sign),
      .out_zero_o (recip_zero),
      .out_nan_o  (recip_nan)
  );

  always_ff @(posedge clk_i) begin
    if (recip_valid) begin
      factors_q[recip_tag.set][recip_tag.head].mant <= recip_mant;
      factors_q[recip_tag.set][recip_tag.head].exp  <= recip_exp;
      factors_q[recip_tag.set][recip_tag.head].sign <= recip_sign;
      factors_q[recip_tag.set][recip_tag.head].zero <= recip_zero;
      factors_q[recip_tag.set][recip_tag.head].nan  <= recip_nan;
    end
  end

  assign factors_o = factors_q;

`ifndef SYNTHESIS
  a_partial_matches_pass :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      stream_start |-> (fin_job == pass_slot_i) && (fin_pass.num == pass_i.num) &&
      (!fin_pass.last || pass_i.last));
`endif

endmodule
