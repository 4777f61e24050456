// Output and record write engine

module arn_mrg_wr #(
    parameter type sys_wr_req_t = arn_pkg::sys_wr_req_t,
    parameter type sys_wr_rsp_t = arn_pkg::sys_wr_rsp_t,
    parameter type rec_info_t = logic,
    parameter int unsigned BURST_DEPTH = 4,
    parameter int unsigned BEAT_DEPTH = 16,
    parameter int unsigned TAG_DEPTH = 16
) (
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    // Output bursts and job fences in order
    input  logic                                         burst_valid_i,
    output logic                                         burst_ready_o,
    input  logic                                         burst_fence_i,
    input  logic              [     arn_pkg::ADDR_W-1:0] burst_addr_i,
    input  logic              [  arn_pkg::SYS_LEN_W-1:0] burst_len_i,
    // Output beats
    input  logic                                         beat_valid_i,
    output logic                                         beat_ready_o,
    input  logic              [ arn_pkg::SYS_DATA_W-1:0] beat_i,
    output logic              [$clog2(BEAT_DEPTH+1)-1:0] beat_count_o,
    // Completion record
    input  logic                                         rec_valid_i,
    output logic                                         rec_ready_o,
    input  logic              [     arn_pkg::ADDR_W-1:0] rec_addr_i,
    input  arn_pkg::cpl_rec_t                            rec_data_i,
    input  rec_info_t                                    rec_info_i,
    // Write port
    output sys_wr_req_t                                  sys_wr_req_o,
    input  sys_wr_rsp_t                                  sys_wr_rsp_i,
    // Write responses
    output logic                                         fence_done_o,
    output logic                                         fence_err_o,
    output logic                                         rec_done_o,
    output logic                                         rec_err_o,
    output rec_info_t                                    rec_done_info_o
);

  import arn_pkg::*;

  localparam int unsigned REC_BEATS = 2;
  localparam int unsigned TAG_KIND_W = 2;
  localparam int unsigned STATE_W = 2;
  localparam int unsigned BEAT_BYTE_W = 4;
  localparam int unsigned PAGE_OFFSET_W = 12;
  localparam int unsigned PAGE_BEATS = 1 << (PAGE_OFFSET_W - BEAT_BYTE_W);

  typedef enum logic [TAG_KIND_W-1:0] {
    TAG_BURST,
    TAG_FENCE,
    TAG_REC
  } tag_kind_e;

  typedef struct packed {
    tag_kind_e kind;
    rec_info_t info;
  } tag_t;

  typedef struct packed {
    logic fence;
    logic [ADDR_W-1:0] addr;
    logic [SYS_LEN_W-1:0] len;
  } burst_t;

  typedef enum logic [STATE_W-1:0] {
    WR_IDLE,
    WR_OUT,
    WR_REC
  } wr_state_e;

  // Queue bursts, beats and response tags
  burst_t burst_in;
  logic bq_valid;
  logic bq_pop;
  burst_t bq_head;
  logic beat_out_valid;
  logic beat_pop;
  logic [SYS_DATA_W-1:0] beat_head;
  logic tag_in_ready;
  logic tag_push;
  tag_t tag_in;
  logic tag_valid;
  logic tag_pop;
  tag_t tag_head;

  always_comb begin
    burst_in.fence = burst_fence_i;
    burst_in.addr  = burst_addr_i;
    burst_in.len   = burst_len_i;
  end

  arn_fifo #(
      .T    (burst_t),
      .DEPTH(BURST_DEPTH)
  ) u_burst_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (burst_valid_i),
      .in_ready_o (burst_ready_o),
      .in_data_i  (burst_in),
      .out_valid_o(bq_valid),
      .out_ready_i(bq_pop),
      .out_data_o (bq_head),
      .count_o    ()
  );

  arn_fifo #(
      .T    (logic [SYS_DATA_W-1:0]),
      .DEPTH(BEAT_DEPTH)
  ) u_beat_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (beat_valid_i),
      .in_ready_o (beat_ready_o),
      .in_data_i  (beat_i),
      .out_valid_o(beat_out_valid),
      .out_ready_i(beat_pop),
      .out_data_o (beat_head),
      .count_o    (beat_count_o)
  );

  arn_fifo #(
      .T    (tag_t),
      .DEPTH(TAG_DEPTH)
  ) u_tag_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (tag_push),
      .in_ready_o (tag_in_ready),
      .in_data_i  (tag_in),
      .out_valid_o(tag_valid),
      .out_ready_i(tag_pop),
      .out_data_o (tag_head),
      .count_o    ()
  );

  // Issue bursts and records
  wr_state_e state_q;
  logic aw_pending_q;
  logic [SYS_LEN_W-1:0] beats_left_q;
  logic rec_beat_q;
  logic [ADDR_W-1:0] aw_addr_q;
  logic [SYS_LEN_W-1:0] aw_len_q;
  cpl_rec_t rec_q;
  logic idle;
  logic burst_end;
  logic want_rec;
  logic want_out;
  logic want_fence;
  logic start_rec;
  logic start_out;
  logic start_fence;
  logic launch_rec;
  logic launch_out;
  logic aw_fire;
  logic w_fire;
  logic w_last;

  // Start the next burst in the cycle that ends the last one, and records first at a boundary
  assign idle = (state_q == WR_IDLE);
  assign burst_end = !idle && w_fire && w_last && (!aw_pending_q || aw_fire);
  assign want_rec = rec_valid_i && tag_in_ready;
  assign want_out = !want_rec && bq_valid && !bq_head.fence && tag_in_ready;
  assign want_fence = !want_rec && bq_valid && bq_head.fence && tag_in_ready;
  assign start_rec = (idle || burst_end) && want_rec;
  assign start_out = (idle || burst_end) && want_out;
  assign start_fence = (idle || burst_end) && want_fence;
  assign rec_ready_o = start_rec;
  assign bq_pop = start_out || start_fence;

  // A start from idle offers its address at once, because it reads registers only. A start at
  // the end of a burst waits a cycle, so that no port path runs from w_ready to the address.
  assign launch_rec = idle && want_rec;
  assign launch_out = idle && want_out;

  assign tag_push = start_rec || start_out || start_fence;
  always_comb begin
    tag_in.kind = start_rec ? TAG_REC : (start_fence ? TAG_FENCE : TAG_BURST);
    tag_in.info = rec_info_i;
  end

  assign aw_fire  = sys_wr_req_o.aw_valid && sys_wr_rsp_i.aw_ready;
  assign w_fire   = sys_wr_req_o.w_valid && sys_wr_rsp_i.w_ready;
  assign w_last   = (state_q == WR_REC) ? rec_beat_q : (beats_left_q == SYS_LEN_W'(1));
  assign beat_pop = ((state_q == WR_OUT) || launch_out) && w_fire;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= WR_IDLE;
      aw_pending_q <= 1'b0;
      beats_left_q <= '0;
      rec_beat_q <= 1'b0;
    end else begin
      if (!idle) begin
        if (aw_fire) aw_pending_q <= 1'b0;
        if (w_fire) begin
          beats_left_q <= beats_left_q - SYS_LEN_W'(1);
          rec_beat_q   <= 1'b1;
        end
        if (burst_end) state_q <= WR_IDLE;
      end
      if (start_rec) begin
        state_q <= WR_REC;
        aw_pending_q <= !(launch_rec && aw_fire);
        rec_beat_q <= launch_rec && w_fire;
      end else if (start_out) begin
        state_q <= WR_OUT;
        aw_pending_q <= !(launch_out && aw_fire);
        beats_left_q <= bq_head.len + SYS_LEN_W'(1) - SYS_LEN_W'(launch_out && w_fire);
      end
    end
  end

  // Capture the channel payload
  always_ff @(posedge clk_i) begin
    if (start_rec) begin
      aw_addr_q <= rec_addr_i;
      aw_len_q <= SYS_LEN_W'(REC_BEATS - 1);
      rec_q <= rec_data_i;
    end else if (start_out) begin
      aw_addr_q <= bq_head.addr;
      aw_len_q  <= bq_head.len;
    end
  end

  // Hold the last W beat of a burst until its address is out
  always_comb begin
    sys_wr_req_o = '0;
    if (idle) begin
      sys_wr_req_o.aw_valid = launch_rec || launch_out;
      sys_wr_req_o.aw.addr = launch_rec ? rec_addr_i : bq_head.addr;
      sys_wr_req_o.aw.len = launch_rec ? SYS_LEN_W'(REC_BEATS - 1) : bq_head.len;
      sys_wr_req_o.w_valid = launch_rec ||
          (launch_out && beat_out_valid && (bq_head.len != SYS_LEN_W'(0)));
      sys_wr_req_o.w.data = launch_rec ? rec_data_i[SYS_DATA_W-1:0] : beat_head;
    end else begin
      sys_wr_req_o.aw_valid = aw_pending_q;
      sys_wr_req_o.aw.addr  = aw_addr_q;
      sys_wr_req_o.aw.len   = aw_len_q;
      if (state_q == WR_REC) begin
        sys_wr_req_o.w_valid = !(rec_beat_q && aw_pending_q);
        sys_wr_req_o.w.data = rec_beat_q ? rec_q[2*SYS_DATA_W-1:SYS_DATA_W] : rec_q[SYS_DATA_W-1:0];
      end else begin
        sys_wr_req_o.w_valid = beat_out_valid && !((beats_left_q == SYS_LEN_W'(1)) && aw_pending_q);
        sys_wr_req_o.w.data = beat_head;
      end
      sys_wr_req_o.w.last = w_last;
    end
    sys_wr_req_o.w.strb  = '1;
    sys_wr_req_o.b_ready = tag_valid && (tag_head.kind != TAG_FENCE);
  end

  // Write responses in issue order
  // A fence at the head reports its job at once, so that the job's record can be picked in the
  // same cycle. No B is taken while a fence is at the head.
  logic err_acc_q;
  logic b_fire;
  logic fence_head;
  logic rec_done_q;
  logic rec_err_q;
  rec_info_t rec_info_q;

  assign b_fire = sys_wr_rsp_i.b_valid && sys_wr_req_o.b_ready;
  assign fence_head = tag_valid && (tag_head.kind == TAG_FENCE);
  assign tag_pop = b_fire || fence_head;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_acc_q  <= 1'b0;
      rec_done_q <= 1'b0;
      rec_err_q  <= 1'b0;
    end else begin
      rec_done_q <= 1'b0;
      if (fence_head) begin
        err_acc_q <= 1'b0;
      end else if (b_fire && (tag_head.kind == TAG_BURST)) begin
        err_acc_q <= err_acc_q || (sys_wr_rsp_i.b_resp != RESP_OKAY);
      end else if (b_fire && (tag_head.kind == TAG_REC)) begin
        rec_done_q <= 1'b1;
        rec_err_q  <= (sys_wr_rsp_i.b_resp != RESP_OKAY);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (b_fire && (tag_head.kind == TAG_REC)) rec_info_q <= tag_head.info;
  end

  assign fence_done_o = fence_head;
  assign fence_err_o = err_acc_q;
  assign rec_done_o = rec_done_q;
  assign rec_err_o = rec_err_q;
  assign rec_done_info_o = rec_info_q;

`ifndef SYNTHESIS
  a_aw_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sys_wr_req_o.aw_valid && !sys_wr_rsp_i.aw_ready |=>
      sys_wr_req_o.aw_valid && $stable(
      sys_wr_req_o.aw
  ));
  a_w_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sys_wr_req_o.w_valid && !sys_wr_rsp_i.w_ready |=>
      sys_wr_req_o.w_valid && $stable(
      sys_wr_req_o.w
  ));
  a_w_in_burst :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sys_wr_req_o.w_valid |-> !idle || launch_rec || launch_out);
  a_launch_not_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      idle && sys_wr_req_o.w_valid |-> !sys_wr_req_o.w.last);
  a_b_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sys_wr_rsp_i.b_valid |-> tag_valid);
  a_no_4k_cross :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sys_wr_req_o.aw_valid |->
      ({1'b0, sys_wr_req_o.aw.addr[PAGE_OFFSET_W-1:BEAT_BYTE_W]} + {1'b0, sys_wr_req_o.aw.len})
      < (SYS_LEN_W + 1)'(PAGE_BEATS));
  a_beat_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) beat_valid_i |-> beat_ready_o);
`endif

endmodule
