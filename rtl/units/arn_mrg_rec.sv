// Completion records and reports

module arn_mrg_rec #(
    parameter type cpl_entry_t = logic,
    parameter type rec_info_t = logic,
    parameter int unsigned CPL_DEPTH = 8,
    parameter int unsigned RINGS = 1 << arn_pkg::RING_W
) (
    input logic clk_i,
    input logic rst_ni,
    input arn_pkg::ring_cfg_t [RINGS-1:0] ring_cfg_i,
    // Jobs whose output is queued
    input logic cpl_valid_i,
    output logic cpl_ready_o,
    input cpl_entry_t cpl_i,
    // Output write responses, one fence per job
    input logic fence_done_i,
    input logic fence_err_i,
    // Records from cmd
    input logic rec_valid_i,
    output logic rec_ready_o,
    input arn_pkg::rec_req_t rec_i,
    // Record to the write engine
    output logic rq_valid_o,
    input logic rq_ready_i,
    output logic [arn_pkg::ADDR_W-1:0] rq_addr_o,
    output arn_pkg::cpl_rec_t rq_data_o,
    output rec_info_t rq_info_o,
    // Record write responses
    input logic rec_done_i,
    input logic rec_err_i,
    input rec_info_t rec_done_info_i,
    // Reports
    output logic cpl_done_valid_o,
    output arn_pkg::cpl_done_t cpl_done_o,
    output logic hz_job_done_o,
    output logic hz_job_epoch_o,
    output logic err_evt_valid_o,
    output arn_pkg::err_evt_t err_evt_o
);

  import arn_pkg::*;

  localparam int unsigned REC_SHIFT = $clog2($bits(cpl_rec_t) / 8);
  localparam int unsigned RING_SIZE_W = $bits(ring_cfg_i[0].size_log2);

  logic run_q;
  cpl_entry_t cpl_head;
  logic cpl_valid;
  logic cpl_pop;
  logic bdone_valid;
  logic bdone_pop;
  logic bdone_err;
  logic bdone_room;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) run_q <= 1'b0;
    else run_q <= 1'b1;
  end

  // Hold finished jobs until their output is acknowledged
  arn_fifo #(
      .T    (cpl_entry_t),
      .DEPTH(CPL_DEPTH)
  ) u_cpl_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (cpl_valid_i),
      .in_ready_o (cpl_ready_o),
      .in_data_i  (cpl_i),
      .out_valid_o(cpl_valid),
      .out_ready_i(cpl_pop),
      .out_data_o (cpl_head),
      .count_o    ()
  );

  // One fence per job, so this FIFO never holds more than the completion FIFO
  // A fence that finds the FIFO empty is used in its own cycle and queued only if its job's
  // record is not picked then.
  logic bdone_q_valid;
  logic bdone_q_err;
  logic bdone_push;

  arn_fifo #(
      .T    (logic),
      .DEPTH(CPL_DEPTH)
  ) u_bdone_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (bdone_push),
      .in_ready_o (bdone_room),
      .in_data_i  (fence_err_i),
      .out_valid_o(bdone_q_valid),
      .out_ready_i(bdone_pop && bdone_q_valid),
      .out_data_o (bdone_q_err),
      .count_o    ()
  );

  assign bdone_valid = bdone_q_valid || fence_done_i;
  assign bdone_err   = bdone_q_valid ? bdone_q_err : fence_err_i;
  assign bdone_push  = fence_done_i && !(bdone_pop && !bdone_q_valid);

  // Pick the next record and its ring slot
  logic rq_valid_q;
  logic [ADDR_W-1:0] rq_addr_q;
  cpl_rec_t rq_data_q;
  rec_info_t rq_info_q;
  logic prefer_job_q;
  logic job_rec_ready;
  logic pick_job;
  logic pick_rec;
  logic [RING_IDX_W-1:0] ring_idx_q[RINGS];
  logic [RING_W-1:0] pick_ring;
  logic [ADDR_W-1:0] pick_addr;
  cpl_rec_t pick_data;
  rec_info_t pick_info;
  logic [STATUS_W-1:0] job_rec_status;

  assign job_rec_ready = cpl_valid && bdone_valid;
  assign pick_job = !rq_valid_q && job_rec_ready && (prefer_job_q || !rec_valid_i);
  assign rec_ready_o = run_q && !rq_valid_q && !(job_rec_ready && prefer_job_q);
  assign pick_rec = rec_valid_i && rec_ready_o;
  assign cpl_pop = pick_job;
  assign bdone_pop = pick_job;

  // Keep each ring's next record address and phase in registers, formed from
  // copies of the ring's settings and from its index of the cycle before.
  // Picks are at least two cycles apart, so a pick always finds the address
  // of the ring's index. A change of the settings reaches the records two
  // cycles late, long before a record can follow the register write.
  logic [RINGS-1:0][ADDR_W-1:0] cq_base_q;
  logic [RINGS-1:0][RING_SIZE_W-1:0] size_log2_q;
  logic [RINGS-1:0][ADDR_W-1:0] slot_addr_q;
  logic [RINGS-1:0] phase_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cq_base_q <= '0;
      size_log2_q <= '0;
      slot_addr_q <= '0;
      phase_q <= '0;
    end else begin
      for (int r = 0; r < RINGS; r++) begin
        logic [RING_IDX_W-1:0] mask;
        cq_base_q[r]   <= ring_cfg_i[r].cq_base;
        size_log2_q[r] <= ring_cfg_i[r].size_log2;
        mask = ~({RING_IDX_W{1'b1}} << size_log2_q[r]);
        slot_addr_q[r] <= cq_base_q[r] + (ADDR_W'(ring_idx_q[r] & mask) << REC_SHIFT);
        phase_q[r] <= ring_idx_q[r][size_log2_q[r]];
      end
    end
  end

  assign pick_ring = pick_job ? cpl_head.ring : rec_i.rec.ring[RING_W-1:0];
  assign pick_addr = slot_addr_q[pick_ring];

  // A write error counts only when the job had no earlier failure
  assign job_rec_status = (cpl_head.status != ST_OK) ? cpl_head.status :
      (bdone_err ? ST_WRITE_ERR : ST_OK);

  always_comb begin
    pick_data = '0;
    pick_info = '0;
    if (pick_job) begin
      pick_data.status = job_rec_status;
      pick_data.opcode = OP_JOB;
      pick_data.ring[RING_W-1:0] = cpl_head.ring;
      pick_data.tag = cpl_head.tag;
      pick_data.seq[SEQ_W-1:0] = cpl_head.seq;
      pick_data.epoch = cpl_head.epoch;
      pick_data.arg[POS_W-1:0] = cpl_head.pos;
      pick_data.pages_read = cpl_head.pages_read;
      pick_data.pages_new = cpl_head.pages_new;
      pick_data.pages_freed = cpl_head.pages_freed;
      pick_info.has_job = 1'b1;
      pick_info.job = cpl_head.slot;
      pick_info.seq = cpl_head.seq;
      pick_info.opcode = OP_JOB;
      pick_info.status = job_rec_status;
      pick_info.is_job = 1'b1;
      pick_info.epoch_lsb = cpl_head.epoch[0];
      pick_info.tag = cpl_head.tag;
    end else begin
      pick_data = rec_i.rec;
      pick_info.has_job = rec_i.has_job;
      pick_info.job = rec_i.job;
      pick_info.seq = rec_i.rec.seq[SEQ_W-1:0];
      pick_info.opcode = rec_i.rec.opcode;
      pick_info.status = rec_i.rec.status;
      pick_info.is_job = 1'b0;
      pick_info.epoch_lsb = rec_i.rec.epoch[0];
      pick_info.tag = rec_i.rec.tag;
    end
    pick_data.flags[CPL_FLAG_PHASE] = phase_q[pick_ring];
    pick_info.ring = pick_ring;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rq_valid_q   <= 1'b0;
      prefer_job_q <= 1'b1;
      for (int r = 0; r < RINGS; r++) ring_idx_q[r] <= '0;
    end else begin
      if (pick_job || pick_rec) rq_valid_q <= 1'b1;
      else if (rq_ready_i) rq_valid_q <= 1'b0;
      if (pick_job) prefer_job_q <= 1'b0;
      else if (pick_rec) prefer_job_q <= 1'b1;
      for (int r = 0; r < RINGS; r++) begin
        if (ring_cfg_i[r].reset_req) ring_idx_q[r] <= '0;
        else if ((pick_job || pick_rec) && (pick_ring == RING_W'(r))) begin
          ring_idx_q[r] <= ring_idx_q[r] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (pick_job || pick_rec) begin
      rq_addr_q <= pick_addr;
      rq_data_q <= pick_data;
      rq_info_q <= pick_info;
    end
  end

  logic done_valid_q;
  cpl_done_t done_q;
  logic hz_done_q;
  logic hz_epoch_q;
  logic err_valid_q;
  err_evt_t err_q;
  logic [STATUS_W-1:0] final_status;

  // A failed record write halts its ring in cmd and leaves the record's own status alone
  assign final_status = rec_done_info_i.status;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_valid_q <= 1'b0;
      hz_done_q <= 1'b0;
      hz_epoch_q <= 1'b0;
      err_valid_q <= 1'b0;
      done_q <= '0;
      err_q <= '0;
    end else begin
      done_valid_q <= rec_done_i;
      hz_done_q <= rec_done_i && rec_done_info_i.is_job;
      err_valid_q <= rec_done_i && (final_status != ST_OK) && (final_status != ST_RETRY) &&
          (final_status != ST_ABORTED);
      if (rec_done_i) begin
        hz_epoch_q <= rec_done_info_i.epoch_lsb;
        done_q.ring <= rec_done_info_i.ring;
        done_q.has_job <= rec_done_info_i.has_job;
        done_q.job <= rec_done_info_i.job;
        done_q.seq <= rec_done_info_i.seq;
        done_q.opcode <= rec_done_info_i.opcode;
        done_q.status <= final_status;
        done_q.rec_err <= rec_err_i;
        err_q.bit_index <= ERR_INDEX_W'(final_status);
        err_q.code <= final_status;
        err_q.ring <= rec_done_info_i.ring;
        err_q.seq <= rec_done_info_i.seq;
        err_q.opcode <= rec_done_info_i.opcode;
        err_q.info <= rec_done_info_i.tag;
      end
    end
  end

  assign cpl_done_valid_o = done_valid_q;
  assign cpl_done_o = done_q;
  assign hz_job_done_o = hz_done_q;
  assign hz_job_epoch_o = hz_epoch_q;
  assign err_evt_valid_o = err_valid_q;
  assign err_evt_o = err_q;

  assign rq_valid_o = rq_valid_q;
  assign rq_addr_o = rq_addr_q;
  assign rq_data_o = rq_data_q;
  assign rq_info_o = rq_info_q;

`ifndef SYNTHESIS
  a_pick_spacing :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (pick_job || pick_rec) |=> !(pick_job || pick_rec));
  a_bdone_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fence_done_i |-> bdone_room);
  a_cpl_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cpl_valid_i |-> cpl_ready_o);
  a_rq_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rq_valid_o && !rq_ready_i |=> rq_valid_o && $stable(
      rq_data_o
  ));
  a_rec_hold :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      rec_valid_i && !rec_ready_o |=> rec_valid_i && $stable(
      rec_i
  ));
`endif

endmodule
