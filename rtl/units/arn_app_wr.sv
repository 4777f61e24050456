// Row writer for one KV port

module arn_app_wr #(
    parameter type kv_wr_req_t = arn_pkg::kv_wr_req_t,
    parameter type kv_wr_rsp_t = arn_pkg::kv_wr_rsp_t,
    parameter int unsigned BUFS = 4
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                                live_i,
    // Row buffer fill, one 64-B beat per word
    input  logic                                buf_we_i,
    input  logic       [    $clog2(BUFS*4)-1:0] buf_waddr_i,
    input  logic       [arn_pkg::KV_DATA_W-1:0] buf_wdata_i,
    // Row write to start
    input  logic                                launch_i,
    input  logic                                launch_fp8_i,
    input  logic       [   arn_pkg::ADDR_W-1:0] launch_addr_i,
    input  logic       [    arn_pkg::JOB_W-1:0] launch_id_i,
    input  logic       [      $clog2(BUFS)-1:0] launch_buf_i,
    output logic                                idle_o,
    // Port
    output kv_wr_req_t                          wr_req_o,
    input  kv_wr_rsp_t                          wr_rsp_i,
    output logic                                b_valid_o,
    output logic       [    arn_pkg::JOB_W-1:0] b_id_o,
    output logic                                b_err_o
);

  import arn_pkg::*;

  localparam int unsigned BEATS = 4;
  localparam int unsigned FP8_BEATS = 2;
  localparam int unsigned WORDS = BUFS * BEATS;
  localparam int unsigned WORD_W = $clog2(WORDS);
  localparam int unsigned BUF_W = $clog2(BUFS);
  localparam int unsigned OUT_DEPTH = 2;

  // Address phase
  logic aw_valid_q;
  logic [ADDR_W-1:0] aw_addr_q;
  logic [JOB_W-1:0] aw_id_q;
  logic [7:0] aw_len_q;
  logic aw_fire;

  assign aw_fire = aw_valid_q && wr_rsp_i.aw_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_q <= 1'b0;
    end else if (launch_i) begin
      aw_valid_q <= 1'b1;
    end else if (aw_fire) begin
      aw_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (launch_i) begin
      aw_addr_q <= launch_addr_i;
      aw_id_q   <= launch_id_i;
      aw_len_q  <= launch_fp8_i ? 8'(FP8_BEATS - 1) : 8'(BEATS - 1);
    end
  end

  // Read the row from the buffer, one beat a cycle
  logic [BUF_W-1:0] buf_q;
  logic [2:0] rd_left_q;
  logic [1:0] rd_beat_q;
  logic rd_en;
  logic [WORD_W-1:0] rd_addr;
  logic rd_pending_q;
  logic [KV_DATA_W-1:0] rd_data;
  logic out_in_ready;
  logic [$clog2(OUT_DEPTH+1)-1:0] out_count;
  logic out_valid;
  logic w_fire;
  logic [2:0] w_left_q;
  logic [KV_DATA_W-1:0] out_data;

  // The first beat is read in the launch cycle
  assign rd_en = launch_i || ((rd_left_q != '0) && (32'(out_count) + 32'(rd_pending_q) < OUT_DEPTH));
  assign rd_addr = launch_i ? WORD_W'({launch_buf_i, 2'd0}) : WORD_W'({buf_q, rd_beat_q});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_left_q <= '0;
      rd_beat_q <= '0;
      rd_pending_q <= 1'b0;
      w_left_q <= '0;
      buf_q <= '0;
    end else begin
      rd_pending_q <= rd_en;
      if (launch_i) begin
        buf_q <= launch_buf_i;
        rd_left_q <= launch_fp8_i ? 3'(FP8_BEATS - 1) : 3'(BEATS - 1);
        rd_beat_q <= 2'd1;
        w_left_q <= launch_fp8_i ? 3'(FP8_BEATS) : 3'(BEATS);
      end else begin
        if (rd_en) begin
          rd_left_q <= rd_left_q - 3'd1;
          rd_beat_q <= rd_beat_q + 2'd1;
        end
        if (w_fire) w_left_q <= w_left_q - 3'd1;
      end
    end
  end

  arn_ram_1r1w #(
      .WORDS(WORDS),
      .WIDTH(KV_DATA_W)
  ) u_row_buf (
      .clk_i  (clk_i),
      .we_i   (buf_we_i),
      .waddr_i(buf_waddr_i),
      .wdata_i(buf_wdata_i),
      .re_i   (rd_en),
      .raddr_i(rd_addr),
      .rdata_o(rd_data)
  );

  // Send a beat straight from the buffer when nothing waits, else hold it
  logic out_push;
  logic out_pop;
  logic w_valid;
  logic [KV_DATA_W-1:0] w_data;

  assign w_valid  = out_valid || rd_pending_q;
  assign w_data   = out_valid ? out_data : rd_data;
  assign w_fire   = w_valid && wr_rsp_i.w_ready;
  assign out_pop  = out_valid && wr_rsp_i.w_ready;
  assign out_push = rd_pending_q && (out_valid || !wr_rsp_i.w_ready);

  // Rows are written as stored, FP8 ones already converted
  arn_fifo #(
      .T    (logic [KV_DATA_W-1:0]),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (out_push),
      .in_ready_o (out_in_ready),
      .in_data_i  (rd_data),
      .out_valid_o(out_valid),
      .out_ready_i(out_pop),
      .out_data_o (out_data),
      .count_o    (out_count)
  );


  always_comb begin
    wr_req_o = '0;
    wr_req_o.aw_valid = aw_valid_q;
    wr_req_o.aw.id = KV_ID_W'(aw_id_q);
    wr_req_o.aw.addr = aw_addr_q;
    wr_req_o.aw.len = aw_len_q;
    wr_req_o.aw.size = 3'd6;
    wr_req_o.aw.burst = BURST_INCR;
    wr_req_o.w_valid = w_valid;
    wr_req_o.w.data = w_data;
    wr_req_o.w.strb = '1;
    wr_req_o.w.last = (w_left_q == 3'd1);
    wr_req_o.b_ready = live_i;
  end

  // Write responses
  assign b_valid_o = wr_rsp_i.b_valid && live_i;
  assign b_id_o = JOB_W'(wr_rsp_i.b.id);
  assign b_err_o = (wr_rsp_i.b.resp != RESP_OKAY);

  assign idle_o = !aw_valid_q && (w_left_q == '0);

  // Unused fields
  logic unused;
  assign unused = ^{out_in_ready, wr_rsp_i.b.id};

`ifndef SYNTHESIS
  a_launch_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) launch_i |-> idle_o);
  a_out_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_push |-> out_in_ready);
  a_aw_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_req_o.aw_valid && !wr_rsp_i.aw_ready |=> wr_req_o.aw_valid && $stable(
      wr_req_o.aw
  ));
  a_w_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_req_o.w_valid && !wr_rsp_i.w_ready |=> wr_req_o.w_valid && $stable(
      wr_req_o.w
  ));
  a_b_id_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_rsp_i.b_valid |-> wr_rsp_i.b.id[KV_ID_W-1:JOB_W] == '0);
`endif

endmodule
