// Segment reads of new K and V rows into the piece rings

module arn_app_seg_rd #(
    parameter type sys_rd_req_t = arn_pkg::sys_rd_req_t,
    parameter type sys_rd_rsp_t = arn_pkg::sys_rd_rsp_t,
    parameter type piece_t = logic,
    parameter int unsigned WORDS = 32,
    parameter int unsigned JOBS = 4,
    parameter int unsigned SEG_W = 2,
    localparam int unsigned WORD_W = $clog2(WORDS)
) (
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  logic                                       live_i,
    input  arn_pkg::glb_cfg_t                          glb_cfg_i,
    // Chunk jobs at dispatch
    input  logic                                       job_valid_i,
    output logic                                       job_ready_o,
    input  arn_pkg::job_t                              job_i,
    // Segment to read, and its end
    input  logic                                       seg_valid_i,
    input  logic              [             SEG_W-1:0] seg_idx_i,
    input  arn_pkg::app_req_t                          seg_i,
    output logic                                       seg_done_o,
    // New K and V reads
    output sys_rd_req_t                                sys_rd_req_o,
    input  sys_rd_rsp_t                                sys_rd_rsp_i,
    // Pieces for the writers, K and V
    output logic              [                   1:0] piece_valid_o,
    input  logic              [                   1:0] piece_ready_i,
    output piece_t                                     piece_o,
    // Ring words and pieces whose last word has landed
    output logic              [                   1:0] buf_we_o,
    output logic              [            WORD_W-1:0] buf_waddr_o,
    output logic              [arn_pkg::KV_DATA_W-1:0] buf_wdata_o,
    output logic              [                   1:0] landed_o,
    input  logic              [                   1:0] free_i,
    // Beats that came back with an error
    output logic                                       err_o,
    output logic              [             SEG_W-1:0] err_seg_o
);

  import arn_pkg::*;

  localparam int unsigned LANES = SYS_DATA_W / 16;
  localparam int unsigned ROW_BEATS = 256 / SYS_STRB_W;
  localparam int unsigned BEAT_CNT_W = 8;
  localparam int unsigned OFF_W = CHUNK_LEN_W + 9;
  localparam int unsigned ROOM_W = WORD_W + 1;
  localparam int unsigned LAND_DEPTH = 32;
  localparam int unsigned PAGE_SHIFT = 13;
  localparam int unsigned PAGE_PART_W = ADDR_W - PAGE_SHIFT;
  localparam int unsigned BEATS_4K = 256;

  typedef struct packed {
    logic [JOB_W-1:0]  slot;
    logic [ADDR_W-1:0] k_addr;
    logic [ADDR_W-1:0] v_addr;
    logic              fp8;
    logic [31:0]       k_scale;
    logic [31:0]       v_scale;
  } ctx_t;

  // Piece half on its way back, in read order
  typedef struct packed {
    logic                  half;
    logic                  fp8;
    logic [BEAT_CNT_W-1:0] beats;
    logic [SEG_W-1:0]      seg;
  } land_t;

  typedef struct packed {
    logic       half;
    logic [2:0] beat;
    logic       last;
  } cvt_side_t;

  typedef enum logic [1:0] {
    S_IDLE,
    S_PIECE,
    S_AR
  } state_e;

  // Chunk jobs in dispatch order
  ctx_t job_in;
  ctx_t job_head;
  logic job_head_valid;
  logic ctx_load;

  assign job_in.slot = job_i.slot;
  assign job_in.k_addr = job_i.k_addr;
  assign job_in.v_addr = job_i.v_addr;
  assign job_in.fp8 = (job_i.snap.fmt == FMT_FP8);
  assign job_in.k_scale = job_i.snap.k_scale;
  assign job_in.v_scale = job_i.snap.v_scale;

  arn_fifo #(
      .T    (ctx_t),
      .DEPTH(JOBS)
  ) u_job_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (job_valid_i),
      .in_ready_o (job_ready_o),
      .in_data_i  (job_in),
      .out_valid_o(job_head_valid),
      .out_ready_i(ctx_load),
      .out_data_o (job_head),
      .count_o    ()
  );

  // Job in progress and the reciprocals of its scales, K in the load cycle and V in the next
  ctx_t ctx_q;
  logic ctx_valid_q;
  logic v_pending_q;
  logic [1:0] recip_ok_q;
  recip_t [1:0] recip_q;
  logic recip_in_valid;
  logic recip_out_valid;
  logic recip_out_tag;
  recip_t recip_out;
  logic land_idle;
  logic cvt_busy;
  state_e state_q;

  // Load the next job only once the beats of the last one are in, so its reciprocals stay put
  assign ctx_load = live_i && (state_q == S_IDLE) && seg_valid_i && !ctx_valid_q &&
      job_head_valid && land_idle && !cvt_busy && !v_pending_q;
  assign recip_in_valid = (ctx_load && job_head.fp8) || v_pending_q;

  arn_app_recip #(
      .TAG_W(1)
  ) u_recip (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (recip_in_valid),
      .in_tag_i   (v_pending_q),
      .in_scale_i (v_pending_q ? ctx_q.v_scale : job_head.k_scale),
      .out_valid_o(recip_out_valid),
      .out_tag_o  (recip_out_tag),
      .out_recip_o(recip_out)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      v_pending_q <= 1'b0;
      recip_ok_q  <= '0;
    end else begin
      v_pending_q <= ctx_load && job_head.fp8;
      if (ctx_load) recip_ok_q <= job_head.fp8 ? 2'b00 : 2'b11;
      if (recip_out_valid) recip_ok_q[recip_out_tag] <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ctx_load) ctx_q <= job_head;
    if (recip_out_valid) recip_q[recip_out_tag] <= recip_out;
  end

  // Walk the segment in pieces of whole rows that fill at most 1 KB of the page
  logic [ROW_W-1:0] row_q;
  logic [SEG_ROWS_W-1:0] left_q;
  logic [OFF_W-1:0] off_q;
  logic [PAGE_PART_W-1:0] page_part_q;
  logic [SEG_W-1:0] seg_q;
  logic last_q;
  logic [SEG_ROWS_W-1:0] to_edge;
  logic [SEG_ROWS_W-1:0] prow;
  logic [ROOM_W-1:0] words;
  logic [1:0][ROOM_W-1:0] room_q;
  logic [$clog2(LAND_DEPTH+1)-1:0] land_count;
  logic seg_start;
  logic seg_skip;
  logic piece_take;

  assign seg_start = live_i && (state_q == S_IDLE) && seg_valid_i && ctx_valid_q &&
      !seg_i.drop && (recip_ok_q == 2'b11);
  assign seg_skip = live_i && (state_q == S_IDLE) && seg_valid_i && ctx_valid_q && seg_i.drop;

  assign to_edge = ctx_q.fp8 ? SEG_ROWS_W'(4'd8 - {1'b0, row_q[2:0]}) :
      SEG_ROWS_W'(3'd4 - {1'b0, row_q[1:0]});
  assign prow = (left_q < to_edge) ? left_q : to_edge;
  assign words = ctx_q.fp8 ? ROOM_W'({prow, 1'b0}) : ROOM_W'({prow, 2'b0});
  assign piece_take = (state_q == S_PIECE) && (room_q[0] >= words) && (room_q[1] >= words) &&
      (piece_ready_i == 2'b11) && (32'(land_count) + 2 <= LAND_DEPTH);

  assign piece_valid_o = {2{piece_take}};
  assign piece_o.page_part = page_part_q;
  assign piece_o.row = row_q;
  assign piece_o.fp8 = ctx_q.fp8;
  assign piece_o.words = 5'(words);
  assign piece_o.seg = seg_q;
  assign piece_o.slot = ctx_q.slot;

  // Read each half of the piece, split where it would cross 4 KB
  logic ar_half_q;
  logic ar_first_q;
  logic [SEG_ROWS_W-1:0] prow_q;
  logic [ADDR_W-1:0] ar_addr_q;
  logic [BEAT_CNT_W:0] ar_left_q;
  logic [BEAT_CNT_W:0] to_4k;
  logic [BEAT_CNT_W:0] ar_beats;
  logic ar_fire;
  logic r_ready;
  logic [BEAT_CNT_W:0] piece_beats;
  logic [ADDR_W-1:0] piece_src;

  assign to_4k = (BEAT_CNT_W + 1)'(BEATS_4K) - (BEAT_CNT_W + 1)'(ar_addr_q[11:4]);
  assign ar_beats = (ar_left_q < to_4k) ? ar_left_q : to_4k;
  assign ar_fire = (state_q == S_AR) && sys_rd_rsp_i.ar_ready;
  assign piece_beats = (BEAT_CNT_W + 1)'(prow_q) * (BEAT_CNT_W + 1)'(ROW_BEATS);
  assign piece_src = ctx_q.v_addr + ADDR_W'(off_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= S_IDLE;
      ctx_valid_q <= 1'b0;
      row_q <= '0;
      left_q <= '0;
      off_q <= '0;
      page_part_q <= '0;
      seg_q <= '0;
      last_q <= 1'b0;
      ar_half_q <= 1'b0;
      ar_first_q <= 1'b0;
      prow_q <= '0;
      ar_addr_q <= '0;
      ar_left_q <= '0;
    end else begin
      if (ctx_load) ctx_valid_q <= 1'b1;
      if (seg_skip && seg_i.last) ctx_valid_q <= 1'b0;
      case (state_q)
        S_IDLE: begin
          if (seg_start) begin
            state_q <= S_PIECE;
            row_q <= seg_i.row;
            left_q <= seg_i.rows;
            off_q <= OFF_W'({seg_i.tok, 8'b0});
            page_part_q <= glb_cfg_i.kv_base[ADDR_W-1:PAGE_SHIFT] + (glb_cfg_i.page_16k ?
                PAGE_PART_W'({seg_i.page, 1'b0}) : PAGE_PART_W'(seg_i.page));
            seg_q <= seg_idx_i;
            last_q <= seg_i.last;
          end
        end
        S_PIECE: begin
          if (piece_take) begin
            state_q <= S_AR;
            prow_q <= prow;
            ar_half_q <= 1'b0;
            ar_first_q <= 1'b1;
            ar_addr_q <= ctx_q.k_addr + ADDR_W'(off_q);
            ar_left_q <= (BEAT_CNT_W + 1)'(prow) * (BEAT_CNT_W + 1)'(ROW_BEATS);
          end
        end
        S_AR: begin
          if (ar_fire) begin
            ar_first_q <= 1'b0;
            if (ar_left_q != ar_beats) begin
              ar_addr_q <= ar_addr_q + ADDR_W'({ar_beats, 4'b0});
              ar_left_q <= ar_left_q - ar_beats;
            end else if (!ar_half_q) begin
              ar_half_q  <= 1'b1;
              ar_first_q <= 1'b1;
              ar_addr_q  <= piece_src;
              ar_left_q  <= piece_beats;
            end else begin
              row_q  <= row_q + ROW_W'(prow_q);
              left_q <= left_q - prow_q;
              off_q  <= off_q + OFF_W'({prow_q, 8'b0});
              if (left_q == prow_q) begin
                state_q <= S_IDLE;
                if (last_q) ctx_valid_q <= 1'b0;
              end else begin
                state_q <= S_PIECE;
              end
            end
          end
        end
        default: state_q <= S_IDLE;
      endcase
    end
  end

  assign seg_done_o = seg_skip ||
      (ar_fire && ar_half_q && (ar_left_q == ar_beats) && (left_q == prow_q));

  always_comb begin
    sys_rd_req_o = '0;
    sys_rd_req_o.ar_valid = (state_q == S_AR);
    sys_rd_req_o.ar.addr = ar_addr_q;
    sys_rd_req_o.ar.len = 8'(ar_beats - 1'b1);
    sys_rd_req_o.r_ready = r_ready;
  end

  // Piece halves whose beats are on their way
  land_t land_in;
  land_t land_head;
  logic  land_valid;
  logic  land_pop;
  logic  land_fifo_ready;

  assign land_in.half  = ar_half_q;
  assign land_in.fp8   = ctx_q.fp8;
  assign land_in.beats = BEAT_CNT_W'(piece_beats);
  assign land_in.seg   = seg_q;

  arn_fifo #(
      .T    (land_t),
      .DEPTH(LAND_DEPTH)
  ) u_land_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (ar_fire && ar_first_q),
      .in_ready_o (land_fifo_ready),
      .in_data_i  (land_in),
      .out_valid_o(land_valid),
      .out_ready_i(land_pop),
      .out_data_o (land_head),
      .count_o    (land_count)
  );

  assign land_idle = !land_valid;

  // Take beats, holding a BF16 half while converted FP8 beats are still in the pipe
  logic r_fire;
  logic [BEAT_CNT_W-1:0] beat_q;
  logic beat_last;
  logic beat_err;
  logic [SYS_DATA_W-1:0] beat_data;
  logic [2:0][SYS_DATA_W-1:0] part_q;
  logic bf16_we;

  assign r_ready = live_i && !(land_valid && !land_head.fp8 && cvt_busy);
  assign r_fire = sys_rd_rsp_i.r_valid && r_ready;
  assign beat_last = (beat_q == land_head.beats - 1'b1);
  assign land_pop = r_fire && beat_last;
  assign beat_err = (sys_rd_rsp_i.r.resp != RESP_OKAY);

  // A beat that failed is written as zeros
  assign beat_data = beat_err ? '0 : sys_rd_rsp_i.r.data;
  assign bf16_we = r_fire && !land_head.fp8 && (beat_q[1:0] == 2'd3);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) beat_q <= '0;
    else if (r_fire) beat_q <= beat_last ? '0 : beat_q + 1'b1;
  end

  always_ff @(posedge clk_i) begin
    if (r_fire && (beat_q[1:0] != 2'd3)) part_q[beat_q[1:0]] <= beat_data;
  end

  assign err_o = r_fire && beat_err;
  assign err_seg_o = land_head.seg;

  // Convert FP8 beats, eight elements a beat and eight beats a word
  cvt_side_t cvt_in_side;
  logic cvt_out_valid;
  cvt_side_t cvt_out_side;
  logic [8*LANES-1:0] cvt_out_data;
  logic [6:0][8*LANES-1:0] fp8_part_q;
  logic fp8_we;

  assign cvt_in_side.half = land_head.half;
  assign cvt_in_side.beat = beat_q[2:0];
  assign cvt_in_side.last = beat_last;

  arn_app_cvt #(
      .T    (cvt_side_t),
      .LANES(LANES)
  ) u_cvt (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (r_fire && land_head.fp8),
      .in_side_i  (cvt_in_side),
      .in_data_i  (beat_data),
      .in_recip_i (recip_q[land_head.half]),
      .out_valid_o(cvt_out_valid),
      .out_side_o (cvt_out_side),
      .out_data_o (cvt_out_data),
      .busy_o     (cvt_busy)
  );

  assign fp8_we = cvt_out_valid && (cvt_out_side.beat == 3'd7);

  always_ff @(posedge clk_i) begin
    if (cvt_out_valid && !fp8_we) fp8_part_q[cvt_out_side.beat] <= cvt_out_data;
  end

  // Write each word at its half's ring pointer
  logic [1:0][WORD_W-1:0] wr_ptr_q;
  logic word_we;
  logic word_half;

  assign word_we = bf16_we || fp8_we;
  assign word_half = fp8_we ? cvt_out_side.half : land_head.half;
  assign buf_we_o = {word_we && word_half, word_we && !word_half};
  assign buf_waddr_o = wr_ptr_q[word_half];
  assign buf_wdata_o = fp8_we ? {cvt_out_data, fp8_part_q} :
      {beat_data, part_q[2], part_q[1], part_q[0]};
  assign landed_o[0] = (fp8_we && cvt_out_side.last && !cvt_out_side.half) ||
      (bf16_we && beat_last && !land_head.half);
  assign landed_o[1] = (fp8_we && cvt_out_side.last && cvt_out_side.half) ||
      (bf16_we && beat_last && land_head.half);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
    end else if (word_we) begin
      wr_ptr_q[word_half] <= wr_ptr_q[word_half] + WORD_W'(1);
    end
  end

  // Ring room, taken by a piece when its reads go out and returned word by word as it is sent
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      room_q <= {2{ROOM_W'(WORDS)}};
    end else begin
      for (int h = 0; h < 2; h++) begin
        room_q[h] <= room_q[h] - (piece_take ? words : '0) + ROOM_W'(free_i[h]);
      end
    end
  end

  // Unused fields
  logic unused;
  assign unused = ^{seg_i, job_i, sys_rd_rsp_i.r.last, land_fifo_ready, glb_cfg_i, ctx_q.k_scale};

`ifndef SYNTHESIS
  a_ar_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sys_rd_req_o.ar_valid && !sys_rd_rsp_i.ar_ready |=> sys_rd_req_o.ar_valid && $stable(
      sys_rd_req_o.ar
  ));
  a_ar_in_4k :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sys_rd_req_o.ar_valid |->
      (32'(sys_rd_req_o.ar.addr[11:0]) + 16 * (32'(sys_rd_req_o.ar.len) + 1)) <= 4096);
  a_beat_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sys_rd_rsp_i.r_valid |-> land_valid);
  a_land_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ar_fire && ar_first_q |-> land_fifo_ready);
  a_one_word_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(bf16_we && fp8_we));
  a_fp8_has_recip :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      r_fire && land_head.fp8 |-> recip_ok_q[land_head.half]);
  a_room_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (32'(room_q[0]) <= WORDS) && (32'(room_q[1]) <= WORDS));
  a_seg_rows :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      seg_start |-> (seg_i.rows != '0) && (32'(seg_i.row) + 32'(seg_i.rows) <= 32));
  a_seg_of_job :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (seg_start || seg_skip) |-> (seg_i.job == ctx_q.slot));
`endif

endmodule
