// Segment piece writer for one KV port

module arn_app_seg_wr #(
    parameter type kv_wr_req_t = arn_pkg::kv_wr_req_t,
    parameter type kv_wr_rsp_t = arn_pkg::kv_wr_rsp_t,
    parameter type piece_t = logic,
    parameter int unsigned WORDS = 32,
    parameter int unsigned PIECES = 16,
    parameter int unsigned SEG_W = 2,
    parameter bit V_HALF = 1'b0,
    localparam int unsigned WORD_W = $clog2(WORDS)
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                                live_i,
    // Ring fill
    input  logic                                buf_we_i,
    input  logic       [            WORD_W-1:0] buf_waddr_i,
    input  logic       [arn_pkg::KV_DATA_W-1:0] buf_wdata_i,
    // Pieces in read order, and the pieces whose last word has landed
    input  logic                                piece_valid_i,
    output logic                                piece_ready_o,
    input  piece_t                              piece_i,
    input  logic                                landed_i,
    // Port arbitration
    output logic                                want_o,
    output logic       [    arn_pkg::JOB_W-1:0] want_slot_o,
    input  logic                                grant_i,
    output logic                                own_o,
    output logic       [    arn_pkg::JOB_W-1:0] own_slot_o,
    // Port
    output kv_wr_req_t                          wr_req_o,
    input  kv_wr_rsp_t                          wr_rsp_i,
    // Burst addresses accepted, and ring words sent
    output logic                                aw_fire_o,
    output logic       [             SEG_W-1:0] aw_seg_o,
    output logic                                free_o
);

  import arn_pkg::*;

  localparam int unsigned OUT_DEPTH = 2;
  localparam int unsigned PAGE_SHIFT = 13;
  localparam int unsigned LEFT_W = WORD_W + 1;
  localparam int unsigned CNT_W = $clog2(PIECES + 1);
  localparam logic [ADDR_W-1:0] V_OFFSET = ADDR_W'(TOKENS_PER_PAGE * 256);
  localparam logic [ADDR_W-1:0] FP8_V_OFFSET = ADDR_W'(TOKENS_PER_PAGE * 128);

  // Pieces waiting for their words
  piece_t head;
  logic head_valid;
  logic [CNT_W-1:0] landed_q;
  logic busy_q;
  logic launch;

  arn_fifo #(
      .T    (piece_t),
      .DEPTH(PIECES)
  ) u_piece_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (piece_valid_i),
      .in_ready_o (piece_ready_o),
      .in_data_i  (piece_i),
      .out_valid_o(head_valid),
      .out_ready_i(launch),
      .out_data_o (head),
      .count_o    ()
  );

  assign want_o = live_i && head_valid && (landed_q != '0) && !busy_q;
  assign want_slot_o = head.slot;
  assign launch = want_o && grant_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) landed_q <= '0;
    else landed_q <= landed_q + CNT_W'(landed_i) - CNT_W'(launch);
  end

  // Form the burst address in the page
  logic [ADDR_W-1:0] k_addr;
  logic [ADDR_W-1:0] aw_addr;

  assign k_addr = {
    head.page_part, head.fp8 ? PAGE_SHIFT'({head.row, 7'b0}) : PAGE_SHIFT'({head.row, 8'b0})
  };
  assign aw_addr = V_HALF ? k_addr + (head.fp8 ? FP8_V_OFFSET : V_OFFSET) : k_addr;

  // Address phase
  logic aw_valid_q;
  logic [ADDR_W-1:0] aw_addr_q;
  logic [JOB_W-1:0] slot_q;
  logic [7:0] aw_len_q;
  logic [SEG_W-1:0] seg_q;
  logic aw_fire;

  assign aw_fire = aw_valid_q && wr_rsp_i.aw_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_q <= 1'b0;
      aw_addr_q <= '0;
      slot_q <= '0;
      aw_len_q <= '0;
      seg_q <= '0;
    end else begin
      if (launch) begin
        aw_valid_q <= 1'b1;
        aw_addr_q <= aw_addr;
        slot_q <= head.slot;
        aw_len_q <= 8'(head.words - 1'b1);
        seg_q <= head.seg;
      end else if (aw_fire) begin
        aw_valid_q <= 1'b0;
      end
    end
  end

  // Read the piece from the ring, one word a cycle
  logic [WORD_W-1:0] rd_ptr_q;
  logic [LEFT_W-1:0] rd_left_q;
  logic [LEFT_W-1:0] w_left_q;
  logic rd_pending_q;
  logic rd_en;
  logic [KV_DATA_W-1:0] rd_data;
  logic [$clog2(OUT_DEPTH+1)-1:0] out_count;
  logic out_valid;
  logic out_in_ready;
  logic [KV_DATA_W-1:0] out_data;
  logic w_valid;
  logic w_fire;
  logic out_push;
  logic out_pop;

  assign rd_en = (rd_left_q != '0) && (32'(out_count) + 32'(rd_pending_q) < OUT_DEPTH);

  arn_ram_1r1w #(
      .WORDS(WORDS),
      .WIDTH(KV_DATA_W)
  ) u_ring (
      .clk_i  (clk_i),
      .we_i   (buf_we_i),
      .waddr_i(buf_waddr_i),
      .wdata_i(buf_wdata_i),
      .re_i   (rd_en),
      .raddr_i(rd_ptr_q),
      .rdata_o(rd_data)
  );

  // Send a word straight from the ring when nothing waits, else hold it
  assign w_valid  = out_valid || rd_pending_q;
  assign w_fire   = w_valid && wr_rsp_i.w_ready;
  assign out_pop  = out_valid && wr_rsp_i.w_ready;
  assign out_push = rd_pending_q && (out_valid || !wr_rsp_i.w_ready);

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

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_ptr_q <= '0;
      rd_left_q <= '0;
      w_left_q <= '0;
      rd_pending_q <= 1'b0;
      busy_q <= 1'b0;
    end else begin
      rd_pending_q <= rd_en;
      if (rd_en) rd_ptr_q <= rd_ptr_q + WORD_W'(1);
      if (launch) begin
        busy_q <= 1'b1;
        rd_left_q <= LEFT_W'(head.words);
        w_left_q <= LEFT_W'(head.words);
      end else begin
        if (rd_en) rd_left_q <= rd_left_q - LEFT_W'(1);
        if (w_fire) w_left_q <= w_left_q - LEFT_W'(1);
      end

      // Give the port back once the address and the last word have gone
      if (busy_q && !launch && (!aw_valid_q || aw_fire) &&
          ((w_left_q == '0) || (w_fire && (w_left_q == LEFT_W'(1))))) begin
        busy_q <= 1'b0;
      end
    end
  end

  always_comb begin
    wr_req_o = '0;
    wr_req_o.aw_valid = aw_valid_q;
    wr_req_o.aw.id = KV_ID_W'(slot_q);
    wr_req_o.aw.addr = aw_addr_q;
    wr_req_o.aw.len = aw_len_q;
    wr_req_o.aw.size = 3'd6;
    wr_req_o.aw.burst = BURST_INCR;
    wr_req_o.w_valid = w_valid && busy_q;
    wr_req_o.w.data = out_valid ? out_data : rd_data;
    wr_req_o.w.strb = '1;
    wr_req_o.w.last = (w_left_q == LEFT_W'(1));
    wr_req_o.b_ready = live_i;
  end

  assign own_o = busy_q;
  assign own_slot_o = slot_q;
  assign aw_fire_o = aw_fire;
  assign aw_seg_o = seg_q;
  assign free_o = w_fire;

  // Unused fields
  logic unused;
  assign unused = ^{out_in_ready, wr_rsp_i.b_valid, wr_rsp_i.b};

`ifndef SYNTHESIS
  a_piece_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) piece_valid_i |-> piece_ready_o);
  a_landed_has_piece :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(landed_q) + 32'(landed_i) <= 32'(PIECES));
  a_out_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_push |-> out_in_ready);
  a_w_in_burst :
  assert property (@(posedge clk_i) disable iff (!rst_ni) w_valid |-> busy_q);
  a_burst_size :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      launch |-> (head.words != '0) && (32'(head.words) <= 16));
  a_burst_in_kb :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_req_o.aw_valid |-> (32'(wr_req_o.aw.addr[9:0]) + 64 * (32'(wr_req_o.aw.len) + 1)) <= 1024);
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
`endif

endmodule
