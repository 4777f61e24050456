// Copy-on-write of the live rows of a shared tail page

module arn_app_copy #(
    parameter type kv_wr_req_t = arn_pkg::kv_wr_req_t,
    parameter type kv_wr_rsp_t = arn_pkg::kv_wr_rsp_t
) (
    input  logic                                                             clk_i,
    input  logic                                                             rst_ni,
    input  arn_pkg::glb_cfg_t                                                glb_cfg_i,
    // Copy to run
    input  logic                                                             start_valid_i,
    output logic                                                             start_ready_o,
    input  logic                [    arn_pkg::JOB_W-1:0]                     start_slot_i,
    input  logic                [arn_pkg::PAGE_ID_W-1:0]                     start_src_i,
    input  logic                [arn_pkg::PAGE_ID_W-1:0]                     start_dst_i,
    input  logic                [    arn_pkg::ROW_W-1:0]                     start_rows_i,
    input  arn_pkg::kv_fmt_e                                                 start_fmt_i,
    output logic                                                             done_o,
    output logic                [ arn_pkg::STATUS_W-1:0]                     done_status_o,
    input  logic                                                             done_ack_i,
    // Writes of the append of the same job, which carry the same ID
    output logic                [    arn_pkg::JOB_W-1:0]                     slot_o,
    input  logic                                                             hold_i,
    input  logic                                                             append_out_i,
    output logic                                                             wr_busy_o,
    // Source reads through fch, K chunks on kv0 and V chunks on kv1
    output logic                [                   1:0]                     copy_rd_valid_o,
    input  logic                [                   1:0]                     copy_rd_ready_i,
    output arn_pkg::copy_rd_t   [                   1:0]                     copy_rd_o,
    input  logic                [                   1:0]                     copy_beat_valid_i,
    input  arn_pkg::copy_beat_t [                   1:0]                     copy_beat_i,
    output logic                                                             hz_ret_valid_o,
    input  logic                                                             hz_ret_ready_i,
    output arn_pkg::hz_page_t                                                hz_ret_o,
    // Port ownership, K chunks on kv0 and V chunks on kv1
    output logic                                                             block_o,
    input  logic                [                   1:0]                     port_idle_i,
    output logic                [                   1:0]                     own_o,
    output kv_wr_req_t                                                       wr_req_o,
    input  kv_wr_rsp_t          [                   1:0]                     wr_rsp_i,
    input  logic                [                   1:0]                     b_valid_i,
    input  logic                [                   1:0][arn_pkg::JOB_W-1:0] b_id_i,
    input  logic                [                   1:0]                     b_err_i,
    output logic                [                   1:0]                     b_mine_o
);

  import arn_pkg::*;

  localparam int unsigned CHUNK_BEATS = 16;
  localparam int unsigned BEAT_W = $clog2(CHUNK_BEATS);
  localparam int unsigned HALVES = 2;
  localparam int unsigned SLOTS = 8;
  localparam int unsigned SLOT_W = $clog2(SLOTS);
  localparam int unsigned IDX_W = 5;
  localparam int unsigned HALF_IDX_W = 4;
  localparam int unsigned CHUNK_BYTES = 1024;
  // A beat read from the buffer lands a cycle later, so the output queue needs more than two
  // places to keep a burst at one beat a cycle
  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned PENDING_W = 5;

  typedef struct packed {
    logic half;
    logic [3:0] page_chunk;
    logic [1:0] last_word;
    logic [BEAT_W:0] write_beats;
  } chunk_t;

  typedef enum logic [1:0] {
    WR_IDLE,
    WR_PORT,
    WR_BURST
  } wr_state_e;

  // Place chunk idx of the copy: the K chunks, then the V chunks, each ending at the live rows
  function automatic chunk_t chunk_of(input logic [IDX_W-1:0] idx, input logic [3:0] per_half,
                                      input logic [ROW_W-1:0] rows, input logic fp8);
    chunk_t info;
    logic [IDX_W-1:0] c;
    logic [3:0] chunk_rows;
    info.half = (idx >= IDX_W'(per_half));
    c = info.half ? idx - IDX_W'(per_half) : idx;
    if (fp8) begin
      chunk_rows = (c == IDX_W'(per_half - 4'd1)) ? 4'(rows - ROW_W'({c[1:0], 3'b0})) : 4'd8;
      info.page_chunk = {1'b0, info.half, c[1:0]};
      info.last_word = 2'((chunk_rows - 4'd1) >> 1);
      info.write_beats = (BEAT_W + 1)'({chunk_rows, 1'b0});
    end else begin
      chunk_rows = (c == IDX_W'(per_half - 4'd1)) ? 4'(rows - ROW_W'({c[2:0], 2'b0})) : 4'd4;
      info.page_chunk = {info.half, c[2:0]};
      info.last_word = 2'(chunk_rows - 4'd1);
      info.write_beats = (BEAT_W + 1)'({chunk_rows, 2'b0});
    end
    return info;
  endfunction

  // KV_BASE is a multiple of 16 KB, so the new page's base is formed once at the start with the
  // page part alone, and each chunk offset is placed beside it
  localparam int unsigned PAGE_SHIFT = 13;
  localparam int unsigned PAGE_PART_W = ADDR_W - PAGE_SHIFT;

  logic [PAGE_PART_W-1:0] page_part_q;

  // Copy in progress
  logic active_q;
  logic done_q;
  logic [JOB_W-1:0] slot_q;
  logic [PAGE_ID_W-1:0] src_q;
  logic [ROW_W-1:0] rows_q;
  logic fp8_q;
  logic [3:0] per_half_q;
  logic [IDX_W-1:0] total;
  logic read_err_q;
  logic write_err_q;
  logic start_fire;
  logic [3:0] start_per_half;

  assign start_ready_o = !active_q;
  assign start_fire = start_valid_i && start_ready_o;
  assign start_per_half = (start_fmt_i == FMT_FP8) ? 4'(({1'b0, start_rows_i} + 6'd7) >> 3) :
      4'(({1'b0, start_rows_i} + 6'd3) >> 2);
  assign total = {per_half_q, 1'b0};

  always_ff @(posedge clk_i) begin
    if (start_fire) begin
      slot_q <= start_slot_i;
      src_q <= start_src_i;
      page_part_q <= glb_cfg_i.kv_base[ADDR_W-1:PAGE_SHIFT] +
          (glb_cfg_i.page_16k ? PAGE_PART_W'({start_dst_i, 1'b0}) : PAGE_PART_W'(start_dst_i));
      rows_q <= start_rows_i;
      fp8_q <= (start_fmt_i == FMT_FP8);
      per_half_q <= start_per_half;
    end
  end

  // Buffer slots per half, one per chunk of the half, owned from the read to the end of the write
  logic [HALVES-1:0][SLOTS-1:0] slot_busy_q;
  logic [HALVES-1:0][SLOTS-1:0] slot_landed_q;
  logic [HALVES-1:0][SLOTS-1:0][BEAT_W:0] slot_beats_q;
  logic [HALVES-1:0][SLOTS-1:0][BEAT_W:0] land_count_q;

  // Read side of each half: chunk reads on the half's port and beats into the half's slots
  logic [HALVES-1:0][HALF_IDX_W-1:0] rd_idx_q;
  chunk_t [HALVES-1:0] rd_chunk;
  logic [HALVES-1:0][SLOT_W-1:0] rd_slot;
  logic [HALVES-1:0] rd_fire;
  logic [HALVES-1:0][SLOT_W-1:0] beat_slot;
  logic [HALVES-1:0] beat_last;
  logic [HALVES-1:0][KV_DATA_W-1:0] chunk_rdata;
  logic [PENDING_W-1:0] reads_out_q;

  // Write side, read back from the slot of the chunk being written
  wr_state_e wr_state_q;
  logic [IDX_W-1:0] wr_idx_q;
  chunk_t wr_chunk;
  logic [SLOT_W-1:0] wr_slot;
  logic wr_ready;
  logic wr_drop;
  logic wr_finish;
  logic port;
  logic granted;
  logic [SLOT_W+BEAT_W-1:0] rd_addr_q;
  logic rd_en;
  logic rd_port_q;

  // A slot never waits for a write, so the reads of both halves all go out within the first read
  // latency. The slot of chunk c is c's low page-chunk bits.
  for (genvar h = 0; h < HALVES; h++) begin : g_half
    logic [IDX_W-1:0] chunk_idx;

    assign chunk_idx = IDX_W'(rd_idx_q[h]) + ((h == 0) ? IDX_W'(0) : IDX_W'(per_half_q));
    assign rd_chunk[h] = chunk_of(chunk_idx, per_half_q, rows_q, fp8_q);
    assign rd_slot[h] = rd_chunk[h].page_chunk[SLOT_W-1:0];
    assign copy_rd_valid_o[h] = active_q && (rd_idx_q[h] < per_half_q);
    assign copy_rd_o[h].page = src_q;
    assign copy_rd_o[h].chunk = rd_chunk[h].page_chunk;
    assign copy_rd_o[h].last_word = rd_chunk[h].last_word;
    assign rd_fire[h] = copy_rd_valid_o[h] && copy_rd_ready_i[h];

    // Land each beat in its chunk's slot
    assign beat_slot[h] = copy_beat_i[h].chunk[SLOT_W-1:0];
    assign beat_last[h] = copy_beat_valid_i[h] &&
        (land_count_q[h][beat_slot[h]] == slot_beats_q[h][beat_slot[h]] - (BEAT_W + 1)'(1));

    arn_ram_1r1w #(
        .WORDS(SLOTS * CHUNK_BEATS),
        .WIDTH(KV_DATA_W)
    ) u_chunks (
        .clk_i  (clk_i),
        .we_i   (copy_beat_valid_i[h]),
        .waddr_i({beat_slot[h], land_count_q[h][beat_slot[h]][BEAT_W-1:0]}),
        .wdata_i(copy_beat_i[h].data),
        .re_i   (rd_en && (port == 1'(h))),
        .raddr_i(rd_addr_q),
        .rdata_o(chunk_rdata[h])
    );
  end

  // Write the landed chunks in order, each on its half's port
  assign wr_chunk = chunk_of(wr_idx_q, per_half_q, rows_q, fp8_q);
  assign wr_slot = wr_chunk.page_chunk[SLOT_W-1:0];
  assign port = wr_chunk.half;
  assign wr_ready = active_q && (wr_idx_q < total) && slot_landed_q[port][wr_slot];
  assign granted = (wr_state_q == WR_PORT) && port_idle_i[port];

  // A failed read fails the job, so its chunks are dropped instead of written
  assign wr_drop = (wr_state_q == WR_IDLE) && wr_ready && read_err_q;

  // Chunk address in the new page
  logic [ADDR_W-1:0] write_addr;

  assign write_addr = {page_part_q, PAGE_SHIFT'(0)} | ADDR_W'({wr_chunk.page_chunk, 10'b0});

  logic aw_valid_q;
  logic [ADDR_W-1:0] aw_addr_q;
  logic [7:0] aw_len_q;
  logic aw_fire;
  logic w_fire;
  logic [BEAT_W:0] w_left_q;
  logic [BEAT_W:0] rd_left_q;
  logic rd_pending_q;
  logic out_valid;
  logic [KV_DATA_W-1:0] out_data;
  logic [$clog2(OUT_DEPTH+1)-1:0] out_count;
  logic out_in_ready;
  logic out_push;
  logic out_pop;

  assign aw_fire = aw_valid_q && wr_rsp_i[port].aw_ready;
  assign rd_en = (wr_state_q == WR_BURST) && (rd_left_q != '0) &&
      (32'(out_count) + 32'(rd_pending_q) < OUT_DEPTH);
  assign out_push = rd_pending_q;
  assign out_pop = out_valid && (wr_state_q == WR_BURST) && wr_rsp_i[port].w_ready;
  assign w_fire = out_pop;

  // Keep the port until both the address and the last beat have gone
  assign wr_finish = (wr_state_q == WR_BURST) &&
      ((w_left_q == '0) || (w_fire && (w_left_q == (BEAT_W + 1)'(1)))) && (!aw_valid_q || aw_fire);

  arn_fifo #(
      .T    (logic [KV_DATA_W-1:0]),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (out_push),
      .in_ready_o (out_in_ready),
      .in_data_i  (chunk_rdata[rd_port_q]),
      .out_valid_o(out_valid),
      .out_ready_i(out_pop),
      .out_data_o (out_data),
      .count_o    (out_count)
  );

  always_comb begin
    wr_req_o = '0;
    wr_req_o.aw_valid = aw_valid_q;
    wr_req_o.aw.id = KV_ID_W'(slot_q);
    wr_req_o.aw.addr = aw_addr_q;
    wr_req_o.aw.len = aw_len_q;
    wr_req_o.aw.size = 3'd6;
    wr_req_o.aw.burst = BURST_INCR;
    wr_req_o.w_valid = out_valid && (wr_state_q == WR_BURST);
    wr_req_o.w.data = out_data;
    wr_req_o.w.strb = '1;
    wr_req_o.w.last = (w_left_q == (BEAT_W + 1)'(1));
    wr_req_o.b_ready = 1'b1;
  end

  // Write responses of the copy carry its job slot
  logic [1:0] b_mine;
  logic [1:0] b_fail;
  logic [PENDING_W-1:0] b_pending_q;

  for (genvar p = 0; p < 2; p++) begin : g_b
    assign b_mine[p] = b_valid_i[p] && active_q && (b_id_i[p] == slot_q) && !append_out_i;
    assign b_fail[p] = b_mine[p] && b_err_i[p];
  end

  assign b_mine_o = b_mine;

  // The source registration retires once the last read of the copy has landed
  logic ret_pending_q;
  logic ret_done_q;
  logic ret_fire;
  logic reads_issued;
  logic reads_landed;
  logic finished;

  assign ret_fire = hz_ret_valid_o && hz_ret_ready_i;
  assign reads_issued = (rd_idx_q[0] == per_half_q) && (rd_idx_q[1] == per_half_q);
  assign reads_landed = reads_issued && (reads_out_q == '0);
  assign finished = active_q && !done_q && ret_done_q && (wr_idx_q == total) &&
      (wr_state_q == WR_IDLE) && (b_pending_q == '0) && (b_mine == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      done_q <= 1'b0;
      read_err_q <= 1'b0;
      write_err_q <= 1'b0;
      rd_idx_q <= '0;
      wr_idx_q <= '0;
      slot_busy_q <= '0;
      slot_landed_q <= '0;
      slot_beats_q <= '0;
      land_count_q <= '0;
      reads_out_q <= '0;
      wr_state_q <= WR_IDLE;
      aw_valid_q <= 1'b0;
      aw_addr_q <= '0;
      aw_len_q <= '0;
      w_left_q <= '0;
      rd_left_q <= '0;
      rd_addr_q <= '0;
      rd_port_q <= 1'b0;
      rd_pending_q <= 1'b0;
      own_o <= '0;
      b_pending_q <= '0;
      ret_pending_q <= 1'b0;
      ret_done_q <= 1'b0;
    end else begin
      // Start and finish
      if (start_fire) begin
        active_q <= 1'b1;
        read_err_q <= 1'b0;
        write_err_q <= 1'b0;
        rd_idx_q <= '0;
        wr_idx_q <= '0;
        ret_done_q <= 1'b0;
      end
      if (finished) done_q <= 1'b1;
      if (done_q && done_ack_i) begin
        active_q <= 1'b0;
        done_q   <= 1'b0;
      end

      // Reads out and beats in on both halves
      reads_out_q <= reads_out_q + PENDING_W'(rd_fire[0]) + PENDING_W'(rd_fire[1]) -
          PENDING_W'(beat_last[0]) - PENDING_W'(beat_last[1]);
      for (int h = 0; h < HALVES; h++) begin
        if (rd_fire[h]) begin
          rd_idx_q[h] <= rd_idx_q[h] + HALF_IDX_W'(1);
          slot_busy_q[h][rd_slot[h]] <= 1'b1;
          slot_beats_q[h][rd_slot[h]] <= (BEAT_W + 1)'({rd_chunk[h].last_word, 2'b11}) +
              (BEAT_W + 1)'(1);
        end
        if (copy_beat_valid_i[h]) begin
          land_count_q[h][beat_slot[h]] <= beat_last[h] ? '0 :
              land_count_q[h][beat_slot[h]] + (BEAT_W + 1)'(1);
          if (beat_last[h]) slot_landed_q[h][beat_slot[h]] <= 1'b1;
          if (copy_beat_i[h].err) read_err_q <= 1'b1;
        end
      end

      // Chunk writes
      rd_pending_q <= rd_en;
      if (aw_fire) aw_valid_q <= 1'b0;
      if (rd_en) begin
        rd_left_q <= rd_left_q - (BEAT_W + 1)'(1);
        rd_addr_q <= rd_addr_q + (SLOT_W + BEAT_W)'(1);
        rd_port_q <= port;
      end
      if (w_fire) w_left_q <= w_left_q - (BEAT_W + 1)'(1);
      case (wr_state_q)
        WR_IDLE: begin
          if (wr_drop) begin
            slot_busy_q[port][wr_slot] <= 1'b0;
            slot_landed_q[port][wr_slot] <= 1'b0;
            wr_idx_q <= wr_idx_q + IDX_W'(1);
          end else if (wr_ready && !hold_i) begin
            wr_state_q <= WR_PORT;
          end
        end
        WR_PORT: begin
          if (granted) begin
            wr_state_q <= WR_BURST;
            own_o[port] <= 1'b1;
            aw_valid_q <= 1'b1;
            aw_addr_q <= write_addr;
            aw_len_q <= 8'(wr_chunk.write_beats - (BEAT_W + 1)'(1));
            w_left_q <= wr_chunk.write_beats;
            rd_left_q <= wr_chunk.write_beats;
            rd_addr_q <= {wr_slot, BEAT_W'(0)};
          end
        end
        WR_BURST: begin
          if (wr_finish) begin
            wr_state_q <= WR_IDLE;
            own_o <= '0;
            slot_busy_q[port][wr_slot] <= 1'b0;
            slot_landed_q[port][wr_slot] <= 1'b0;
            wr_idx_q <= wr_idx_q + IDX_W'(1);
          end
        end
        default: wr_state_q <= WR_IDLE;
      endcase

      // Write responses and the tracker retirement
      b_pending_q <= b_pending_q + PENDING_W'(aw_fire) - PENDING_W'(b_mine[0]) - PENDING_W'(b_mine[1]);
      if (b_fail != '0) write_err_q <= 1'b1;
      if (active_q && !ret_done_q && !ret_pending_q && reads_landed) ret_pending_q <= 1'b1;
      if (ret_fire) begin
        ret_pending_q <= 1'b0;
        ret_done_q <= 1'b1;
      end
    end
  end

  assign hz_ret_valid_o = ret_pending_q;
  assign hz_ret_o.page = src_q;
  assign block_o = (wr_state_q == WR_PORT) || (wr_state_q == WR_BURST);
  assign done_o = done_q;
  assign slot_o = active_q ? slot_q : '0;
  assign wr_busy_o = active_q && ((wr_state_q != WR_IDLE) || (b_pending_q != '0));
  assign done_status_o = read_err_q ? ST_READ_ERR : (write_err_q ? ST_WRITE_ERR : ST_OK);

  // Unused fields
  logic unused;
  assign unused = ^{out_in_ready, copy_beat_i[0].last, copy_beat_i[0].chunk[3],
                    copy_beat_i[1].last, copy_beat_i[1].chunk[3], wr_rsp_i[0].b_valid,
                    wr_rsp_i[0].b, wr_rsp_i[1].b_valid, wr_rsp_i[1].b, glb_cfg_i,
                    rd_chunk[0].half, rd_chunk[0].write_beats, rd_chunk[1].half,
                    rd_chunk[1].write_beats, wr_chunk.last_word};

`ifndef SYNTHESIS
  a_start_rows :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_fire |-> start_rows_i != '0);

  // Slot ownership: a chunk's slot is free when its read goes out, serves exactly one chunk of a
  // copy, and is held until the write of that chunk has gone or been dropped
  logic [HALVES-1:0][SLOTS-1:0][3:0] slot_chunk_q;
  logic [HALVES-1:0][SLOTS-1:0] slot_used_q;

  always_ff @(posedge clk_i) begin
    for (int h = 0; h < HALVES; h++) begin
      if (rd_fire[h]) slot_chunk_q[h][rd_slot[h]] <= rd_chunk[h].page_chunk;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_used_q <= '0;
    end else begin
      if (start_fire) slot_used_q <= '0;
      for (int h = 0; h < HALVES; h++) begin
        if (rd_fire[h]) slot_used_q[h][rd_slot[h]] <= 1'b1;
      end
    end
  end

  for (genvar h = 0; h < HALVES; h++) begin : g_half_checks
    a_read_on_own_half :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        copy_rd_valid_o[h] |-> rd_chunk[h].half == 1'(h));
    a_slot_free_at_read :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        rd_fire[h] |-> !slot_busy_q[h][rd_slot[h]] && !slot_landed_q[h][rd_slot[h]]);
    a_slot_once_per_copy :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        rd_fire[h] |-> !slot_used_q[h][rd_slot[h]]);
    a_beat_expected :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        copy_beat_valid_i[h] |->
        active_q && slot_busy_q[h][beat_slot[h]] && !slot_landed_q[h][beat_slot[h]]);
    a_beat_last :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        copy_beat_valid_i[h] |-> copy_beat_i[h].last == beat_last[h]);
    a_beat_chunk :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        copy_beat_valid_i[h] |-> copy_beat_i[h].chunk == slot_chunk_q[h][beat_slot[h]]);
    a_landed_owned :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (slot_landed_q[h] & ~slot_busy_q[h]) == '0);
    a_rd_hold :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        copy_rd_valid_o[h] && !copy_rd_ready_i[h] |=> copy_rd_valid_o[h] && $stable(
        copy_rd_o[h]
    ));
  end

  a_write_owns_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_state_q != WR_IDLE |-> slot_busy_q[port][wr_slot] && slot_landed_q[port][wr_slot] &&
      (slot_chunk_q[port][wr_slot] == wr_chunk.page_chunk));
  a_read_back_port :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_pending_q |-> rd_port_q == port);
  a_ret_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      hz_ret_valid_o && !hz_ret_ready_i |=> hz_ret_valid_o && $stable(
      hz_ret_o
  ));
  a_aw_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_req_o.aw_valid && !wr_rsp_i[port].aw_ready |=> wr_req_o.aw_valid && $stable(
      wr_req_o.aw
  ));
  a_w_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_req_o.w_valid && !wr_rsp_i[port].w_ready |=> wr_req_o.w_valid && $stable(
      wr_req_o.w
  ));
  a_out_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_push |-> out_in_ready);
  a_one_port :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(&own_o));
  a_burst_in_chunk :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_req_o.aw_valid |->
      (32'(wr_req_o.aw.addr % CHUNK_BYTES) + 64 * (32'(wr_req_o.aw.len) + 1)) <= CHUNK_BYTES);
  a_b_no_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(b_mine[0]) + 32'(b_mine[1]) <= 32'(b_pending_q) + 32'(aw_fire));
  a_reads_no_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(beat_last[0]) + 32'(beat_last[1]) <= 32'(reads_out_q) + 32'(rd_fire[0]) +
      32'(rd_fire[1]));
  a_no_write_under_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      hold_i && (wr_state_q == WR_IDLE) |=> (wr_state_q == WR_IDLE));
  a_append_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      append_out_i |-> (wr_state_q == WR_IDLE) && (b_pending_q == '0));
  a_idle_clean :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !active_q |-> (slot_busy_q == '0) && (reads_out_q == '0) && (wr_state_q == WR_IDLE));
`endif

endmodule
