// Block-table line fills

module arn_bt_cache_fill #(
    parameter type sys_rd_req_t = arn_pkg::sys_rd_req_t,
    parameter type sys_rd_rsp_t = arn_pkg::sys_rd_rsp_t,
    parameter int unsigned IDX_W = 6,
    parameter int unsigned DEPTH = 8
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic                              live_i,
    // Line to fill
    input  logic                              fill_i,
    input  logic        [          IDX_W-1:0] fill_idx_i,
    input  logic        [arn_pkg::ADDR_W-1:0] fill_addr_i,
    output logic                              room_o,
    output logic                              ar_free_o,
    // Beats as they land, in fill order
    output logic                              valid_o,
    output logic        [          IDX_W-1:0] idx_o,
    output logic        [                1:0] beat_o,
    output logic                              beat_fire_o,
    output logic                              beat_ok_o,
    output logic                              last_o,
    output logic                              ar_pending_o,
    // Sys read client
    output sys_rd_req_t                       sys_rd_req_o,
    input  sys_rd_rsp_t                       sys_rd_rsp_i
);

  import arn_pkg::*;

  localparam int unsigned BEATS = 4;

  logic ar_valid_q;
  logic [ADDR_W-1:0] ar_addr_q;
  logic ar_fire;
  logic [1:0] beat_q;

  assign ar_fire = ar_valid_q && sys_rd_rsp_i.ar_ready;
  assign ar_free_o = !ar_valid_q || sys_rd_rsp_i.ar_ready;
  assign ar_pending_o = ar_valid_q;

  // One line burst a fill
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q <= 1'b0;
    end else if (fill_i) begin
      ar_valid_q <= 1'b1;
    end else if (ar_fire) begin
      ar_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fill_i) ar_addr_q <= fill_addr_i;
  end

  arn_fifo #(
      .T    (logic [IDX_W-1:0]),
      .DEPTH(DEPTH)
  ) u_fill_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (fill_i),
      .in_ready_o (room_o),
      .in_data_i  (fill_idx_i),
      .out_valid_o(valid_o),
      .out_ready_i(last_o),
      .out_data_o (idx_o),
      .count_o    ()
  );

  assign beat_fire_o = sys_rd_rsp_i.r_valid && live_i;
  assign last_o = beat_fire_o && (beat_q == 2'd3);
  assign beat_ok_o = (sys_rd_rsp_i.r.resp == RESP_OKAY);
  assign beat_o = beat_q;

  always_comb begin
    sys_rd_req_o = '0;
    sys_rd_req_o.ar_valid = ar_valid_q;
    sys_rd_req_o.ar.addr = ar_addr_q;
    sys_rd_req_o.ar.len = 8'(BEATS - 1);
    sys_rd_req_o.r_ready = live_i;
  end

  // Count the beats of the fill at the head
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q <= '0;
    end else if (beat_fire_o) begin
      beat_q <= beat_q + 2'd1;
    end
  end

`ifndef SYNTHESIS
  a_fill_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fill_i |-> room_o && ar_free_o);
  a_beat_has_fill :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sys_rd_rsp_i.r_valid |-> valid_o);
  a_fill_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      beat_fire_o |-> (sys_rd_rsp_i.r.last == last_o));
  a_ar_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sys_rd_req_o.ar_valid && !sys_rd_rsp_i.ar_ready |=> sys_rd_req_o.ar_valid &&
      $stable(
      sys_rd_req_o.ar
  ));
`endif

endmodule
