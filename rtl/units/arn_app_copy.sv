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
    // Source reads through fch
    output logic                                                             copy_rd_valid_o,
    input  logic                                                             copy_rd_ready_i,
    output arn_pkg::copy_rd_t                                                copy_rd_o,
    input  logic                                                             copy_beat_valid_i,
    input  arn_pkg::copy_beat_t                                              copy_beat_i,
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
  localparam int unsigned CHUNK_BYTES = 1024;
  localparam int unsigned OUT_DEPTH = 2;
  localparam int unsigned PENDING_W = 5;

  typedef enum logic [2:0] {
    CP_IDLE,
    CP_READ,
    CP_LAND,
    CP_PORT,
    CP_WRITE,
    CP_DRAIN,
    CP_DONE
  } state_e;

  state_e state_q;
  logic [JOB_W-1:0] slot_q;
  logic [PAGE_ID_W-1:0] src_q;
  logic [PAGE_ID_W-1:0] dst_q;
  logic [ROW_W-1:0] rows_q;
  logic fp8_q;
  logic half_q;
  logic [2:0] chunk_q;
  logic read_err_q;
  logic write_err_q;
  logic ret_pending_q;
  logic [PENDING_W-1:0] b_pending_q;

  // Chunks of one half and the rows of the current chunk
  logic [2:0] last_chunk;
  logic [3:0] chunk_rows;
  logic [1:0] last_word;
  logic [BEAT_W:0] read_beats;
  logic [BEAT_W:0] write_beats;
  logic last_of_half;
  logic last_of_copy;

  always_comb begin
    if (fp8_q) begin
      last_chunk  = 3'((rows_q - ROW_W'(1)) >> 3);
      chunk_rows  = (chunk_q == last_chunk) ? 4'(rows_q - {chunk_q[1:0], 3'b0}) : 4'd8;
      last_word   = 2'((chunk_rows - 4'd1) >> 1);
      write_beats = (BEAT_W + 1)'({chunk_rows, 1'b0});
    end else begin
      last_chunk  = 3'((rows_q - ROW_W'(1)) >> 2);
      chunk_rows  = (chunk_q == last_chunk) ? 4'(rows_q - {chunk_q, 2'b0}) : 4'd4;
      last_word   = 2'(chunk_rows - 4'd1);
      write_beats = (BEAT_W + 1)'({chunk_rows, 2'b0});
    end
    read_beats = (BEAT_W + 1)'({last_word, 2'b11}) + (BEAT_W + 1)'(1);
  end

  assign last_of_half = (chunk_q == last_chunk);
  assign last_of_copy = last_of_half && half_q;

  // Chunk number in the page, V chunks after the K half
  logic [3:0] page_chunk;

  assign page_chunk = fp8_q ? {1'b0, half_q, chunk_q[1:0]} : {half_q, chunk_q};

  // Source read of the chunk
  assign copy_rd_valid_o = (state_q == CP_READ);
  assign copy_rd_o.page = src_q;
  assign copy_rd_o.chunk = page_chunk;
  assign copy_rd_o.last_word = last_word;

  // Land the beats in the chunk buffer
  logic [BEAT_W:0] land_count_q;
  logic land_done;

  assign land_done = copy_beat_valid_i && (land_count_q == read_beats - (BEAT_W + 1)'(1));

  // Write the chunk's live rows to the new page. KV_BASE is a multiple of 16 KB, so only the
  // page part is added and the chunk offset is placed beside it.
  localparam int unsigned PAGE_SHIFT = 13;
  localparam int unsigned PAGE_PART_W = ADDR_W - PAGE_SHIFT;

  logic [PAGE_PART_W-1:0] page_part;
  logic [ADDR_W-1:0] write_addr;
  logic port;
  logic granted;

  assign page_part = glb_cfg_i.kv_base[ADDR_W-1:PAGE_SHIFT] +
      (glb_cfg_i.page_16k ? PAGE_PART_W'({dst_q, 1'b0}) : PAGE_PART_W'(dst_q));
  assign write_addr = {page_part, PAGE_SHIFT'(0)} | ADDR_W'({page_chunk, 10'b0});
  assign port = half_q;
  assign granted = (state_q == CP_PORT) && port_idle_i[port];

  logic aw_valid_q;
  logic [ADDR_W-1:0] aw_addr_q;
  logic [7:0] aw_len_q;
  logic aw_fire;
  logic w_fire;
  logic [BEAT_W:0] w_left_q;
  logic [BEAT_W:0] rd_left_q;
  logic [BEAT_W-1:0] rd_addr_q;
  logic rd_en;
  logic rd_pending_q;
  logic [KV_DATA_W-1:0] rd_data;
  logic out_valid;
  logic [KV_DATA_W-1:0] out_data;
  logic [$clog2(OUT_DEPTH+1)-1:0] out_count;
  logic out_in_ready;
  logic out_push;
  logic out_pop;

  // Chunk buffer, read back one beat a cycle
  arn_ram_1r1w #(
      .WORDS(CHUNK_BEATS),
      .WIDTH(KV_DATA_W)
  ) u_chunk (
      .clk_i  (clk_i),
      .we_i   (copy_beat_valid_i),
      .waddr_i(land_count_q[BEAT_W-1:0]),
      .wdata_i(copy_beat_i.data),
      .re_i   (rd_en),
      .raddr_i(rd_addr_q),
      .rdata_o(rd_data)
  );

  assign aw_fire = aw_valid_q && wr_rsp_i[port].aw_ready;
  assign rd_en = (state_q == CP_WRITE) && (rd_left_q != '0) &&
      (32'(out_count) + 32'(rd_pending_q) < OUT_DEPTH);
  assign out_push = rd_pending_q;
  assign out_pop = out_valid && (state_q == CP_WRITE) && wr_rsp_i[port].w_ready;
  assign w_fire = out_pop;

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
    wr_req_o.aw.id = KV_ID_W'(slot_q);
    wr_req_o.aw.addr = aw_addr_q;
    wr_req_o.aw.len = aw_len_q;
    wr_req_o.aw.size = 3'd6;
    wr_req_o.aw.burst = BURST_INCR;
    wr_req_o.w_valid = out_valid && (state_q == CP_WRITE);
    wr_req_o.w.data = out_data;
    wr_req_o.w.strb = '1;
    wr_req_o.w.last = (w_left_q == (BEAT_W + 1)'(1));
    wr_req_o.b_ready = 1'b1;
  end

  // Write responses of the copy carry its job slot
  logic [1:0] b_mine;
  logic [1:0] b_fail;

  for (genvar p = 0; p < 2; p++) begin : g_b
    assign b_mine[p] = b_valid_i[p] && (state_q != CP_IDLE) && (b_id_i[p] == slot_q);
    assign b_fail[p] = b_mine[p] && b_err_i[p];
  end

  assign b_mine_o = b_mine;

  // Step through the chunks, K half first
  logic start_fire;
  logic ret_fire;

  assign start_ready_o = (state_q == CP_IDLE);
  assign start_fire = start_valid_i && start_ready_o;
  assign ret_fire = hz_ret_valid_o && hz_ret_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= CP_IDLE;
      half_q <= 1'b0;
      chunk_q <= '0;
      read_err_q <= 1'b0;
      write_err_q <= 1'b0;
      ret_pending_q <= 1'b0;
      b_pending_q <= '0;
      land_count_q <= '0;
      aw_valid_q <= 1'b0;
      w_left_q <= '0;
      rd_left_q <= '0;
      rd_addr_q <= '0;
      rd_pending_q <= 1'b0;
      own_o <= '0;
    end else begin
      rd_pending_q <= rd_en;
      if (copy_beat_valid_i) land_count_q <= land_done ? '0 : land_count_q + (BEAT_W + 1)'(1);
      if (ret_fire) ret_pending_q <= 1'b0;
      b_pending_q <= b_pending_q + PENDING_W'(aw_fire) - PENDING_W'(b_mine[0]) - PENDING_W'(b_mine[1]);
      if (b_fail != '0) write_err_q <= 1'b1;
      if (aw_fire) aw_valid_q <= 1'b0;
      if (rd_en) begin
        rd_left_q <= rd_left_q - (BEAT_W + 1)'(1);
        rd_addr_q <= rd_addr_q + BEAT_W'(1);
      end
      if (w_fire) w_left_q <= w_left_q - (BEAT_W + 1)'(1);

      case (state_q)
        CP_IDLE: begin
          if (start_fire) begin
            state_q <= CP_READ;
            half_q <= 1'b0;
            chunk_q <= '0;
            read_err_q <= 1'b0;
            write_err_q <= 1'b0;
          end
        end
        CP_READ: begin
          if (copy_rd_ready_i) state_q <= CP_LAND;
        end
        CP_LAND: begin
          // The source registration retires with the last beat the copy reads
          if (land_done) begin
            if (read_err_q || copy_beat_i.err) begin
              read_err_q <= 1'b1;
              ret_pending_q <= 1'b1;
              state_q <= CP_DRAIN;
            end else begin
              if (last_of_copy) ret_pending_q <= 1'b1;
              state_q <= CP_PORT;
            end
          end else if (copy_beat_valid_i && copy_beat_i.err) begin
            read_err_q <= 1'b1;
          end
        end
        CP_PORT: begin
          if (granted) begin
            state_q <= CP_WRITE;
            own_o[port] <= 1'b1;
            aw_valid_q <= 1'b1;
            aw_addr_q <= write_addr;
            aw_len_q <= 8'(write_beats - (BEAT_W + 1)'(1));
            w_left_q <= write_beats;
            rd_left_q <= write_beats;
            rd_addr_q <= '0;
          end
        end
        CP_WRITE: begin
          // Keep the port until both the address and the last beat have gone
          if (((w_left_q == '0) || (w_fire && (w_left_q == (BEAT_W + 1)'(1)))) &&
              (!aw_valid_q || aw_fire)) begin
            own_o <= '0;
            if (last_of_copy) begin
              state_q <= CP_DRAIN;
            end else begin
              state_q <= CP_READ;
              half_q  <= last_of_half ? 1'b1 : half_q;
              chunk_q <= last_of_half ? '0 : chunk_q + 3'd1;
            end
          end
        end
        CP_DRAIN: begin
          if (!ret_pending_q && !aw_valid_q && (b_pending_q == '0) && (b_mine == '0))
            state_q <= CP_DONE;
        end
        CP_DONE: begin
          if (done_ack_i) state_q <= CP_IDLE;
        end
        default: state_q <= CP_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_fire) begin
      slot_q <= start_slot_i;
      src_q  <= start_src_i;
      dst_q  <= start_dst_i;
      rows_q <= start_rows_i;
      fp8_q  <= (start_fmt_i == FMT_FP8);
    end
  end

  assign hz_ret_valid_o = ret_pending_q;
  assign hz_ret_o.page = src_q;
  assign block_o = (state_q == CP_PORT) || (state_q == CP_WRITE);
  assign done_o = (state_q == CP_DONE);
  assign done_status_o = read_err_q ? ST_READ_ERR : (write_err_q ? ST_WRITE_ERR : ST_OK);

  // Unused fields
  logic unused;
  assign unused = ^{out_in_ready, copy_beat_i.last, wr_rsp_i[0].b_valid, wr_rsp_i[0].b,
                    wr_rsp_i[1].b_valid, wr_rsp_i[1].b, glb_cfg_i};

`ifndef SYNTHESIS
  a_start_rows :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_fire |-> start_rows_i != '0);
  a_beat_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) copy_beat_valid_i |-> state_q == CP_LAND);
  a_beat_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      copy_beat_valid_i |-> copy_beat_i.last == land_done);
  a_rd_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      copy_rd_valid_o && !copy_rd_ready_i |=> copy_rd_valid_o && $stable(
      copy_rd_o
  ));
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
`endif

endmodule
