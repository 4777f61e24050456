// Entry-write bookkeeping and page releases of a ring remap

module arn_bt_remap_wr #(
    parameter int unsigned WR_DEPTH = 32,
    parameter int unsigned WR_SHARE = WR_DEPTH
) (
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    // Entry write as it goes to the cache
    input  logic                                          note_i,
    input  logic                                          take_i,
    input  logic                                          place_i,
    input  logic                                          keep_i,
    input  logic                                          mapped_i,
    input  logic                                          moves_i,
    input  logic                [                   10:0] distance_i,
    input  logic                [arn_pkg::PAGE_ID_W-1:0] page_i,
    // Entry write responses of the step, in order
    input  logic                                          wr_done_i,
    input  logic                                          wr_done_err_i,
    output logic                                          room_o,
    output logic                                          noted_idle_o,
    // Give back the pages taken out before a failed clear
    input  logic                                          undo_i,
    input  logic                                          undo_release_i,
    output logic                                          rel_in_ready_o,
    input  logic                                          fail_pop_i,
    output logic                                          fail_valid_o,
    output logic                [                   10:0] fail_dist_o,
    // Return of a shrink's reservation
    input  logic                                          unres_i,
    input  logic                [    arn_pkg::RES_W-1:0] unres_amount_i,
    output logic                                          rel_valid_o,
    output logic                                          answers_idle_o,
    // Page allocator
    output logic                                          alloc_req_valid_o,
    input  logic                                          alloc_req_ready_i,
    output arn_pkg::alloc_req_t                           alloc_req_o,
    input  logic                                          alloc_rsp_valid_i,
    output logic                                          alloc_rsp_ready_o
);

  import arn_pkg::*;

  localparam int unsigned RING_LEN_W = 11;
  localparam int unsigned ANSWER_W = 8;
  localparam int unsigned WR_CNT_W = $clog2(WR_DEPTH + 1);

  // What the response of an entry write decides
  typedef enum logic [1:0] {
    WR_NONE,
    WR_RELEASE,
    WR_HOLD,
    WR_PLACE
  } wr_kind_e;

  typedef struct packed {
    wr_kind_e kind;
    logic [RING_LEN_W-1:0] distance;
    logic [PAGE_ID_W-1:0] page;
  } wr_info_t;

  logic wr_in_ready;
  logic wr_head_valid;
  wr_info_t wr_in;
  wr_info_t wr_head;
  logic [WR_CNT_W-1:0] wr_count;
  logic rel_push;
  logic rel_in_ready;
  logic [PAGE_ID_W-1:0] rel_in;
  logic rel_pop;
  logic [PAGE_ID_W-1:0] rel_page;
  logic [WR_CNT_W-1:0] rel_count;
  logic fail_push;
  logic fail_in_ready;

  // Keep room for the release that each write's response may ask for, and keep to the step's
  // share of the cache's unanswered writes
  assign room_o = ((32'(wr_count) + 32'(rel_count) + 32'd2) <= WR_DEPTH) &&
      ((32'(wr_count) + 32'd2) <= WR_SHARE);
  assign noted_idle_o = (wr_count == '0);
  assign rel_in_ready_o = rel_in_ready;

  // Note each write as it goes, and settle it on its response
  always_comb begin
    wr_in.kind = WR_NONE;
    wr_in.distance = distance_i;
    wr_in.page = page_i;
    if (take_i) begin
      if (keep_i) wr_in.kind = WR_HOLD;
      else if (mapped_i) wr_in.kind = WR_RELEASE;
    end else if (place_i && moves_i) begin
      wr_in.kind = WR_PLACE;
    end
  end

  arn_fifo #(
      .T    (wr_info_t),
      .DEPTH(WR_DEPTH)
  ) u_wr_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (note_i),
      .in_ready_o (wr_in_ready),
      .in_data_i  (wr_in),
      .out_valid_o(wr_head_valid),
      .out_ready_i(wr_done_i),
      .out_data_o (wr_head),
      .count_o    (wr_count)
  );

  // A cleared page that was not kept goes, and so does a placed page whose write failed
  assign rel_push = (wr_done_i && (((wr_head.kind == WR_RELEASE) && !wr_done_err_i) ||
                                   ((wr_head.kind == WR_PLACE) && wr_done_err_i))) ||
      (undo_release_i && rel_in_ready);
  assign rel_in = undo_i ? page_i : wr_head.page;

  arn_fifo #(
      .T    (logic [PAGE_ID_W-1:0]),
      .DEPTH(WR_DEPTH)
  ) u_rel_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (rel_push),
      .in_ready_o (rel_in_ready),
      .in_data_i  (rel_in),
      .out_valid_o(rel_valid_o),
      .out_ready_i(rel_pop),
      .out_data_o (rel_page),
      .count_o    (rel_count)
  );

  // Kept pages whose clear failed, in distance order
  assign fail_push = wr_done_i && wr_done_err_i && (wr_head.kind == WR_HOLD);

  arn_fifo #(
      .T    (logic [RING_LEN_W-1:0]),
      .DEPTH(WR_DEPTH)
  ) u_fail_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (fail_push),
      .in_ready_o (fail_in_ready),
      .in_data_i  (wr_head.distance),
      .out_valid_o(fail_valid_o),
      .out_ready_i(fail_pop_i),
      .out_data_o (fail_dist_o),
      .count_o    ()
  );

  // Releases and the unreserve
  logic [ANSWER_W-1:0] alloc_out_q;
  logic alloc_fire;

  always_comb begin
    alloc_req_o = '0;
    alloc_req_o.pool = POOL_LOCAL;
    alloc_req_valid_o = 1'b0;
    if (rel_valid_o) begin
      alloc_req_valid_o = (alloc_out_q != '1);
      alloc_req_o.op = AL_DECREF;
      alloc_req_o.page = rel_page;
    end else if (unres_i) begin
      alloc_req_valid_o = (alloc_out_q != '1);
      alloc_req_o.op = AL_UNRESERVE;
      alloc_req_o.amount = unres_amount_i;
    end
  end

  assign alloc_fire = alloc_req_valid_o && alloc_req_ready_i;
  assign rel_pop = alloc_fire && rel_valid_o;
  assign alloc_rsp_ready_o = (alloc_out_q != '0);

  // Count the allocator answers still to come
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_out_q <= '0;
    end else begin
      alloc_out_q <= alloc_out_q + ANSWER_W'(alloc_fire) -
          ANSWER_W'(alloc_rsp_valid_i && alloc_rsp_ready_o);
    end
  end

  assign answers_idle_o = (alloc_out_q == '0);

`ifndef SYNTHESIS
  a_write_noted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) note_i |-> wr_in_ready);
  a_response_noted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_done_i |-> wr_head_valid);
  a_release_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rel_push |-> rel_in_ready);
  a_fail_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fail_push |-> fail_in_ready);
`endif

endmodule
