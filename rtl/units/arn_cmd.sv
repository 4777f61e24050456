// Submission rings, admission and dispatch

module arn_cmd #(
    parameter arn_pkg::cfg_t CFG = arn_pkg::CFG_DEFAULT,
    parameter type sys_rd_req_t = arn_pkg::sys_rd_req_t,
    parameter type sys_rd_rsp_t = arn_pkg::sys_rd_rsp_t
) (
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    // Settings and ring state
    input  arn_pkg::glb_cfg_t                              glb_cfg_i,
    input  arn_pkg::ring_cfg_t   [                    3:0] ring_cfg_i,
    output arn_pkg::ring_sts_t   [                    3:0] ring_sts_o,
    input  logic                                           pool_ready_i,
    output logic                                           engine_idle_o,
    // Descriptor reads
    output sys_rd_req_t                                    sys_rd_req_o,
    input  sys_rd_rsp_t                                    sys_rd_rsp_i,
    // Snapshot and commit
    output logic                                           snap_req_valid_o,
    input  logic                                           snap_req_ready_i,
    output arn_pkg::snap_req_t                             snap_req_o,
    input  logic                                           snap_rsp_valid_i,
    input  arn_pkg::snap_rsp_t                             snap_rsp_i,
    output logic                                           commit_req_valid_o,
    input  logic                                           commit_req_ready_i,
    output arn_pkg::commit_req_t                           commit_req_o,
    input  logic                                           commit_rsp_valid_i,
    input  arn_pkg::commit_rsp_t                           commit_rsp_i,
    output logic                                           commit_go_valid_o,
    output arn_pkg::commit_go_t                            commit_go_o,
    input  logic                                           remap_busy_i,
    output logic                                           remap_pending_o,
    input  logic                 [   arn_pkg::EPOCH_W-1:0] epoch_i,
    input  arn_pkg::seq_need_t                             seq_need_i,
    // Admission pages
    output logic                                           alloc_req_valid_o,
    input  logic                                           alloc_req_ready_i,
    output arn_pkg::alloc_req_t                            alloc_req_o,
    input  logic                                           alloc_rsp_valid_i,
    output logic                                           alloc_rsp_ready_o,
    input  arn_pkg::alloc_rsp_t                            alloc_rsp_i,
    // Dispatch
    output logic                                           bt_valid_o,
    input  logic                                           bt_ready_i,
    output arn_pkg::bt_req_t                               bt_req_o,
    output logic                                           app_valid_o,
    input  logic                                           app_ready_i,
    output arn_pkg::job_t                                  app_job_o,
    output logic                                           qk_valid_o,
    input  logic                                           qk_ready_i,
    output arn_pkg::job_t                                  qk_job_o,
    output logic                                           mrg_valid_o,
    input  logic                                           mrg_ready_i,
    output arn_pkg::job_t                                  mrg_job_o,
    // Records that bypass the job path
    output logic                                           rec_valid_o,
    input  logic                                           rec_ready_i,
    output arn_pkg::rec_req_t                              rec_o,
    // Completions
    input  logic                                           ctrl_done_valid_i,
    input  arn_pkg::ctrl_done_t                            ctrl_done_i,
    input  logic                                           remap_fault_i,
    input  logic                 [     arn_pkg::SEQ_W-1:0] remap_fault_seq_i,
    input  logic                                           cpl_done_valid_i,
    input  arn_pkg::cpl_done_t                             cpl_done_i,
    // Jobs of an aborted sequence still in flight, by job slot
    output logic                 [(1<<arn_pkg::JOB_W)-1:0] cancel_o,
    // Epoch tracking
    output logic                                           hz_job_start_o,
    output logic                                           hz_job_epoch_o,
    input  logic                 [                    1:0] hz_epoch_busy_i,
    // Errors and interrupts
    output logic                                           err_evt_valid_o,
    output arn_pkg::err_evt_t                              err_evt_o,
    output logic                 [                    3:0] irq_ring_o
);

  import arn_pkg::*;

  localparam int unsigned RINGS = 4;
  localparam int unsigned SEQS = CFG.NUM_SEQ;
  localparam int unsigned SLOTS = CFG.JOB_SLOTS;
  localparam int unsigned REC_CNT_W = 13;

  function automatic logic is_control(input logic [7:0] opcode);
    return (opcode == OP_OPEN) || (opcode == OP_FORK) || (opcode == OP_CLOSE) ||
        (opcode == OP_ABORT) || (opcode == OP_POOL_RESIZE) || (opcode == OP_COMMIT);
  endfunction

  // Commands that change the set of sequences or their reservations
  function automatic logic is_seq_control(input logic [7:0] opcode);
    return (opcode == OP_OPEN) || (opcode == OP_FORK) || (opcode == OP_CLOSE) ||
        (opcode == OP_ABORT);
  endfunction

  function automatic logic is_epoch_change(input logic [7:0] opcode);
    return (opcode == OP_POOL_RESIZE) || (opcode == OP_COMMIT);
  endfunction

  // Sequences and job slots are powers of two, so their tables are indexed by the low bits
  localparam bit SEQS_OK = (SEQS >= 2) && (SEQS <= (1 << SEQ_W)) && ((SEQS & (SEQS - 1)) == 0);
  localparam bit SLOTS_OK = (SLOTS >= 2) && (SLOTS <= (1 << JOB_W)) && ((SLOTS & (SLOTS - 1)) == 0);

  if ((CFG.NUM_RINGS != RINGS) || !SEQS_OK || !SLOTS_OK) begin : g_check
    $error(
        "arn_cmd needs %0d rings and powers of two up to %0d sequences and %0d job slots",
        RINGS,
        1 << SEQ_W,
        1 << JOB_W
    );
  end

  // Register the ring settings and the pool state
  // The unit sees these writes a cycle late, so that the ports reach only flip-flops. A doorbell
  // is taken at once, below, so that the job path keeps its length.
  ring_cfg_t [RINGS-1:0] ring_cfg_q;
  ring_cfg_t [RINGS-1:0] fetch_cfg;
  logic pool_ready_q;
  logic enable_q;
  logic [4:0] table_log2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ring_cfg_q <= '0;
      pool_ready_q <= 1'b0;
      enable_q <= 1'b0;
      table_log2_q <= '0;
    end else begin
      ring_cfg_q <= ring_cfg_i;
      pool_ready_q <= pool_ready_i;
      enable_q <= glb_cfg_i.enable;
      table_log2_q <= glb_cfg_i.bt_table_log2;
    end
  end

  // Take a doorbell at once, except in the cycle of a ring reset, which clears SQ_TAIL a cycle
  // before the registered reset reaches the fetch
  always_comb begin
    for (int unsigned r = 0; r < RINGS; r++) begin
      fetch_cfg[r] = ring_cfg_q[r];
      fetch_cfg[r].sq_tail = ring_cfg_i[r].reset_req ? ring_cfg_q[r].sq_tail : ring_cfg_i[r].sq_tail;
    end
  end

  // Descriptor fetch
  logic [RINGS-1:0] head_valid;
  desc_t [RINGS-1:0] head;
  logic [RINGS-1:0] head_pop;
  logic fetch_err_valid;
  logic [RING_W-1:0] fetch_err_ring;
  logic [RING_IDX_W-1:0] fetch_err_index;
  logic [RINGS-1:0][RING_IDX_W-1:0] read_index;
  logic fetch_idle;
  logic [RINGS-1:0] halted;

  arn_cmd_fetch #(
      .sys_rd_req_t(sys_rd_req_t),
      .sys_rd_rsp_t(sys_rd_rsp_t)
  ) u_fetch (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .enable_i    (enable_q),
      .ring_cfg_i  (fetch_cfg),
      .halted_i    (halted),
      .sys_rd_req_o(sys_rd_req_o),
      .sys_rd_rsp_i(sys_rd_rsp_i),
      .head_valid_o(head_valid),
      .head_o      (head),
      .head_pop_i  (head_pop),
      .err_valid_o (fetch_err_valid),
      .err_ring_o  (fetch_err_ring),
      .err_index_o (fetch_err_index),
      .read_index_o(read_index),
      .idle_o      (fetch_idle)
  );

  // Output queues
  logic bt_push;
  logic bt_room;
  logic marker_room;
  bt_req_t bt_in;
  logic job_push;
  logic job_room;
  job_t job_in;
  logic rec_push;
  logic rec_room;
  rec_req_t rec_in;
  logic ctrl_valid;
  logic ctrl_pop;
  logic ctrl_room;
  logic ctrl_send;
  ctrl_done_t ctrl;
  logic out_idle;

  arn_cmd_out u_out (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .bt_push_i        (bt_push),
      .bt_room_o        (bt_room),
      .marker_room_o    (marker_room),
      .bt_i             (bt_in),
      .job_push_i       (job_push),
      .job_room_o       (job_room),
      .job_i            (job_in),
      .rec_push_i       (rec_push),
      .rec_room_o       (rec_room),
      .rec_i            (rec_in),
      .bt_valid_o       (bt_valid_o),
      .bt_ready_i       (bt_ready_i),
      .bt_req_o         (bt_req_o),
      .app_valid_o      (app_valid_o),
      .app_ready_i      (app_ready_i),
      .app_job_o        (app_job_o),
      .qk_valid_o       (qk_valid_o),
      .qk_ready_i       (qk_ready_i),
      .qk_job_o         (qk_job_o),
      .mrg_valid_o      (mrg_valid_o),
      .mrg_ready_i      (mrg_ready_i),
      .mrg_job_o        (mrg_job_o),
      .rec_valid_o      (rec_valid_o),
      .rec_ready_i      (rec_ready_i),
      .rec_o            (rec_o),
      .ctrl_done_valid_i(ctrl_done_valid_i),
      .ctrl_done_i      (ctrl_done_i),
      .ctrl_send_i      (ctrl_send),
      .ctrl_room_o      (ctrl_room),
      .ctrl_valid_o     (ctrl_valid),
      .ctrl_pop_i       (ctrl_pop),
      .ctrl_o           (ctrl),
      .idle_o           (out_idle)
  );

  // Sequence context and ring state
  logic adm_valid;
  logic [RING_W-1:0] adm_ring;
  logic adm_take;
  logic job_take;
  logic ctl_take;
  logic job_busy;
  logic job_checking;
  logic ctl_busy;
  logic ctl_admit_ok;
  logic flip_hold;
  logic take_q;
  logic ctl_free;
  logic job_free;
  logic ctl_claim;
  logic [RING_W-1:0] ctl_ring;
  logic [RINGS-1:0] parked;
  logic commit_active;
  logic fence;
  logic [SEQ_W-1:0] ctx_seq;
  logic [SEQ_W-1:0] job_seq;
  logic [SEQ_W-1:0] ctl_seq;
  logic [SEQ_W-1:0] ctl_seq2;
  logic seq_open;
  logic seq_opening;
  logic seq_closing;
  logic seq_faulted;
  logic seq_shared;
  logic seq_forking;
  logic child_open;
  logic child_busy;
  logic [RINGS-1:0][SEQ_W-1:0] head_seq;
  logic [RINGS-1:0][SEQ_W-1:0] head_seq2;
  logic [RINGS-1:0] head_busy;
  logic [RINGS-1:0] head_busy2;
  logic base_we;
  logic [SEQ_W-1:0] base_waddr;
  logic [ADDR_W-1:0] base_wdata;
  logic [ADDR_W-1:0] base_rdata;
  logic open_start;
  logic close_start;
  logic abort_start;
  logic fork_start;
  logic fin_open;
  logic fin_close;
  logic fin_fork;
  logic [SEQ_W-1:0] fin_seq;
  logic [SEQ_W-1:0] fin_seq2;
  logic [STATUS_W-1:0] fin_status;
  logic dispatch;
  logic job_done;
  logic [RINGS-1:0][SEQ_W-1:0] drain_seq;
  logic [RINGS-1:0] drained;
  logic any_open;
  logic [SEQ_W:0] open_count;
  logic slot_free_any;
  logic [JOB_W-1:0] slot_free_idx;
  logic slots_idle;
  logic [RINGS-1:0] credit_ok;
  logic [RINGS-1:0][RING_IDX_W-1:0] take_index;
  logic records_idle;
  logic [SLOTS-1:0] cancel;

  assign job_done = cpl_done_valid_i && cpl_done_i.has_job;

  for (genvar r = 0; r < RINGS; r++) begin : g_lookup
    assign head_seq[r]  = head[r].seq[SEQ_W-1:0];
    assign head_seq2[r] = head[r].seq2[SEQ_W-1:0];
  end

  // Look up the sequence of the job path while it holds a job. The sequencer reads the flags
  // only in its decode, which never overlaps a job, and the select is a register.
  assign ctx_seq = job_busy ? job_seq : ctl_seq;

  arn_cmd_ctx #(
      .RINGS(RINGS),
      .SEQS (SEQS),
      .SLOTS(SLOTS)
  ) u_ctx (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .seq_i            (ctx_seq),
      .open_o           (seq_open),
      .opening_o        (seq_opening),
      .closing_o        (seq_closing),
      .faulted_o        (seq_faulted),
      .shared_o         (seq_shared),
      .forking_o        (seq_forking),
      .seq2_i           (ctl_seq2),
      .open2_o          (child_open),
      .child_busy_o     (child_busy),
      .busy_seq_i       (head_seq),
      .busy_o           (head_busy),
      .busy_seq2_i      (head_seq2),
      .busy2_o          (head_busy2),
      .base_re_i        (adm_take),
      .base_raddr_i     (head_seq[adm_ring]),
      .base_rdata_o     (base_rdata),
      .base_we_i        (base_we),
      .base_waddr_i     (base_waddr),
      .base_wdata_i     (base_wdata),
      .open_start_i     (open_start),
      .close_start_i    (close_start),
      .abort_start_i    (abort_start),
      .fork_start_i     (fork_start),
      .dispatch_i       (dispatch),
      .fin_open_i       (fin_open),
      .fin_close_i      (fin_close),
      .fin_fork_i       (fin_fork),
      .fin_seq2_i       (fin_seq2),
      .fin_status_i     (fin_status),
      .fin_seq_i        (fin_seq),
      .job_done_i       (job_done),
      .done_seq_i       (cpl_done_i.seq),
      .done_slot_i      (cpl_done_i.job),
      .done_fault_i     ((cpl_done_i.status == ST_READ_ERR) || (cpl_done_i.status == ST_WRITE_ERR)),
      .remap_fault_i    (remap_fault_i),
      .remap_fault_seq_i(remap_fault_seq_i),
      .drain_seq_i      (drain_seq),
      .drained_o        (drained),
      .any_open_o       (any_open),
      .open_count_o     (open_count),
      .slot_free_any_o  (slot_free_any),
      .slot_free_idx_o  (slot_free_idx),
      .slots_idle_o     (slots_idle),
      .cancel_o         (cancel)
  );

  assign cancel_o = (1 << JOB_W)'(cancel);

  arn_cmd_ring #(
      .RINGS(RINGS)
  ) u_ring (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .ring_cfg_i       (ring_cfg_q),
      .take_i           (adm_take),
      .take_ring_i      (adm_ring),
      .cpl_valid_i      (cpl_done_valid_i),
      .cpl_ring_i       (cpl_done_i.ring),
      .cpl_rec_err_i    (cpl_done_i.rec_err),
      .fetch_err_valid_i(fetch_err_valid),
      .fetch_err_ring_i (fetch_err_ring),
      .fetch_err_index_i(fetch_err_index),
      .read_index_i     (read_index),
      .credit_ok_o      (credit_ok),
      .halted_o         (halted),
      .take_index_o     (take_index),
      .records_idle_o   (records_idle),
      .ring_sts_o       (ring_sts_o),
      .irq_ring_o       (irq_ring_o),
      .err_evt_valid_o  (err_evt_valid_o),
      .err_evt_o        (err_evt_o)
  );

  // Ring arbitration
  // A ring competes while its head may start: descriptors already read are dispatched even
  // when the ring is disabled or halted. A control command waits at the head while its
  // sequence has another in progress, and a second epoch change waits for the first.
  logic [RINGS-1:0] eligible;
  logic [RINGS-1:0][3:0] weights;
  logic [RINGS-1:0] head_busy_q;
  logic [RINGS-1:0] head_busy2_q;
  logic [RINGS-1:0] head_seen_q;
  logic busy_set_q;

  // Look the head sequences up a cycle ahead for timing. A head that has just arrived, or a
  // flag set in the previous cycle, holds every control command for one cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_busy_q  <= '0;
      head_busy2_q <= '0;
      head_seen_q  <= '0;
      busy_set_q   <= 1'b0;
    end else begin
      head_busy_q  <= head_busy;
      head_busy2_q <= head_busy2;
      head_seen_q  <= head_valid & ~head_pop;
      busy_set_q   <= open_start || close_start || fork_start;
    end
  end

  // Offer a head only to a path that can take it now
  // Takes stay two cycles apart for the credit count. A job of another ring is admitted beside
  // an epoch change or an acknowledgement in progress, and the sequencer's own ring waits, so
  // that a commit stays a barrier on its ring. Every other control step, and a control command
  // from a head, still needs both paths idle.
  assign ctl_free = !job_busy && !ctl_busy && !ctl_claim && !take_q;
  assign job_free = !job_busy && !take_q && (ctl_busy ? ctl_admit_ok : !ctl_claim);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) take_q <= 1'b0;
    else take_q <= adm_take;
  end

  always_comb begin
    for (int r = 0; r < RINGS; r++) begin
      logic held;
      held = is_control(head[r].opcode) &&
          (((head[r].seq < 16'(SEQS)) && head_busy_q[r]) ||
           ((head[r].opcode == OP_FORK) && (head[r].seq2 < 16'(SEQS)) && head_busy2_q[r]) ||
           busy_set_q || !head_seen_q[r]);
      eligible[r] = head_valid[r] && pool_ready_q && !parked[r] && credit_ok[r] &&
          !ring_cfg_q[r].reset_req && !held &&
          !(is_epoch_change(head[r].opcode) && commit_active) &&
          !(is_seq_control(head[r].opcode) && fence) &&
          (is_control(head[r].opcode) ?
           ctl_free : (job_free && !(ctl_busy && (ctl_ring == RING_W'(r)))));
      weights[r] = ring_cfg_q[r].weight;
    end
  end

  arn_cmd_wrr #(
      .N(RINGS)
  ) u_wrr (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (eligible),
      .weight_i     (weights),
      .take_i       (adm_take),
      .grant_valid_o(adm_valid),
      .grant_o      (adm_ring)
  );

  // Send control commands to the sequencer, and jobs, NOPs and unknown opcodes to the job path
  assign adm_take = adm_valid;
  assign ctl_take = adm_take && is_control(head[adm_ring].opcode);
  assign job_take = adm_take && !is_control(head[adm_ring].opcode);

  for (genvar r = 0; r < RINGS; r++) begin : g_pop
    assign head_pop[r] = adm_take && (adm_ring == RING_W'(r));
  end

  // Job admission path
  logic job_alloc_valid;
  logic job_alloc_rsp_ready;
  logic job_alloc_wait;
  logic ctl_alloc_wait;
  logic job_bt_room;
  logic job_rec_room;
  alloc_req_t job_alloc;
  bt_req_t job_bt;
  logic job_rec_push;
  rec_req_t job_rec;
  logic [RING_W-1:0] job_ring;
  logic job_epoch_bank;

  arn_cmd_job #(
      .SEQS     (SEQS),
      .MAX_CHUNK(CFG.MAX_CHUNK)
  ) u_job (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .table_log2_i     (table_log2_q),
      .start_i          (job_take),
      .start_ring_i     (adm_ring),
      .start_desc_i     (head[adm_ring]),
      .start_index_i    (take_index[adm_ring]),
      .busy_o           (job_busy),
      .checking_o       (job_checking),
      .alloc_wait_o     (job_alloc_wait),
      .ring_o           (job_ring),
      .epoch_bank_o     (job_epoch_bank),
      .seq_o            (job_seq),
      .open_i           (seq_open),
      .closing_i        (seq_closing),
      .forking_i        (seq_forking),
      .faulted_i        (seq_faulted),
      .shared_i         (seq_shared),
      .base_rdata_i     (base_rdata),
      .slot_free_any_i  (slot_free_any),
      .slot_free_idx_i  (slot_free_idx),
      .snap_req_valid_o (snap_req_valid_o),
      .snap_req_ready_i (snap_req_ready_i),
      .snap_req_o       (snap_req_o),
      .snap_rsp_valid_i (snap_rsp_valid_i),
      .snap_rsp_i       (snap_rsp_i),
      .epoch_i          (epoch_i),
      .flip_hold_i      (flip_hold),
      .alloc_free_i     (!ctl_alloc_wait),
      .alloc_req_valid_o(job_alloc_valid),
      .alloc_req_ready_i(alloc_req_ready_i),
      .alloc_req_o      (job_alloc),
      .alloc_rsp_valid_i(alloc_rsp_valid_i),
      .alloc_rsp_ready_o(job_alloc_rsp_ready),
      .alloc_rsp_i      (alloc_rsp_i),
      .bt_room_i        (job_bt_room),
      .job_room_i       (job_room),
      .dispatch_o       (dispatch),
      .bt_o             (job_bt),
      .job_o            (job_in),
      .rec_room_i       (job_rec_room),
      .rec_push_o       (job_rec_push),
      .rec_o            (job_rec)
  );

  // Control-command sequencer
  logic ctl_alloc_valid;
  logic ctl_alloc_rsp_ready;
  alloc_req_t ctl_alloc;
  logic ctl_bt_push;
  bt_req_t ctl_bt;
  logic ctl_rec_push;
  rec_req_t ctl_rec;
  logic [RINGS-1:0] records_clear;
  logic flip_taken;

  arn_cmd_ctl #(
      .RINGS(RINGS),
      .SEQS (SEQS)
  ) u_ctl (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .table_log2_i      (table_log2_q),
      .start_i           (ctl_take),
      .start_ring_i      (adm_ring),
      .start_desc_i      (head[adm_ring]),
      .job_checking_i    (job_checking),
      .claim_o           (ctl_claim),
      .busy_o            (ctl_busy),
      .admit_ok_o        (ctl_admit_ok),
      .flip_hold_o       (flip_hold),
      .alloc_wait_o      (ctl_alloc_wait),
      .ring_o            (ctl_ring),
      .parked_o          (parked),
      .commit_active_o   (commit_active),
      .fence_o           (fence),
      .records_clear_i   (records_clear),
      .seq_o             (ctl_seq),
      .seq2_o            (ctl_seq2),
      .open_i            (seq_open),
      .opening_i         (seq_opening),
      .closing_i         (seq_closing),
      .faulted_i         (seq_faulted),
      .forking_i         (seq_forking),
      .child_open_i      (child_open),
      .child_busy_i      (child_busy),
      .base_rdata_i      (base_rdata),
      .base_we_o         (base_we),
      .base_waddr_o      (base_waddr),
      .base_wdata_o      (base_wdata),
      .open_start_o      (open_start),
      .close_start_o     (close_start),
      .abort_start_o     (abort_start),
      .fork_start_o      (fork_start),
      .fin_open_o        (fin_open),
      .fin_close_o       (fin_close),
      .fin_fork_o        (fin_fork),
      .fin_seq_o         (fin_seq),
      .fin_seq2_o        (fin_seq2),
      .fin_status_o      (fin_status),
      .drain_seq_o       (drain_seq),
      .drained_i         (drained),
      .any_open_i        (any_open),
      .open_count_i      (open_count),
      .commit_req_valid_o(commit_req_valid_o),
      .commit_req_ready_i(commit_req_ready_i),
      .commit_req_o      (commit_req_o),
      .commit_rsp_valid_i(commit_rsp_valid_i),
      .commit_rsp_i      (commit_rsp_i),
      .commit_go_valid_o (commit_go_valid_o),
      .commit_go_o       (commit_go_o),
      .remap_busy_i      (remap_busy_i),
      .remap_pending_o   (remap_pending_o),
      .flip_taken_i      (flip_taken),
      .epoch_i           (epoch_i),
      .seq_need_i        (seq_need_i),
      .hz_epoch_busy_i   (hz_epoch_busy_i),
      .alloc_req_valid_o (ctl_alloc_valid),
      .alloc_req_ready_i (alloc_req_ready_i && !job_alloc_wait),
      .alloc_req_o       (ctl_alloc),
      .alloc_rsp_valid_i (alloc_rsp_valid_i),
      .alloc_rsp_ready_o (ctl_alloc_rsp_ready),
      .alloc_rsp_i       (alloc_rsp_i),
      .bt_room_i         (bt_room),
      .marker_room_i     (marker_room),
      .bt_push_o         (ctl_bt_push),
      .bt_o              (ctl_bt),
      .rec_room_i        (rec_room),
      .rec_push_o        (ctl_rec_push),
      .rec_o             (ctl_rec),
      .ctrl_room_i       (ctrl_room),
      .ctrl_send_o       (ctrl_send),
      .ctrl_valid_i      (ctrl_valid),
      .ctrl_pop_o        (ctrl_pop),
      .ctrl_i            (ctrl)
  );

  // Shared ports
  // The job path asks for pages only while the sequencer holds no request, and the sequencer's
  // requests wait while the job path holds one, so the allocator select is a register. The
  // sequencer goes first on the block-table and record queues, and the job path takes the
  // next cycle.
  assign job_bt_room = bt_room && !ctl_bt_push;
  assign job_rec_room = rec_room && !ctl_rec_push;
  assign alloc_req_o = job_alloc_wait ? job_alloc : ctl_alloc;
  assign alloc_req_valid_o = job_alloc_valid || (ctl_alloc_valid && !job_alloc_wait);
  assign alloc_rsp_ready_o = job_alloc_rsp_ready || ctl_alloc_rsp_ready;
  assign bt_push = dispatch || ctl_bt_push;
  assign bt_in = ctl_bt_push ? ctl_bt : job_bt;
  assign job_push = dispatch;
  assign rec_push = job_rec_push || ctl_rec_push;
  assign rec_in = ctl_rec_push ? ctl_rec : job_rec;

  // Count records owed on the bypass path per ring. A control command holds its ring until
  // its record, and every record ahead of it on that path, has been written.
  // A completion comes from a port late in the cycle, so it is counted a cycle later, which only
  // holds a control command a cycle longer.
  logic [RINGS-1:0][REC_CNT_W-1:0] rec_owed_q;
  logic [RINGS-1:0] rec_freed_q;
  logic [RING_W-1:0] rec_ring;
  logic rec_done;

  assign rec_ring = ctl_rec_push ? ctl_ring : job_ring;
  assign rec_done = cpl_done_valid_i && !cpl_done_i.has_job;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_freed_q <= '0;
    end else begin
      for (int r = 0; r < RINGS; r++) begin
        rec_freed_q[r] <= rec_done && (cpl_done_i.ring == RING_W'(r));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_owed_q <= '0;
    end else begin
      for (int r = 0; r < RINGS; r++) begin
        logic up;
        logic down;
        up   = rec_push && (rec_ring == RING_W'(r));
        down = rec_freed_q[r];
        if (up && !down) rec_owed_q[r] <= rec_owed_q[r] + 1'b1;
        else if (down && !up) rec_owed_q[r] <= rec_owed_q[r] - 1'b1;
      end
    end
  end

  for (genvar r = 0; r < RINGS; r++) begin : g_records_clear
    assign records_clear[r] = (rec_owed_q[r] == '0);
  end

  assign flip_taken = bt_valid_o && bt_ready_i && (bt_req_o.op == BT_FLIP) &&
      (bt_req_o.layers != '0);

  // Epoch tracking and idle
  logic hz_start_q;
  logic hz_epoch_q;
  logic idle_q;
  logic quiet;

  assign quiet = slots_idle && !job_busy && !ctl_busy && fetch_idle && (parked == '0) &&
      records_idle && out_idle;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hz_start_q <= 1'b0;
      hz_epoch_q <= 1'b0;
      idle_q <= 1'b1;
    end else begin
      hz_start_q <= dispatch;
      if (dispatch) hz_epoch_q <= job_epoch_bank;
      idle_q <= quiet;
    end
  end

  // Fields that other units act on
  logic unused_fields;
  assign unused_fields = ^{glb_cfg_i.kv_base, glb_cfg_i.page_16k, glb_cfg_i.num_layers,
                           glb_cfg_i.local_size, glb_cfg_i.global_size, alloc_rsp_i.released,
                           cpl_done_i.opcode};

  assign hz_job_start_o = hz_start_q;
  assign hz_job_epoch_o = hz_epoch_q;
  assign engine_idle_o = idle_q;

  // Assertions

`ifndef SYNTHESIS
  a_alloc_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      alloc_req_valid_o && !alloc_req_ready_i |=> alloc_req_valid_o && $stable(
      alloc_req_o
  ));
  a_alloc_rsp_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      alloc_rsp_valid_i |-> job_alloc_wait || ctl_alloc_wait);
  a_paths_overlap_only_beside_epoch_change :
  assert property (@(posedge clk_i) disable iff (!rst_ni) job_take |-> !ctl_busy || ctl_admit_ok);
  a_one_alloc_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(job_alloc_valid && ctl_alloc_valid && !job_alloc_wait) && !(job_alloc_wait && ctl_alloc_rsp_ready));
  a_control_step_clear_of_check :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ctl_busy && job_busy |-> !job_checking ||
      ctl_admit_ok);
  a_own_ring_waits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      job_take && ctl_busy |-> adm_ring != ctl_ring);
  a_job_in_queue_epoch :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dispatch |-> job_in.epoch == epoch_i && !flip_hold);
  a_one_bt_push :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(dispatch && ctl_bt_push));
  a_one_record_push :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(job_rec_push && ctl_rec_push));
  a_rec_owed_never_negative :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rec_done |=> rec_owed_q[$past(
      cpl_done_i.ring
  )] != '0);
  a_parked_ring_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) adm_take |-> !parked[adm_ring]);
  a_takes_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni) adm_take |=> !adm_take);
  a_record_queue_one_writer :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ctl_rec_push |-> !job_rec_push && (rec_in == ctl_rec));
  a_quiet_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !bt_valid_o && !rec_valid_o && !snap_req_valid_o);
`endif

endmodule
