// Sys read port shared by row and segment reads

module arn_app_rd_share #(
    parameter type sys_rd_req_t = arn_pkg::sys_rd_req_t,
    parameter type sys_rd_rsp_t = arn_pkg::sys_rd_rsp_t,
    parameter int unsigned ORDER = 32
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    // Row reads of one-token jobs, served first
    input  sys_rd_req_t row_req_i,
    output sys_rd_rsp_t row_rsp_o,
    // Segment reads of chunk jobs
    input  sys_rd_req_t seg_req_i,
    output sys_rd_rsp_t seg_rsp_o,
    // Port
    output sys_rd_req_t sys_req_o,
    input  sys_rd_rsp_t sys_rsp_i
);

  logic ar_seg;
  logic ar_lock_q;
  logic ar_lock_seg_q;
  logic ar_room;
  logic ar_fire;
  logic r_seg;
  logic r_order_valid;
  logic r_fire;

  assign ar_seg  = ar_lock_q ? ar_lock_seg_q : !row_req_i.ar_valid;
  assign ar_fire = sys_req_o.ar_valid && sys_rsp_i.ar_ready;
  assign r_fire  = sys_rsp_i.r_valid && sys_req_o.r_ready;

  // Steer beats by a queue of the requesters, because beats of one ID come back in request order
  arn_fifo #(
      .T    (logic),
      .DEPTH(ORDER)
  ) u_order (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (ar_fire),
      .in_ready_o (ar_room),
      .in_data_i  (ar_seg),
      .out_valid_o(r_order_valid),
      .out_ready_i(r_fire && sys_rsp_i.r.last),
      .out_data_o (r_seg),
      .count_o    ()
  );

  always_comb begin
    sys_req_o = ar_seg ? seg_req_i : row_req_i;
    sys_req_o.ar_valid = (ar_seg ? seg_req_i.ar_valid : row_req_i.ar_valid) && ar_room;
    sys_req_o.r_ready = (r_order_valid && r_seg) ? seg_req_i.r_ready : row_req_i.r_ready;
    row_rsp_o = sys_rsp_i;
    row_rsp_o.ar_ready = sys_rsp_i.ar_ready && !ar_seg && ar_room;
    row_rsp_o.r_valid = sys_rsp_i.r_valid && r_order_valid && !r_seg;
    seg_rsp_o = sys_rsp_i;
    seg_rsp_o.ar_ready = sys_rsp_i.ar_ready && ar_seg && ar_room;
    seg_rsp_o.r_valid = sys_rsp_i.r_valid && r_order_valid && r_seg;
  end

  // Hold the chosen requester while its address waits
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_lock_q <= 1'b0;
      ar_lock_seg_q <= 1'b0;
    end else begin
      ar_lock_q <= sys_req_o.ar_valid && !sys_rsp_i.ar_ready;
      ar_lock_seg_q <= ar_seg;
    end
  end

`ifndef SYNTHESIS
  a_beat_owner :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sys_rsp_i.r_valid |-> r_order_valid);
  a_ar_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sys_req_o.ar_valid && !sys_rsp_i.ar_ready |=> sys_req_o.ar_valid && $stable(
      sys_req_o.ar
  ));
  a_row_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      row_req_i.ar_valid && !ar_lock_q |-> !ar_seg);
`endif

endmodule
