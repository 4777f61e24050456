// Outcome of each block-table job once its entry writes are answered

module arn_bt_outcome #(
    parameter type sts_t = arn_pkg::bt_sts_t,
    parameter int unsigned STS_DEPTH = 8,
    parameter int unsigned WR_RES_DEPTH = 32
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    // Job that leaves the emission side
    input  logic                          push_i,
    input  logic                          merge_i,
    output logic                          push_ready_o,
    input  sts_t                          sts_i,
    input  logic [                   1:0] writes_i,
    input  logic                          named_i,
    input  logic [arn_pkg::PAGE_ID_W-1:0] named_page_i,
    input  logic                          displaced_i,
    input  logic [arn_pkg::PAGE_ID_W-1:0] displaced_page_i,
    // Entry write responses of jobs, in order
    input  logic                          wr_done_i,
    input  logic                          wr_done_err_i,
    output logic                          wr_res_valid_o,
    // Page reference to drop after a write response
    input  logic                          drop_need_i,
    input  logic                          drop_req_i,
    output logic                          drop_set_o,
    output logic [arn_pkg::PAGE_ID_W-1:0] drop_set_page_o,
    // Outcome
    output logic                          sts_valid_o,
    input  logic                          sts_ready_i,
    output sts_t                          sts_o
);

  import arn_pkg::*;

  sts_t sts_head;
  logic [1:0] sts_writes;
  logic sts_head_valid;
  logic sts_head_merge;
  logic head_done;
  logic head_out;
  logic merge_pop;
  logic [15:0] sum_new_q;
  logic [15:0] sum_freed_q;
  logic sum_err_q;
  logic [1:0] sts_head_writes;
  logic sts_head_named;
  logic [PAGE_ID_W-1:0] sts_head_page;
  logic sts_head_displaced;
  logic [PAGE_ID_W-1:0] sts_head_displaced_page;
  logic wr_res_err;
  logic wr_res_pop;
  logic wr_res_in_ready;
  logic [1:0] seen_q;
  logic seen_err_q;
  logic slide_freed_q;

  // Hold each job with its write count until the responses arrive
  arn_fifo #(
      .T    (logic [$bits(sts_t)+2*PAGE_ID_W+4:0]),
      .DEPTH(STS_DEPTH)
  ) u_sts_fifo (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .flush_i(1'b0),
      .in_valid_i(push_i),
      .in_ready_o(push_ready_o),
      .in_data_i({merge_i, displaced_i, displaced_page_i, named_i, named_page_i, writes_i, sts_i}),
      .out_valid_o(sts_head_valid),
      .out_ready_i(head_out),
      .out_data_o({
        sts_head_merge,
        sts_head_displaced,
        sts_head_displaced_page,
        sts_head_named,
        sts_head_page,
        sts_head_writes,
        sts_head
      }),
      .count_o()
  );

  arn_fifo #(
      .T    (logic),
      .DEPTH(WR_RES_DEPTH)
  ) u_wr_res_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (wr_done_i),
      .in_ready_o (wr_res_in_ready),
      .in_data_i  (wr_done_err_i),
      .out_valid_o(wr_res_valid_o),
      .out_ready_i(wr_res_pop),
      .out_data_o (wr_res_err),
      .count_o    ()
  );

  assign sts_writes = sts_head_writes;
  assign wr_res_pop = sts_head_valid && wr_res_valid_o && (seen_q != sts_writes) && !drop_need_i;

  // The first write of a job is its new entry
  assign drop_set_o = wr_res_pop && (seen_q == '0) &&
      (wr_res_err ? sts_head_named : sts_head_displaced);
  assign drop_set_page_o = wr_res_err ? sts_head_page : sts_head_displaced_page;

  // Hold the outcome until its drop has gone to the allocator
  assign head_done = sts_head_valid && (seen_q == sts_writes) && !drop_need_i && !drop_req_i;
  assign sts_valid_o = head_done && !sts_head_merge;
  assign merge_pop = head_done && sts_head_merge;
  assign head_out = (sts_valid_o && sts_ready_i) || merge_pop;

  // Add up the parts of a chunk into its last part's outcome
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_new_q   <= '0;
      sum_freed_q <= '0;
      sum_err_q   <= 1'b0;
    end else if (merge_pop) begin
      sum_new_q   <= sum_new_q + sts_head.pages_new;
      sum_freed_q <= sum_freed_q + sts_head.pages_freed + 16'(slide_freed_q);
      sum_err_q   <= sum_err_q || seen_err_q;
    end else if (sts_valid_o && sts_ready_i) begin
      sum_new_q   <= '0;
      sum_freed_q <= '0;
      sum_err_q   <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_q <= '0;
      seen_err_q <= 1'b0;
      slide_freed_q <= 1'b0;
    end else if (head_out) begin
      seen_q <= '0;
      seen_err_q <= 1'b0;
      slide_freed_q <= 1'b0;
    end else if (wr_res_pop) begin
      seen_q <= seen_q + 2'd1;
      // A ring entry that failed is followed by no header write
      if ((seen_q == '0) && wr_res_err && (sts_writes == 2'd2)) seen_q <= 2'd2;
      seen_err_q <= seen_err_q || wr_res_err;
      if ((seen_q == '0) && !wr_res_err && sts_head_displaced) slide_freed_q <= 1'b1;
    end
  end

  always_comb begin
    sts_o = sts_head;
    sts_o.pages_new = sts_head.pages_new + sum_new_q;
    sts_o.pages_freed = sts_head.pages_freed + 16'(slide_freed_q) + sum_freed_q;
    if ((sts_head.status == ST_OK) && (seen_err_q || sum_err_q)) sts_o.status = ST_WRITE_ERR;
  end

`ifndef SYNTHESIS
  a_wr_res_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_done_i |-> wr_res_in_ready);
  a_sts_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sts_valid_o && !sts_ready_i |=> sts_valid_o && $stable(
      sts_o
  ));
`endif

endmodule
