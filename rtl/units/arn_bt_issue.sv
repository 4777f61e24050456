// Lookup side of block-table work

module arn_bt_issue #(
    parameter type job_t = arn_pkg::bt_job_t,
    parameter int unsigned USER_W = 29
) (
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    // Work at the head of the queue
    input  logic                                         req_valid_i,
    input  arn_pkg::bt_op_e                              req_op_i,
    input  job_t                                         req_job_i,
    input  logic                                         req_first_i,
    input  logic                                         req_tail_only_i,
    input  logic                                         req_pass_only_i,
    input  logic                                         req_span_i,
    input  logic               [     arn_pkg::POS_W-1:0] req_lo_pos_i,
    input  logic               [    arn_pkg::ADDR_W-1:0] req_table_i,
    output logic                                         req_pop_o,
    output logic                                         job_go_o,
    output logic                                         flip_take_o,
    output logic                                         ctrl_wait_o,
    output logic               [  arn_pkg::STATUS_W-1:0] remap_status_o,
    // Emission side
    input  logic                                         job_in_ready_i,
    input  logic                                         job_valid_i,
    input  logic                                         emit_idle_i,
    input  logic                                         dec_post_i,
    input  logic                                         dec_write_i,
    input  arn_pkg::bt_entry_t                           dec_entry_i,
    input  logic                                         dec_header_i,
    // Translation cache
    output logic                                         acc_valid_o,
    input  logic                                         acc_ready_i,
    output logic                                         acc_write_o,
    output logic                                         acc_start_o,
    output logic               [     arn_pkg::SEQ_W-1:0] acc_seq_o,
    output logic               [   arn_pkg::LAYER_W-1:0] acc_layer_o,
    output logic               [     arn_pkg::KVH_W-1:0] acc_kv_head_o,
    output logic               [   arn_pkg::LPAGE_W-1:0] acc_lpage_o,
    output logic               [    arn_pkg::ADDR_W-1:0] acc_table_o,
    output arn_pkg::bt_entry_t                           acc_data_o,
    output logic               [             USER_W-1:0] acc_user_o,
    input  logic                                         cache_idle_i,
    input  logic                                         cache_wr_idle_i,
    input  logic                                         wr_done_i,
    input  logic                                         wr_done_err_i,
    // Page written into a global table
    output logic                                         note_valid_o,
    output logic               [     arn_pkg::SEQ_W-1:0] note_seq_o,
    output logic               [     arn_pkg::LPAGE_W:0] note_pages_o,
    // Walker
    output logic                                         walk_start_o,
    input  logic                                         walk_busy_i,
    input  logic                                         walk_done_i,
    // Table steps
    input  logic               [arn_pkg::LAYERS_MAX-1:0] pending_i,
    input  logic                                         sweep_want_i,
    output logic                                         step_start_o,
    output logic                                         step_job_o,
    input  logic                                         step_busy_i,
    input  logic                                         step_done_i,
    input  logic               [                   10:0] step_ring_len_i,
    input  logic               [  arn_pkg::STATUS_W-1:0] step_status_i,
    input  logic               [     arn_pkg::SEQ_W-1:0] step_seq_i,
    input  logic               [   arn_pkg::LAYER_W-1:0] step_layer_i,
    input  logic               [     arn_pkg::KVH_W-1:0] step_kv_head_i,
    // Holds the job's query and new K and V reads behind its table reads
    input  logic                                         hold_arm_i,
    output logic                                         table_hold_o
);

  import arn_pkg::*;

  localparam int unsigned RING_LEN_W = 11;
  localparam int unsigned STEP_EVERY = 4;
  localparam int unsigned STEP_CNT_W = $clog2(STEP_EVERY + 1);
  localparam int unsigned HOLD_LOOKUPS = 16;
  localparam int unsigned HOLD_CNT_W = $clog2(HOLD_LOOKUPS + 1);
  localparam int unsigned HOLD_TAIL = 2;
  localparam int unsigned JOB_WR_W = 6;

  typedef enum logic [3:0] {
    I_IDLE,
    I_RUN,
    I_WAIT_DEC,
    I_WRITE,
    I_ENTRY_WAIT,
    I_CTRL_WAIT,
    I_WALK,
    I_LOCAL_START,
    I_LOCAL_WAIT,
    I_HEADER,
    I_STEP_WAIT,
    I_STEP
  } issue_state_e;

  // Current job
  issue_state_e issue_q;
  job_t cur_q;
  logic cur_tail_only_q;
  logic cur_pass_only_q;
  logic cur_span_q;
  logic [POS_W-1:0] cur_lo_pos_q;
  logic [ADDR_W-1:0] table_q;
  logic [LPAGE_W-1:0] step_q;
  logic pass_q;
  logic flip_q;
  logic dec_valid_q;
  logic dec_write_q;
  logic issue_acc_fire;
  logic pass_done;
  logic req_pop;
  logic walk_start;
  logic job_acc_valid;
  logic job_acc_write;
  logic [LPAGE_W-1:0] job_acc_lpage;
  bt_entry_t job_acc_data;
  bt_lookup_t job_acc_tag;

  // Ring remap steps
  logic step_job_q;
  logic checked_q;
  logic [RING_LEN_W-1:0] checked_len_q;
  logic [STATUS_W-1:0] checked_status_q;
  logic [STEP_CNT_W-1:0] since_step_q;
  logic sweep_pick;
  logic job_check;
  logic step_start;
  logic step_first;
  logic pass_ok;
  logic job_go;

  // Run a walker step when idle or after a few jobs
  // The later parts of a chunk follow its first at once, under the ring length it was checked with
  logic req_cont;

  assign req_cont = req_valid_i && (req_op_i == BT_JOB) && !req_first_i;
  assign job_check = (req_op_i == BT_JOB) && req_job_i.local_job && pending_i[req_job_i.layer] &&
      !checked_q && req_first_i;
  assign sweep_pick = (issue_q == I_IDLE) && sweep_want_i && !step_busy_i && !checked_q &&
      !req_cont && (!req_valid_i || (32'(since_step_q) >= STEP_EVERY));
  assign step_start = (issue_q == I_STEP_WAIT) && (step_job_q || sweep_want_i) && !step_first &&
      !job_valid_i && emit_idle_i && cache_idle_i && cache_wr_idle_i && !walk_busy_i;

  // Serve work that arrives while a walker step waits for earlier jobs to drain, as if it had
  // come before the pick, until STEP_EVERY jobs have gone since the last step
  assign step_first = !step_job_q && req_valid_i && (32'(since_step_q) < STEP_EVERY);

  // Let jobs of other tables run beside a walker step
  // A walker step runs in the background and shares the cache and the allocator with them. Jobs
  // of its own table or of a layer still being remapped, control commands and the flip marker
  // wait until it is done.
  logic same_table;

  assign same_table = (req_job_i.seq == step_seq_i) && (req_job_i.layer == step_layer_i) &&
      (req_job_i.kv_head == step_kv_head_i);
  assign pass_ok = req_valid_i && (req_op_i == BT_JOB) &&
      !(req_job_i.local_job && pending_i[req_job_i.layer]) && !same_table;
  assign job_go = (issue_q == I_IDLE) && req_valid_i && (req_op_i == BT_JOB) && job_in_ready_i &&
      (step_busy_i ? pass_ok : (!sweep_pick && !job_check));

  // Local entry sequence
  logic local_start;
  logic local_ready;
  logic local_run;
  logic local_new_page;
  logic local_tail_sink;
  logic [LPAGE_W-1:0] local_tail_entry;
  logic [LPAGE_W-1:0] local_tail_lpage;
  logic [RING_LEN_W-1:0] local_ring_len;
  logic [RING_LEN_W-1:0] local_tail_slot;
  logic local_acc_valid;
  logic [LPAGE_W-1:0] local_acc_entry;
  logic [LPAGE_W-1:0] local_acc_lpage;
  logic local_acc_tail;
  logic local_acc_last;
  logic [ROW_W-1:0] local_acc_row_lo;
  logic [ROW_W-1:0] local_acc_row_hi;
  logic local_pass_done;
  bt_entry_t dec_entry_q;
  logic dec_header_q;

  assign local_start = (issue_q == I_LOCAL_START);

  // Take the ring length from the remap check or the window
  logic cur_len_valid_q;
  logic [RING_LEN_W-1:0] cur_len_q;
  logic [RING_LEN_W-1:0] cur_ring_len;

  assign cur_ring_len = cur_len_valid_q ? cur_len_q : ring_length(cur_q.window);
  assign local_run = (issue_q == I_LOCAL_WAIT) && local_ready;

  arn_bt_local u_local (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (local_start),
      .pos_i       (cur_q.pos),
      .lo_pos_i    (cur_lo_pos_q),
      .sinks_i     (cur_q.sinks),
      .window_i    (cur_q.window),
      .ring_len_i  (cur_ring_len),
      .ready_o     (local_ready),
      .new_page_o  (local_new_page),
      .tail_sink_o (local_tail_sink),
      .tail_entry_o(local_tail_entry),
      .tail_lpage_o(local_tail_lpage),
      .ring_len_o  (local_ring_len),
      .tail_slot_o (local_tail_slot),
      .run_i       (local_run),
      .tail_first_i(cur_q.append && !pass_q),
      .tail_only_i (cur_tail_only_q),
      .span_i      (cur_span_q),
      .acc_valid_o (local_acc_valid),
      .acc_ready_i (acc_ready_i && !walk_busy_i && (issue_q == I_RUN)),
      .acc_entry_o (local_acc_entry),
      .acc_lpage_o (local_acc_lpage),
      .acc_tail_o  (local_acc_tail),
      .acc_last_o  (local_acc_last),
      .acc_row_lo_o(local_acc_row_lo),
      .acc_row_hi_o(local_acc_row_hi),
      .pass_done_o (local_pass_done)
  );

  assign issue_acc_fire = job_acc_valid && acc_ready_i && !walk_busy_i;
  assign pass_done = cur_q.local_job ? local_pass_done : (cur_tail_only_q || (step_q == cur_q.last));

  // Build the header that a local job writes back
  bt_header_t job_header;

  always_comb begin
    job_header = '0;
    job_header.valid = 1'b1;
    job_header.ring_len = local_ring_len;
    job_header.newest_hi = cur_q.last[15:14];
    job_header.newest = local_tail_slot;
  end

  // An appending job looks up its tail entry first, so a taken entry stops the job early
  always_comb begin
    job_acc_valid = 1'b0;
    job_acc_write = 1'b0;
    job_acc_lpage = step_q;
    job_acc_data = '0;
    job_acc_tag = '0;
    job_acc_tag.pass = pass_q;
    job_acc_tag.lpage = job_acc_lpage;
    if ((issue_q == I_RUN) && cur_q.local_job) begin
      job_acc_valid = local_acc_valid;
      job_acc_lpage = local_acc_entry;
      job_acc_tag.last = local_acc_last;
      job_acc_tag.tail = local_acc_tail;
      job_acc_tag.row_lo = local_acc_row_lo;
      job_acc_tag.row_hi = local_acc_row_hi;
      job_acc_tag.lpage = local_acc_lpage;
    end else if (issue_q == I_RUN) begin
      job_acc_valid = 1'b1;
      if (cur_tail_only_q) begin
        job_acc_lpage = cur_q.last;
      end else if (cur_q.append && !pass_q) begin
        job_acc_lpage = (step_q == '0) ? cur_q.last : step_q - LPAGE_W'(1);
      end
      job_acc_tag.lpage = job_acc_lpage;
    end else if ((issue_q == I_WRITE) && (cur_q.local_job || cur_q.cow)) begin
      job_acc_valid = 1'b1;
      job_acc_write = 1'b1;
      job_acc_lpage = cur_q.local_job ? local_tail_entry : cur_q.last;
      job_acc_data  = dec_entry_q;
    end else if (issue_q == I_WRITE) begin
      job_acc_valid = 1'b1;
      job_acc_write = 1'b1;
      job_acc_lpage = cur_q.last;
      job_acc_data.valid = 1'b1;
      job_acc_data.lpage_lo = cur_q.last[13:0];
      job_acc_data.page = cur_q.tail;
    end else if (issue_q == I_HEADER) begin
      // Keep the header's newest slot current
      job_acc_valid = 1'b1;
      job_acc_write = 1'b1;
      job_acc_lpage = '0;
      job_acc_data  = bt_entry_t'(job_header);
    end
  end

  always_comb begin
    req_pop = 1'b0;
    walk_start = 1'b0;
    if ((issue_q == I_IDLE) && req_valid_i && !sweep_pick) begin
      req_pop = job_go || ((req_op_i == BT_FLIP) && !step_busy_i);
    end else if (issue_q == I_CTRL_WAIT) begin
      walk_start = !job_valid_i && emit_idle_i && cache_idle_i && cache_wr_idle_i && !walk_busy_i &&
          !step_busy_i;
      req_pop = walk_start;
    end
  end

  // Hold query and new K and V reads while a job's first lookups reach the cache
  // Assert the hold only for a job that starts at once and for lookups that the cache
  // takes, because a busy bt or a stalled cache must never hold the reads of earlier jobs.
  // A chunk holds them for its table check only, so that its passes never stall them.
  logic [HOLD_CNT_W-1:0] hold_lookups_q;
  logic [HOLD_TAIL-1:0] hold_tail_q;
  logic hold_now;
  logic cur_first_q;

  assign hold_now = (job_go && req_first_i) ||
      (((issue_q == I_LOCAL_START) || (issue_q == I_LOCAL_WAIT)) && !pass_q && cur_first_q) ||
      ((issue_q == I_RUN) && !pass_q && cur_first_q && acc_ready_i && !walk_busy_i &&
       (32'(hold_lookups_q) < HOLD_LOOKUPS));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_lookups_q <= '0;
      hold_tail_q <= '0;
    end else begin
      hold_tail_q <= {hold_tail_q[HOLD_TAIL-2:0], hold_now};
      if (job_go) begin
        hold_lookups_q <= '0;
      end else if (issue_acc_fire && (issue_q == I_RUN) && !pass_q &&
                   (32'(hold_lookups_q) < HOLD_LOOKUPS)) begin
        hold_lookups_q <= hold_lookups_q + HOLD_CNT_W'(1);
      end
    end
  end

  // Keep the hold until the last lookup's fill address is on the port
  // Only registers drive the hold, so it leaves bt a cycle after hold_now. The arrival flag
  // covers the cycle in which a job that arrived in the previous cycle starts.
  assign table_hold_o = hold_arm_i || (hold_tail_q != '0);

  // Mark the first access of each job, which the cache takes as the job's start. The later
  // parts of a chunk read their own entry writes as the second pass of one token does.
  logic opening_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      opening_q   <= 1'b0;
      cur_first_q <= 1'b1;
    end else if (job_go) begin
      opening_q   <= req_first_i;
      cur_first_q <= req_first_i;
    end else if (issue_acc_fire) begin
      opening_q <= 1'b0;
    end
  end

  // Outcome of the last entry write, which is the new ring entry while the lookup side waits for it
  logic entry_err_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) entry_err_q <= 1'b0;
    else if (wr_done_i) entry_err_q <= wr_done_err_i;
  end

  // Count the jobs' entry writes until they are answered
  // A job waits for these alone, because a walker step's writes may be in flight beside them.
  logic [JOB_WR_W-1:0] job_writes_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_writes_q <= '0;
    end else begin
      job_writes_q <= job_writes_q + JOB_WR_W'(issue_acc_fire && job_acc_write) -
          JOB_WR_W'(wr_done_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_q <= I_IDLE;
      cur_q <= '0;
      cur_tail_only_q <= 1'b0;
      cur_pass_only_q <= 1'b0;
      cur_span_q <= 1'b0;
      cur_lo_pos_q <= '0;
      table_q <= '0;
      step_q <= '0;
      pass_q <= 1'b0;
      flip_q <= 1'b0;
      step_job_q <= 1'b0;
      checked_q <= 1'b0;
      checked_len_q <= '0;
      checked_status_q <= ST_OK;
      cur_len_valid_q <= 1'b0;
      cur_len_q <= '0;
      since_step_q <= '0;
    end else begin
      // Count the jobs since the walker's last step
      if (step_done_i && !step_job_q) begin
        since_step_q <= '0;
      end else if (job_go && !step_busy_i && (32'(since_step_q) < STEP_EVERY)) begin
        since_step_q <= since_step_q + STEP_CNT_W'(1);
      end

      unique case (issue_q)
        I_IDLE: begin
          if (sweep_pick) begin
            step_job_q <= 1'b0;
            issue_q <= I_STEP_WAIT;
          end else if (req_valid_i && !step_busy_i) begin
            if ((req_op_i == BT_JOB) && job_check) begin
              // Check the table length on a pending layer
              step_job_q <= 1'b1;
              issue_q <= I_STEP_WAIT;
            end else if (req_op_i == BT_FLIP) begin
              flip_q <= !flip_q;
            end else if (req_op_i != BT_JOB) begin
              issue_q <= I_CTRL_WAIT;
            end
          end

          // Place the table and hand the job to the emission side
          if (job_go) begin
            cur_q <= req_job_i;
            cur_tail_only_q <= req_tail_only_i;
            cur_pass_only_q <= req_pass_only_i;
            cur_span_q <= req_span_i;
            cur_lo_pos_q <= req_lo_pos_i;
            if (req_first_i) begin
              cur_len_valid_q <= checked_q;
              cur_len_q <= checked_len_q;
            end
            checked_q <= 1'b0;
            table_q <= req_table_i;
            step_q <= '0;
            pass_q <= 1'b0;
            issue_q <= req_job_i.local_job ? I_LOCAL_START : I_RUN;
          end
        end

        I_RUN: begin
          if (issue_acc_fire) begin
            step_q <= step_q + LPAGE_W'(1);
            if (pass_done) begin
              step_q <= '0;
              if (!pass_q && (cur_q.append || cur_q.cow)) begin
                issue_q <= I_WAIT_DEC;
              end else if (!pass_q && cur_q.two_pass) begin
                pass_q <= 1'b1;
                if (cur_q.local_job) issue_q <= I_LOCAL_WAIT;
              end else begin
                issue_q <= I_IDLE;
              end
            end
          end
        end

        // Write the new tail entry before any later lookup can see the table
        I_WAIT_DEC: begin
          if (dec_valid_q) begin
            if (dec_write_q) begin
              issue_q <= I_WRITE;
            end else if (cur_q.two_pass) begin
              pass_q  <= 1'b1;
              issue_q <= cur_q.local_job ? I_LOCAL_WAIT : I_RUN;
            end else begin
              issue_q <= I_IDLE;
            end
          end
        end

        I_WRITE, I_HEADER: begin
          if (issue_acc_fire) begin
            if ((issue_q == I_WRITE) && cur_q.local_job && dec_header_q) begin
              issue_q <= I_ENTRY_WAIT;
            end else if (cur_q.two_pass) begin
              pass_q  <= 1'b1;
              issue_q <= cur_q.local_job ? I_LOCAL_WAIT : I_RUN;
            end else begin
              issue_q <= I_IDLE;
            end
          end
        end

        // Move NEWEST only once the new ring entry has been written
        I_ENTRY_WAIT: begin
          if (job_writes_q == '0) begin
            if (!entry_err_q) begin
              issue_q <= I_HEADER;
            end else if (cur_q.two_pass) begin
              pass_q  <= 1'b1;
              issue_q <= I_LOCAL_WAIT;
            end else begin
              issue_q <= I_IDLE;
            end
          end
        end

        // Work out the window, then run each pass over the local entries
        I_LOCAL_START: issue_q <= I_LOCAL_WAIT;

        I_LOCAL_WAIT: begin
          if (local_ready) issue_q <= I_RUN;
        end

        I_CTRL_WAIT: begin
          if (walk_start) issue_q <= I_WALK;
        end

        // Start the step once earlier jobs drain, and leave a walker step in the background
        I_STEP_WAIT: begin
          if (!step_job_q && (!sweep_want_i || step_first)) issue_q <= I_IDLE;
          else if (step_start) issue_q <= step_job_q ? I_STEP : I_IDLE;
        end

        // Take the ring length that the job's own step leaves
        I_STEP: begin
          if (step_done_i) begin
            issue_q <= I_IDLE;
            checked_q <= 1'b1;
            checked_len_q <= step_ring_len_i;
            checked_status_q <= step_status_i;
          end
        end

        default: begin
          if (walk_done_i) issue_q <= I_IDLE;
        end
      endcase
    end
  end

  // Append decision from the emission side
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dec_valid_q  <= 1'b0;
      dec_write_q  <= 1'b0;
      dec_entry_q  <= '0;
      dec_header_q <= 1'b0;
    end else if (dec_post_i) begin
      dec_valid_q  <= 1'b1;
      dec_write_q  <= dec_write_i;
      dec_entry_q  <= dec_entry_i;
      dec_header_q <= dec_header_i;
    end else if (issue_q == I_WAIT_DEC) begin
      dec_valid_q <= 1'b0;
    end
  end

  // Outputs
  assign req_pop_o = req_pop;
  assign job_go_o = job_go;
  assign flip_take_o = req_pop && (issue_q == I_IDLE) && (req_op_i == BT_FLIP);
  assign ctrl_wait_o = (issue_q == I_CTRL_WAIT);
  assign remap_status_o = checked_q ? checked_status_q : ST_OK;
  assign walk_start_o = walk_start;
  assign step_start_o = step_start;
  assign step_job_o = step_job_q;
  assign acc_valid_o = job_acc_valid;
  assign acc_write_o = job_acc_write;
  assign acc_start_o = opening_q;
  assign acc_seq_o = cur_q.seq;
  assign acc_layer_o = cur_q.layer;
  assign acc_kv_head_o = cur_q.kv_head;
  assign acc_lpage_o = job_acc_lpage;
  assign acc_table_o = table_q;
  assign acc_data_o = job_acc_data;
  assign acc_user_o = job_acc_tag;
  assign note_valid_o = issue_acc_fire && (issue_q == I_WRITE) && !cur_q.local_job;
  assign note_seq_o = cur_q.seq;
  assign note_pages_o = (LPAGE_W + 1)'(cur_q.last) + (LPAGE_W + 1)'(1);

  // Unused fields
  logic unused;
  assign unused = ^{flip_q, cur_q.slot, cur_q.fmt, cur_q.tail_valid, cur_q.sink, cur_q.spare_valid,
                    cur_q.spare, cur_q.remap_status, local_new_page, local_tail_sink,
                    local_tail_lpage};

`ifndef SYNTHESIS
  a_start_is_lookup :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      issue_acc_fire && opening_q |-> !job_acc_write);
  a_decision_awaited :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dec_post_i |-> !dec_valid_q && (issue_q == I_WAIT_DEC));
  a_ctrl_done_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni) walk_done_i |-> issue_q == I_WALK);
  a_local_new_page :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (issue_q == I_RUN) && cur_q.local_job && !cur_pass_only_q |-> local_new_page == cur_q.append);
  a_local_tail :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (issue_q == I_RUN) && cur_q.local_job |-> (local_tail_sink == cur_q.sink) &&
      (local_tail_lpage == cur_q.last));
  a_entry_wait_local :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (issue_q == I_ENTRY_WAIT) |-> cur_q.local_job && !cur_q.sink && !walk_busy_i &&
      !(step_busy_i && step_job_q));
  a_one_entry_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (issue_q == I_HEADER) |-> cur_q.local_job && !cur_q.sink);
  a_step_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      step_busy_i && step_job_q |-> !job_valid_i && !walk_busy_i && (issue_q == I_STEP));
  a_step_not_walk :
  assert property (@(posedge clk_i) disable iff (!rst_ni) step_busy_i |-> !walk_busy_i);
  a_no_command_under_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni) walk_start |-> !step_busy_i);
  a_no_flip_under_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flip_take_o |-> !step_busy_i);
  a_pass_other_table :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      job_go && step_busy_i |-> !same_table && !(req_job_i.local_job && pending_i[req_job_i.layer]));
  a_pass_walker_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni) job_go && step_busy_i |-> !step_job_q);
  a_job_write_answers :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_done_i |-> job_writes_q != '0);
  a_step_after_jobs :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      step_start |-> emit_idle_i && cache_wr_idle_i);
  a_chunk_one_pass :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (issue_q == I_RUN) && (cur_tail_only_q || cur_pass_only_q) |->
      !cur_q.two_pass && !(cur_pass_only_q && (cur_q.append || cur_q.cow)));
  a_chunk_runs_on :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_cont |-> !step_start);
  a_checked_job_next :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      checked_q |-> (req_valid_i && (req_op_i == BT_JOB)) || (issue_q == I_STEP));
`endif

endmodule
