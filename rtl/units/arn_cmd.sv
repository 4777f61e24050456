// Submission rings, admission and dispatch

module arn_cmd #(
    parameter arn_pkg::cfg_t CFG = arn_pkg::CFG_DEFAULT,
    parameter type sys_rd_req_t = arn_pkg::sys_rd_req_t,
    parameter type sys_rd_rsp_t = arn_pkg::sys_rd_rsp_t
) (
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    // Settings and ring state
    input  arn_pkg::glb_cfg_t                           glb_cfg_i,
    input  arn_pkg::ring_cfg_t   [                 3:0] ring_cfg_i,
    output arn_pkg::ring_sts_t   [                 3:0] ring_sts_o,
    input  logic                                        pool_ready_i,
    output logic                                        engine_idle_o,
    // Descriptor reads
    output sys_rd_req_t                                 sys_rd_req_o,
    input  sys_rd_rsp_t                                 sys_rd_rsp_i,
    // Snapshot and commit
    output logic                                        snap_req_valid_o,
    input  logic                                        snap_req_ready_i,
    output arn_pkg::snap_req_t                          snap_req_o,
    input  logic                                        snap_rsp_valid_i,
    input  arn_pkg::snap_rsp_t                          snap_rsp_i,
    output logic                                        commit_req_valid_o,
    input  logic                                        commit_req_ready_i,
    output arn_pkg::commit_req_t                        commit_req_o,
    input  logic                                        commit_rsp_valid_i,
    input  arn_pkg::commit_rsp_t                        commit_rsp_i,
    output logic                                        commit_go_valid_o,
    output arn_pkg::commit_go_t                         commit_go_o,
    input  logic                                        remap_busy_i,
    output logic                                        remap_pending_o,
    input  logic                 [arn_pkg::EPOCH_W-1:0] epoch_i,
    input  arn_pkg::seq_need_t                          seq_need_i,
    // Admission pages
    output logic                                        alloc_req_valid_o,
    input  logic                                        alloc_req_ready_i,
    output arn_pkg::alloc_req_t                         alloc_req_o,
    input  logic                                        alloc_rsp_valid_i,
    output logic                                        alloc_rsp_ready_o,
    input  arn_pkg::alloc_rsp_t                         alloc_rsp_i,
    // Dispatch
    output logic                                        bt_valid_o,
    input  logic                                        bt_ready_i,
    output arn_pkg::bt_req_t                            bt_req_o,
    output logic                                        app_valid_o,
    input  logic                                        app_ready_i,
    output arn_pkg::job_t                               app_job_o,
    output logic                                        qk_valid_o,
    input  logic                                        qk_ready_i,
    output arn_pkg::job_t                               qk_job_o,
    output logic                                        mrg_valid_o,
    input  logic                                        mrg_ready_i,
    output arn_pkg::job_t                               mrg_job_o,
    // Records that bypass the job path
    output logic                                        rec_valid_o,
    input  logic                                        rec_ready_i,
    output arn_pkg::rec_req_t                           rec_o,
    // Completions
    input  logic                                        ctrl_done_valid_i,
    input  arn_pkg::ctrl_done_t                         ctrl_done_i,
    input  logic                                        remap_fault_i,
    input  logic                [   arn_pkg::SEQ_W-1:0] remap_fault_seq_i,
    input  logic                                        cpl_done_valid_i,
    input  arn_pkg::cpl_done_t                          cpl_done_i,
    // Jobs of an aborted sequence still in flight, by job slot
    output logic                 [(1<<arn_pkg::JOB_W)-1:0] cancel_o,
    // Epoch tracking
    output logic                                        hz_job_start_o,
    output logic                                        hz_job_epoch_o,
    input  logic                 [                 1:0] hz_epoch_busy_i,
    // Errors and interrupts
    output logic                                        err_evt_valid_o,
    output arn_pkg::err_evt_t                           err_evt_o,
    output logic                 [                 3:0] irq_ring_o
);

  import arn_pkg::*;

  localparam int unsigned RINGS = 4;
  localparam int unsigned SEQS = 1 << SEQ_W;
  localparam int unsigned SLOTS = 1 << JOB_W;
  localparam int unsigned EPOCH_GUARD = 3;
  localparam int unsigned MAX_HEADS = 16;
  localparam int unsigned REC_CNT_W = 13;
  localparam int unsigned OPEN_PAGES_W = 19;
  localparam int unsigned OPEN_PROD_W = 30;
  localparam int unsigned GLOBAL_HEADS_W = 11;
  localparam int unsigned GROW_PROD_W = RES_W + SEQ_W + 1;

  typedef enum logic [5:0] {
    S_IDLE,
    S_DECODE,
    S_SNAP_REQ,
    S_SNAP_WAIT,
    S_CHECK,
    S_WAIT_RES,
    S_ALLOC_REQ,
    S_ALLOC_RSP,
    S_DISPATCH,
    S_REC,
    S_OPEN,
    S_COMMIT_REQ,
    S_COMMIT_RSP,
    S_FLIP,
    S_CTRL,
    S_CLOSE_SEND,
    S_ACK,
    S_OPEN_NEED,
    S_OPEN_MUL,
    S_OPEN_SUM,
    S_RES_REQ,
    S_RES_RSP,
    S_UNRES_REQ,
    S_UNRES_RSP,
    S_FORK_NEED,
    S_FORK_RES,
    S_FORK_RSP,
    S_FORK_SEND,
    S_FORK_FAIL,
    S_GROW_REQ,
    S_GROW_RSP,
    S_GO,
    S_MOVE_REQ,
    S_MOVE_RSP
  } state_e;

  // What a ring waits for while its control command holds it
  typedef enum logic [2:0] {
    P_NONE,
    P_OPEN,
    P_DRAIN,
    P_CLOSE,
    P_EPOCH,
    P_REC,
    P_FORK,
    P_FENCE
  } park_e;

  // What changes once the record of a control command is written
  typedef enum logic [2:0] {
    ACT_NONE,
    ACT_OPEN,
    ACT_CLOSE,
    ACT_COMMIT,
    ACT_FORK
  } act_e;

  typedef struct packed {
    logic [7:0] opcode;
    logic [SEQ_W-1:0] seq;
    logic [SEQ_W-1:0] seq2;
    logic [31:0] tag;
    logic [31:0] arg;
    logic [ADDR_W-1:0] base;
    logic [ADDR_W-1:0] base2;
    logic [EPOCH_W-1:0] epoch;
    logic [STATUS_W-1:0] status;
    act_e act;
    logic [RES_W-1:0] reserved;
    logic [RES_W-1:0] held;
  } park_info_t;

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

  if ((CFG.NUM_SEQ != SEQS) || (CFG.JOB_SLOTS != SLOTS) || (CFG.NUM_RINGS != RINGS)) begin : g_check
    $error(
        "arn_cmd supports exactly %0d sequences, %0d job slots and %0d rings", SEQS, SLOTS, RINGS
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
  state_e state_q;
  logic [RING_W-1:0] cur_ring_q;
  desc_t cur_q;
  logic [SEQ_W-1:0] cur_seq;
  logic seq_in_range;
  park_e [RINGS-1:0] park_q;
  park_info_t [RINGS-1:0] park_info_q;
  logic adm_valid;
  logic [RING_W-1:0] adm_ring;
  logic adm_take;
  logic dispatch;
  logic open_send;
  logic close_park;
  logic fin_valid;
  logic [RING_W-1:0] fin_ring;
  logic seq_open;
  logic seq_opening;
  logic seq_closing;
  logic seq_faulted;
  logic seq_shared;
  logic seq_forking;
  logic [SEQ_W-1:0] cur_seq2;
  logic seq2_in_range;
  logic child_open;
  logic child_busy;
  logic fork_park;
  logic fork_state_ok;
  logic fork_send;
  logic fork_fail_send;
  logic [RINGS-1:0][SEQ_W-1:0] head_seq;
  logic [RINGS-1:0][SEQ_W-1:0] head_seq2;
  logic [RINGS-1:0] head_busy;
  logic [RINGS-1:0] head_busy2;
  logic base_we;
  logic [SEQ_W-1:0] base_waddr;
  logic [ADDR_W-1:0] base_wdata;
  logic [ADDR_W-1:0] base_rdata;
  logic [RES_W-1:0] reserve_q;
  logic [RES_W-1:0] hold_q;
  logic abort_park;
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

  assign cur_seq = cur_q.seq[SEQ_W-1:0];
  assign seq_in_range = (cur_q.seq < 16'(SEQS));
  assign cur_seq2 = cur_q.seq2[SEQ_W-1:0];
  assign seq2_in_range = (cur_q.seq2 < 16'(SEQS));
  assign job_done = cpl_done_valid_i && cpl_done_i.has_job;

  for (genvar r = 0; r < RINGS; r++) begin : g_lookup
    assign head_seq[r]  = head[r].seq[SEQ_W-1:0];
    assign head_seq2[r] = head[r].seq2[SEQ_W-1:0];
    assign drain_seq[r] = park_info_q[r].seq;
  end

  arn_cmd_ctx #(
      .RINGS(RINGS)
  ) u_ctx (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .seq_i          (cur_seq),
      .open_o         (seq_open),
      .opening_o      (seq_opening),
      .closing_o      (seq_closing),
      .faulted_o      (seq_faulted),
      .shared_o       (seq_shared),
      .forking_o      (seq_forking),
      .seq2_i         (cur_seq2),
      .open2_o        (child_open),
      .child_busy_o   (child_busy),
      .busy_seq_i     (head_seq),
      .busy_o         (head_busy),
      .busy_seq2_i    (head_seq2),
      .busy2_o        (head_busy2),
      .base_re_i      (adm_take),
      .base_raddr_i   (head_seq[adm_ring]),
      .base_rdata_o   (base_rdata),
      .base_we_i      (base_we),
      .base_waddr_i   (base_waddr),
      .base_wdata_i   (base_wdata),
      .open_start_i   (open_send),
      .close_start_i  (close_park),
      .abort_start_i  (abort_park),
      .fork_start_i   (fork_park),
      .dispatch_i     (dispatch),
      .fin_open_i     (fin_valid && (park_info_q[fin_ring].act == ACT_OPEN)),
      .fin_close_i    (fin_valid && (park_info_q[fin_ring].act == ACT_CLOSE)),
      .fin_fork_i     (fin_valid && (park_info_q[fin_ring].act == ACT_FORK)),
      .fin_seq2_i     (park_info_q[fin_ring].seq2),
      .fin_status_i   (park_info_q[fin_ring].status),
      .fin_seq_i      (park_info_q[fin_ring].seq),
      .job_done_i     (job_done),
      .done_seq_i     (cpl_done_i.seq),
      .done_slot_i    (cpl_done_i.job),
      .done_fault_i   ((cpl_done_i.status == ST_READ_ERR) || (cpl_done_i.status == ST_WRITE_ERR)),
      .remap_fault_i  (remap_fault_i),
      .remap_fault_seq_i(remap_fault_seq_i),
      .drain_seq_i    (drain_seq),
      .drained_o      (drained),
      .any_open_o     (any_open),
      .open_count_o   (open_count),
      .slot_free_any_o(slot_free_any),
      .slot_free_idx_o(slot_free_idx),
      .slots_idle_o   (slots_idle),
      .cancel_o       (cancel_o)
  );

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
  logic commit_active_q;
  logic fence_q;
  logic [RINGS-1:0] head_busy_q;
  logic [RINGS-1:0] head_busy2_q;
  logic [RINGS-1:0] head_seen_q;
  logic busy_set_q;

  // Look the head sequences up a cycle ahead for timing. A head that has just arrived, or a
  // flag set in the previous cycle, holds every control command for one cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_busy_q <= '0;
      head_busy2_q <= '0;
      head_seen_q <= '0;
      busy_set_q  <= 1'b0;
    end else begin
      head_busy_q <= head_busy;
      head_busy2_q <= head_busy2;
      head_seen_q <= head_valid & ~head_pop;
      busy_set_q  <= open_send || close_park || fork_park;
    end
  end

  always_comb begin
    for (int r = 0; r < RINGS; r++) begin
      logic held;
      held = is_control(head[r].opcode) &&
          (((head[r].seq < 16'(SEQS)) && head_busy_q[r]) ||
           ((head[r].opcode == OP_FORK) && (head[r].seq2 < 16'(SEQS)) && head_busy2_q[r]) ||
           busy_set_q || !head_seen_q[r]);
      eligible[r] = head_valid[r] && pool_ready_q && (park_q[r] == P_NONE) && credit_ok[r] &&
          !ring_cfg_q[r].reset_req && !held &&
          !(is_epoch_change(head[r].opcode) && commit_active_q) &&
          !(is_seq_control(head[r].opcode) && fence_q);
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

  // Parked steps ready to go, lowest ring first
  logic [RINGS-1:0][1:0] park_guard_q;
  logic [RINGS-1:0] park_drained_q;
  logic [RINGS-1:0] close_ready;
  logic [RINGS-1:0] ack_ready;
  logic [RING_W-1:0] close_ring;
  logic [RING_W-1:0] ack_ring;
  logic [RINGS-1:0] seq_busy;
  logic seq_busy_q;
  logic remap_wait;
  logic fence_ready;
  logic [RING_W-1:0] fence_ring_q;

  // hz counts a job a cycle or two after its start pulse, so the epoch check after a flip waits
  // EPOCH_GUARD cycles before it trusts the busy flag. A FORK reserves for its child only once
  // the rings it copies have the current length.
  for (genvar r = 0; r < RINGS; r++) begin : g_ready
    assign close_ready[r] = (park_q[r] == P_DRAIN) && park_drained_q[r] &&
        !((park_info_q[r].opcode == OP_FORK) && remap_wait);
    assign ack_ready[r] = (park_q[r] == P_EPOCH) && (park_guard_q[r] == '0) &&
        !hz_epoch_busy_i[!park_info_q[r].epoch[0]];
  end

  always_comb begin
    close_ring = '0;
    ack_ring   = '0;
    for (int r = RINGS - 1; r >= 0; r--) begin
      if (close_ready[r]) close_ring = RING_W'(r);
      if (ack_ready[r]) ack_ring = RING_W'(r);
    end
  end

  // A held window change goes on once no OPEN, FORK, CLOSE or ABORT is parked on any ring. The
  // fence keeps new ones at their ring heads, so the flag only falls while it waits.
  for (genvar r = 0; r < RINGS; r++) begin : g_seq_busy
    assign seq_busy[r] = (park_q[r] != P_NONE) && is_seq_control(park_info_q[r].opcode);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) seq_busy_q <= 1'b0;
    else seq_busy_q <= (seq_busy != '0);
  end

  assign fence_ready = fence_q && (park_q[fence_ring_q] == P_FENCE) && !seq_busy_q && !remap_wait;

  assign adm_take = (state_q == S_IDLE) && !ctrl_valid && (close_ready == '0) &&
      (ack_ready == '0) && !fence_ready && adm_valid;

  for (genvar r = 0; r < RINGS; r++) begin : g_pop
    assign head_pop[r] = adm_take && (adm_ring == RING_W'(r));
  end

  // Admission sequencer
  logic [RING_IDX_W-1:0] cur_index_q;
  logic [ADDR_W-1:0] cur_base_q;
  snap_rsp_t snap_q;
  logic [EPOCH_W-1:0] job_epoch_q;
  logic [STATUS_W-1:0] status_q;
  adm_pages_t adm_q;
  logic [EPOCH_W-1:0] new_epoch_q;
  logic close_send;
  logic flip_send;
  logic ctrl_apply;
  logic ack_send;
  logic rec_send;
  logic [STATUS_W-1:0] check_status;
  logic bad_param;
  logic beyond_table;
  logic [4:0] entries_log2;
  seq_need_t need_q;
  logic [OPEN_PAGES_W-1:0] open_pages_q;
  logic [OPEN_PROD_W-1:0] open_prod_q;
  logic [27:0] open_pages;
  logic open_too_long;
  logic [OPEN_PROD_W+1:0] open_hold;
  logic need_page;
  logic need_spare;
  logic [RES_W-1:0] release_amount_q;
  logic [RES_W-1:0] release_hold_q;
  logic ctrl_release;
  logic ctrl_keeps_open;
  logic [RES_W-1:0] ctrl_release_amount;
  logic [RES_W-1:0] ctrl_release_hold;
  logic [RES_W-1:0] grow_q;
  logic [LAYERS_MAX-1:0] layers_q;
  logic [GROW_PROD_W-1:0] grow_prod_q;
  logic [RES_W-1:0] grow_amount;
  logic go_flip_q;
  logic fence_park;
  logic move_too_big;

  // A global job's page must fall inside its block table
  assign entries_log2 = (table_log2_q < 5'd2) ? 5'd0 : table_log2_q - 5'd2;
  assign beyond_table = (snap_q.snap.kind == KIND_GLOBAL) &&
      ((32'(cur_q.arg[POS_W-1:5]) >> entries_log2) != 32'd0);

  assign bad_param = !seq_in_range || (cur_q.layer >= 8'(1 << LAYER_W)) ||
      (cur_q.kv_head >= 8'(1 << KVH_W)) || !snap_q.layer_ok || !snap_q.head_ok ||
      (cur_q.num_heads == 8'd0) || (cur_q.num_heads > 8'(MAX_HEADS)) ||
      (cur_q.arg > 32'(MAX_POS)) || beyond_table;

  // Pages an OPEN maps: ceil(n/32) in every global table, and the sink pages of local tables.
  // A global table too short for n is a bad parameter, found before anything is reserved.
  assign open_pages = 28'(cur_q.arg >> 5) + 28'(cur_q.arg[4:0] != '0);
  assign open_too_long = (seq_need_i.global_heads != '0) &&
      (33'(open_pages) > (33'(1) << entries_log2));
  assign open_hold = (OPEN_PROD_W + 2)'(open_prod_q) +
      ((cur_q.arg != '0) ? (OPEN_PROD_W + 2)'(need_q.sink_heads) : '0) +
      ((cur_q.arg > 32'd32) ? (OPEN_PROD_W + 2)'(need_q.sink2_heads) : '0);

  // A global job takes its tail page at the first token of a page, a local job only its sink page
  assign need_page = (cur_q.arg[4:0] == 5'd0) &&
      ((snap_q.snap.kind == KIND_GLOBAL) || (cur_q.arg < 32'(snap_q.snap.sinks)));

  // A shared sequence's token that goes into a partly filled global-pool page may copy it, so
  // the job takes a spare. A ring page copy draws on the reservation instead.
  assign need_spare = seq_shared && (cur_q.arg[4:0] != 5'd0) &&
      ((snap_q.snap.kind == KIND_GLOBAL) || (cur_q.arg < 32'(snap_q.snap.sinks)));

  // Give back the reservation when CLOSE is done, or when OPEN leaves its sequence closed. A
  // CLOSE gives back what bt found in the tables, which a window change may have moved away from
  // what the OPEN reserved.
  assign ctrl_keeps_open = (ctrl.status == ST_OK) || (ctrl.status == ST_READ_ERR) ||
      (ctrl.status == ST_WRITE_ERR);
  assign ctrl_release_amount = (park_q[ctrl.ring] == P_CLOSE) ? ctrl.ring_pages :
      (ctrl_keeps_open ? '0 : park_info_q[ctrl.ring].reserved);

  // Give back the global pages of an OPEN's hold that its walk did not draw, whatever its status.
  // Other OPENs may hold pages at the same time, so only this OPEN's undrawn part is returned.
  assign ctrl_release_hold = (park_q[ctrl.ring] == P_OPEN) ?
      park_info_q[ctrl.ring].held - ctrl.hold_drawn : '0;
  assign ctrl_release = ((park_q[ctrl.ring] == P_CLOSE) || (park_q[ctrl.ring] == P_OPEN) ||
                         (park_q[ctrl.ring] == P_FORK)) &&
      ((ctrl_release_amount != '0) || (ctrl_release_hold != '0));

  // The grow of every open sequence, saturated so that an overflow fails the reservation
  assign grow_amount = ((grow_prod_q >> RES_W) != '0) ? '1 : RES_W'(grow_prod_q);

  // A move past the amount field cannot find that many free pages
  assign move_too_big = (cur_q.arg[30:RES_W] != '0);

  assign fence_park = (state_q == S_COMMIT_RSP) && commit_rsp_valid_i && commit_rsp_i.hold;

  // The first check that fails decides the record
  always_comb begin
    check_status = ST_OK;
    if (bad_param) check_status = ST_BAD_PARAM;
    else if (!seq_open) check_status = ST_SEQ_NOT_OPEN;
    else if (seq_closing) check_status = ST_ABORTED;
    else if (seq_forking) check_status = ST_RETRY;
    else if (seq_faulted) check_status = ST_SEQ_FAULTED;
  end

  assign dispatch = (state_q == S_DISPATCH) && bt_room && job_room;
  assign open_send = (state_q == S_OPEN) && bt_room && ctrl_room;
  assign close_send = (state_q == S_CLOSE_SEND) && bt_room && ctrl_room;
  assign flip_send = (state_q == S_FLIP) && bt_room;
  assign ctrl_apply = (state_q == S_CTRL) && rec_room;
  assign ack_send = (state_q == S_ACK) && rec_room;
  assign rec_send = (state_q == S_REC) && rec_room;
  assign ctrl_send = open_send || close_send || fork_send;
  assign ctrl_pop = ctrl_apply;
  assign bt_push = dispatch || open_send || close_send || flip_send || fork_send;
  assign job_push = dispatch;
  assign rec_push = rec_send || ctrl_apply || ack_send || fork_fail_send;
  assign close_park = (state_q == S_DECODE) && ((cur_q.opcode == OP_CLOSE) ||
                                                (cur_q.opcode == OP_ABORT)) &&
      seq_in_range && seq_open && !seq_closing && !seq_opening;
  assign abort_park = close_park && (cur_q.opcode == OP_ABORT);
  assign fork_state_ok = seq_open && !seq_closing && !seq_opening && !seq_forking && !child_open &&
      !child_busy;
  assign fork_park = (state_q == S_DECODE) && (cur_q.opcode == OP_FORK) && seq_in_range &&
      seq2_in_range && (cur_seq != cur_seq2) && fork_state_ok && !seq_faulted;
  assign fork_send = (state_q == S_FORK_SEND) && bt_room && ctrl_room;
  assign fork_fail_send = (state_q == S_FORK_FAIL) && rec_room;

  // The table base and reservation of a new sequence, written by OPEN or by FORK for its child
  assign base_we = open_send || fork_send;
  assign base_waddr = fork_send ? park_info_q[cur_ring_q].seq2 : cur_seq;
  assign base_wdata = fork_send ? park_info_q[cur_ring_q].base2 : cur_q.addr0[ADDR_W-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= S_IDLE;
      cur_ring_q <= '0;
      cur_q <= '0;
      cur_index_q <= '0;
      cur_base_q <= '0;
      snap_q <= '0;
      job_epoch_q <= '0;
      status_q <= ST_OK;
      adm_q <= '0;
      new_epoch_q <= '0;
      need_q <= '0;
      open_pages_q <= '0;
      open_prod_q <= '0;
      reserve_q <= '0;
      hold_q <= '0;
      release_amount_q <= '0;
      release_hold_q <= '0;
      grow_q <= '0;
      layers_q <= '0;
      grow_prod_q <= '0;
      go_flip_q <= 1'b0;
      fence_ring_q <= '0;
    end else begin
      // Keep the grow of every open sequence at hand while the fence settles
      if (fence_q) grow_prod_q <= GROW_PROD_W'(grow_q) * GROW_PROD_W'(open_count);

      unique case (state_q)
        S_IDLE: begin
          if (ctrl_valid) begin
            state_q <= ctrl_release ? S_UNRES_REQ : S_CTRL;
            cur_ring_q <= ctrl.ring;
            release_amount_q <= ctrl_release_amount;
            release_hold_q <= ctrl_release_hold;
          end else if (close_ready != '0) begin
            state_q <= (park_info_q[close_ring].opcode == OP_FORK) ? S_FORK_NEED : S_CLOSE_SEND;
            cur_ring_q <= close_ring;
          end else if (ack_ready != '0) begin
            state_q <= S_ACK;
            cur_ring_q <= ack_ring;
          end else if (fence_ready) begin
            state_q <= S_GROW_REQ;
            cur_ring_q <= fence_ring_q;
            cur_q <= '0;
            cur_q.opcode <= park_info_q[fence_ring_q].opcode;
            cur_q.seq <= 16'(park_info_q[fence_ring_q].seq);
            cur_q.seq2 <= 16'(park_info_q[fence_ring_q].seq2);
            cur_q.tag <= park_info_q[fence_ring_q].tag;
            cur_q.arg <= park_info_q[fence_ring_q].arg;
            cur_q.addr0 <= 64'(park_info_q[fence_ring_q].base2);
          end else if (adm_take) begin
            state_q <= S_DECODE;
            cur_ring_q <= adm_ring;
            cur_q <= head[adm_ring];
            cur_index_q <= take_index[adm_ring];
            adm_q <= '0;
          end
        end

        // Sort the command, with the table base now out of the context RAM
        S_DECODE: begin
          cur_base_q <= base_rdata;
          status_q   <= ST_OK;
          unique case (cur_q.opcode)
            OP_JOB: state_q <= S_SNAP_REQ;
            OP_OPEN: begin
              if (!seq_in_range) begin
                status_q <= ST_BAD_PARAM;
                state_q  <= S_REC;
              end else if (seq_open) begin
                status_q <= ST_SEQ_STATE;
                state_q  <= S_REC;
              end else begin
                state_q <= S_OPEN_NEED;
              end
            end
            OP_CLOSE, OP_ABORT: begin
              if (!seq_in_range) begin
                status_q <= ST_BAD_PARAM;
                state_q  <= S_REC;
              end else if (!close_park) begin
                status_q <= ST_SEQ_STATE;
                state_q  <= S_REC;
              end else begin
                state_q <= S_IDLE;
              end
            end
            // FORK checks in the specified order, then waits for the parent to drain
            OP_FORK: begin
              if (!seq_in_range || !seq2_in_range || (cur_seq == cur_seq2)) begin
                status_q <= ST_BAD_PARAM;
                state_q  <= S_REC;
              end else if (!fork_state_ok) begin
                status_q <= ST_SEQ_STATE;
                state_q  <= S_REC;
              end else if (seq_faulted) begin
                status_q <= ST_SEQ_FAULTED;
                state_q  <= S_REC;
              end else begin
                state_q <= S_IDLE;
              end
            end
            OP_COMMIT: state_q <= S_COMMIT_REQ;
            OP_POOL_RESIZE: begin
              if (move_too_big) begin
                status_q <= ST_RETRY;
                state_q  <= S_REC;
              end else begin
                state_q <= S_MOVE_REQ;
              end
            end
            OP_NOP: state_q <= S_REC;
            default: begin
              status_q <= ST_BAD_OPCODE;
              state_q  <= S_REC;
            end
          endcase
        end

        // Take the snapshot and the epoch together
        S_SNAP_REQ: begin
          if (snap_req_ready_i) begin
            job_epoch_q <= epoch_i;
            state_q <= S_SNAP_WAIT;
          end
        end

        S_SNAP_WAIT: begin
          if (snap_rsp_valid_i) begin
            snap_q  <= snap_rsp_i;
            state_q <= S_CHECK;
          end
        end

        S_CHECK: begin
          status_q <= check_status;
          state_q  <= (check_status == ST_OK) ? S_WAIT_RES : S_REC;
        end

        // Wait for a job slot, then ask for the tail page of a new logical page
        S_WAIT_RES: begin
          if (slot_free_any) begin
            state_q <= (need_page || need_spare) ? S_ALLOC_REQ : S_DISPATCH;
          end
        end

        S_ALLOC_REQ: begin
          if (alloc_req_ready_i) state_q <= S_ALLOC_RSP;
        end

        S_ALLOC_RSP: begin
          if (alloc_rsp_valid_i) begin
            if (alloc_rsp_i.ok) begin
              if (need_spare) begin
                adm_q.spare_valid <= 1'b1;
                adm_q.spare <= alloc_rsp_i.pages[0];
              end else if (snap_q.snap.kind == KIND_LOCAL) begin
                adm_q.sink_valid <= 1'b1;
                adm_q.sink <= alloc_rsp_i.pages[0];
              end else begin
                adm_q.tail_valid <= 1'b1;
                adm_q.tail <= alloc_rsp_i.pages[0];
              end
              state_q <= S_DISPATCH;
            end else begin
              status_q <= ST_RETRY;
              state_q  <= S_REC;
            end
          end
        end

        S_DISPATCH: begin
          if (dispatch) state_q <= S_IDLE;
        end

        S_REC: begin
          if (rec_send) state_q <= S_IDLE;
        end

        // Size the OPEN under the active bank once its sums are settled
        S_OPEN_NEED: begin
          if (seq_need_i.valid) begin
            need_q <= seq_need_i;
            open_pages_q <= ((open_pages >> OPEN_PAGES_W) != '0) ? '1 : OPEN_PAGES_W'(open_pages);
            if (open_too_long) begin
              status_q <= ST_BAD_PARAM;
              state_q  <= S_REC;
            end else begin
              state_q <= S_OPEN_MUL;
            end
          end
        end

        S_OPEN_MUL: begin
          open_prod_q <= OPEN_PROD_W'(need_q.global_heads[GLOBAL_HEADS_W-1:0]) *
              OPEN_PROD_W'(open_pages_q);
          state_q <= S_OPEN_SUM;
        end

        S_OPEN_SUM: begin
          reserve_q <= need_q.ring_pages;
          hold_q <= ((open_hold >> RES_W) != '0) ? '1 : RES_W'(open_hold);
          state_q <= S_RES_REQ;
        end

        // Reserve the local pages and hold the global ones in one step
        S_RES_REQ: begin
          if ((reserve_q == '0) && (hold_q == '0)) state_q <= S_OPEN;
          else if (alloc_req_ready_i) state_q <= S_RES_RSP;
        end

        S_RES_RSP: begin
          if (alloc_rsp_valid_i) begin
            if (alloc_rsp_i.ok) begin
              state_q <= S_OPEN;
            end else begin
              status_q <= ST_RETRY;
              state_q  <= S_REC;
            end
          end
        end

        S_OPEN: begin
          if (open_send) state_q <= S_IDLE;
        end

        // Reserve the child's local pages once the parent has drained
        S_FORK_NEED: begin
          if (seq_need_i.valid) begin
            reserve_q <= seq_need_i.ring_pages;
            hold_q <= '0;
            state_q <= S_FORK_RES;
          end
        end

        S_FORK_RES: begin
          if (reserve_q == '0) state_q <= S_FORK_SEND;
          else if (alloc_req_ready_i) state_q <= S_FORK_RSP;
        end

        S_FORK_RSP: begin
          if (alloc_rsp_valid_i) state_q <= alloc_rsp_i.ok ? S_FORK_SEND : S_FORK_FAIL;
        end

        S_FORK_SEND: begin
          if (fork_send) state_q <= S_IDLE;
        end

        S_FORK_FAIL: begin
          if (fork_fail_send) state_q <= S_IDLE;
        end

        S_UNRES_REQ: begin
          if (alloc_req_ready_i) state_q <= S_UNRES_RSP;
        end

        S_UNRES_RSP: begin
          if (alloc_rsp_valid_i) state_q <= S_CTRL;
        end

        S_COMMIT_REQ: begin
          if (commit_req_ready_i) state_q <= S_COMMIT_RSP;
        end

        // A held window change parks its ring until the fence has settled
        S_COMMIT_RSP: begin
          if (commit_rsp_valid_i) begin
            if (commit_rsp_i.hold) begin
              grow_q <= commit_rsp_i.grow_pages;
              layers_q <= commit_rsp_i.layers;
              fence_ring_q <= cur_ring_q;
              state_q <= S_IDLE;
            end else if (commit_rsp_i.status == ST_OK) begin
              new_epoch_q <= commit_rsp_i.epoch;
              state_q <= S_FLIP;
            end else begin
              status_q <= commit_rsp_i.status;
              state_q  <= S_REC;
            end
          end
        end

        S_FLIP: begin
          if (flip_send) begin
            layers_q <= '0;
            state_q  <= S_IDLE;
          end
        end

        // Reserve the grow of every open sequence, then tell csr whether to flip
        S_GROW_REQ: begin
          if (grow_prod_q == '0) begin
            go_flip_q <= 1'b1;
            state_q <= S_GO;
          end else if (alloc_req_ready_i) begin
            state_q <= S_GROW_RSP;
          end
        end

        S_GROW_RSP: begin
          if (alloc_rsp_valid_i) begin
            go_flip_q <= alloc_rsp_i.ok;
            state_q <= S_GO;
          end
        end

        S_GO: begin
          if (!go_flip_q) layers_q <= '0;
          state_q <= S_COMMIT_RSP;
        end

        // Move the pages, then step the epoch as a commit does
        S_MOVE_REQ: begin
          if (alloc_req_ready_i) state_q <= S_MOVE_RSP;
        end

        S_MOVE_RSP: begin
          if (alloc_rsp_valid_i) begin
            if (alloc_rsp_i.ok) begin
              state_q <= S_COMMIT_REQ;
            end else begin
              status_q <= ST_RETRY;
              state_q  <= S_REC;
            end
          end
        end

        S_CTRL: begin
          if (ctrl_apply) state_q <= S_IDLE;
        end

        S_CLOSE_SEND: begin
          if (close_send) state_q <= S_IDLE;
        end

        S_ACK: begin
          if (ack_send) state_q <= S_IDLE;
        end

        default: state_q <= S_IDLE;
      endcase
    end
  end

  // Requests to csr and alloc
  assign snap_req_valid_o = (state_q == S_SNAP_REQ);
  assign snap_req_o.layer = cur_q.layer[LAYER_W-1:0];
  assign snap_req_o.kv_head = cur_q.kv_head[KVH_W-1:0];
  assign commit_req_valid_o = (state_q == S_COMMIT_REQ);
  assign commit_req_o.ring = cur_ring_q;
  assign commit_req_o.opcode = cur_q.opcode;
  assign commit_req_o.arg = cur_q.arg;
  assign commit_req_o.any_open = any_open;
  assign alloc_req_valid_o = (state_q == S_ALLOC_REQ) || (state_q == S_UNRES_REQ) ||
      ((state_q == S_RES_REQ) && ((reserve_q != '0) || (hold_q != '0))) ||
      ((state_q == S_FORK_RES) && (reserve_q != '0)) ||
      ((state_q == S_GROW_REQ) && (grow_prod_q != '0)) || (state_q == S_MOVE_REQ);
  assign alloc_rsp_ready_o = (state_q == S_ALLOC_RSP) || (state_q == S_RES_RSP) ||
      (state_q == S_UNRES_RSP) || (state_q == S_FORK_RSP) || (state_q == S_GROW_RSP) ||
      (state_q == S_MOVE_RSP);
  assign commit_go_valid_o = (state_q == S_GO);
  assign commit_go_o.flip = go_flip_q;

  always_comb begin
    alloc_req_o = '0;
    alloc_req_o.pool = POOL_GLOBAL;
    unique case (state_q)
      S_RES_REQ, S_FORK_RES: begin
        alloc_req_o.op = AL_RESERVE;
        alloc_req_o.pool = POOL_LOCAL;
        alloc_req_o.amount = reserve_q;
        alloc_req_o.hold_amount = hold_q;
      end
      S_UNRES_REQ: begin
        alloc_req_o.op = AL_UNRESERVE;
        alloc_req_o.pool = POOL_LOCAL;
        alloc_req_o.amount = release_amount_q;
        alloc_req_o.hold_amount = release_hold_q;
      end
      S_GROW_REQ: begin
        alloc_req_o.op = AL_RESERVE;
        alloc_req_o.pool = POOL_LOCAL;
        alloc_req_o.amount = grow_amount;
      end
      // The pool named is the one that receives the pages
      S_MOVE_REQ: begin
        alloc_req_o.op = AL_MOVE;
        alloc_req_o.pool = cur_q.arg[31] ? POOL_LOCAL : POOL_GLOBAL;
        alloc_req_o.amount = cur_q.arg[RES_W-1:0];
      end
      default: begin
        alloc_req_o.op = AL_ALLOC;
        alloc_req_o.count = 2'd1;
      end
    endcase
  end

  // Job header
  always_comb begin
    job_in = '0;
    job_in.slot = slot_free_idx;
    job_in.ring = cur_ring_q;
    job_in.ring_idx = cur_index_q;
    job_in.seq = cur_seq;
    job_in.layer = cur_q.layer[LAYER_W-1:0];
    job_in.kv_head = cur_q.kv_head[KVH_W-1:0];
    job_in.pos = cur_q.arg[POS_W-1:0];
    job_in.num_heads = cur_q.num_heads[HEADS_W-1:0];
    job_in.epoch = job_epoch_q;
    job_in.snap = snap_q.snap;
    job_in.q_addr = cur_q.addr0[ADDR_W-1:0];
    job_in.k_addr = cur_q.addr1[ADDR_W-1:0];
    job_in.v_addr = cur_q.addr2[ADDR_W-1:0];
    job_in.out_addr = cur_q.addr3[ADDR_W-1:0];
    job_in.bt_base = cur_base_q;
    job_in.tag = cur_q.tag;
    job_in.shared = seq_shared;
    job_in.adm = adm_q;
  end

  // Work for bt: jobs, then the control commands that share its queue
  always_comb begin
    bt_in = '0;
    bt_in.job.ring = cur_ring_q;
    bt_in.job.epoch = epoch_i;
    if (dispatch) begin
      bt_in.op  = BT_JOB;
      bt_in.job = job_in;
      bt_in.arg = cur_q.arg;
    end else if (open_send) begin
      bt_in.op = BT_OPEN;
      bt_in.job.seq = cur_seq;
      bt_in.job.tag = cur_q.tag;
      bt_in.job.bt_base = cur_q.addr0[ADDR_W-1:0];
      bt_in.arg = cur_q.arg;
    end else if (close_send) begin
      bt_in.op = BT_CLOSE;
      bt_in.job.seq = park_info_q[cur_ring_q].seq;
      bt_in.job.tag = park_info_q[cur_ring_q].tag;
      bt_in.job.bt_base = park_info_q[cur_ring_q].base;
      bt_in.arg = park_info_q[cur_ring_q].arg;
    end else if (fork_send) begin
      bt_in.op = BT_FORK;
      bt_in.job.seq = park_info_q[cur_ring_q].seq;
      bt_in.job.tag = park_info_q[cur_ring_q].tag;
      bt_in.job.bt_base = park_info_q[cur_ring_q].base;
      bt_in.arg = park_info_q[cur_ring_q].arg;
      bt_in.seq2 = park_info_q[cur_ring_q].seq2;
      bt_in.base2 = park_info_q[cur_ring_q].base2;
    end else if (flip_send) begin
      bt_in.op = BT_FLIP;
      bt_in.job.epoch = new_epoch_q;
      bt_in.job.tag = cur_q.tag;
      bt_in.layers = layers_q;
    end
  end

  // Records: results at admission, control completions and commit acknowledgements
  always_comb begin
    rec_in = '0;
    rec_in.rec.ring = 8'(cur_ring_q);
    rec_in.rec.epoch = epoch_i;
    unique case (state_q)
      S_ACK: begin
        rec_in.kind = REC_ACK;
        rec_in.rec.status = ST_OK;
        rec_in.rec.opcode = park_info_q[cur_ring_q].opcode;
        rec_in.rec.tag = park_info_q[cur_ring_q].tag;
        rec_in.rec.seq = 16'(park_info_q[cur_ring_q].seq);
        rec_in.rec.arg = park_info_q[cur_ring_q].arg;
        rec_in.rec.epoch = park_info_q[cur_ring_q].epoch;
      end
      S_CTRL: begin
        rec_in.kind = REC_CONTROL;
        rec_in.rec.status = ctrl.status;
        rec_in.rec.opcode = park_info_q[cur_ring_q].opcode;
        rec_in.rec.tag = park_info_q[cur_ring_q].tag;
        rec_in.rec.seq = 16'(park_info_q[cur_ring_q].seq);
        rec_in.rec.arg = park_info_q[cur_ring_q].arg;
        rec_in.rec.epoch = park_info_q[cur_ring_q].epoch;
        if ((park_q[cur_ring_q] == P_OPEN) || (park_q[cur_ring_q] == P_FORK)) begin
          rec_in.rec.pages_new = ctrl.pages;
        end else begin
          rec_in.rec.pages_freed = ctrl.pages;
        end
      end
      S_FORK_FAIL: begin
        rec_in.kind = REC_CONTROL;
        rec_in.rec.status = ST_RETRY;
        rec_in.rec.opcode = park_info_q[cur_ring_q].opcode;
        rec_in.rec.tag = park_info_q[cur_ring_q].tag;
        rec_in.rec.seq = 16'(park_info_q[cur_ring_q].seq);
        rec_in.rec.arg = park_info_q[cur_ring_q].arg;
        rec_in.rec.epoch = park_info_q[cur_ring_q].epoch;
      end
      default: begin
        rec_in.kind = REC_IMMEDIATE;
        rec_in.rec.status = status_q;
        rec_in.rec.opcode = cur_q.opcode;
        rec_in.rec.tag = cur_q.tag;
        rec_in.rec.seq = cur_q.seq;
        rec_in.rec.arg = cur_q.arg;
      end
    endcase
  end

  // Parked control commands
  // Count records owed on the bypass path per ring. A control command holds its ring until
  // its record, and every record ahead of it on that path, has been written.
  logic [RINGS-1:0][REC_CNT_W-1:0] rec_owed_q;
  logic [RINGS-1:0] fin_ready;
  logic rec_done;

  assign rec_done = cpl_done_valid_i && !cpl_done_i.has_job;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_owed_q <= '0;
    end else begin
      for (int r = 0; r < RINGS; r++) begin
        logic up;
        logic down;
        up   = rec_push && (cur_ring_q == RING_W'(r));
        down = rec_done && (cpl_done_i.ring == RING_W'(r));
        if (up && !down) rec_owed_q[r] <= rec_owed_q[r] + 1'b1;
        else if (down && !up) rec_owed_q[r] <= rec_owed_q[r] - 1'b1;
      end
    end
  end

  // Finish one parked command a cycle
  always_comb begin
    fin_valid = 1'b0;
    fin_ring  = '0;
    for (int r = RINGS - 1; r >= 0; r--) begin
      fin_ready[r] = (park_q[r] == P_REC) && (rec_owed_q[r] == '0);
      if (fin_ready[r]) begin
        fin_valid = 1'b1;
        fin_ring  = RING_W'(r);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int r = 0; r < RINGS; r++) park_q[r] <= P_NONE;
      park_info_q <= '0;
      park_guard_q <= '0;
      park_drained_q <= '0;
      commit_active_q <= 1'b0;
      fence_q <= 1'b0;
    end else begin
      for (int r = 0; r < RINGS; r++) begin
        park_drained_q[r] <= (park_q[r] == P_DRAIN) && drained[r];
        if (park_guard_q[r] != '0) park_guard_q[r] <= park_guard_q[r] - 1'b1;
      end

      // Set aside the command that holds its ring
      if (open_send || close_park || fork_park || flip_send || fence_park ||
          (rec_send && is_control(cur_q.opcode))) begin
        park_info_q[cur_ring_q].opcode <= cur_q.opcode;
        park_info_q[cur_ring_q].seq <= cur_seq;
        park_info_q[cur_ring_q].seq2 <= cur_seq2;
        park_info_q[cur_ring_q].base2 <= cur_q.addr0[ADDR_W-1:0];
        park_info_q[cur_ring_q].tag <= cur_q.tag;
        park_info_q[cur_ring_q].arg <= cur_q.arg;
        park_info_q[cur_ring_q].base <= (close_park || fork_park) ? base_rdata :
            cur_q.addr0[ADDR_W-1:0];
        park_info_q[cur_ring_q].epoch <= flip_send ? new_epoch_q : epoch_i;
        park_info_q[cur_ring_q].status <= status_q;
        park_info_q[cur_ring_q].act <= is_epoch_change(cur_q.opcode) ? ACT_COMMIT : ACT_NONE;
        park_info_q[cur_ring_q].reserved <= close_park ? '0 : reserve_q;
        park_info_q[cur_ring_q].held <= (close_park || fork_park) ? '0 : hold_q;
      end
      if (open_send) park_q[cur_ring_q] <= P_OPEN;
      if (close_park || fork_park) park_q[cur_ring_q] <= P_DRAIN;
      if (fork_send) begin
        park_q[cur_ring_q] <= P_FORK;
        park_info_q[cur_ring_q].reserved <= reserve_q;
      end
      if (fork_fail_send) begin
        park_q[cur_ring_q] <= P_REC;
        park_info_q[cur_ring_q].status <= ST_RETRY;
        park_info_q[cur_ring_q].act <= ACT_FORK;
      end
      if (close_send) park_q[cur_ring_q] <= P_CLOSE;
      if (fence_park) park_q[cur_ring_q] <= P_FENCE;
      if (flip_send) begin
        park_q[cur_ring_q] <= P_EPOCH;
        park_guard_q[cur_ring_q] <= 2'(EPOCH_GUARD);
      end
      if (rec_send && is_control(cur_q.opcode)) park_q[cur_ring_q] <= P_REC;
      if (ack_send) park_q[cur_ring_q] <= P_REC;
      if (ctrl_apply) begin
        park_q[cur_ring_q] <= P_REC;
        park_info_q[cur_ring_q].status <= ctrl.status;
        unique case (park_q[cur_ring_q])
          P_OPEN: park_info_q[cur_ring_q].act <= ACT_OPEN;
          P_FORK: park_info_q[cur_ring_q].act <= ACT_FORK;
          default: park_info_q[cur_ring_q].act <= ACT_CLOSE;
        endcase
      end
      if (fin_valid) park_q[fin_ring] <= P_NONE;

      if ((state_q == S_DECODE) && is_epoch_change(cur_q.opcode)) commit_active_q <= 1'b1;
      if (fin_valid && (park_info_q[fin_ring].act == ACT_COMMIT)) commit_active_q <= 1'b0;

      // No OPEN, FORK, CLOSE or ABORT starts from the hold of a window change to its go
      if (fence_park) fence_q <= 1'b1;
      if (state_q == S_GO) fence_q <= 1'b0;
    end
  end

  // Remap after a window flip
  // bt raises remap_busy only once the flip marker leaves this unit's queue, which can take long
  // behind old jobs, so a window flip counts as a remap from the go until the cycle after bt takes
  // the marker. STATUS.REMAP_BUSY shows both.
  logic flip_queued_q;
  logic flip_taken_q;
  logic flip_taken;

  assign flip_taken = bt_valid_o && bt_ready_i && (bt_req_o.op == BT_FLIP) &&
      (bt_req_o.layers != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flip_queued_q <= 1'b0;
      flip_taken_q  <= 1'b0;
    end else begin
      flip_taken_q <= flip_taken;
      if ((state_q == S_GO) && go_flip_q && (layers_q != '0)) flip_queued_q <= 1'b1;
      else if (flip_taken_q) flip_queued_q <= 1'b0;
    end
  end

  assign remap_wait = remap_busy_i || flip_queued_q;
  assign remap_pending_o = flip_queued_q;

  // Epoch tracking and idle
  logic hz_start_q;
  logic hz_epoch_q;
  logic idle_q;
  logic quiet;
  logic any_park;

  always_comb begin
    any_park = 1'b0;
    for (int r = 0; r < RINGS; r++) begin
      if (park_q[r] != P_NONE) any_park = 1'b1;
    end
  end

  assign quiet = slots_idle && (state_q == S_IDLE) && fetch_idle && !any_park && records_idle &&
      out_idle;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hz_start_q <= 1'b0;
      hz_epoch_q <= 1'b0;
      idle_q <= 1'b1;
    end else begin
      hz_start_q <= dispatch;
      if (dispatch) hz_epoch_q <= job_epoch_q[0];
      idle_q <= quiet;
    end
  end

  // Fields that other units act on
  logic unused_fields;
  assign unused_fields = ^{glb_cfg_i.kv_base, glb_cfg_i.page_16k, glb_cfg_i.num_layers,
                           glb_cfg_i.local_size, glb_cfg_i.global_size, alloc_rsp_i.released,
                           ctrl.seq, ctrl.opcode, cur_q.reserved, cur_q.seq2, seq_opening,
                           cpl_done_i.opcode, need_q.valid,
                           need_q.global_heads[RES_W-1:GLOBAL_HEADS_W]};

  assign hz_job_start_o = hz_start_q;
  assign hz_job_epoch_o = hz_epoch_q;
  assign engine_idle_o = idle_q;

  // Assertions

`ifndef SYNTHESIS
  a_snap_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      snap_req_valid_o && !snap_req_ready_i |=> snap_req_valid_o && $stable(
      snap_req_o
  ));
  a_commit_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      commit_req_valid_o && !commit_req_ready_i |=> commit_req_valid_o && $stable(
      commit_req_o
  ));
  a_alloc_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      alloc_req_valid_o && !alloc_req_ready_i |=> alloc_req_valid_o && $stable(
      alloc_req_o
  ));
  a_snap_rsp_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      snap_rsp_valid_i |-> state_q == S_SNAP_WAIT);
  a_commit_rsp_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      commit_rsp_valid_i |-> state_q == S_COMMIT_RSP);
  a_alloc_rsp_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      alloc_rsp_valid_i |-> (state_q == S_ALLOC_RSP) || (state_q == S_ALLOC_REQ) ||
      (state_q == S_RES_RSP) || (state_q == S_RES_REQ) || (state_q == S_UNRES_RSP) ||
      (state_q == S_UNRES_REQ) || (state_q == S_FORK_RSP) || (state_q == S_FORK_RES) ||
      (state_q == S_GROW_RSP) || (state_q == S_GROW_REQ) || (state_q == S_MOVE_RSP) ||
      (state_q == S_MOVE_REQ));
  a_fence_holds_seq_control :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fence_q && adm_take |-> !is_seq_control(head[adm_ring].opcode));
  a_grow_with_no_seq_control :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (state_q == S_GROW_REQ) |-> (seq_busy == '0) && !remap_busy_i);
  a_flip_with_no_seq_control :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      commit_go_valid_o && commit_go_o.flip |-> (seq_busy == '0) && !remap_busy_i);
  a_one_fence :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fence_park |-> !fence_q);
  a_flip_layers_only_from_commit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      flip_send && (layers_q != '0) |-> cur_q.opcode == OP_COMMIT);
  a_release_accepted :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (state_q == S_UNRES_RSP) && alloc_rsp_valid_i |-> alloc_rsp_i.ok);
  a_open_draws_within_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ctrl_valid && (state_q == S_IDLE) && (park_q[ctrl.ring] == P_OPEN) |->
      ctrl.hold_drawn <= park_info_q[ctrl.ring].held);
  a_open_sized :
  assert property (@(posedge clk_i) disable iff (!rst_ni) open_send |-> need_q.valid);
  a_ctrl_parked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ctrl_valid && (state_q == S_CTRL) |->
      (park_q[cur_ring_q] == P_OPEN) || (park_q[cur_ring_q] == P_CLOSE) ||
      (park_q[cur_ring_q] == P_FORK));
  a_close_drained :
  assert property (@(posedge clk_i) disable iff (!rst_ni) close_send |-> drained[cur_ring_q]);
  a_fork_drained :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fork_send |-> drained[cur_ring_q]);
  a_fork_parked_on_drain :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (state_q == S_FORK_NEED) |-> (park_q[cur_ring_q] == P_DRAIN) &&
      (park_info_q[cur_ring_q].opcode == OP_FORK));
  a_rec_owed_never_negative :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rec_done |-> rec_owed_q[cpl_done_i.ring] != '0);
  a_one_bt_push :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {dispatch, open_send, close_send, flip_send, fork_send}
  ));
  a_one_record_push :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {rec_send, ctrl_apply, ack_send, fork_fail_send}
  ));
  a_parked_ring_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) adm_take |-> park_q[adm_ring] == P_NONE);
  a_one_commit_at_a_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      adm_take && (head[adm_ring].opcode == OP_COMMIT) |-> !commit_active_q);
  a_quiet_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !bt_valid_o && !rec_valid_o && !snap_req_valid_o);
`endif

endmodule
