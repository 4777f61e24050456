// Block-table entry writes

module arn_bt_cache_wr #(
    parameter type sys_wr_req_t = arn_pkg::sys_wr_req_t,
    parameter type sys_wr_rsp_t = arn_pkg::sys_wr_rsp_t,
    parameter int unsigned IDX_W = 6,
    parameter int unsigned WR_DEPTH = 16
) (
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  logic                                        live_i,
    // Entry write of the access stage
    input  logic                                        wr_valid_i,
    output logic                                        wr_ready_o,
    input  logic               [   arn_pkg::ADDR_W-1:0] wr_table_i,
    input  logic               [  arn_pkg::LPAGE_W-1:0] wr_lpage_i,
    input  arn_pkg::bt_entry_t                          wr_data_i,
    input  logic                                        wr_client_i,
    input  logic                                        wr_line_i,
    input  logic               [             IDX_W-1:0] wr_idx_i,
    // Responses, in issue order
    output logic                                        done_o,
    output logic                                        done_err_o,
    output logic                                        done_client_o,
    output logic                                        done_line_o,
    output logic               [             IDX_W-1:0] done_idx_o,
    output logic               [$clog2(WR_DEPTH+1)-1:0] pending_o,
    // State
    output logic                                        idle_o,
    output logic                                        queue_empty_o,
    output logic                                        err_o,
    input  logic                                        err_clear_i,
    // Sys write client
    output sys_wr_req_t                                 sys_wr_req_o,
    input  sys_wr_rsp_t                                 sys_wr_rsp_i
);

  import arn_pkg::*;

  localparam int unsigned WQ_DEPTH = 4;
  localparam int unsigned BANKS = 4;

  typedef struct packed {
    logic [ADDR_W-1:0]     addr;
    bt_entry_t             data;
    logic [SYS_STRB_W-1:0] strb;
  } wr_t;

  // One strobed beat a write
  wr_t  wq_in;
  wr_t  wq_head;
  logic wq_in_ready;
  logic wq_valid;
  logic wq_pop;
  logic aw_done_q;
  logic w_done_q;
  logic aw_fire;
  logic w_fire;
  logic b_fire;
  logic wline_in_ready;
  logic wline_valid;
  logic err_q;

  assign wq_in.addr = {wr_table_i[ADDR_W-1:4] + (ADDR_W - 4)'(wr_lpage_i[LPAGE_W-1:2]), 4'b0};
  assign wq_in.data = wr_data_i;
  assign wq_in.strb = SYS_STRB_W'(4'hF) << (4 * wr_lpage_i[1:0]);
  assign wr_ready_o = wq_in_ready && wline_in_ready;

  arn_fifo #(
      .T    (wr_t),
      .DEPTH(WQ_DEPTH)
  ) u_wq_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (wr_valid_i),
      .in_ready_o (wq_in_ready),
      .in_data_i  (wq_in),
      .out_valid_o(wq_valid),
      .out_ready_i(wq_pop),
      .out_data_o (wq_head),
      .count_o    ()
  );

  // Lines and clients of the writes awaiting their response
  arn_fifo #(
      .T    (logic [IDX_W+1:0]),
      .DEPTH(WR_DEPTH)
  ) u_wline_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (wr_valid_i),
      .in_ready_o (wline_in_ready),
      .in_data_i  ({wr_client_i, wr_line_i, wr_idx_i}),
      .out_valid_o(wline_valid),
      .out_ready_i(b_fire),
      .out_data_o ({done_client_o, done_line_o, done_idx_o}),
      .count_o    (pending_o)
  );

  assign aw_fire = wq_valid && !aw_done_q && sys_wr_rsp_i.aw_ready;
  assign w_fire = wq_valid && !w_done_q && sys_wr_rsp_i.w_ready;
  assign wq_pop = wq_valid && (aw_done_q || aw_fire) && (w_done_q || w_fire);
  assign b_fire = sys_wr_rsp_i.b_valid && live_i;
  assign done_o = b_fire;
  assign done_err_o = (sys_wr_rsp_i.b_resp != RESP_OKAY);

  // Address and data go independently
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_done_q <= 1'b0;
      w_done_q  <= 1'b0;
    end else if (wq_pop) begin
      aw_done_q <= 1'b0;
      w_done_q  <= 1'b0;
    end else begin
      if (aw_fire) aw_done_q <= 1'b1;
      if (w_fire) w_done_q <= 1'b1;
    end
  end

  always_comb begin
    sys_wr_req_o = '0;
    sys_wr_req_o.aw_valid = wq_valid && !aw_done_q;
    sys_wr_req_o.aw.addr = wq_head.addr;
    sys_wr_req_o.aw.len = 8'd0;
    sys_wr_req_o.w_valid = wq_valid && !w_done_q;
    sys_wr_req_o.w.data = {BANKS{wq_head.data}};
    sys_wr_req_o.w.strb = wq_head.strb;
    sys_wr_req_o.w.last = 1'b1;
    sys_wr_req_o.b_ready = live_i;
  end

  // Sticky failed response
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_q <= 1'b0;
    end else if (b_fire && done_err_o) begin
      err_q <= 1'b1;
    end else if (err_clear_i) begin
      err_q <= 1'b0;
    end
  end

  assign err_o = err_q;
  assign idle_o = !wline_valid && !wq_valid;
  assign queue_empty_o = !wq_valid;

  // Unused fields
  logic unused;
  assign unused = ^wr_table_i[3:0];

`ifndef SYNTHESIS
  a_in_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_valid_i |-> wr_ready_o);
  a_b_has_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sys_wr_rsp_i.b_valid |-> wline_valid);
  a_aw_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sys_wr_req_o.aw_valid && !sys_wr_rsp_i.aw_ready |=> sys_wr_req_o.aw_valid &&
      $stable(
      sys_wr_req_o.aw
  ));
`endif

endmodule
