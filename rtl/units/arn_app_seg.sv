// Multi-row appends of chunk segments

module arn_app_seg #(
    parameter type sys_rd_req_t = arn_pkg::sys_rd_req_t,
    parameter type sys_rd_rsp_t = arn_pkg::sys_rd_rsp_t,
    parameter type kv_wr_req_t = arn_pkg::kv_wr_req_t,
    parameter type kv_wr_rsp_t = arn_pkg::kv_wr_rsp_t,
    parameter int unsigned SLOTS = 32,
    parameter int unsigned SEGS = 4,
    parameter int unsigned WORDS = 32,
    parameter int unsigned JOBS = 4,
    localparam int unsigned GATE_W = $clog2(SLOTS)
) (
    input  logic                                                       clk_i,
    input  logic                                                       rst_ni,
    input  logic                                                       live_i,
    input  arn_pkg::glb_cfg_t                                          glb_cfg_i,
    // Chunk jobs at dispatch
    input  logic                                                       job_valid_i,
    output logic                                                       job_ready_o,
    input  arn_pkg::job_t                                              job_i,
    // Segment appends from bt
    input  logic                                                       req_take_i,
    output logic                                                       req_ready_o,
    input  arn_pkg::app_req_t                                          req_i,
    // Gate entries, taken where the table has a free one
    input  logic                                                       gate_free_i,
    input  logic              [        GATE_W-1:0]                     gate_idx_i,
    output logic                                                       gate_take_o,
    output arn_pkg::gate_t                                             gate_entry_o,
    output logic                                                       gate_rel_o,
    output logic              [        GATE_W-1:0]                     gate_rel_idx_o,
    // Copies still running, per job slot
    input  logic              [         SLOTS-1:0]                     cp_wait_i,
    // Outcome of each chunk job, after the last B response of its last segment
    output logic                                                       done_valid_o,
    input  logic                                                       done_ready_i,
    output arn_pkg::app_sts_t                                          done_o,
    // Copy beside the segment writes of the same job
    input  logic              [arn_pkg::JOB_W-1:0]                     copy_slot_i,
    input  logic                                                       copy_busy_i,
    input  logic                                                       copy_block_i,
    output logic                                                       copy_hold_o,
    output logic                                                       copy_out_o,
    // New K and V reads
    output sys_rd_req_t                                                sys_rd_req_o,
    input  sys_rd_rsp_t                                                sys_rd_rsp_i,
    // Writes, K on kv0 and V on kv1
    output logic              [               1:0]                     want_o,
    input  logic              [               1:0]                     grant_i,
    output logic              [               1:0]                     own_o,
    output kv_wr_req_t        [               1:0]                     wr_req_o,
    input  kv_wr_rsp_t        [               1:0]                     wr_rsp_i,
    input  logic              [               1:0]                     b_valid_i,
    input  logic              [               1:0][arn_pkg::JOB_W-1:0] b_id_i,
    input  logic              [               1:0]                     b_err_i,
    output logic              [               1:0]                     b_mine_o
);

  import arn_pkg::*;

  localparam int unsigned SEG_W = $clog2(SEGS);
  localparam int unsigned CNT_W = 4;
  localparam int unsigned PAGE_SHIFT = 13;
  localparam int unsigned PIECES = WORDS / 2;

  typedef struct packed {
    logic [ADDR_W-PAGE_SHIFT-1:0] page_part;
    logic [ROW_W-1:0]             row;
    logic                         fp8;
    logic [4:0]                   words;
    logic [SEG_W-1:0]             seg;
    logic [JOB_W-1:0]             slot;
  } piece_t;

  // Segment table, in acceptance order
  logic [SEGS-1:0] valid_q;
  logic [SEGS-1:0] read_done_q;
  logic [SEGS-1:0] rd_err_q;
  logic [SEGS-1:0] wr_err_q;
  app_req_t [SEGS-1:0] seg_q;
  logic [SEGS-1:0][GATE_W-1:0] gidx_q;
  logic [SEGS-1:0][1:0][CNT_W-1:0] left_q;
  logic [SEGS-1:0][1:0][CNT_W-1:0] out_q;
  logic [SEG_W-1:0] alloc_ptr_q;
  logic [SEG_W-1:0] rd_ptr_q;
  logic [SEG_W-1:0] rel_ptr_q;

  // Count the pieces of the segment, 1 KB of page rows each
  logic req_fp8;
  logic [ROW_W-1:0] req_hi;
  logic [CNT_W-1:0] req_pieces;

  assign req_fp8 = (req_i.fmt == FMT_FP8);
  assign req_hi = ROW_W'(req_i.row + ROW_W'(req_i.rows - 1'b1));
  assign req_pieces = req_i.drop ? '0 : req_fp8 ?
      CNT_W'(req_hi[ROW_W-1:3]) - CNT_W'(req_i.row[ROW_W-1:3]) + CNT_W'(1) :
      CNT_W'(req_hi[ROW_W-1:2]) - CNT_W'(req_i.row[ROW_W-1:2]) + CNT_W'(1);

  // Read no field of the request, so that no path runs from req_i to the ready
  assign req_ready_o = live_i && !valid_q[alloc_ptr_q] && gate_free_i;

  // Enter the rows of the segment, and for a copy the rows below it, in the gate
  assign gate_take_o = req_take_i && !req_i.drop;
  assign gate_entry_o.valid = 1'b1;
  assign gate_entry_o.page = req_i.page;
  assign gate_entry_o.row = req_hi;
  assign gate_entry_o.lo = req_i.copy ? '0 : req_i.row;

  // Reads of the oldest segment not yet read
  logic seg_done;
  logic [1:0] piece_valid;
  logic [1:0] piece_ready;
  piece_t piece;
  logic [1:0] buf_we;
  logic [$clog2(WORDS)-1:0] buf_waddr;
  logic [KV_DATA_W-1:0] buf_wdata;
  logic [1:0] landed;
  logic [1:0] free;
  logic rd_err;
  logic [SEG_W-1:0] rd_err_seg;

  arn_app_seg_rd #(
      .sys_rd_req_t(sys_rd_req_t),
      .sys_rd_rsp_t(sys_rd_rsp_t),
      .piece_t     (piece_t),
      .WORDS       (WORDS),
      .JOBS        (JOBS),
      .SEG_W       (SEG_W)
  ) u_rd (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .live_i       (live_i),
      .glb_cfg_i    (glb_cfg_i),
      .job_valid_i  (job_valid_i),
      .job_ready_o  (job_ready_o),
      .job_i        (job_i),
      .seg_valid_i  (valid_q[rd_ptr_q] && !read_done_q[rd_ptr_q]),
      .seg_idx_i    (rd_ptr_q),
      .seg_i        (seg_q[rd_ptr_q]),
      .seg_done_o   (seg_done),
      .sys_rd_req_o (sys_rd_req_o),
      .sys_rd_rsp_i (sys_rd_rsp_i),
      .piece_valid_o(piece_valid),
      .piece_ready_i(piece_ready),
      .piece_o      (piece),
      .buf_we_o     (buf_we),
      .buf_waddr_o  (buf_waddr),
      .buf_wdata_o  (buf_wdata),
      .landed_o     (landed),
      .free_i       (free),
      .err_o        (rd_err),
      .err_seg_o    (rd_err_seg)
  );

  // Piece writers, K on kv0 and V on kv1
  logic [1:0] want_raw;
  logic [1:0][JOB_W-1:0] want_slot;
  logic [1:0][JOB_W-1:0] own_slot;
  logic [1:0] aw_fire;
  logic [1:0][SEG_W-1:0] aw_seg;

  for (genvar h = 0; h < 2; h++) begin : g_wr
    arn_app_seg_wr #(
        .kv_wr_req_t(kv_wr_req_t),
        .kv_wr_rsp_t(kv_wr_rsp_t),
        .piece_t    (piece_t),
        .WORDS      (WORDS),
        .PIECES     (PIECES),
        .SEG_W      (SEG_W),
        .V_HALF     (h == 1)
    ) u_wr (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .live_i       (live_i),
        .buf_we_i     (buf_we[h]),
        .buf_waddr_i  (buf_waddr),
        .buf_wdata_i  (buf_wdata),
        .piece_valid_i(piece_valid[h]),
        .piece_ready_o(piece_ready[h]),
        .piece_i      (piece),
        .landed_i     (landed[h]),
        .want_o       (want_raw[h]),
        .want_slot_o  (want_slot[h]),
        .grant_i      (grant_i[h]),
        .own_o        (own_o[h]),
        .own_slot_o   (own_slot[h]),
        .wr_req_o     (wr_req_o[h]),
        .wr_rsp_i     (wr_rsp_i[h]),
        .aw_fire_o    (aw_fire[h]),
        .aw_seg_o     (aw_seg[h]),
        .free_o       (free[h])
    );

    // Keep apart from the bursts of a copy of the same job, and from any copy burst starting
    assign want_o[h] = want_raw[h] && !copy_block_i &&
        !(copy_busy_i && (want_slot[h] == copy_slot_i));
  end

  // Match each B response to the oldest segment of its job with writes out on that port
  logic [1:0][SEGS-1:0] b_hit;

  always_comb begin
    b_hit = '0;
    for (int p = 0; p < 2; p++) begin
      for (int k = SEGS - 1; k >= 0; k--) begin
        if (b_valid_i[p] && valid_q[SEG_W'(rel_ptr_q + SEG_W'(k))] &&
            (seg_q[SEG_W'(rel_ptr_q + SEG_W'(k))].job == b_id_i[p]) &&
            (out_q[SEG_W'(rel_ptr_q + SEG_W'(k))][p] != '0)) begin
          b_hit[p] = '0;
          b_hit[p][SEG_W'(rel_ptr_q+SEG_W'(k))] = 1'b1;
        end
      end
    end
  end

  assign b_mine_o[0] = (b_hit[0] != '0);
  assign b_mine_o[1] = (b_hit[1] != '0);

  // Release segments in order once every write has its response and the copy, if any, is over
  logic rel_ready;
  logic rel;
  logic job_rd_err_q;
  logic job_wr_err_q;
  app_req_t rel_seg;

  assign rel_seg = seg_q[rel_ptr_q];
  assign rel_ready = valid_q[rel_ptr_q] && read_done_q[rel_ptr_q] &&
      (left_q[rel_ptr_q] == '0) && (out_q[rel_ptr_q] == '0) &&
      !(rel_seg.copy && !rel_seg.drop && cp_wait_i[rel_seg.job]);
  assign rel = rel_ready && (!rel_seg.last || done_ready_i);

  assign gate_rel_o = rel && !rel_seg.drop;
  assign gate_rel_idx_o = gidx_q[rel_ptr_q];
  assign done_valid_o = rel_ready && rel_seg.last;
  assign done_o.job = rel_seg.job;
  assign done_o.status = (job_rd_err_q || rd_err_q[rel_ptr_q]) ? ST_READ_ERR :
      ((job_wr_err_q || wr_err_q[rel_ptr_q]) ? ST_WRITE_ERR : ST_OK);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      read_done_q <= '0;
      rd_err_q <= '0;
      wr_err_q <= '0;
      seg_q <= '0;
      gidx_q <= '0;
      left_q <= '0;
      out_q <= '0;
      alloc_ptr_q <= '0;
      rd_ptr_q <= '0;
      rel_ptr_q <= '0;
      job_rd_err_q <= 1'b0;
      job_wr_err_q <= 1'b0;
    end else begin
      // Accept
      if (req_take_i) begin
        valid_q[alloc_ptr_q] <= 1'b1;
        read_done_q[alloc_ptr_q] <= 1'b0;
        rd_err_q[alloc_ptr_q] <= 1'b0;
        wr_err_q[alloc_ptr_q] <= 1'b0;
        seg_q[alloc_ptr_q] <= req_i;
        gidx_q[alloc_ptr_q] <= gate_idx_i;
        left_q[alloc_ptr_q] <= {2{req_pieces}};
        alloc_ptr_q <= alloc_ptr_q + SEG_W'(1);
      end

      // Reads issued and failed beats
      if (seg_done) begin
        read_done_q[rd_ptr_q] <= 1'b1;
        rd_ptr_q <= rd_ptr_q + SEG_W'(1);
      end
      if (rd_err) rd_err_q[rd_err_seg] <= 1'b1;

      // Bursts out and responses back
      for (int s = 0; s < SEGS; s++) begin
        for (int p = 0; p < 2; p++) begin
          if (aw_fire[p] && (aw_seg[p] == SEG_W'(s))) left_q[s][p] <= left_q[s][p] - CNT_W'(1);
          out_q[s][p] <= out_q[s][p] + CNT_W'(aw_fire[p] && (aw_seg[p] == SEG_W'(s))) -
              CNT_W'(b_hit[p][s]);
          if (b_hit[p][s] && b_err_i[p]) wr_err_q[s] <= 1'b1;
        end
      end

      // Release, and sum the errors of the job
      if (rel) begin
        valid_q[rel_ptr_q] <= 1'b0;
        rel_ptr_q <= rel_ptr_q + SEG_W'(1);
        if (rel_seg.last) begin
          job_rd_err_q <= 1'b0;
          job_wr_err_q <= 1'b0;
        end else begin
          job_rd_err_q <= job_rd_err_q || rd_err_q[rel_ptr_q];
          job_wr_err_q <= job_wr_err_q || wr_err_q[rel_ptr_q];
        end
      end
    end
  end

  // Writes of the copy's job in flight or about to start
  logic [SEGS-1:0] seg_out;

  for (genvar s = 0; s < SEGS; s++) begin : g_out
    assign seg_out[s] = valid_q[s] && (seg_q[s].job == copy_slot_i) && (out_q[s] != '0);
  end

  assign copy_out_o = (seg_out != '0) || (own_o[0] && (own_slot[0] == copy_slot_i)) ||
      (own_o[1] && (own_slot[1] == copy_slot_i));
  assign copy_hold_o = copy_out_o || (want_raw[0] && (want_slot[0] == copy_slot_i)) ||
      (want_raw[1] && (want_slot[1] == copy_slot_i));

  // Unused fields
  logic unused;
  assign unused = ^{rel_seg};

`ifndef SYNTHESIS
  a_take_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_take_i |-> req_ready_o);
  a_take_rows :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_take_i && !req_i.drop |-> (req_i.rows != '0) && (32'(req_i.row) + 32'(req_i.rows) <= 32));
  a_take_copy_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_take_i && req_i.copy && !req_i.drop |-> (req_i.copy_rows == req_i.row));
  a_aw_expected_k :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      aw_fire[0] |-> valid_q[aw_seg[0]] && (left_q[aw_seg[0]][0] != '0));
  a_aw_expected_v :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      aw_fire[1] |-> valid_q[aw_seg[1]] && (left_q[aw_seg[1]][1] != '0));
  a_rel_gate_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rel |-> read_done_q[rel_ptr_q]);
  a_done_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      done_valid_o && !done_ready_i |=> done_valid_o && $stable(
      done_o
  ));
  // A segment writes no burst while its copy has writes out
  a_copy_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      copy_busy_i |-> !(own_o[0] && (own_slot[0] == copy_slot_i)) &&
      !(own_o[1] && (own_slot[1] == copy_slot_i)) && (seg_out == '0));

  // Each burst holds whole rows of its own segment in one 1 KB block, K on kv0 and V on kv1
  for (genvar p = 0; p < 2; p++) begin : g_burst_form
    logic burst_fp8;
    logic [ROW_W-1:0] seg_row;
    logic [SEG_ROWS_W-1:0] seg_rows;
    logic [ADDR_W-1:0] burst_addr;
    logic [7:0] burst_len;
    logic [31:0] burst_row;
    logic [31:0] burst_rows;
    logic aligned;

    assign burst_fp8 = (seg_q[aw_seg[p]].fmt == FMT_FP8);
    assign seg_row = seg_q[aw_seg[p]].row;
    assign seg_rows = seg_q[aw_seg[p]].rows;
    assign burst_addr = wr_req_o[p].aw.addr;
    assign burst_len = wr_req_o[p].aw.len;
    assign burst_row = burst_fp8 ? 32'(burst_addr[11:7]) : 32'(burst_addr[12:8]);
    assign burst_rows = burst_fp8 ? 32'(burst_len[7:1]) + 1 : 32'(burst_len[7:2]) + 1;
    assign aligned = burst_fp8 ? (burst_addr[6:0] == '0) && burst_len[0] :
        (burst_addr[7:0] == '0) && (burst_len[1:0] == 2'b11);

    a_burst_whole_rows :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        wr_req_o[p].aw_valid |-> aligned && (burst_len < 8'd16) &&
        (32'(burst_addr[9:0]) + 64 * (32'(burst_len) + 1) <= 1024) &&
        (burst_addr[burst_fp8 ? 12 : 13] == 1'(p)) && (burst_row >= 32'(seg_row)) &&
        (burst_row + burst_rows <= 32'(seg_row) + 32'(seg_rows)));
  end
`endif

endmodule
