// New K and V row reads into the row buffers

module arn_app_rd #(
    parameter type sys_rd_req_t = arn_pkg::sys_rd_req_t,
    parameter type sys_rd_rsp_t = arn_pkg::sys_rd_rsp_t,
    parameter int unsigned BUFS = 8,
    localparam int unsigned BUF_W = $clog2(BUFS),
    localparam int unsigned WORD_ADDR_W = $clog2(BUFS * 4)
) (
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  logic                                   live_i,
    // Jobs at dispatch, each into the next row buffer
    input  logic                                   job_valid_i,
    output logic                                   job_ready_o,
    input  arn_pkg::job_t                          job_i,
    input  logic                                   job_read_i,
    input  logic                                   buf_free_i,
    input  logic          [             BUF_W-1:0] alloc_ptr_i,
    output logic                                   job_fire_o,
    output logic          [              BUFS-1:0] fp8_o,
    // New K and V reads
    output sys_rd_req_t                            sys_rd_req_o,
    input  sys_rd_rsp_t                            sys_rd_rsp_i,
    // Words for the row buffers, K and V
    output logic                                   word_we_o,
    output logic                                   word_is_v_o,
    output logic          [       WORD_ADDR_W-1:0] word_addr_o,
    output logic          [arn_pkg::KV_DATA_W-1:0] word_data_o,
    // Rows whose last beat is in their buffer
    output logic                                   landed_o,
    output logic          [             BUF_W-1:0] landed_buf_o,
    output logic                                   landed_err_o
);

  import arn_pkg::*;

  localparam int unsigned ROW_BYTES = 256;
  localparam int unsigned ROW_BEATS = ROW_BYTES / SYS_STRB_W;
  localparam int unsigned LANES = SYS_DATA_W / 16;
  localparam int unsigned FP8_BEATS_PER_WORD = KV_DATA_W / (8 * LANES);

  typedef struct packed {
    logic [ADDR_W-1:0] k_addr;
    logic [ADDR_W-1:0] v_addr;
    logic [BUF_W-1:0]  buf_idx;
  } rd_job_t;

  typedef struct packed {
    logic [BUF_W-1:0] buf_idx;
    logic [4:0]       beat;
    logic             err;
  } cvt_side_t;

  // Accept a job when its buffer is free and its reads and scales have room
  logic job_fire;
  logic rd_in_ready;
  logic v_scale_pending_q;

  assign job_ready_o = buf_free_i && rd_in_ready && !v_scale_pending_q;
  assign job_fire = job_valid_i && job_ready_o;
  assign job_fire_o = job_fire;

  // Reciprocals of an FP8 job's scales, K in the accept cycle and V in the next
  logic [BUFS-1:0] fp8_q;
  logic [BUFS-1:0][1:0] recip_ok_q;
  recip_t [BUFS-1:0][1:0] recip_q;
  logic [31:0] v_scale_q;
  logic [BUF_W-1:0] v_scale_buf_q;
  logic recip_in_valid;
  logic [BUF_W:0] recip_in_tag;
  logic [31:0] recip_in_scale;
  logic recip_out_valid;
  logic [BUF_W:0] recip_out_tag;
  recip_t recip_out;
  logic job_fp8;

  // A job that reads no row here takes its buffer for the order alone
  assign job_fp8 = (job_i.snap.fmt == FMT_FP8) && job_read_i;
  assign recip_in_valid = (job_fire && job_fp8) || v_scale_pending_q;
  assign recip_in_tag = v_scale_pending_q ? {v_scale_buf_q, 1'b1} : {alloc_ptr_i, 1'b0};
  assign recip_in_scale = v_scale_pending_q ? v_scale_q : job_i.snap.k_scale;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) v_scale_pending_q <= 1'b0;
    else v_scale_pending_q <= job_fire && job_fp8;
  end

  always_ff @(posedge clk_i) begin
    if (job_fire) begin
      v_scale_q <= job_i.snap.v_scale;
      v_scale_buf_q <= alloc_ptr_i;
    end
  end

  arn_app_recip #(
      .TAG_W(BUF_W + 1)
  ) u_recip (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (recip_in_valid),
      .in_tag_i   (recip_in_tag),
      .in_scale_i (recip_in_scale),
      .out_valid_o(recip_out_valid),
      .out_tag_o  (recip_out_tag),
      .out_recip_o(recip_out)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fp8_q <= '0;
      recip_ok_q <= '0;
    end else begin
      if (job_fire) begin
        fp8_q[alloc_ptr_i] <= job_fp8;
        recip_ok_q[alloc_ptr_i] <= job_fp8 ? 2'b00 : 2'b11;
      end
      if (recip_out_valid) recip_ok_q[recip_out_tag[BUF_W:1]][recip_out_tag[0]] <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (recip_out_valid) recip_q[recip_out_tag[BUF_W:1]][recip_out_tag[0]] <= recip_out;
  end

  assign fp8_o = fp8_q;

  // New K and V reads, two bursts of one row each
  rd_job_t rd_in;
  rd_job_t rd_head;
  logic rd_valid;
  logic rd_pop;
  logic ar_half_q;
  logic ar_fire;
  logic order_in_ready;

  assign rd_in.k_addr  = job_i.k_addr;
  assign rd_in.v_addr  = job_i.v_addr;
  assign rd_in.buf_idx = alloc_ptr_i;

  arn_fifo #(
      .T    (rd_job_t),
      .DEPTH(BUFS)
  ) u_rd_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (job_fire && job_read_i),
      .in_ready_o (rd_in_ready),
      .in_data_i  (rd_in),
      .out_valid_o(rd_valid),
      .out_ready_i(rd_pop),
      .out_data_o (rd_head),
      .count_o    ()
  );

  // A job that finds no read waiting asks for its K row in the cycle it arrives
  logic ar_valid;
  rd_job_t ar_job;

  assign ar_valid = rd_valid || (job_fire && job_read_i);
  assign ar_job   = rd_valid ? rd_head : rd_in;
  assign ar_fire  = ar_valid && sys_rd_rsp_i.ar_ready;
  // A row that crosses 4 KB is read in two bursts, the second from the boundary on
  localparam int unsigned BEATS_4K = 256;

  logic ar_part_q;
  logic [ADDR_W-1:0] row_addr;
  logic [8:0] to_4k;
  logic split;

  assign row_addr = ar_half_q ? ar_job.v_addr : ar_job.k_addr;
  assign to_4k = 9'(BEATS_4K) - {1'b0, row_addr[11:4]};
  assign split = (to_4k < 9'(ROW_BEATS));
  assign rd_pop = ar_fire && ar_half_q && (!split || ar_part_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_half_q <= 1'b0;
      ar_part_q <= 1'b0;
    end else if (ar_fire) begin
      if (split && !ar_part_q) begin
        ar_part_q <= 1'b1;
      end else begin
        ar_part_q <= 1'b0;
        ar_half_q <= !ar_half_q;
      end
    end
  end

  // Buffers whose data is on its way, in request order
  logic land_valid;
  logic land_pop;
  logic [BUF_W-1:0] land_buf;

  arn_fifo #(
      .T    (logic [BUF_W-1:0]),
      .DEPTH(BUFS)
  ) u_order_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (ar_fire && !ar_half_q && !ar_part_q),
      .in_ready_o (order_in_ready),
      .in_data_i  (ar_job.buf_idx),
      .out_valid_o(land_valid),
      .out_ready_i(land_pop),
      .out_data_o (land_buf),
      .count_o    ()
  );

  // Hold R while an FP8 row waits for its reciprocal, or while converted beats would meet a BF16 row
  logic [4:0] beat_q;
  logic land_fp8;
  logic r_hold;
  logic r_ready;
  logic cvt_busy;

  assign land_fp8 = fp8_q[land_buf];
  assign r_hold   = land_valid && (land_fp8 ? !recip_ok_q[land_buf][beat_q[4]] : cvt_busy);
  assign r_ready  = live_i && !r_hold;

  always_comb begin
    sys_rd_req_o = '0;
    sys_rd_req_o.ar_valid = ar_valid;
    sys_rd_req_o.ar.addr = ar_part_q ? {row_addr[ADDR_W-1:12] + 1'b1, 12'h000} : row_addr;
    sys_rd_req_o.ar.len = ar_part_q ? 8'(9'(ROW_BEATS) - to_4k - 1'b1) :
        (split ? 8'(to_4k - 1'b1) : 8'(ROW_BEATS - 1));
    sys_rd_req_o.r_ready = r_ready;
  end

  // Assemble four 16-B beats into one 64-B word
  logic r_fire;
  logic beat_err_q;
  logic beat_err;
  logic [2:0][SYS_DATA_W-1:0] part_q;
  logic bf16_we;

  assign r_fire   = sys_rd_rsp_i.r_valid && r_ready;
  assign land_pop = r_fire && (beat_q == 5'd31);
  assign beat_err = beat_err_q || (sys_rd_rsp_i.r.resp != RESP_OKAY);
  assign bf16_we  = r_fire && !land_fp8 && (beat_q[1:0] == 2'd3);

  // Convert FP8 beats on the way in, eight elements a beat
  cvt_side_t cvt_in_side;
  logic cvt_out_valid;
  cvt_side_t cvt_out_side;
  logic [8*LANES-1:0] cvt_out_data;
  logic [FP8_BEATS_PER_WORD-2:0][8*LANES-1:0] fp8_part_q;
  logic fp8_we;
  logic fp8_landed;

  assign cvt_in_side.buf_idx = land_buf;
  assign cvt_in_side.beat = beat_q;
  assign cvt_in_side.err = beat_err;

  arn_app_cvt #(
      .T    (cvt_side_t),
      .LANES(LANES)
  ) u_cvt (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (r_fire && land_fp8),
      .in_side_i  (cvt_in_side),
      .in_data_i  (sys_rd_rsp_i.r.data),
      .in_recip_i (recip_q[land_buf][beat_q[4]]),
      .out_valid_o(cvt_out_valid),
      .out_side_o (cvt_out_side),
      .out_data_o (cvt_out_data),
      .busy_o     (cvt_busy)
  );

  // Eight converted beats make one 64-B word, and a row is two words
  assign fp8_we = cvt_out_valid && (cvt_out_side.beat[2:0] == 3'd7);
  assign fp8_landed = cvt_out_valid && (cvt_out_side.beat == 5'd31);

  always_ff @(posedge clk_i) begin
    if (cvt_out_valid && !fp8_we) fp8_part_q[cvt_out_side.beat[2:0]] <= cvt_out_data;
  end

  assign word_we_o = bf16_we || fp8_we;
  assign word_is_v_o = fp8_we ? cvt_out_side.beat[4] : beat_q[4];
  assign word_addr_o = fp8_we ? {cvt_out_side.buf_idx, 1'b0, cvt_out_side.beat[3]} : {land_buf, beat_q[3:2]};
  assign word_data_o = fp8_we ? {cvt_out_data, fp8_part_q} :
      {sys_rd_rsp_i.r.data, part_q[2], part_q[1], part_q[0]};

  // A row has landed when its last beat is in the buffer
  assign landed_o = fp8_landed || (land_pop && !land_fp8);
  assign landed_buf_o = fp8_landed ? cvt_out_side.buf_idx : land_buf;
  assign landed_err_o = fp8_landed ? cvt_out_side.err : beat_err;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q <= '0;
      beat_err_q <= 1'b0;
    end else if (r_fire) begin
      beat_q <= beat_q + 5'd1;
      beat_err_q <= land_pop ? 1'b0 : beat_err;
    end
  end

  always_ff @(posedge clk_i) begin
    if (r_fire && (beat_q[1:0] != 2'd3)) part_q[beat_q[1:0]] <= sys_rd_rsp_i.r.data;
  end

  // Unused fields
  logic unused;
  assign unused = ^{job_i, sys_rd_rsp_i.r.last, order_in_ready};

`ifndef SYNTHESIS
  a_ar_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sys_rd_req_o.ar_valid && !sys_rd_rsp_i.ar_ready |=> sys_rd_req_o.ar_valid &&
      $stable(
      sys_rd_req_o.ar
  ));
  a_beat_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sys_rd_rsp_i.r_valid |-> land_valid);
  a_order_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ar_fire && !ar_half_q && !ar_part_q |-> order_in_ready);
  a_ar_in_4k :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sys_rd_req_o.ar_valid |->
      (32'(sys_rd_req_o.ar.addr[11:0]) + 16 * (32'(sys_rd_req_o.ar.len) + 1)) <= 4096);
  a_one_word_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(bf16_we && fp8_we));
  a_one_landing :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(fp8_landed && land_pop && !land_fp8));
  a_fp8_beat_has_recip :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      r_fire && land_fp8 |-> recip_ok_q[land_buf][beat_q[4]]);
  a_recip_for_fp8 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      recip_out_valid |-> fp8_q[recip_out_tag[BUF_W:1]]);
`endif

endmodule
