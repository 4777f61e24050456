// Dispatch and record queues

module arn_cmd_out #(
    parameter int unsigned OUT_DEPTH  = 2,
    parameter int unsigned CTRL_DEPTH = 8
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    // Pushes from the admission sequencer
    input  logic                bt_push_i,
    output logic                bt_room_o,
    output logic                marker_room_o,
    input  arn_pkg::bt_req_t    bt_i,
    input  logic                job_push_i,
    output logic                job_room_o,
    input  arn_pkg::job_t       job_i,
    input  logic                rec_push_i,
    output logic                rec_room_o,
    input  arn_pkg::rec_req_t   rec_i,
    // Streams out
    output logic                bt_valid_o,
    input  logic                bt_ready_i,
    output arn_pkg::bt_req_t    bt_req_o,
    output logic                app_valid_o,
    input  logic                app_ready_i,
    output arn_pkg::job_t       app_job_o,
    output logic                qk_valid_o,
    input  logic                qk_ready_i,
    output arn_pkg::job_t       qk_job_o,
    output logic                mrg_valid_o,
    input  logic                mrg_ready_i,
    output arn_pkg::job_t       mrg_job_o,
    output logic                rec_valid_o,
    input  logic                rec_ready_i,
    output arn_pkg::rec_req_t   rec_o,
    // Control completions from bt
    input  logic                ctrl_done_valid_i,
    input  arn_pkg::ctrl_done_t ctrl_done_i,
    input  logic                ctrl_send_i,
    output logic                ctrl_room_o,
    output logic                ctrl_valid_o,
    input  logic                ctrl_pop_i,
    output arn_pkg::ctrl_done_t ctrl_o,
    output logic                idle_o
);

  import arn_pkg::*;

  localparam int unsigned OUT_CNT_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned CTRL_CNT_W = $clog2(CTRL_DEPTH + 1);

  logic app_room;
  logic qk_room;
  logic mrg_room;
  logic ctrl_in_ready;
  logic [OUT_CNT_W-1:0] bt_count;
  logic marker_push;
  logic marker_pop;
  logic marker_q;
  logic [OUT_CNT_W-1:0] app_count;
  logic [OUT_CNT_W-1:0] qk_count;
  logic [OUT_CNT_W-1:0] mrg_count;
  logic [OUT_CNT_W-1:0] rec_count;
  logic [CTRL_CNT_W-1:0] ctrl_pending_q;

  // A job goes to all three job queues in one step
  assign job_room_o = app_room && qk_room && mrg_room;

  // Keep a place of its own for the epoch marker
  // A marker that waited for the place of a job would hold that job, and every later job of
  // other rings, for as long as the block-table stage takes for a job. The marker therefore
  // waits in its own register with the count of queued requests ahead of it, and leaves when
  // they have left. At most one marker waits at a time.
  bt_req_t marker_data_q;
  logic [OUT_CNT_W-1:0] marker_ahead_q;
  logic marker_out;
  logic bt_fifo_valid;
  logic bt_fifo_ready;
  logic bt_fifo_push;
  bt_req_t bt_fifo_data;

  assign marker_push = bt_push_i && (bt_i.op == BT_FLIP);
  assign marker_out = marker_q && (marker_ahead_q == '0);
  assign marker_pop = marker_out && bt_ready_i;
  assign marker_room_o = !marker_q;
  assign bt_fifo_push = bt_push_i && !marker_push;
  assign bt_fifo_ready = bt_ready_i && !marker_out;
  assign bt_valid_o = marker_out || bt_fifo_valid;
  assign bt_req_o = marker_out ? marker_data_q : bt_fifo_data;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      marker_q <= 1'b0;
      marker_ahead_q <= '0;
      marker_data_q <= '0;
    end else begin
      if (marker_push) begin
        marker_q <= 1'b1;
        marker_ahead_q <= bt_count - OUT_CNT_W'(bt_fifo_valid && bt_fifo_ready);
        marker_data_q <= bt_i;
      end else if (marker_pop) begin
        marker_q <= 1'b0;
      end else if (marker_q && bt_fifo_valid && bt_fifo_ready) begin
        marker_ahead_q <= marker_ahead_q - 1'b1;
      end
    end
  end

  arn_fifo #(
      .T    (bt_req_t),
      .DEPTH(OUT_DEPTH)
  ) u_bt_q (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (bt_fifo_push),
      .in_ready_o (bt_room_o),
      .in_data_i  (bt_i),
      .out_valid_o(bt_fifo_valid),
      .out_ready_i(bt_fifo_ready),
      .out_data_o (bt_fifo_data),
      .count_o    (bt_count)
  );

  // Job queues of app, qk and mrg
  // The three take every job in the same push, so they share one store and keep only their own
  // read pointers and counts. Each behaves as a FIFO of OUT_DEPTH entries of its own.
  localparam int unsigned JOB_READERS = 3;
  localparam int unsigned JOB_PTR_W = (OUT_DEPTH > 1) ? $clog2(OUT_DEPTH) : 1;

  job_t job_mem_q[2**JOB_PTR_W];
  logic [JOB_PTR_W-1:0] job_wr_ptr_q;
  logic [JOB_READERS-1:0][JOB_PTR_W-1:0] job_rd_ptr_q;
  logic [JOB_READERS-1:0][OUT_CNT_W-1:0] job_count_q;
  logic [JOB_READERS-1:0] job_room;
  logic [JOB_READERS-1:0] job_valid;
  logic [JOB_READERS-1:0] job_ready;
  logic [JOB_READERS-1:0] job_pop;
  logic job_store;

  assign job_ready = {mrg_ready_i, qk_ready_i, app_ready_i};
  assign job_store = job_push_i && job_room_o;

  for (genvar q = 0; q < JOB_READERS; q++) begin : g_job_reader
    assign job_room[q]  = (job_count_q[q] != OUT_CNT_W'(OUT_DEPTH));
    assign job_valid[q] = (job_count_q[q] != '0);
    assign job_pop[q]   = job_valid[q] && job_ready[q];
  end

  // Advance the pointers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_wr_ptr_q <= '0;
      job_rd_ptr_q <= '0;
      job_count_q  <= '0;
    end else begin
      if (job_store) begin
        job_wr_ptr_q <= (job_wr_ptr_q == JOB_PTR_W'(OUT_DEPTH - 1)) ? '0 : job_wr_ptr_q + 1'b1;
      end
      for (int q = 0; q < JOB_READERS; q++) begin
        if (job_pop[q]) begin
          job_rd_ptr_q[q] <= (job_rd_ptr_q[q] == JOB_PTR_W'(OUT_DEPTH - 1)) ? '0 :
              job_rd_ptr_q[q] + 1'b1;
        end
        job_count_q[q] <= job_count_q[q] + OUT_CNT_W'(job_store) - OUT_CNT_W'(job_pop[q]);
      end
    end
  end

  // Store the jobs; data needs no reset
  always_ff @(posedge clk_i) begin
    if (job_store) job_mem_q[job_wr_ptr_q] <= job_i;
  end

  assign app_room = job_room[0];
  assign qk_room = job_room[1];
  assign mrg_room = job_room[2];
  assign app_valid_o = job_valid[0];
  assign qk_valid_o = job_valid[1];
  assign mrg_valid_o = job_valid[2];
  assign app_job_o = job_mem_q[job_rd_ptr_q[0]];
  assign qk_job_o = job_mem_q[job_rd_ptr_q[1]];
  assign mrg_job_o = job_mem_q[job_rd_ptr_q[2]];
  assign app_count = job_count_q[0];
  assign qk_count = job_count_q[1];
  assign mrg_count = job_count_q[2];

  arn_fifo #(
      .T    (rec_req_t),
      .DEPTH(OUT_DEPTH)
  ) u_rec_q (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (rec_push_i),
      .in_ready_o (rec_room_o),
      .in_data_i  (rec_i),
      .out_valid_o(rec_valid_o),
      .out_ready_i(rec_ready_i),
      .out_data_o (rec_o),
      .count_o    (rec_count)
  );

  // Control completions have no ready, so commands sent to bt are capped at the queue depth
  arn_fifo #(
      .T    (ctrl_done_t),
      .DEPTH(CTRL_DEPTH)
  ) u_ctrl_q (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (ctrl_done_valid_i),
      .in_ready_o (ctrl_in_ready),
      .in_data_i  (ctrl_done_i),
      .out_valid_o(ctrl_valid_o),
      .out_ready_i(ctrl_pop_i),
      .out_data_o (ctrl_o),
      .count_o    ()
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) ctrl_pending_q <= '0;
    else ctrl_pending_q <= ctrl_pending_q + CTRL_CNT_W'(ctrl_send_i) - CTRL_CNT_W'(ctrl_pop_i);
  end

  assign ctrl_room_o = (ctrl_pending_q < CTRL_CNT_W'(CTRL_DEPTH));
  assign idle_o = (bt_count == '0) && !marker_q && (app_count == '0) && (qk_count == '0) &&
      (mrg_count == '0) && (rec_count == '0) && (ctrl_pending_q == '0);

`ifndef SYNTHESIS
  a_ctrl_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ctrl_done_valid_i |-> ctrl_in_ready && (ctrl_pending_q != '0));
  a_job_queues_together :
  assert property (@(posedge clk_i) disable iff (!rst_ni) job_push_i |-> job_room_o && bt_room_o);
  a_push_with_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rec_push_i |-> rec_room_o);
  a_job_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (job_count_q[0] <= OUT_CNT_W'(OUT_DEPTH)) && (job_count_q[1] <= OUT_CNT_W'(OUT_DEPTH)) &&
      (job_count_q[2] <= OUT_CNT_W'(OUT_DEPTH)));
  a_job_stable_out :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (app_valid_o && !app_ready_i |=> app_valid_o && $stable(
      app_job_o
  )) and(qk_valid_o && !qk_ready_i |=> qk_valid_o && $stable(
      qk_job_o
  )) and(mrg_valid_o && !mrg_ready_i |=> mrg_valid_o && $stable(
      mrg_job_o
  )));
  a_marker_own_place :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (bt_push_i && (bt_i.op != BT_FLIP) |-> bt_room_o) and (marker_push |-> marker_room_o));
  a_marker_behind_its_queue :
  assert property (@(posedge clk_i) disable iff (!rst_ni) marker_q |-> marker_ahead_q <= bt_count);
  a_marker_holds_no_job_place :
  assert property (@(posedge clk_i) disable iff (!rst_ni) marker_push |-> !bt_fifo_push);
  a_pop_only_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ctrl_pop_i |-> ctrl_valid_o);
`endif

endmodule
