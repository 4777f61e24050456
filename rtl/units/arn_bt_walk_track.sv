// Entry writes of a walk and their responses

module arn_bt_walk_track #(
    parameter int unsigned DEPTH = 16
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          busy_i,
    // Entry writes as the cache takes them
    input  logic                          push_i,
    input  logic                          push_named_i,
    input  logic [arn_pkg::PAGE_ID_W-1:0] push_page_i,
    output logic                          room_o,
    // Write responses in issue order
    input  logic                          wr_done_i,
    input  logic                          wr_done_err_i,
    // Release of a page whose entry write failed
    input  logic                          hold_i,
    output logic                          give_o,
    input  logic                          give_ready_i,
    output logic [arn_pkg::PAGE_ID_W-1:0] give_page_o,
    output logic                          idle_o
);

  import arn_pkg::*;

  localparam int unsigned CNT_W = $clog2(DEPTH + 1);

  typedef struct packed {
    logic named;
    logic [PAGE_ID_W-1:0] page;
  } track_t;

  track_t track_in;
  track_t track_head;
  logic track_pop;
  logic track_valid;
  logic track_in_ready;
  logic [CNT_W-1:0] track_count;
  logic answer_valid;
  logic answer_err;
  logic answer_in_ready;
  logic [CNT_W-1:0] answer_count;
  logic give_back;
  logic give_q;
  logic give_fire;

  assign room_o = (track_count < CNT_W'(DEPTH));

  // Track every entry write to its response, which the cache returns in issue order
  assign track_in.named = push_named_i;
  assign track_in.page = push_page_i;

  arn_fifo #(
      .T    (track_t),
      .DEPTH(DEPTH)
  ) u_track_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (push_i),
      .in_ready_o (track_in_ready),
      .in_data_i  (track_in),
      .out_valid_o(track_valid),
      .out_ready_i(track_pop),
      .out_data_o (track_head),
      .count_o    (track_count)
  );

  arn_fifo #(
      .T    (logic),
      .DEPTH(DEPTH)
  ) u_answer_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (wr_done_i),
      .in_ready_o (answer_in_ready),
      .in_data_i  (wr_done_err_i),
      .out_valid_o(answer_valid),
      .out_ready_i(track_pop),
      .out_data_o (answer_err),
      .count_o    (answer_count)
  );

  // Remove the reference of a page whose entry write failed, because no table names it
  assign give_back = track_valid && answer_valid && answer_err && track_head.named;
  assign give_fire = give_q && give_ready_i;
  assign track_pop = track_valid && answer_valid && (!give_back || give_fire);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      give_q <= 1'b0;
    end else if (give_fire) begin
      give_q <= 1'b0;
    end else if (give_back && !hold_i) begin
      give_q <= 1'b1;
    end
  end

  assign give_o = give_q;
  assign give_page_o = track_head.page;
  assign idle_o = !track_valid && !give_q;

  // Unused fields
  logic unused;
  assign unused = ^{track_in_ready, answer_in_ready};

`ifndef SYNTHESIS
  a_track_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_i |-> track_in_ready);
  a_answer_tracked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_done_i |-> busy_i && (answer_count < track_count));
  a_give_failed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) give_q |-> give_back);
  a_give_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      give_q && !give_ready_i |=> give_q && $stable(
      give_page_o
  ));
`endif

endmodule
