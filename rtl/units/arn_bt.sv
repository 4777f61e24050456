// Block tables and translation cache

module arn_bt #(
    parameter arn_pkg::cfg_t CFG = arn_pkg::CFG_DEFAULT,
    parameter type sys_rd_req_t = arn_pkg::sys_rd_req_t,
    parameter type sys_rd_rsp_t = arn_pkg::sys_rd_rsp_t,
    parameter type sys_wr_req_t = arn_pkg::sys_wr_req_t,
    parameter type sys_wr_rsp_t = arn_pkg::sys_wr_rsp_t
) (
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  arn_pkg::glb_cfg_t                          glb_cfg_i,
    // Work in dispatch order
    input  logic                                       req_valid_i,
    output logic                                       req_ready_o,
    input  arn_pkg::bt_req_t                           req_i,
    output logic                                       ctrl_done_valid_o,
    output arn_pkg::ctrl_done_t                        ctrl_done_o,
    // Ring remap after a window change
    input  logic                [                 1:0] epoch_busy_i,
    output logic                                       remap_busy_o,
    // Layer look-up for the walkers
    output logic                                       lcfg_req_valid_o,
    input  logic                                       lcfg_req_ready_i,
    output logic                [arn_pkg::LAYER_W-1:0] lcfg_req_layer_o,
    input  logic                                       lcfg_rsp_valid_i,
    input  arn_pkg::layer_cfg_t                        lcfg_rsp_i,
    // Block-table reads and writes
    output sys_rd_req_t                                sys_rd_req_o,
    input  sys_rd_rsp_t                                sys_rd_rsp_i,
    output sys_wr_req_t                                sys_wr_req_o,
    input  sys_wr_rsp_t                                sys_wr_rsp_i,
    // Page allocator
    output logic                                       alloc_req_valid_o,
    input  logic                                       alloc_req_ready_i,
    output arn_pkg::alloc_req_t                        alloc_req_o,
    input  logic                                       alloc_rsp_valid_i,
    output logic                                       alloc_rsp_ready_o,
    input  arn_pkg::alloc_rsp_t                        alloc_rsp_i,
    // In-flight registration
    output logic                                       hz_reg_valid_o,
    input  logic                                       hz_reg_ready_i,
    output arn_pkg::hz_page_t                          hz_reg_o,
    // Appends
    output logic                                       app_valid_o,
    input  logic                                       app_ready_i,
    output arn_pkg::app_req_t                          app_req_o,
    // Page list
    output logic                                       ref_valid_o,
    input  logic                                       ref_ready_i,
    output arn_pkg::page_ref_t                         ref_o,
    // Holds the job's query and new K and V reads behind its table reads
    output logic                                       table_hold_o,
    // Outcome of each job once its entry writes are answered
    output logic                                       sts_valid_o,
    input  logic                                       sts_ready_i,
    output arn_pkg::bt_sts_t                           sts_o,
    // Remap errors of the background walker
    output logic                                       err_evt_valid_o,
    output arn_pkg::err_evt_t                          err_evt_o
);

  import arn_pkg::*;

  localparam int unsigned USER_W = $bits(bt_lookup_t);
  // Reads that a walker step keeps unanswered, three lines of the translation cache
  localparam int unsigned STEP_READS = 48;
  localparam int unsigned RING_LEN_W = 11;
  localparam int unsigned REQ_DEPTH = 2;
  localparam int unsigned JOB_DEPTH = 4;

  // Part of a job on its way to the emission side: the whole of a one-token job, or the table
  // check, a segment's append or a pass's lookups of a chunk
  typedef struct packed {
    bt_job_t job;
    logic first;
    logic closing;
    logic check;
    logic seg;
    logic look;
    logic [POS_W-1:0] start;
    pass_id_t pass;
    logic [LPAGE_W-1:0] first_new;
    logic [SEG_ROWS_W-1:0] rows;
    logic [CHUNK_LEN_W-1:0] tok;
    logic app_last;
  } bt_sub_t;

  // Register the global settings, which change only while the engine is idle
  glb_cfg_t glb_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) glb_q <= '0;
    else glb_q <= glb_cfg_i;
  end

  // Hold every ready low until reset has been released
  logic live_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) live_q <= 1'b0;
    else live_q <= 1'b1;
  end

  // Work queue
  // Every request waits here for a cycle. A request that went straight to the lookup side would
  // leave no budget for the paths from req_i to the job queue and to table_hold_o.
  logic req_in_ready;
  logic req_valid;
  logic req_pop;
  logic req_take;
  bt_req_t req;

  // Give each queued window-change marker a place beside the jobs' places, so that a marker
  // waiting behind a long job never takes the place that a job of another ring needs
  localparam int unsigned REQ_SLOTS = REQ_DEPTH + 2;
  localparam int unsigned REQ_CNT_W = $clog2(REQ_SLOTS + 1);

  logic [REQ_CNT_W-1:0] req_count;
  logic [1:0] markers_q;

  assign req_ready_o = req_in_ready && live_q &&
      (req_count < REQ_CNT_W'(REQ_DEPTH) + REQ_CNT_W'(markers_q));
  assign req_take = req_valid_i && req_ready_o;

  arn_fifo #(
      .T    (bt_req_t),
      .DEPTH(REQ_SLOTS)
  ) u_req_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (req_take),
      .in_ready_o (req_in_ready),
      .in_data_i  (req_i),
      .out_valid_o(req_valid),
      .out_ready_i(req_pop),
      .out_data_o (req),
      .count_o    (req_count)
  );

  // Raise the read hold in the cycle after a job arrives
  // A job that reaches the lookup side a cycle later starts its own hold only then, and its
  // registered copy would come too late for a new K read that the append unit offers two
  // cycles after the job's dispatch.
  logic hold_arm_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) hold_arm_q <= 1'b0;
    else hold_arm_q <= req_take && (req_i.op == BT_JOB);
  end

  // Cache access ports of the two clients
  logic job_acc_valid;
  logic job_acc_write;
  logic job_acc_start;
  logic [SEQ_W-1:0] job_acc_seq;
  logic [LAYER_W-1:0] job_acc_layer;
  logic [KVH_W-1:0] job_acc_kv_head;
  logic [ADDR_W-1:0] job_acc_table;
  logic [LPAGE_W-1:0] job_acc_lpage;
  bt_entry_t job_acc_data;
  logic [USER_W-1:0] job_acc_user;
  logic walk_acc_valid;
  logic walk_acc_write;
  logic [SEQ_W-1:0] walk_acc_seq;
  logic [LAYER_W-1:0] walk_acc_layer;
  logic [KVH_W-1:0] walk_acc_kv_head;
  logic [LPAGE_W-1:0] walk_acc_lpage;
  logic [ADDR_W-1:0] walk_acc_table;
  bt_entry_t walk_acc_data;
  logic [USER_W-1:0] walk_acc_user;
  logic walk_res_ready;
  logic job_acc_ready;
  logic step_acc_ready;

  logic acc_valid;
  logic acc_ready;
  logic acc_write;
  logic acc_start;
  logic acc_client;
  logic acc_aside;
  logic [SEQ_W-1:0] acc_seq;
  logic [LAYER_W-1:0] acc_layer;
  logic [KVH_W-1:0] acc_kv_head;
  logic [LPAGE_W-1:0] acc_lpage;
  logic [ADDR_W-1:0] acc_table;
  bt_entry_t acc_data;
  logic [USER_W-1:0] acc_user;
  logic res_valid;
  logic res_ready;
  bt_entry_t res_entry;
  logic res_err;
  logic [USER_W-1:0] res_user;
  logic cache_idle;
  logic cache_wr_idle;
  logic cache_wr_queue_empty;
  logic cache_wr_err;
  logic cache_wr_err_clear;
  logic cache_wr_done;
  logic cache_wr_done_err;
  logic res_step;
  logic cache_wr_done_step;
  logic job_wr_done;
  logic step_wr_done;
  logic gen_bump;

  // Walker
  logic walk_start;
  logic walk_busy;
  logic walk_done;
  ctrl_done_t walk_info;
  logic walk_alloc_req_valid;
  alloc_req_t walk_alloc_req;
  logic walk_alloc_rsp_ready;
  logic [LAYER_W-1:0] step_layer;
  logic [RING_LEN_W-1:0] step_len;
  logic walk_laid_valid;
  logic [LAYER_W-1:0] walk_laid_layer;
  logic [RING_LEN_W-1:0] walk_laid_len;
  logic [RING_LEN_W-1:0] walk_counted_len;
  logic note_valid;
  logic [SEQ_W-1:0] note_seq;
  logic [LPAGE_W:0] note_pages;

  // Lookup side
  logic job_in_ready;
  logic job_valid;
  logic job_pop;
  bt_sub_t job_sub;
  bt_job_t job;
  logic dec_post;
  logic dec_write;
  bt_entry_t dec_entry;
  logic dec_header;
  logic emit_idle;
  logic [STATUS_W-1:0] remap_status;
  logic flip_take;
  logic ctrl_wait;

  // Ring remap steps
  logic step_job;
  logic [LAYERS_MAX-1:0] pending;
  logic sweep_want;
  logic step_start;
  logic step_done;
  logic step_busy;
  logic [RING_LEN_W-1:0] step_ring_len;
  logic [STATUS_W-1:0] step_status;
  logic job_go;
  logic step_acc_valid;
  logic step_acc_write;
  logic [SEQ_W-1:0] step_acc_seq;
  logic [LAYER_W-1:0] step_acc_layer;
  logic [KVH_W-1:0] step_acc_kv_head;
  logic [LPAGE_W-1:0] step_acc_lpage;
  logic [ADDR_W-1:0] step_acc_table;
  bt_entry_t step_acc_data;
  logic [USER_W-1:0] step_acc_user;
  logic step_res_ready;
  logic step_alloc_req_valid;
  alloc_req_t step_alloc_req;
  logic step_alloc_rsp_ready;
  logic alloc_step;
  logic answer_in_ready;
  logic answer_valid;
  logic answer_step;
  logic walk_lcfg_req_valid;
  logic [LAYER_W-1:0] walk_lcfg_req_layer;
  logic sweep_lcfg_req_valid;
  logic [LAYER_W-1:0] sweep_lcfg_req_layer;
  logic sweep_lcfg_wait;

  // Place the table of the request
  logic [ADDR_W-1:0] req_table;

  assign req_table = req.job.bt_base +
      (ADDR_W'({req.job.layer, req.job.kv_head}) << glb_q.bt_table_log2);

  // Split a chunk into its check, segments and passes
  logic sub_valid;
  logic sub_pop;
  bt_job_t sub_job;
  bt_sub_t sub;
  logic [POS_W-1:0] sub_lo_pos;
  logic sub_span;

  arn_bt_pass #(
      .LANES(CFG.HEADS_PER_PASS)
  ) u_pass (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .req_valid_i    (req_valid),
      .req_job_i      (req.op == BT_JOB),
      .job_i          (req.job),
      .remap_status_i (remap_status),
      .sub_valid_o    (sub_valid),
      .sub_o          (sub_job),
      .sub_first_o    (sub.first),
      .sub_final_o    (sub.closing),
      .sub_check_o    (sub.check),
      .sub_seg_o      (sub.seg),
      .sub_look_o     (sub.look),
      .sub_span_o     (sub_span),
      .sub_lo_pos_o   (sub_lo_pos),
      .sub_pass_o     (sub.pass),
      .sub_first_new_o(sub.first_new),
      .sub_rows_o     (sub.rows),
      .sub_tok_o      (sub.tok),
      .sub_app_last_o (sub.app_last),
      .sub_take_i     (job_go)
  );

  assign sub.job   = sub_job;
  assign sub.start = req.job.pos;

  // Pop the request with its last part
  assign req_pop   = sub_pop && ((req.op != BT_JOB) || sub.closing);

  arn_bt_issue #(
      .job_t (bt_job_t),
      .USER_W(USER_W)
  ) u_issue (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .req_valid_i    (sub_valid),
      .req_op_i       (req.op),
      .req_job_i      (sub_job),
      .req_first_i    (sub.first),
      .req_tail_only_i(sub.seg),
      .req_pass_only_i(sub.look || sub.check),
      .req_span_i     (sub_span),
      .req_lo_pos_i   (sub_lo_pos),
      .req_table_i    (req_table),
      .req_pop_o      (sub_pop),
      .job_go_o       (job_go),
      .flip_take_o    (flip_take),
      .ctrl_wait_o    (ctrl_wait),
      .remap_status_o (remap_status),
      .job_in_ready_i (job_in_ready),
      .job_valid_i    (job_valid),
      .emit_idle_i    (emit_idle),
      .dec_post_i     (dec_post),
      .dec_write_i    (dec_write),
      .dec_entry_i    (dec_entry),
      .dec_header_i   (dec_header),
      .acc_valid_o    (job_acc_valid),
      .acc_ready_i    (job_acc_ready),
      .acc_write_o    (job_acc_write),
      .acc_start_o    (job_acc_start),
      .acc_seq_o      (job_acc_seq),
      .acc_layer_o    (job_acc_layer),
      .acc_kv_head_o  (job_acc_kv_head),
      .acc_lpage_o    (job_acc_lpage),
      .acc_table_o    (job_acc_table),
      .acc_data_o     (job_acc_data),
      .acc_user_o     (job_acc_user),
      .cache_idle_i   (cache_idle),
      .cache_wr_idle_i(cache_wr_idle),
      .wr_done_i      (job_wr_done),
      .wr_done_err_i  (cache_wr_done_err),
      .note_valid_o   (note_valid),
      .note_seq_o     (note_seq),
      .note_pages_o   (note_pages),
      .walk_start_o   (walk_start),
      .walk_busy_i    (walk_busy),
      .walk_done_i    (walk_done),
      .pending_i      (pending),
      .sweep_want_i   (sweep_want),
      .step_start_o   (step_start),
      .step_job_o     (step_job),
      .step_busy_i    (step_busy),
      .step_done_i    (step_done),
      .step_ring_len_i(step_ring_len),
      .step_status_i  (step_status),
      .step_seq_i     (step_acc_seq),
      .step_layer_i   (step_acc_layer),
      .step_kv_head_i (step_acc_kv_head),
      .hold_arm_i     (hold_arm_q),
      .table_hold_o   (table_hold_o)
  );

  arn_fifo #(
      .T    (bt_sub_t),
      .DEPTH(JOB_DEPTH)
  ) u_job_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (job_go),
      .in_ready_o (job_in_ready),
      .in_data_i  (sub),
      .out_valid_o(job_valid),
      .out_ready_i(job_pop),
      .out_data_o (job_sub),
      .count_o    ()
  );

  assign job = job_sub.job;

  // Emission side
  logic emit_res_ready;
  logic slide;
  logic emit_alloc_req_valid;
  alloc_req_t emit_alloc_req;
  logic emit_alloc_rsp_ready;

  arn_bt_emit #(
      .USER_W(USER_W)
  ) u_emit (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .job_valid_i      (job_valid),
      .job_pop_o        (job_pop),
      .job_slot_i       (job.slot),
      .job_row_i        (job.pos[ROW_W-1:0]),
      .job_last_i       (job.last),
      .job_append_i     (job.append),
      .job_two_pass_i   (job.two_pass),
      .job_fmt_i        (job.fmt),
      .job_tail_valid_i (job.tail_valid),
      .job_tail_i       (job.tail),
      .job_local_i      (job.local_job),
      .job_sink_i       (job.sink),
      .job_cow_i        (job.cow),
      .job_spare_valid_i(job.spare_valid),
      .job_spare_i      (job.spare),
      .job_status_i     (job.remap_status),
      .job_first_i      (job_sub.first),
      .job_final_i      (job_sub.closing),
      .job_check_i      (job_sub.check),
      .job_seg_i        (job_sub.seg),
      .job_look_i       (job_sub.look),
      .job_start_i      (job_sub.start),
      .job_sinks_i      (job.sinks),
      .job_pass_i       (job_sub.pass),
      .job_first_new_i  (job_sub.first_new),
      .job_rows_i       (job_sub.rows),
      .job_tok_i        (job_sub.tok),
      .job_app_last_i   (job_sub.app_last),
      .res_valid_i      (res_valid && !walk_busy && !res_step),
      .res_ready_o      (emit_res_ready),
      .res_entry_i      (res_entry),
      .res_err_i        (res_err),
      .res_user_i       (res_user),
      .idle_o           (emit_idle),
      .dec_post_o       (dec_post),
      .dec_write_o      (dec_write),
      .dec_entry_o      (dec_entry),
      .dec_header_o     (dec_header),
      .wr_done_i        (job_wr_done),
      .wr_done_err_i    (cache_wr_done_err),
      .sts_valid_o      (sts_valid_o),
      .sts_ready_i      (sts_ready_i),
      .sts_o            (sts_o),
      .alloc_req_valid_o(emit_alloc_req_valid),
      .alloc_req_ready_i(alloc_req_ready_i && !walk_busy && !alloc_step && answer_in_ready),
      .alloc_req_o      (emit_alloc_req),
      .alloc_rsp_valid_i(alloc_rsp_valid_i && !walk_busy && answer_valid && !answer_step),
      .alloc_rsp_ready_o(emit_alloc_rsp_ready),
      .alloc_rsp_i      (alloc_rsp_i),
      .hz_reg_valid_o   (hz_reg_valid_o),
      .hz_reg_ready_i   (hz_reg_ready_i),
      .hz_reg_o         (hz_reg_o),
      .app_valid_o      (app_valid_o),
      .app_ready_i      (app_ready_i),
      .app_req_o        (app_req_o),
      .ref_valid_o      (ref_valid_o),
      .ref_ready_i      (ref_ready_i),
      .ref_o            (ref_o),
      .slide_o          (slide)
  );

  // Share the allocator between the emission side and a walker step
  // The emission side goes first. It has at most one request unanswered, so the step finds the
  // port free within a few cycles. An offer that waits keeps its turn, and a request goes out
  // only while the queue of askers has room.
  localparam int unsigned ANSWER_DEPTH = 8;

  logic alloc_stuck_q;
  logic alloc_stuck_step_q;
  logic alloc_fire;
  logic answer_pop;

  assign alloc_step = alloc_stuck_q ? alloc_stuck_step_q : !emit_alloc_req_valid;
  assign alloc_fire = alloc_req_valid_o && alloc_req_ready_i && !walk_busy;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_stuck_q <= 1'b0;
      alloc_stuck_step_q <= 1'b0;
    end else begin
      alloc_stuck_q <= alloc_req_valid_o && !alloc_req_ready_i && !walk_busy;
      alloc_stuck_step_q <= alloc_step;
    end
  end

  // Note who asked, because the allocator answers in request order
  assign answer_pop = alloc_rsp_valid_i && alloc_rsp_ready_o && !walk_busy;

  arn_fifo #(
      .T    (logic),
      .DEPTH(ANSWER_DEPTH)
  ) u_answer_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (alloc_fire),
      .in_ready_o (answer_in_ready),
      .in_data_i  (alloc_step),
      .out_valid_o(answer_valid),
      .out_ready_i(answer_pop),
      .out_data_o (answer_step),
      .count_o    ()
  );

  always_comb begin
    alloc_req_valid_o = walk_alloc_req_valid;
    alloc_req_o = walk_alloc_req;
    alloc_rsp_ready_o = live_q && walk_alloc_rsp_ready;
    if (!walk_busy) begin
      alloc_req_valid_o = (alloc_step ? step_alloc_req_valid : emit_alloc_req_valid) &&
          answer_in_ready;
      alloc_req_o = alloc_step ? step_alloc_req : emit_alloc_req;
      alloc_rsp_ready_o = live_q && answer_valid &&
          (answer_step ? step_alloc_rsp_ready : emit_alloc_rsp_ready);
    end
  end

  // Share the cache port between the lookup side and a walker step
  // The lookup side goes first, because a job's first lookups hold its query and new K and V
  // reads. The step takes every cycle that the lookup side leaves, and a step offer that has
  // waited STEP_WAIT_MAX cycles goes next, so that a stream of jobs never stalls the remap. An
  // offer that the cache does not take keeps the port. Each access carries its client, so that
  // results and write responses return to the side that made it.
  localparam int unsigned STEP_WAIT_MAX = 15;
  localparam int unsigned STEP_WAIT_W = $clog2(STEP_WAIT_MAX + 1);

  logic port_step;
  logic job_blocked;
  logic port_stuck_q;
  logic port_stuck_step_q;
  logic [STEP_WAIT_W-1:0] step_wait_q;

  assign job_blocked = port_stuck_q ? port_stuck_step_q : (32'(step_wait_q) >= STEP_WAIT_MAX);
  assign port_step = job_blocked || !job_acc_valid;
  assign step_acc_ready = acc_ready && !walk_busy && port_step;
  assign job_acc_ready = acc_ready && !job_blocked;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_stuck_q <= 1'b0;
      port_stuck_step_q <= 1'b0;
      step_wait_q <= '0;
    end else begin
      port_stuck_q <= acc_valid && !acc_ready && !walk_busy;
      port_stuck_step_q <= port_step;
      if (!step_acc_valid || step_acc_ready) begin
        step_wait_q <= '0;
      end else if (32'(step_wait_q) < STEP_WAIT_MAX) begin
        step_wait_q <= step_wait_q + STEP_WAIT_W'(1);
      end
    end
  end

  assign job_wr_done  = cache_wr_done && !walk_busy && !cache_wr_done_step;
  assign step_wr_done = cache_wr_done && !walk_busy && cache_wr_done_step;

  // Cache access and result steering
  always_comb begin
    if (walk_busy) begin
      acc_valid = walk_acc_valid;
      acc_write = walk_acc_write;
      acc_layer = walk_acc_layer;
      acc_kv_head = walk_acc_kv_head;
      acc_lpage = walk_acc_lpage;
      acc_table = walk_acc_table;
      acc_data = walk_acc_data;
      acc_user = walk_acc_user;
    end else if (port_step) begin
      acc_valid = step_acc_valid;
      acc_write = step_acc_write;
      acc_layer = step_acc_layer;
      acc_kv_head = step_acc_kv_head;
      acc_lpage = step_acc_lpage;
      acc_table = step_acc_table;
      acc_data = step_acc_data;
      acc_user = step_acc_user;
    end else begin
      acc_valid = job_acc_valid;
      acc_write = job_acc_write;
      acc_layer = job_acc_layer;
      acc_kv_head = job_acc_kv_head;
      acc_lpage = job_acc_lpage;
      acc_table = job_acc_table;
      acc_data = job_acc_data;
      acc_user = job_acc_user;
    end
  end

  assign res_ready = walk_busy ? walk_res_ready : (res_step ? step_res_ready : emit_res_ready);
  assign acc_seq = walk_busy ? walk_acc_seq : (port_step ? step_acc_seq : job_acc_seq);
  assign acc_start = !walk_busy && !port_step && job_acc_start;
  assign acc_client = !walk_busy && port_step;
  // A background walker step keeps to the cache's walker lines. A job's own step fills the shared
  // lines, which the job reads next.
  assign acc_aside = acc_client && !step_job;

  arn_bt_cache #(
      .CFG         (CFG),
      .sys_rd_req_t(sys_rd_req_t),
      .sys_rd_rsp_t(sys_rd_rsp_t),
      .sys_wr_req_t(sys_wr_req_t),
      .sys_wr_rsp_t(sys_wr_rsp_t),
      .USER_W      (USER_W),
      .ASIDE_READS (STEP_READS)
  ) u_cache (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .drop_i          (gen_bump),
      .drop_seq_i      ((req.op == BT_FORK) ? req.seq2 : req.job.seq),
      .aside_flush_i   (step_start),
      .acc_valid_i     (acc_valid),
      .acc_ready_o     (acc_ready),
      .acc_write_i     (acc_write),
      .acc_start_i     (acc_start),
      .acc_client_i    (acc_client),
      .acc_aside_i     (acc_aside),
      .acc_seq_i       (acc_seq),
      .acc_layer_i     (acc_layer),
      .acc_kv_head_i   (acc_kv_head),
      .acc_lpage_i     (acc_lpage),
      .acc_table_i     (acc_table),
      .acc_data_i      (acc_data),
      .acc_user_i      (acc_user),
      .res_valid_o     (res_valid),
      .res_ready_i     (res_ready),
      .res_entry_o     (res_entry),
      .res_err_o       (res_err),
      .res_user_o      (res_user),
      .res_client_o    (res_step),
      .idle_o          (cache_idle),
      .wr_idle_o       (cache_wr_idle),
      .wr_queue_empty_o(cache_wr_queue_empty),
      .wr_err_o        (cache_wr_err),
      .wr_err_clear_i  (cache_wr_err_clear),
      .wr_done_o       (cache_wr_done),
      .wr_done_err_o   (cache_wr_done_err),
      .wr_done_client_o(cache_wr_done_step),
      .sys_rd_req_o    (sys_rd_req_o),
      .sys_rd_rsp_i    (sys_rd_rsp_i),
      .sys_wr_req_o    (sys_wr_req_o),
      .sys_wr_rsp_i    (sys_wr_rsp_i)
  );

  arn_bt_walk #(
      .CFG   (CFG),
      .USER_W(USER_W)
  ) u_walk (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .glb_cfg_i           (glb_q),
      .start_i             (walk_start),
      .start_req_i         (req),
      .busy_o              (walk_busy),
      .done_o              (walk_done),
      .done_info_o         (walk_info),
      .lcfg_req_valid_o    (walk_lcfg_req_valid),
      .lcfg_req_ready_i    (lcfg_req_ready_i),
      .lcfg_req_layer_o    (walk_lcfg_req_layer),
      .lcfg_rsp_valid_i    (lcfg_rsp_valid_i && !sweep_lcfg_wait),
      .lcfg_rsp_i          (lcfg_rsp_i),
      .gen_bump_o          (gen_bump),
      .acc_valid_o         (walk_acc_valid),
      .acc_ready_i         (acc_ready),
      .acc_write_o         (walk_acc_write),
      .acc_seq_o           (walk_acc_seq),
      .acc_layer_o         (walk_acc_layer),
      .acc_kv_head_o       (walk_acc_kv_head),
      .acc_lpage_o         (walk_acc_lpage),
      .acc_table_o         (walk_acc_table),
      .acc_data_o          (walk_acc_data),
      .acc_user_o          (walk_acc_user),
      .res_valid_i         (res_valid),
      .res_ready_o         (walk_res_ready),
      .res_entry_i         (res_entry),
      .res_err_i           (res_err),
      .res_user_i          (res_user),
      .cache_idle_i        (cache_idle),
      .cache_wr_idle_i     (cache_wr_idle),
      .cache_wr_err_i      (cache_wr_err),
      .cache_wr_err_clear_o(cache_wr_err_clear),
      .wr_done_i           (cache_wr_done && walk_busy),
      .wr_done_err_i       (cache_wr_done_err),
      .alloc_req_valid_o   (walk_alloc_req_valid),
      .alloc_req_ready_i   (alloc_req_ready_i),
      .alloc_req_o         (walk_alloc_req),
      .alloc_rsp_valid_i   (alloc_rsp_valid_i),
      .alloc_rsp_ready_o   (walk_alloc_rsp_ready),
      .alloc_rsp_i         (alloc_rsp_i),
      .note_valid_i        (note_valid),
      .note_seq_i          (note_seq),
      .note_pages_i        (note_pages),
      .layout_valid_i      (step_start),
      .layout_layer_i      (step_layer),
      .layout_len_i        (step_len),
      .laid_valid_o        (walk_laid_valid),
      .laid_layer_o        (walk_laid_layer),
      .laid_len_o          (walk_laid_len),
      .counted_len_i       (walk_counted_len)
  );

  assign ctrl_done_valid_o = walk_done;
  assign ctrl_done_o = walk_info;

  // Track open sequences for the walker
  bt_op_e ctrl_op_q;
  logic [SEQ_W-1:0] ctrl_seq2_q;
  logic [ADDR_W-1:0] ctrl_base_q;
  logic [ADDR_W-1:0] ctrl_base2_q;
  logic ctrl_keeps_open;
  logic seq_open;
  logic seq_close;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_op_q <= BT_JOB;
      ctrl_seq2_q <= '0;
      ctrl_base_q <= '0;
      ctrl_base2_q <= '0;
    end else if (walk_start) begin
      ctrl_op_q <= req.op;
      ctrl_seq2_q <= req.seq2;
      ctrl_base_q <= req.job.bt_base;
      ctrl_base2_q <= req.base2;
    end
  end

  assign ctrl_keeps_open = (walk_info.status == ST_OK) || (walk_info.status == ST_READ_ERR) ||
      (walk_info.status == ST_WRITE_ERR);
  assign seq_open = walk_done && ctrl_keeps_open && ((ctrl_op_q == BT_OPEN) || (ctrl_op_q == BT_FORK));
  assign seq_close = walk_done && (ctrl_op_q == BT_CLOSE);

  // Share the layer look-up

  assign lcfg_req_valid_o = walk_lcfg_req_valid || sweep_lcfg_req_valid;
  assign lcfg_req_layer_o = walk_busy ? walk_lcfg_req_layer : sweep_lcfg_req_layer;

  // Count a window change from the cycle its marker enters the queue
  logic marker_in;
  logic marker_out;
  logic sweep_busy;

  assign marker_in  = req_valid_i && req_ready_o && (req_i.op == BT_FLIP) && (req_i.layers != '0);
  assign marker_out = req_pop && (req.op == BT_FLIP) && (req.layers != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) markers_q <= '0;
    else markers_q <= markers_q + 2'(marker_in) - 2'(marker_out);
  end

  assign remap_busy_o = sweep_busy || (markers_q != '0);

  // Background walker
  logic [SEQ_W-1:0] sweep_seq;
  logic [LAYER_W-1:0] sweep_layer;
  logic [KVH_W-1:0] sweep_kv_head;
  logic [ADDR_W-1:0] sweep_table;
  logic [RING_LEN_W-1:0] sweep_ring_len;
  logic [RING_LEN_W-1:0] sweep_counted_len;

  arn_bt_sweep #(
      .CFG(CFG)
  ) u_sweep (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .glb_cfg_i         (glb_q),
      .flip_i            (flip_take),
      .flip_layers_i     (req.layers),
      .flip_parity_i     (req.job.epoch[0]),
      .epoch_busy_i      (epoch_busy_i),
      .open_i            (seq_open),
      .open_seq_i        ((ctrl_op_q == BT_FORK) ? ctrl_seq2_q : walk_info.seq),
      .open_base_i       ((ctrl_op_q == BT_FORK) ? ctrl_base2_q : ctrl_base_q),
      .close_i           (seq_close),
      .close_seq_i       (walk_info.seq),
      .laid_valid_i      (walk_laid_valid),
      .laid_layer_i      (walk_laid_layer),
      .laid_len_i        (walk_laid_len),
      .counted_seq_i     (walk_acc_seq),
      .counted_layer_i   (walk_acc_layer),
      .counted_head_i    (walk_acc_kv_head),
      .counted_len_o     (walk_counted_len),
      .lcfg_allow_i      (!walk_busy && !ctrl_wait),
      .lcfg_req_valid_o  (sweep_lcfg_req_valid),
      .lcfg_req_ready_i  (lcfg_req_ready_i),
      .lcfg_req_layer_o  (sweep_lcfg_req_layer),
      .lcfg_rsp_valid_i  (lcfg_rsp_valid_i),
      .lcfg_rsp_i        (lcfg_rsp_i),
      .lcfg_wait_o       (sweep_lcfg_wait),
      .pending_o         (pending),
      .busy_o            (sweep_busy),
      .step_want_o       (sweep_want),
      .step_take_i       (step_start && !step_job),
      .step_done_i       (step_done && !step_job),
      .step_seq_o        (sweep_seq),
      .step_layer_o      (sweep_layer),
      .step_kv_head_o    (sweep_kv_head),
      .step_table_o      (sweep_table),
      .step_ring_len_o   (sweep_ring_len),
      .step_counted_len_o(sweep_counted_len)
  );

  // Table step
  logic [RING_LEN_W-1:0] req_ring_len;

  assign req_ring_len = ring_length(req.job.snap.window);
  assign step_layer = step_job ? req.job.layer : sweep_layer;
  assign step_len = step_job ? req_ring_len : sweep_ring_len;

  // Register the table address of the queue head, to keep its adder off the path into the step
  // A job's own step starts at least a cycle after the job reaches the head, which holds it
  // until the step is done.
  logic [ADDR_W-1:0] req_table_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) req_table_q <= '0;
    else req_table_q <= req_table;
  end

  arn_bt_remap #(
      .USER_W(USER_W),
      .WINDOW(STEP_READS)
  ) u_remap (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .start_i          (step_start),
      .seq_i            (step_job ? req.job.seq : sweep_seq),
      .layer_i          (step_layer),
      .kv_head_i        (step_job ? req.job.kv_head : sweep_kv_head),
      .table_i          (step_job ? req_table_q : sweep_table),
      .ring_len_i       (step_len),
      .counted_len_i    (step_job ? '0 : sweep_counted_len),
      .grow_only_i      (step_job),
      .anchor_valid_i   (step_job),
      .anchor_i         (LPAGE_W'(req.job.pos >> 5)),
      .seq_open_i       (seq_open),
      .seq_open_seq_i   ((ctrl_op_q == BT_FORK) ? ctrl_seq2_q : walk_info.seq),
      .busy_o           (step_busy),
      .done_o           (step_done),
      .ring_len_o       (step_ring_len),
      .status_o         (step_status),
      .acc_valid_o      (step_acc_valid),
      .acc_ready_i      (step_acc_ready),
      .acc_write_o      (step_acc_write),
      .acc_seq_o        (step_acc_seq),
      .acc_layer_o      (step_acc_layer),
      .acc_kv_head_o    (step_acc_kv_head),
      .acc_lpage_o      (step_acc_lpage),
      .acc_table_o      (step_acc_table),
      .acc_data_o       (step_acc_data),
      .acc_user_o       (step_acc_user),
      .res_valid_i      (res_valid && !walk_busy && res_step),
      .res_ready_o      (step_res_ready),
      .res_entry_i      (res_entry),
      .res_err_i        (res_err),
      .res_user_i       (res_user),
      .wr_queue_empty_i (cache_wr_queue_empty),
      .wr_done_i        (step_wr_done),
      .wr_done_err_i    (cache_wr_done_err),
      .alloc_req_valid_o(step_alloc_req_valid),
      .alloc_req_ready_i(alloc_req_ready_i && !walk_busy && alloc_step && answer_in_ready),
      .alloc_req_o      (step_alloc_req),
      .alloc_rsp_valid_i(alloc_rsp_valid_i && !walk_busy && answer_valid && answer_step),
      .alloc_rsp_ready_o(step_alloc_rsp_ready),
      .alloc_rsp_i      (alloc_rsp_i)
  );

  // Report a failed remap of the background walker
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_evt_valid_o <= 1'b0;
      err_evt_o <= '0;
    end else begin
      err_evt_valid_o <= step_done && !step_job && (step_status != ST_OK);
      err_evt_o.bit_index <= 5'(ERR_BIT_REMAP);
      err_evt_o.code <= step_status;
      err_evt_o.ring <= '0;
      err_evt_o.seq <= step_acc_seq;
      err_evt_o.opcode <= '0;
      err_evt_o.info <= 32'({step_acc_layer, step_acc_kv_head});
    end
  end

  // Unused fields
  logic unused;
  assign unused = ^{alloc_rsp_i, req.arg, req.base2, req.job, job.seq, job.layer, job.kv_head,
                    job.pos[POS_W-1:ROW_W], job.window};

`ifndef SYNTHESIS
  // Count the table lookups of jobs whose pages are not yet registered with hz. A result is
  // registered in the cycle the emission side takes it, or held for the end of its pass.
  logic [7:0] looked_q;
  logic look_fire;
  logic look_done;

  assign look_fire = acc_valid && acc_ready && !acc_write && !walk_busy && !acc_client;
  assign look_done = res_valid && res_ready && !walk_busy && !res_step;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) looked_q <= '0;
    else looked_q <= looked_q + 8'(look_fire) - 8'(look_done);
  end

  // Count the reads of the walker step whose results are still to come
  logic [7:0] step_reads_q;
  logic step_read_fire;
  logic step_read_done;

  assign step_read_fire = acc_valid && acc_ready && !acc_write && !walk_busy && acc_client;
  assign step_read_done = res_valid && res_ready && !walk_busy && res_step;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) step_reads_q <= '0;
    else step_reads_q <= step_reads_q + 8'(step_read_fire) - 8'(step_read_done);
  end

  // A slide posts the write that displaces its ring page, whose release follows the write's
  // response, only when every page looked up before it has been registered
  a_slide_after_registration :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      slide |-> (looked_q == '0) && !hz_reg_valid_o);
  a_looked_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) look_done |-> (looked_q != '0) || look_fire);
  a_markers_keep_job_places :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (32'(req_count) <= REQ_DEPTH + 32'(markers_q)) && (32'(markers_q) <= 32'(req_count)));
  a_req_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_valid_i && !req_ready_o |=> req_valid_i && $stable(
      req_i
  ));
  a_alloc_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      alloc_req_valid_o && !alloc_req_ready_i |=> alloc_req_valid_o && $stable(
      alloc_req_o
  ));
  a_walk_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) walk_busy |-> emit_idle && !job_valid);
  a_no_result_while_walking :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !walk_busy |-> !walk_acc_valid);
  a_step_idle_port :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !step_busy || walk_busy |-> !step_acc_valid && !step_alloc_req_valid);
  a_port_client :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      acc_valid && !walk_busy |-> (acc_client ? step_acc_valid : job_acc_valid));
  a_step_results_own :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      res_valid && !walk_busy && res_step |-> step_busy && (step_reads_q != '0));
  a_job_results_own :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      res_valid && !walk_busy && !res_step |-> looked_q != '0);
  a_answer_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_fire |-> answer_in_ready);
  a_answer_asked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      alloc_rsp_valid_i && !walk_busy |-> answer_valid);
  a_lcfg_one_owner :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(walk_lcfg_req_valid && sweep_lcfg_req_valid));
  a_markers_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) markers_q != 2'd3);
  a_step_table_current :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      step_start && step_job |-> req_table_q == req_table);
  a_remap_busy_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (pending != '0) |-> remap_busy_o);
  // A job that starts at once holds the reads from the cycle after its arrival, without a gap
  // until its start is registered. The append unit offers the job's new K read two cycles after
  // the arrival at the earliest, and it reaches the multiplexer's arbiter a cycle later, when the
  // multiplexer's registered hold is already set.
  a_hold_ahead_of_reads :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_take && (req_i.op == BT_JOB) ##1 job_go && sub.first |-> table_hold_o ##1 table_hold_o);
  a_hold_after_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni) job_go && sub.first |=> table_hold_o);
`endif

endmodule
