// New-token reads, appends and the read gate

module arn_app #(
    parameter arn_pkg::cfg_t CFG = arn_pkg::CFG_DEFAULT,
    parameter type sys_rd_req_t = arn_pkg::sys_rd_req_t,
    parameter type sys_rd_rsp_t = arn_pkg::sys_rd_rsp_t,
    parameter type kv_wr_req_t = arn_pkg::kv_wr_req_t,
    parameter type kv_wr_rsp_t = arn_pkg::kv_wr_rsp_t,
    localparam int unsigned GATES = CFG.JOB_SLOTS
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  arn_pkg::glb_cfg_t               glb_cfg_i,
    // Jobs at dispatch
    input  logic                            job_valid_i,
    output logic                            job_ready_o,
    input  arn_pkg::job_t                   job_i,
    // New K and V reads
    output sys_rd_req_t                     sys_rd_req_o,
    input  sys_rd_rsp_t                     sys_rd_rsp_i,
    // Append requests from bt
    input  logic                            req_valid_i,
    output logic                            req_ready_o,
    input  arn_pkg::app_req_t               req_i,
    // Row writes, K on kv0 and V on kv1
    output kv_wr_req_t                      kv0_wr_req_o,
    input  kv_wr_rsp_t                      kv0_wr_rsp_i,
    output kv_wr_req_t                      kv1_wr_req_o,
    input  kv_wr_rsp_t                      kv1_wr_rsp_i,
    // Read gate
    output arn_pkg::gate_t      [GATES-1:0] gate_o,
    // Copy-source reads through fch, K chunks on kv0 and V chunks on kv1
    output logic                [      1:0] copy_rd_valid_o,
    input  logic                [      1:0] copy_rd_ready_i,
    output arn_pkg::copy_rd_t   [      1:0] copy_rd_o,
    input  logic                [      1:0] copy_beat_valid_i,
    input  arn_pkg::copy_beat_t [      1:0] copy_beat_i,
    output logic                            hz_ret_valid_o,
    input  logic                            hz_ret_ready_i,
    output arn_pkg::hz_page_t               hz_ret_o,
    // Append outcome in job order
    output logic                            sts_valid_o,
    input  logic                            sts_ready_i,
    output arn_pkg::app_sts_t               sts_o
);

  import arn_pkg::*;

  localparam int unsigned BUFS = 8;
  localparam int unsigned BUF_W = $clog2(BUFS);
  localparam int unsigned SLOTS = CFG.JOB_SLOTS;
  localparam int unsigned ROW_BYTES = 256;
  localparam int unsigned FP8_ROW_BYTES = 128;
  localparam int unsigned ROW_BEATS = ROW_BYTES / SYS_STRB_W;
  localparam int unsigned V_OFFSET = TOKENS_PER_PAGE * ROW_BYTES;
  localparam int unsigned FP8_V_OFFSET = TOKENS_PER_PAGE * FP8_ROW_BYTES;
  localparam int unsigned STS_DEPTH = 16;
  localparam int unsigned LANES = SYS_DATA_W / 16;
  localparam int unsigned FP8_BEATS_PER_WORD = KV_DATA_W / (8 * LANES);

  typedef struct packed {
    logic [ADDR_W-1:0] k_addr;
    logic [ADDR_W-1:0] v_addr;
    logic [BUF_W-1:0]  buf_idx;
  } rd_job_t;

  typedef struct packed {
    logic [JOB_W-1:0]    slot;
    logic                wait_b;
    logic [STATUS_W-1:0] status;
  } sts_ent_t;

  typedef struct packed {
    logic [BUF_W-1:0] buf_idx;
    logic [4:0]       beat;
    logic             err;
  } cvt_side_t;

  // Copy-on-write waiting for the copier, in job order
  typedef struct packed {
    logic [JOB_W-1:0]     slot;
    logic [PAGE_ID_W-1:0] src;
    logic [PAGE_ID_W-1:0] dst;
    logic [ROW_W-1:0]     rows;
    kv_fmt_e              fmt;
  } copy_ent_t;

  // Hold every ready low until reset has been released
  logic live_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) live_q <= 1'b0;
    else live_q <= 1'b1;
  end

  // Row buffers, taken in dispatch order
  logic [BUFS-1:0] taken_q;
  logic [BUFS-1:0] asked_q;
  logic [BUFS-1:0] landed_q;
  logic [BUFS-1:0] rd_err_q;
  logic [BUFS-1:0] drop_q;
  logic [BUFS-1:0][JOB_W-1:0] slot_q;
  logic [BUFS-1:0][ADDR_W-1:0] row_addr_q;
  logic [BUF_W-1:0] alloc_ptr_q;
  logic [BUF_W-1:0] req_ptr_q;
  logic [BUF_W-1:0] wr_ptr_q;

  logic job_fire;
  logic rd_in_ready;
  logic v_scale_pending_q;

  assign job_ready_o = live_q && !taken_q[alloc_ptr_q] && rd_in_ready && !v_scale_pending_q;
  assign job_fire = job_valid_i && job_ready_o;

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

  assign job_fp8 = (job_i.snap.fmt == FMT_FP8);
  assign recip_in_valid = (job_fire && job_fp8) || v_scale_pending_q;
  assign recip_in_tag = v_scale_pending_q ? {v_scale_buf_q, 1'b1} : {alloc_ptr_q, 1'b0};
  assign recip_in_scale = v_scale_pending_q ? v_scale_q : job_i.snap.k_scale;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) v_scale_pending_q <= 1'b0;
    else v_scale_pending_q <= job_fire && job_fp8;
  end

  always_ff @(posedge clk_i) begin
    if (job_fire) begin
      v_scale_q <= job_i.snap.v_scale;
      v_scale_buf_q <= alloc_ptr_q;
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
        fp8_q[alloc_ptr_q] <= job_fp8;
        recip_ok_q[alloc_ptr_q] <= job_fp8 ? 2'b00 : 2'b11;
      end
      if (recip_out_valid) recip_ok_q[recip_out_tag[BUF_W:1]][recip_out_tag[0]] <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (recip_out_valid) recip_q[recip_out_tag[BUF_W:1]][recip_out_tag[0]] <= recip_out;
  end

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
  assign rd_in.buf_idx = alloc_ptr_q;

  arn_fifo #(
      .T    (rd_job_t),
      .DEPTH(BUFS)
  ) u_rd_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (job_fire),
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

  assign ar_valid = rd_valid || job_fire;
  assign ar_job   = rd_valid ? rd_head : rd_in;
  assign ar_fire  = ar_valid && sys_rd_rsp_i.ar_ready;
  assign rd_pop   = ar_fire && ar_half_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) ar_half_q <= 1'b0;
    else if (ar_fire) ar_half_q <= !ar_half_q;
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
      .in_valid_i (ar_fire && !ar_half_q),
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
  assign r_ready  = live_q && !r_hold;

  always_comb begin
    sys_rd_req_o = '0;
    sys_rd_req_o.ar_valid = ar_valid;
    sys_rd_req_o.ar.addr = ar_half_q ? ar_job.v_addr : ar_job.k_addr;
    sys_rd_req_o.ar.len = 8'(ROW_BEATS - 1);
    sys_rd_req_o.r_ready = r_ready;
  end

  // Assemble four 16-B beats into one 64-B word
  logic r_fire;
  logic beat_err_q;
  logic beat_err;
  logic [2:0][SYS_DATA_W-1:0] part_q;
  logic bf16_we;
  logic word_we;
  logic word_is_v;
  logic [$clog2(BUFS*4)-1:0] word_addr;
  logic [KV_DATA_W-1:0] word_data;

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

  assign word_we = bf16_we || fp8_we;
  assign word_is_v = fp8_we ? cvt_out_side.beat[4] : beat_q[4];
  assign word_addr = fp8_we ? {cvt_out_side.buf_idx, 1'b0, cvt_out_side.beat[3]} : {land_buf, beat_q[3:2]};
  assign word_data = fp8_we ? {cvt_out_data, fp8_part_q} :
      {sys_rd_rsp_i.r.data, part_q[2], part_q[1], part_q[0]};

  // A row has landed when its last beat is in the buffer
  logic landed;
  logic [BUF_W-1:0] landed_buf;
  logic landed_err;

  assign landed = fp8_landed || (land_pop && !land_fp8);
  assign landed_buf = fp8_landed ? cvt_out_side.buf_idx : land_buf;
  assign landed_err = fp8_landed ? cvt_out_side.err : beat_err;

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

  // Accept the append once the job holds a buffer
  logic req_fire;
  logic [JOB_W-1:0] req_slot;

  // Take a copy request at once and run the copy behind it, so bt goes on with other jobs. The
  // gate entry holds the copied rows and the new row until both the copy and the append have
  // their B responses. The copy always finishes, because its reads wait only for appends to its
  // source, which never wait for another job's copy, and they pass gated page bursts in fch.
  logic copy_wanted;
  logic copy_start;
  logic copy_idle;
  logic copy_done;
  logic [STATUS_W-1:0] copy_status;
  logic [JOB_W-1:0] copy_slot;
  logic copy_wr_busy;
  logic copy_hold;
  logic cq_in_ready;
  logic cq_valid;
  copy_ent_t cq_in;
  copy_ent_t cq_head;
  logic req_free;

  assign req_slot = slot_q[req_ptr_q];
  assign req_free = live_q && taken_q[req_ptr_q] && !asked_q[req_ptr_q] && !gate_o[req_slot].valid;
  assign copy_wanted = req_i.copy && !req_i.drop;
  assign req_ready_o = req_free && (!copy_wanted || cq_in_ready);
  assign req_fire = req_valid_i && req_ready_o;

  // Queue copies in job order
  assign cq_in.slot = req_slot;
  assign cq_in.src = req_i.copy_src;
  assign cq_in.dst = req_i.page;
  assign cq_in.rows = req_i.copy_rows;
  assign cq_in.fmt = req_i.fmt;

  arn_fifo #(
      .T    (copy_ent_t),
      .DEPTH(BUFS)
  ) u_copy_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (req_fire && copy_wanted),
      .in_ready_o (cq_in_ready),
      .in_data_i  (cq_in),
      .out_valid_o(cq_valid),
      .out_ready_i(copy_start && copy_idle),
      .out_data_o (cq_head),
      .count_o    ()
  );

  // Copy state per job slot
  logic [SLOTS-1:0] cp_wait_q;
  logic [SLOTS-1:0] cp_had_q;
  logic [SLOTS-1:0][STATUS_W-1:0] cp_sts_q;

  // Row writes, launched in job order on both ports together
  logic k_idle;
  logic v_idle;
  logic head_ready;
  logic head_write;
  logic launch;
  logic settle;
  logic sts_in_ready;
  logic release_q;
  logic [BUF_W-1:0] release_buf_q;
  logic [ADDR_W-1:0] k_row_addr;
  logic k_b_valid;
  logic [JOB_W-1:0] k_b_id;
  logic k_b_err;
  logic v_b_valid;
  logic [JOB_W-1:0] v_b_id;
  logic v_b_err;
  kv_wr_req_t [1:0] row_wr_req;
  kv_wr_rsp_t [1:0] row_wr_rsp;
  logic [1:0] copy_own;
  logic [1:0] copy_b_mine;

  // The head may go in the cycle its last beat lands
  logic head_landing;
  logic head_landed;
  logic head_err;

  assign head_landing = landed && (landed_buf == wr_ptr_q);
  assign head_landed = landed_q[wr_ptr_q] || head_landing;
  assign head_err = landed_q[wr_ptr_q] ? rd_err_q[wr_ptr_q] : landed_err;
  assign head_ready = taken_q[wr_ptr_q] && asked_q[wr_ptr_q] && head_landed && sts_in_ready &&
      !release_q;
  logic copy_block;
  logic copy_same_busy;

  // Keep the writes of a copy and of its own job's append apart, because both carry the job slot
  // as their ID. The append waits for at most one copy burst.
  assign copy_same_busy = copy_wr_busy && (copy_slot == slot_q[wr_ptr_q]);
  assign head_write = !drop_q[wr_ptr_q] && !head_err;
  assign launch = head_ready && head_write && k_idle && v_idle && !copy_block && !copy_same_busy;
  assign settle = head_ready && !head_write;

  // Form the row address at acceptance. KV_BASE is a multiple of 16 KB and a row lies below
  // 8 KB, so only the page part is added and the row bits are placed beside it.
  localparam int unsigned PAGE_SHIFT = 13;
  localparam int unsigned PAGE_PART_W = ADDR_W - PAGE_SHIFT;

  logic [PAGE_PART_W-1:0] page_part;
  logic [PAGE_SHIFT-1:0] row_part;
  logic [ADDR_W-1:0] req_row_addr;
  logic req_fp8;

  assign req_fp8 = fp8_q[req_ptr_q];
  assign page_part = glb_cfg_i.kv_base[ADDR_W-1:PAGE_SHIFT] +
      (glb_cfg_i.page_16k ? PAGE_PART_W'({req_i.page, 1'b0}) : PAGE_PART_W'(req_i.page));
  assign row_part = req_fp8 ? PAGE_SHIFT'({req_i.row, 7'b0}) : PAGE_SHIFT'({req_i.row, 8'b0});
  assign req_row_addr = {page_part, row_part};
  assign k_row_addr = row_addr_q[wr_ptr_q];

  arn_app_wr #(
      .kv_wr_req_t(kv_wr_req_t),
      .kv_wr_rsp_t(kv_wr_rsp_t),
      .BUFS       (BUFS)
  ) u_k_wr (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .live_i       (live_q),
      .buf_we_i     (word_we && !word_is_v),
      .buf_waddr_i  (word_addr),
      .buf_wdata_i  (word_data),
      .launch_i     (launch),
      .launch_fp8_i (fp8_q[wr_ptr_q]),
      .launch_addr_i(k_row_addr),
      .launch_id_i  (slot_q[wr_ptr_q]),
      .launch_buf_i (wr_ptr_q),
      .idle_o       (k_idle),
      .wr_req_o     (row_wr_req[0]),
      .wr_rsp_i     (row_wr_rsp[0]),
      .b_valid_o    (k_b_valid),
      .b_id_o       (k_b_id),
      .b_err_o      (k_b_err)
  );

  arn_app_wr #(
      .kv_wr_req_t(kv_wr_req_t),
      .kv_wr_rsp_t(kv_wr_rsp_t),
      .BUFS       (BUFS)
  ) u_v_wr (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .live_i       (live_q),
      .buf_we_i     (word_we && word_is_v),
      .buf_waddr_i  (word_addr),
      .buf_wdata_i  (word_data),
      .launch_i     (launch),
      .launch_fp8_i (fp8_q[wr_ptr_q]),
      .launch_addr_i(k_row_addr + (fp8_q[wr_ptr_q] ? ADDR_W'(FP8_V_OFFSET) : ADDR_W'(V_OFFSET))),
      .launch_id_i  (slot_q[wr_ptr_q]),
      .launch_buf_i (wr_ptr_q),
      .idle_o       (v_idle),
      .wr_req_o     (row_wr_req[1]),
      .wr_rsp_i     (row_wr_rsp[1]),
      .b_valid_o    (v_b_valid),
      .b_id_o       (v_b_id),
      .b_err_o      (v_b_err)
  );

  // Buffer bookkeeping
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_q <= '0;
      asked_q <= '0;
      landed_q <= '0;
      rd_err_q <= '0;
      drop_q <= '0;
      slot_q <= '0;
      row_addr_q <= '0;
      alloc_ptr_q <= '0;
      req_ptr_q <= '0;
      wr_ptr_q <= '0;
      release_q <= 1'b0;
      release_buf_q <= '0;
    end else begin
      if (job_fire) begin
        taken_q[alloc_ptr_q] <= 1'b1;
        asked_q[alloc_ptr_q] <= 1'b0;
        landed_q[alloc_ptr_q] <= 1'b0;
        slot_q[alloc_ptr_q] <= job_i.slot;
        alloc_ptr_q <= alloc_ptr_q + BUF_W'(1);
      end

      if (landed) begin
        landed_q[landed_buf] <= 1'b1;
        rd_err_q[landed_buf] <= landed_err;
      end

      if (req_fire) begin
        asked_q[req_ptr_q] <= 1'b1;
        drop_q[req_ptr_q] <= req_i.drop;
        row_addr_q[req_ptr_q] <= req_row_addr;
        req_ptr_q <= req_ptr_q + BUF_W'(1);
      end

      // A written buffer is free once both ports have sent its row
      if (launch) begin
        release_q <= 1'b1;
        release_buf_q <= wr_ptr_q;
        wr_ptr_q <= wr_ptr_q + BUF_W'(1);
      end else if (settle) begin
        taken_q[wr_ptr_q] <= 1'b0;
        wr_ptr_q <= wr_ptr_q + BUF_W'(1);
      end

      if (release_q && k_idle && v_idle) begin
        release_q <= 1'b0;
        taken_q[release_buf_q] <= 1'b0;
      end
    end
  end

  // Gate entries and write responses per job slot
  logic [SLOTS-1:0] k_done_q;
  logic [SLOTS-1:0] v_done_q;
  logic [SLOTS-1:0] b_err_q;
  logic [SLOTS-1:0] b_done_q;
  logic [SLOTS-1:0] writing_q;
  logic [SLOTS-1:0] w_fin_q;
  gate_t [SLOTS-1:0] gate_q;
  logic sts_pop;
  sts_ent_t sts_head;
  logic sts_valid;

  // Responses of this cycle count at once, so the gate opens in the cycle after the last one
  logic [SLOTS-1:0] k_hit;
  logic [SLOTS-1:0] v_hit;
  logic [SLOTS-1:0] both_back;
  logic [SLOTS-1:0] w_end;
  logic [SLOTS-1:0] c_end;

  for (genvar i = 0; i < SLOTS; i++) begin : g_b_hit
    assign k_hit[i] = k_b_valid && !copy_b_mine[0] && (k_b_id == JOB_W'(i));
    assign v_hit[i] = v_b_valid && !copy_b_mine[1] && (v_b_id == JOB_W'(i));
    assign both_back[i] = writing_q[i] && (k_done_q[i] || k_hit[i]) && (v_done_q[i] || v_hit[i]);
    // The append side is over (B responses, or no write), and the copy, if any, has finished
    assign w_end[i] = w_fin_q[i] || both_back[i] || (settle && (slot_q[wr_ptr_q] == JOB_W'(i)));
    assign c_end[i] = !cp_wait_q[i] || (copy_done && (copy_slot == JOB_W'(i)));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      k_done_q <= '0;
      v_done_q <= '0;
      b_err_q <= '0;
      b_done_q <= '0;
      writing_q <= '0;
      w_fin_q <= '0;
      gate_q <= '0;
      cp_wait_q <= '0;
      cp_had_q <= '0;
      cp_sts_q <= '0;
    end else begin
      for (int unsigned i = 0; i < SLOTS; i++) begin
        // Enter the gate at acceptance, with the rows below the new one for a copy
        if (req_fire && !req_i.drop && (req_slot == JOB_W'(i))) begin
          gate_q[i].valid <= 1'b1;
          gate_q[i].page  <= req_i.page;
          gate_q[i].row   <= req_i.row;
          gate_q[i].lo    <= copy_wanted ? '0 : req_i.row;
        end
        if (req_fire && copy_wanted && (req_slot == JOB_W'(i))) begin
          cp_wait_q[i] <= 1'b1;
          cp_had_q[i]  <= 1'b1;
        end
        if (copy_done && (copy_slot == JOB_W'(i))) begin
          cp_wait_q[i] <= 1'b0;
          cp_sts_q[i]  <= copy_status;
        end

        // Clear it once the append has its B responses, or without a write when the new row
        // could not be read, and once the copy has finished
        if (gate_q[i].valid && w_end[i]) begin
          if (c_end[i]) begin
            gate_q[i].valid <= 1'b0;
            w_fin_q[i] <= 1'b0;
          end else begin
            w_fin_q[i] <= 1'b1;
          end
        end

        if (launch && (slot_q[wr_ptr_q] == JOB_W'(i))) writing_q[i] <= 1'b1;
        if (k_hit[i]) begin
          k_done_q[i] <= 1'b1;
          if (k_b_err) b_err_q[i] <= 1'b1;
        end
        if (v_hit[i]) begin
          v_done_q[i] <= 1'b1;
          if (v_b_err) b_err_q[i] <= 1'b1;
        end

        // Both responses are back
        if (both_back[i]) begin
          writing_q[i] <= 1'b0;
          k_done_q[i] <= 1'b0;
          v_done_q[i] <= 1'b0;
          b_done_q[i] <= 1'b1;
        end

        if (sts_pop && (sts_head.slot == JOB_W'(i)) && sts_head.wait_b) begin
          b_done_q[i] <= 1'b0;
          b_err_q[i]  <= 1'b0;
        end
        if (sts_pop && (sts_head.slot == JOB_W'(i))) cp_had_q[i] <= 1'b0;
      end
    end
  end

  assign gate_o = gate_q;

  // Outcome per job, in job order
  sts_ent_t sts_in;

  assign sts_in.slot = slot_q[wr_ptr_q];
  assign sts_in.wait_b = launch;
  assign sts_in.status = (!drop_q[wr_ptr_q] && head_err) ? ST_READ_ERR : ST_OK;

  arn_fifo #(
      .T    (sts_ent_t),
      .DEPTH(STS_DEPTH)
  ) u_sts_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (launch || settle),
      .in_ready_o (sts_in_ready),
      .in_data_i  (sts_in),
      .out_valid_o(sts_valid),
      .out_ready_i(sts_pop),
      .out_data_o (sts_head),
      .count_o    ()
  );

  // A copying job's outcome also waits for its copy, whose error comes first
  logic head_copy_err;

  assign head_copy_err = cp_had_q[sts_head.slot] && (cp_sts_q[sts_head.slot] != ST_OK);
  assign sts_valid_o = sts_valid && (!sts_head.wait_b || b_done_q[sts_head.slot]) &&
      !cp_wait_q[sts_head.slot];
  assign sts_pop = sts_valid_o && sts_ready_i;
  assign sts_o.job = sts_head.slot;
  assign sts_o.status = head_copy_err ? cp_sts_q[sts_head.slot] :
      ((sts_head.wait_b && b_err_q[sts_head.slot]) ? ST_WRITE_ERR : sts_head.status);

  // Copy-on-write of the shared tail page beside the append
  assign copy_start = cq_valid;
  assign copy_hold = writing_q[copy_slot] ||
      (head_ready && head_write && (slot_q[wr_ptr_q] == copy_slot));

  kv_wr_req_t copy_wr_req;
  kv_wr_rsp_t [1:0] copy_wr_rsp;

  assign copy_wr_rsp[0] = kv0_wr_rsp_i;
  assign copy_wr_rsp[1] = kv1_wr_rsp_i;

  arn_app_copy #(
      .kv_wr_req_t(kv_wr_req_t),
      .kv_wr_rsp_t(kv_wr_rsp_t)
  ) u_copy (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .glb_cfg_i        (glb_cfg_i),
      .start_valid_i    (copy_start),
      .start_ready_o    (copy_idle),
      .start_slot_i     (cq_head.slot),
      .start_src_i      (cq_head.src),
      .start_dst_i      (cq_head.dst),
      .start_rows_i     (cq_head.rows),
      .start_fmt_i      (cq_head.fmt),
      .done_o           (copy_done),
      .done_status_o    (copy_status),
      .done_ack_i       (1'b1),
      .slot_o           (copy_slot),
      .hold_i           (copy_hold),
      .append_out_i     (writing_q[copy_slot]),
      .wr_busy_o        (copy_wr_busy),
      .copy_rd_valid_o  (copy_rd_valid_o),
      .copy_rd_ready_i  (copy_rd_ready_i),
      .copy_rd_o        (copy_rd_o),
      .copy_beat_valid_i(copy_beat_valid_i),
      .copy_beat_i      (copy_beat_i),
      .hz_ret_valid_o   (hz_ret_valid_o),
      .hz_ret_ready_i   (hz_ret_ready_i),
      .hz_ret_o         (hz_ret_o),
      .block_o          (copy_block),
      .port_idle_i      ({v_idle, k_idle}),
      .own_o            (copy_own),
      .wr_req_o         (copy_wr_req),
      .wr_rsp_i         (copy_wr_rsp),
      .b_valid_i        ({v_b_valid, k_b_valid}),
      .b_id_i           ({v_b_id, k_b_id}),
      .b_err_i          ({v_b_err, k_b_err}),
      .b_mine_o         (copy_b_mine)
  );

  // Give a port to the copy while it owns it, and hold the row writer there
  always_comb begin
    kv0_wr_req_o = copy_own[0] ? copy_wr_req : row_wr_req[0];
    kv1_wr_req_o = copy_own[1] ? copy_wr_req : row_wr_req[1];
    row_wr_rsp[0] = kv0_wr_rsp_i;
    row_wr_rsp[1] = kv1_wr_rsp_i;
    row_wr_rsp[0].aw_ready = kv0_wr_rsp_i.aw_ready && !copy_own[0];
    row_wr_rsp[0].w_ready = kv0_wr_rsp_i.w_ready && !copy_own[0];
    row_wr_rsp[1].aw_ready = kv1_wr_rsp_i.aw_ready && !copy_own[1];
    row_wr_rsp[1].w_ready = kv1_wr_rsp_i.w_ready && !copy_own[1];
  end

  // Unused fields
  logic unused;
  assign unused = ^{job_i, req_i, sys_rd_rsp_i.r.last, order_in_ready, land_valid, glb_cfg_i};

`ifndef SYNTHESIS
  logic [SLOTS-1:0] gate_valid;
  for (genvar i = 0; i < SLOTS; i++) begin : g_gate_valid
    assign gate_valid[i] = gate_q[i].valid;
  end

  a_job_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      job_valid_i && !job_ready_o |=> job_valid_i && $stable(
      job_i
  ));
  a_req_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_valid_i && !req_ready_o |=> req_valid_i && $stable(
      req_i
  ));
  a_sts_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sts_valid_o && !sts_ready_i |=> sts_valid_o && $stable(
      sts_o
  ));
  a_ar_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sys_rd_req_o.ar_valid && !sys_rd_rsp_i.ar_ready |=> sys_rd_req_o.ar_valid &&
      $stable(
      sys_rd_req_o.ar
  ));
  a_req_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_fire |-> req_i.job == req_slot);
  a_beat_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sys_rd_rsp_i.r_valid |-> land_valid);
  a_order_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ar_fire && !ar_half_q |-> order_in_ready);
  a_k_b_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      k_b_valid && !copy_b_mine[0] |-> writing_q[k_b_id] && !k_done_q[k_b_id]);
  a_v_b_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      v_b_valid && !copy_b_mine[1] |-> writing_q[v_b_id] && !v_done_q[v_b_id]);
  a_gate_until_b :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      launch |-> gate_q[slot_q[wr_ptr_q]].valid);
  a_gate_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (writing_q & ~gate_valid) == '0);
  a_aw_gated_k :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      kv0_wr_req_o.aw_valid && !copy_own[0] |-> gate_q[JOB_W'(kv0_wr_req_o.aw.id)].valid);
  a_aw_gated_v :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      kv1_wr_req_o.aw_valid && !copy_own[1] |-> gate_q[JOB_W'(kv1_wr_req_o.aw.id)].valid);
  a_aw_page_k :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      kv0_wr_req_o.aw_valid && !copy_own[0] |->
      PAGE_ID_W'((kv0_wr_req_o.aw.addr - glb_cfg_i.kv_base) >> (glb_cfg_i.page_16k ? 14 : 13)) ==
      gate_q[JOB_W'(kv0_wr_req_o.aw.id)].page);
  a_aw_page_v :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      kv1_wr_req_o.aw_valid && !copy_own[1] |->
      PAGE_ID_W'((kv1_wr_req_o.aw.addr - glb_cfg_i.kv_base) >> (glb_cfg_i.page_16k ? 14 : 13)) ==
      gate_q[JOB_W'(kv1_wr_req_o.aw.id)].page);
  a_copy_rows :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_valid_i && copy_wanted |-> (req_i.copy_rows == req_i.row) && (req_i.row != '0));
  // A queued copy stays at the head until the copier takes it, and belongs to a waiting job
  a_copy_start_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) copy_start && !copy_idle |=>
      copy_start && $stable(cq_head));
  a_copy_job_waits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      copy_start |-> cp_wait_q[cq_head.slot] && gate_q[cq_head.slot].valid &&
      (gate_q[cq_head.slot].lo == '0));
  // The copy and the append of one job never have writes out together
  a_copy_append_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      copy_wr_busy |-> !writing_q[copy_slot]);
  // The gate of a copying job is held until its copy has finished
  a_copy_gate_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (cp_wait_q & ~gate_valid) == '0);
  a_copy_not_writing :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (copy_own != '0) |-> !launch);
  a_one_word_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(bf16_we && fp8_we));
  a_one_landing :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(fp8_landed && land_pop && !land_fp8));
  a_fp8_beat_has_recip :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      r_fire && land_fp8 |-> recip_ok_q[land_buf][beat_q[4]]);
  a_req_fmt :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_fire |-> (req_i.fmt == FMT_FP8) == req_fp8);
  a_recip_for_fp8 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      recip_out_valid |-> fp8_q[recip_out_tag[BUF_W:1]] && taken_q[recip_out_tag[BUF_W:1]]);
`endif

endmodule
