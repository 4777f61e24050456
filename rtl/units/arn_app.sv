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
  localparam int unsigned V_OFFSET = TOKENS_PER_PAGE * ROW_BYTES;
  localparam int unsigned FP8_V_OFFSET = TOKENS_PER_PAGE * FP8_ROW_BYTES;
  localparam int unsigned STS_DEPTH = 16;
  localparam int unsigned SEGS = 4;
  localparam int unsigned SEG_WORDS = 32;
  localparam int unsigned SEG_JOBS = 4;

  typedef struct packed {
    logic [JOB_W-1:0]    slot;
    logic                wait_b;
    logic                chunk;
    logic [STATUS_W-1:0] status;
  } sts_ent_t;

  // Copy-on-write waiting for the copier, in job order
  typedef struct packed {
    logic [JOB_W-1:0]     slot;
    logic [PAGE_ID_W-1:0] src;
    logic [PAGE_ID_W-1:0] dst;
    logic [ROW_W-1:0]     rows;
    kv_fmt_e              fmt;
    logic                 seg;
  } copy_ent_t;

  // Hold every ready low until reset has been released
  logic live_q;

  // Take the global settings through a register. They change only while the
  // engine is idle, and the copy keeps the page arithmetic off the port.
  arn_pkg::glb_cfg_t glb_cfg_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) glb_cfg_q <= '0;
    else glb_cfg_q <= glb_cfg_i;
  end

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
  logic [BUFS-1:0] chunk_q;
  logic [BUFS-1:0][JOB_W-1:0] slot_q;
  logic [BUFS-1:0][PAGE_ID_W-1:0] row_page_q;
  logic [BUF_W-1:0] alloc_ptr_q;
  logic [BUF_W-1:0] req_ptr_q;
  logic [BUF_W-1:0] wr_ptr_q;

  logic job_fire;
  logic [BUFS-1:0] buf_fp8;
  logic word_we;
  logic word_is_v;
  logic [$clog2(BUFS*4)-1:0] word_addr;
  logic [KV_DATA_W-1:0] word_data;
  logic landed;
  logic [BUF_W-1:0] landed_buf;
  logic landed_err;

  // A chunk job reads its rows segment by segment, and holds a buffer only to keep the job order
  logic job_multi;
  logic seg_job_ready;
  sys_rd_req_t row_rd_req;
  sys_rd_rsp_t row_rd_rsp;

  // Take jobs through a skid, so that job_ready_o comes from a register
  logic job_valid;
  logic job_ready;
  arn_pkg::job_t job;

  arn_skid #(
      .T(arn_pkg::job_t)
  ) u_job_in (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (job_valid_i),
      .in_ready_o (job_ready_o),
      .in_data_i  (job_i),
      .out_valid_o(job_valid),
      .out_ready_i(job_ready),
      .out_data_o (job)
  );

  assign job_multi = (job.chunk > CHUNK_LEN_W'(1));

  // New K and V rows, read and converted into the row buffers
  arn_app_rd #(
      .sys_rd_req_t(sys_rd_req_t),
      .sys_rd_rsp_t(sys_rd_rsp_t),
      .BUFS        (BUFS)
  ) u_rd (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .live_i      (live_q),
      .job_valid_i (job_valid),
      .job_ready_o (job_ready),
      .job_i       (job),
      .job_read_i  (!job_multi),
      .buf_free_i  (live_q && !taken_q[alloc_ptr_q] && (!job_multi || seg_job_ready)),
      .alloc_ptr_i (alloc_ptr_q),
      .job_fire_o  (job_fire),
      .fp8_o       (buf_fp8),
      .sys_rd_req_o(row_rd_req),
      .sys_rd_rsp_i(row_rd_rsp),
      .word_we_o   (word_we),
      .word_is_v_o (word_is_v),
      .word_addr_o (word_addr),
      .word_data_o (word_data),
      .landed_o    (landed),
      .landed_buf_o(landed_buf),
      .landed_err_o(landed_err)
  );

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
  logic req_chunk;
  logic seg_req_ready;
  logic seg_take;
  gate_t [GATES-1:0] gate_q;

  // Row requests are taken straight from bt, because bt sends the job's page list on only
  // after this handshake, and the read gate must be entered by then. The ready therefore
  // reads no field of the request and waits for copy-queue room whether or not it copies.
  // A chunk job's segments go to the segment path, each with a gate entry of its own
  assign req_slot = slot_q[req_ptr_q];
  assign req_chunk = chunk_q[req_ptr_q];
  assign req_free = live_q && taken_q[req_ptr_q] && !asked_q[req_ptr_q] &&
      (req_chunk ? seg_req_ready : !gate_q[req_slot].valid);
  assign copy_wanted = req_i.copy && !req_i.drop;
  assign req_ready_o = req_free && cq_in_ready;
  assign req_fire = req_valid_i && req_ready_o;
  assign seg_take = req_fire && req_chunk;

  // Queue copies in job order
  assign cq_in.slot = req_slot;
  assign cq_in.src = req_i.copy_src;
  assign cq_in.dst = req_i.page;
  assign cq_in.rows = req_i.copy_rows;
  assign cq_in.fmt = req_i.fmt;
  assign cq_in.seg = req_chunk;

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
  logic [1:0] seg_b_mine;

  // The head may go in the cycle its last beat lands
  logic head_landing;
  logic head_landed;
  logic head_err;

  assign head_landing = landed && (landed_buf == wr_ptr_q);
  assign head_landed = landed_q[wr_ptr_q] || head_landing;
  assign head_err = landed_q[wr_ptr_q] ? rd_err_q[wr_ptr_q] : landed_err;
  assign head_ready = taken_q[wr_ptr_q] && asked_q[wr_ptr_q] &&
      (head_landed || chunk_q[wr_ptr_q]) && sts_in_ready && !release_q;
  logic copy_block;
  logic copy_same_busy;
  logic [1:0] seg_own;
  logic chunk_pass;

  // Keep the writes of a copy and of its own job's append apart, because both carry the job slot
  // as their ID. The append waits for at most one copy burst.
  assign copy_same_busy = copy_wr_busy && (copy_slot == slot_q[wr_ptr_q]);
  assign head_write = !drop_q[wr_ptr_q] && !head_err && !chunk_q[wr_ptr_q];
  assign launch = head_ready && head_write && k_idle && v_idle && !copy_block && !copy_same_busy &&
      (seg_own == '0);
  assign settle = head_ready && !head_write && !chunk_q[wr_ptr_q];

  // A chunk job passes the write head once its last segment is accepted
  assign chunk_pass = head_ready && chunk_q[wr_ptr_q];

  // Keep the page and the row bits at acceptance, and form the row address from them at the
  // write head, so that the page sum stays off the request port. KV_BASE is a multiple of
  // 16 KB and a row lies below 8 KB, so only the page part is added and the row bits are
  // placed beside it.
  localparam int unsigned PAGE_SHIFT = 13;
  localparam int unsigned PAGE_PART_W = ADDR_W - PAGE_SHIFT;

  logic [PAGE_PART_W-1:0] page_part;
  logic [PAGE_SHIFT-1:0] row_part;
  logic [PAGE_ID_W-1:0] head_page;
  logic [BUFS-1:0][PAGE_SHIFT-1:0] row_bits_q;
  logic req_fp8;

  assign req_fp8 = buf_fp8[req_ptr_q];
  assign row_part = req_fp8 ? PAGE_SHIFT'({req_i.row, 7'b0}) : PAGE_SHIFT'({req_i.row, 8'b0});
  assign head_page = row_page_q[wr_ptr_q];
  assign page_part = glb_cfg_q.kv_base[ADDR_W-1:PAGE_SHIFT] +
      (glb_cfg_q.page_16k ? PAGE_PART_W'({head_page, 1'b0}) : PAGE_PART_W'(head_page));
  assign k_row_addr = {page_part, row_bits_q[wr_ptr_q]};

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
      .launch_fp8_i (buf_fp8[wr_ptr_q]),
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
      .launch_fp8_i (buf_fp8[wr_ptr_q]),
      .launch_addr_i(k_row_addr + (buf_fp8[wr_ptr_q] ? ADDR_W'(FP8_V_OFFSET) : ADDR_W'(V_OFFSET))),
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
      chunk_q <= '0;
      slot_q <= '0;
      row_page_q <= '0;
      row_bits_q <= '0;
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
        chunk_q[alloc_ptr_q] <= job_multi;
        slot_q[alloc_ptr_q] <= job.slot;
        alloc_ptr_q <= alloc_ptr_q + BUF_W'(1);
      end

      if (landed) begin
        landed_q[landed_buf] <= 1'b1;
        rd_err_q[landed_buf] <= landed_err;
      end

      if (req_fire && (!req_chunk || req_i.last)) begin
        asked_q[req_ptr_q] <= 1'b1;
        drop_q[req_ptr_q] <= req_i.drop;
        row_page_q[req_ptr_q] <= req_i.page;
        row_bits_q[req_ptr_q] <= row_part;
        req_ptr_q <= req_ptr_q + BUF_W'(1);
      end

      // A written buffer is free once both ports have sent its row
      if (launch) begin
        release_q <= 1'b1;
        release_buf_q <= wr_ptr_q;
        wr_ptr_q <= wr_ptr_q + BUF_W'(1);
      end else if (settle || chunk_pass) begin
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
  logic [GATES-1:0] seg_own_q;
  logic seg_gate_take;
  gate_t seg_gate_entry;
  logic seg_gate_rel;
  logic [$clog2(GATES)-1:0] seg_gate_rel_idx;
  logic gate_free;
  logic [$clog2(GATES)-1:0] gate_free_idx;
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
    assign k_hit[i] = k_b_valid && !copy_b_mine[0] && !seg_b_mine[0] && (k_b_id == JOB_W'(i));
    assign v_hit[i] = v_b_valid && !copy_b_mine[1] && !seg_b_mine[1] && (v_b_id == JOB_W'(i));
    assign both_back[i] = writing_q[i] && (k_done_q[i] || k_hit[i]) && (v_done_q[i] || v_hit[i]);
    // The append side is over (B responses, or no write), and the copy, if any, has finished
    assign w_end[i] = w_fin_q[i] || both_back[i] || (settle && (slot_q[wr_ptr_q] == JOB_W'(i)));
    assign c_end[i] = !cp_wait_q[i] || (copy_done && (copy_slot == JOB_W'(i)));
  end

  // Lend each segment the lowest free entry. One-token jobs hold at most BUFS + STS_DEPTH entries
  // and segments at most SEGS, so at the default sizes a segment finds one at once. With fewer
  // job slots its request waits instead, and the entries free up on B responses alone.
  always_comb begin
    gate_free = 1'b0;
    gate_free_idx = '0;
    for (int i = GATES - 1; i >= 0; i--) begin
      if (!gate_q[i].valid) begin
        gate_free = 1'b1;
        gate_free_idx = $clog2(GATES)'(i);
      end
    end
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
      seg_own_q <= '0;
      cp_wait_q <= '0;
      cp_had_q <= '0;
      cp_sts_q <= '0;
    end else begin
      for (int unsigned i = 0; i < SLOTS; i++) begin
        // Segment entries, taken and released by the segment path
        if (seg_gate_take && (gate_free_idx == $clog2(GATES)'(i))) begin
          gate_q[i] <= seg_gate_entry;
          seg_own_q[i] <= 1'b1;
        end
        if (seg_gate_rel && (seg_gate_rel_idx == $clog2(GATES)'(i))) begin
          gate_q[i].valid <= 1'b0;
          seg_own_q[i] <= 1'b0;
        end

        // Enter the gate at acceptance, with the rows below the new one for a copy
        if (req_fire && !req_chunk && !req_i.drop && (req_slot == JOB_W'(i))) begin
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
        if (gate_q[i].valid && !seg_own_q[i] && w_end[i]) begin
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
          k_done_q[i]  <= 1'b0;
          v_done_q[i]  <= 1'b0;
          b_done_q[i]  <= 1'b1;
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
  assign sts_in.chunk = chunk_q[wr_ptr_q];
  assign sts_in.status = (!drop_q[wr_ptr_q] && !chunk_q[wr_ptr_q] && head_err) ? ST_READ_ERR :
      ST_OK;

  arn_fifo #(
      .T    (sts_ent_t),
      .DEPTH(STS_DEPTH)
  ) u_sts_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (launch || settle || chunk_pass),
      .in_ready_o (sts_in_ready),
      .in_data_i  (sts_in),
      .out_valid_o(sts_valid),
      .out_ready_i(sts_pop),
      .out_data_o (sts_head),
      .count_o    ()
  );

  // Outcomes of chunk jobs, each once its last segment has every B response
  logic seg_done_valid;
  logic seg_done_ready;
  app_sts_t seg_done;
  logic chunk_valid;
  app_sts_t chunk_head;

  arn_fifo #(
      .T    (app_sts_t),
      .DEPTH(SEG_JOBS)
  ) u_chunk_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (seg_done_valid),
      .in_ready_o (seg_done_ready),
      .in_data_i  (seg_done),
      .out_valid_o(chunk_valid),
      .out_ready_i(sts_pop && sts_head.chunk),
      .out_data_o (chunk_head),
      .count_o    ()
  );

  // A copying job's outcome also waits for its copy, whose error comes first
  logic head_copy_err;
  logic head_done;

  assign head_copy_err = cp_had_q[sts_head.slot] && (cp_sts_q[sts_head.slot] != ST_OK);
  assign head_done = sts_head.chunk ? chunk_valid : (!sts_head.wait_b || b_done_q[sts_head.slot]);
  assign sts_valid_o = sts_valid && head_done && !cp_wait_q[sts_head.slot];
  assign sts_pop = sts_valid_o && sts_ready_i;
  assign sts_o.job = sts_head.slot;
  assign sts_o.status = head_copy_err ? cp_sts_q[sts_head.slot] :
      (sts_head.chunk ? chunk_head.status :
      ((sts_head.wait_b && b_err_q[sts_head.slot]) ? ST_WRITE_ERR : sts_head.status));

  // Copy-on-write of the shared tail page beside the append
  logic seg_copy_hold;
  logic seg_copy_out;

  assign copy_start = cq_valid;
  assign copy_hold = writing_q[copy_slot] ||
      (head_ready && head_write && (slot_q[wr_ptr_q] == copy_slot)) || seg_copy_hold;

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
      .glb_cfg_i        (glb_cfg_q),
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
      .append_out_i     (writing_q[copy_slot] || seg_copy_out),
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
      .port_idle_i      ({v_idle && !seg_own[1], k_idle && !seg_own[0]}),
      .own_o            (copy_own),
      .wr_req_o         (copy_wr_req),
      .wr_rsp_i         (copy_wr_rsp),
      .b_valid_i        ({v_b_valid, k_b_valid}),
      .b_id_i           ({v_b_id, k_b_id}),
      .b_err_i          ({v_b_err, k_b_err}),
      .b_mine_o         (copy_b_mine)
  );

  // Segment appends of chunk jobs
  sys_rd_req_t seg_rd_req;
  sys_rd_rsp_t seg_rd_rsp;
  logic [1:0] seg_want;
  logic [1:0] seg_grant;
  kv_wr_req_t [1:0] seg_wr_req;
  kv_wr_rsp_t [1:0] seg_wr_rsp;

  arn_app_seg #(
      .sys_rd_req_t(sys_rd_req_t),
      .sys_rd_rsp_t(sys_rd_rsp_t),
      .kv_wr_req_t (kv_wr_req_t),
      .kv_wr_rsp_t (kv_wr_rsp_t),
      .SLOTS       (GATES),
      .SEGS        (SEGS),
      .WORDS       (SEG_WORDS),
      .JOBS        (SEG_JOBS)
  ) u_seg (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .live_i        (live_q),
      .glb_cfg_i     (glb_cfg_q),
      .job_valid_i   (job_fire && job_multi),
      .job_ready_o   (seg_job_ready),
      .job_i         (job),
      .req_take_i    (seg_take),
      .req_ready_o   (seg_req_ready),
      .req_i         (req_i),
      .gate_free_i   (gate_free),
      .gate_idx_i    (gate_free_idx),
      .gate_take_o   (seg_gate_take),
      .gate_entry_o  (seg_gate_entry),
      .gate_rel_o    (seg_gate_rel),
      .gate_rel_idx_o(seg_gate_rel_idx),
      .cp_wait_i     (cp_wait_q),
      .done_valid_o  (seg_done_valid),
      .done_ready_i  (seg_done_ready),
      .done_o        (seg_done),
      .copy_slot_i   (copy_slot),
      .copy_busy_i   (copy_wr_busy),
      .copy_block_i  (copy_block),
      .copy_hold_o   (seg_copy_hold),
      .copy_out_o    (seg_copy_out),
      .sys_rd_req_o  (seg_rd_req),
      .sys_rd_rsp_i  (seg_rd_rsp),
      .want_o        (seg_want),
      .grant_i       (seg_grant),
      .own_o         (seg_own),
      .wr_req_o      (seg_wr_req),
      .wr_rsp_i      (seg_wr_rsp),
      .b_valid_i     ({v_b_valid, k_b_valid}),
      .b_id_i        ({v_b_id, k_b_id}),
      .b_err_i       ({v_b_err, k_b_err}),
      .b_mine_o      (seg_b_mine)
  );

  // Give a segment burst a port that is idle, after the row writes of one-token jobs
  assign seg_grant[0] = seg_want[0] && !(head_ready && head_write) && !copy_own[0] && k_idle;
  assign seg_grant[1] = seg_want[1] && !(head_ready && head_write) && !copy_own[1] && v_idle;

  // Give a port to the copy or a segment while it owns it, and hold the row writer there
  always_comb begin
    kv0_wr_req_o = copy_own[0] ? copy_wr_req : (seg_own[0] ? seg_wr_req[0] : row_wr_req[0]);
    kv1_wr_req_o = copy_own[1] ? copy_wr_req : (seg_own[1] ? seg_wr_req[1] : row_wr_req[1]);
    row_wr_rsp[0] = kv0_wr_rsp_i;
    row_wr_rsp[1] = kv1_wr_rsp_i;
    row_wr_rsp[0].aw_ready = kv0_wr_rsp_i.aw_ready && !copy_own[0] && !seg_own[0];
    row_wr_rsp[0].w_ready = kv0_wr_rsp_i.w_ready && !copy_own[0] && !seg_own[0];
    row_wr_rsp[1].aw_ready = kv1_wr_rsp_i.aw_ready && !copy_own[1] && !seg_own[1];
    row_wr_rsp[1].w_ready = kv1_wr_rsp_i.w_ready && !copy_own[1] && !seg_own[1];
    seg_wr_rsp[0] = kv0_wr_rsp_i;
    seg_wr_rsp[1] = kv1_wr_rsp_i;
    seg_wr_rsp[0].aw_ready = kv0_wr_rsp_i.aw_ready && !copy_own[0] && seg_own[0];
    seg_wr_rsp[0].w_ready = kv0_wr_rsp_i.w_ready && !copy_own[0] && seg_own[0];
    seg_wr_rsp[1].aw_ready = kv1_wr_rsp_i.aw_ready && !copy_own[1] && seg_own[1];
    seg_wr_rsp[1].w_ready = kv1_wr_rsp_i.w_ready && !copy_own[1] && seg_own[1];
  end

  // Share the sys read port, row reads first
  sys_rd_req_t share_rd_req;
  sys_rd_rsp_t share_rd_rsp;

  arn_app_rd_share #(
      .sys_rd_req_t(sys_rd_req_t),
      .sys_rd_rsp_t(sys_rd_rsp_t)
  ) u_rd_share (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .row_req_i(row_rd_req),
      .row_rsp_o(row_rd_rsp),
      .seg_req_i(seg_rd_req),
      .seg_rsp_o(seg_rd_rsp),
      .sys_req_o(share_rd_req),
      .sys_rsp_i(share_rd_rsp)
  );

  // Register the sys read port both ways, so that no path crosses the unit
  logic share_ar_ready;
  logic share_r_valid;
  sys_r_t share_r;

  arn_skid #(
      .T(sys_ax_t)
  ) u_sys_ar (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (share_rd_req.ar_valid),
      .in_ready_o (share_ar_ready),
      .in_data_i  (share_rd_req.ar),
      .out_valid_o(sys_rd_req_o.ar_valid),
      .out_ready_i(sys_rd_rsp_i.ar_ready),
      .out_data_o (sys_rd_req_o.ar)
  );

  arn_skid #(
      .T(sys_r_t)
  ) u_sys_r (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (sys_rd_rsp_i.r_valid),
      .in_ready_o (sys_rd_req_o.r_ready),
      .in_data_i  (sys_rd_rsp_i.r),
      .out_valid_o(share_r_valid),
      .out_ready_i(share_rd_req.r_ready),
      .out_data_o (share_r)
  );

  always_comb begin
    share_rd_rsp = '0;
    share_rd_rsp.ar_ready = share_ar_ready;
    share_rd_rsp.r_valid = share_r_valid;
    share_rd_rsp.r = share_r;
  end

  // Unused fields
  logic unused;
  assign unused = ^{job_i, req_i, glb_cfg_i};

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
  a_req_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_fire |-> req_i.job == req_slot);
  a_k_b_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      k_b_valid && !copy_b_mine[0] && !seg_b_mine[0] |-> writing_q[k_b_id] && !k_done_q[k_b_id]);
  a_v_b_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      v_b_valid && !copy_b_mine[1] && !seg_b_mine[1] |-> writing_q[v_b_id] && !v_done_q[v_b_id]);
  a_gate_until_b :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      launch |-> gate_q[slot_q[wr_ptr_q]].valid);
  a_gate_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (writing_q & ~gate_valid) == '0);
  a_aw_gated_k :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      kv0_wr_req_o.aw_valid && !copy_own[0] && !seg_own[0] |->
      gate_q[JOB_W'(kv0_wr_req_o.aw.id)].valid);
  a_aw_gated_v :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      kv1_wr_req_o.aw_valid && !copy_own[1] && !seg_own[1] |->
      gate_q[JOB_W'(kv1_wr_req_o.aw.id)].valid);
  a_aw_page_k :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      kv0_wr_req_o.aw_valid && !copy_own[0] && !seg_own[0] |->
      PAGE_ID_W'((kv0_wr_req_o.aw.addr - glb_cfg_q.kv_base) >> (glb_cfg_q.page_16k ? 14 : 13)) ==
      gate_q[JOB_W'(kv0_wr_req_o.aw.id)].page);
  a_aw_page_v :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      kv1_wr_req_o.aw_valid && !copy_own[1] && !seg_own[1] |->
      PAGE_ID_W'((kv1_wr_req_o.aw.addr - glb_cfg_q.kv_base) >> (glb_cfg_q.page_16k ? 14 : 13)) ==
      gate_q[JOB_W'(kv1_wr_req_o.aw.id)].page);
  a_copy_rows :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_valid_i && copy_wanted |-> (req_i.copy_rows == req_i.row) && (req_i.row != '0));
  // A queued copy stays at the head until the copier takes it, and belongs to a waiting job
  a_copy_start_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) copy_start && !copy_idle |=>
      copy_start && $stable(
      cq_head
  ));
  a_copy_job_waits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      copy_start |-> cp_wait_q[cq_head.slot] && (cq_head.seg || (gate_q[cq_head.slot].valid &&
      (gate_q[cq_head.slot].lo == '0))));
  // The copy and the append of one job never have writes out together
  a_copy_append_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni) copy_wr_busy |-> !writing_q[copy_slot]);
  // The gate of a copying job is held until its copy has finished
  logic [SLOTS-1:0] cp_seg_q;

  always_ff @(posedge clk_i) begin
    if (req_fire && copy_wanted) cp_seg_q[req_slot] <= req_chunk;
  end

  a_copy_gate_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (cp_wait_q & ~cp_seg_q & ~gate_valid) == '0);
  a_copy_not_writing :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (copy_own != '0) |-> !launch);
  a_req_fmt :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_fire && !req_chunk |-> (req_i.fmt == FMT_FP8) == req_fp8);
  // A port carries the bursts of one writer at a time
  a_port_owner_k :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(copy_own[0] && seg_own[0]) && !(seg_own[0] && !k_idle) && !(seg_grant[0] && launch));
  a_port_owner_v :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(copy_own[1] && seg_own[1]) && !(seg_own[1] && !v_idle) && !(seg_grant[1] && launch));
  a_chunk_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sts_valid_o && sts_head.chunk |-> chunk_head.job == sts_head.slot);
`endif

endmodule
