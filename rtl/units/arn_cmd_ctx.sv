// Sequence context table and job slots

module arn_cmd_ctx #(
    parameter int unsigned RINGS = 4,
    parameter int unsigned SEQS  = 1 << arn_pkg::SEQ_W,
    parameter int unsigned SLOTS = 1 << arn_pkg::JOB_W
) (
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    // Flags of the sequence under admission
    input  logic [   arn_pkg::SEQ_W-1:0]                     seq_i,
    output logic                                             open_o,
    output logic                                             opening_o,
    output logic                                             closing_o,
    output logic                                             faulted_o,
    output logic                                             shared_o,
    output logic                                             forking_o,
    // Flags of a FORK's child
    input  logic [   arn_pkg::SEQ_W-1:0]                     seq2_i,
    output logic                                             open2_o,
    output logic                                             child_busy_o,
    // Control commands in progress for the sequences at the ring heads
    input  logic [            RINGS-1:0][arn_pkg::SEQ_W-1:0] busy_seq_i,
    output logic [            RINGS-1:0]                     busy_o,
    input  logic [            RINGS-1:0][arn_pkg::SEQ_W-1:0] busy_seq2_i,
    output logic [            RINGS-1:0]                     busy2_o,
    // Table base, read as a command is taken and written by OPEN
    input  logic                                             base_re_i,
    input  logic [   arn_pkg::SEQ_W-1:0]                     base_raddr_i,
    output logic [  arn_pkg::ADDR_W-1:0]                     base_rdata_o,
    input  logic                                             base_we_i,
    input  logic [   arn_pkg::SEQ_W-1:0]                     base_waddr_i,
    input  logic [  arn_pkg::ADDR_W-1:0]                     base_wdata_i,
    // State changes of the sequence under admission
    input  logic                                             open_start_i,
    input  logic                                             close_start_i,
    input  logic                                             abort_start_i,
    input  logic                                             fork_start_i,
    input  logic                                             dispatch_i,
    // Control commands whose records have been written
    input  logic                                             fin_open_i,
    input  logic                                             fin_close_i,
    input  logic                                             fin_fork_i,
    input  logic [   arn_pkg::SEQ_W-1:0]                     fin_seq2_i,
    input  logic [arn_pkg::STATUS_W-1:0]                     fin_status_i,
    input  logic [   arn_pkg::SEQ_W-1:0]                     fin_seq_i,
    // Job completions
    input  logic                                             job_done_i,
    input  logic [   arn_pkg::SEQ_W-1:0]                     done_seq_i,
    input  logic [   arn_pkg::JOB_W-1:0]                     done_slot_i,
    input  logic                                             done_fault_i,
    // Remap errors of the background walker
    input  logic                                             remap_fault_i,
    input  logic [   arn_pkg::SEQ_W-1:0]                     remap_fault_seq_i,
    // Drain checks for the commands parked on each ring
    input  logic [            RINGS-1:0][arn_pkg::SEQ_W-1:0] drain_seq_i,
    output logic [            RINGS-1:0]                     drained_o,
    // Summary
    output logic                                             any_open_o,
    output logic [     arn_pkg::SEQ_W:0]                     open_count_o,
    output logic                                             slot_free_any_o,
    output logic [   arn_pkg::JOB_W-1:0]                     slot_free_idx_o,
    output logic                                             slots_idle_o,
    // Job slots cancelled by ABORT until their records are written
    output logic [            SLOTS-1:0]                     cancel_o
);

  import arn_pkg::*;

  localparam int unsigned SEQ_IDX_W = $clog2(SEQS);
  localparam int unsigned SLOT_IDX_W = $clog2(SLOTS);
  localparam int unsigned INFLIGHT_W = $clog2(SLOTS + 1);
  localparam int unsigned OPEN_CNT_W = $clog2(SEQS + 1);
  localparam int unsigned BASE_MIN_WORDS = 128;

  logic [SEQS-1:0] open_q;
  logic [SEQS-1:0] opening_q;
  logic [SEQS-1:0] closing_q;
  logic [SEQS-1:0] faulted_q;
  logic [SEQS-1:0] shared_q;
  logic [SEQS-1:0] forking_q;
  logic [SEQS-1:0][INFLIGHT_W-1:0] inflight_q;
  logic [OPEN_CNT_W-1:0] open_count_q;
  logic [SLOTS-1:0] slot_used_q;

  // Index the tables with the low bits of a sequence number
  // A number past SEQS aliases a lower sequence here. Admission and the sequencer reject it before
  // any flag that it reads can decide a record, and nothing past SEQS is ever written.
  logic [SEQ_IDX_W-1:0] seq_idx;
  logic [SEQ_IDX_W-1:0] seq2_idx;
  logic [SEQ_IDX_W-1:0] fin_idx;
  logic [SEQ_IDX_W-1:0] fin2_idx;
  logic [SEQ_IDX_W-1:0] done_idx;
  logic [SEQ_IDX_W-1:0] remap_idx;
  logic [RINGS-1:0][SEQ_IDX_W-1:0] busy_idx;
  logic [RINGS-1:0][SEQ_IDX_W-1:0] busy2_idx;
  logic [RINGS-1:0][SEQ_IDX_W-1:0] drain_idx;

  assign seq_idx   = seq_i[SEQ_IDX_W-1:0];
  assign seq2_idx  = seq2_i[SEQ_IDX_W-1:0];
  assign fin_idx   = fin_seq_i[SEQ_IDX_W-1:0];
  assign fin2_idx  = fin_seq2_i[SEQ_IDX_W-1:0];
  assign done_idx  = done_seq_i[SEQ_IDX_W-1:0];
  assign remap_idx = remap_fault_seq_i[SEQ_IDX_W-1:0];

  for (genvar r = 0; r < RINGS; r++) begin : g_index
    assign busy_idx[r]  = busy_seq_i[r][SEQ_IDX_W-1:0];
    assign busy2_idx[r] = busy_seq2_i[r][SEQ_IDX_W-1:0];
    assign drain_idx[r] = drain_seq_i[r][SEQ_IDX_W-1:0];
  end

  assign open_o = open_q[seq_idx];
  assign opening_o = opening_q[seq_idx];
  assign closing_o = closing_q[seq_idx];
  assign faulted_o = faulted_q[seq_idx];
  assign shared_o = shared_q[seq_idx];
  assign forking_o = forking_q[seq_idx];
  assign open2_o = open_q[seq2_idx];
  assign child_busy_o = opening_q[seq2_idx] || closing_q[seq2_idx] || forking_q[seq2_idx];
  assign any_open_o = (open_count_q != '0);
  assign open_count_o = (SEQ_W + 1)'(open_count_q);

  for (genvar r = 0; r < RINGS; r++) begin : g_lookup
    assign drained_o[r] = (inflight_q[drain_idx[r]] == '0);
    assign busy_o[r] = opening_q[busy_idx[r]] || closing_q[busy_idx[r]] || forking_q[busy_idx[r]];
    assign busy2_o[r] = opening_q[busy2_idx[r]] || closing_q[busy2_idx[r]] ||
        forking_q[busy2_idx[r]];
  end

  // An OPEN that meets a memory error leaves its sequence open and faulted
  logic fin_ok;
  logic fin_err;

  assign fin_ok  = (fin_status_i == ST_OK);
  assign fin_err = (fin_status_i == ST_READ_ERR) || (fin_status_i == ST_WRITE_ERR);

  // Keep the table base in a RAM macro also for a few sequences
  // A table of fewer words than the macro would be built from flip-flops, which cost far more
  // cells than the unused macro words.
  localparam int unsigned BASE_WORDS = (SEQS < BASE_MIN_WORDS) ? BASE_MIN_WORDS : SEQS;
  localparam int unsigned BASE_AW = $clog2(BASE_WORDS);

  arn_ram_1r1w #(
      .WORDS(BASE_WORDS),
      .WIDTH(ADDR_W)
  ) u_base (
      .clk_i  (clk_i),
      .we_i   (base_we_i),
      .waddr_i(BASE_AW'(base_waddr_i[SEQ_IDX_W-1:0])),
      .wdata_i(base_wdata_i),
      .re_i   (base_re_i),
      .raddr_i(BASE_AW'(base_raddr_i[SEQ_IDX_W-1:0])),
      .rdata_o(base_rdata_o)
  );

  // Track flags. A sequence counts as open from its OPEN until its CLOSE record is written. A
  // FORK marks its child as opening at dispatch, so commands naming the child wait for it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= '0;
      opening_q <= '0;
      closing_q <= '0;
      faulted_q <= '0;
      shared_q <= '0;
      forking_q <= '0;
      open_count_q <= '0;
    end else begin
      if (open_start_i) opening_q[seq_idx] <= 1'b1;
      if (fork_start_i) begin
        forking_q[seq_idx]  <= 1'b1;
        opening_q[seq2_idx] <= 1'b1;
      end
      if (close_start_i) closing_q[seq_idx] <= 1'b1;
      if (job_done_i && done_fault_i) faulted_q[done_idx] <= 1'b1;
      if (remap_fault_i) faulted_q[remap_idx] <= 1'b1;
      if (fin_open_i) begin
        opening_q[fin_idx] <= 1'b0;
        open_q[fin_idx] <= fin_ok || fin_err;
        if (fin_err) faulted_q[fin_idx] <= 1'b1;
      end
      if (fin_close_i) begin
        open_q[fin_idx] <= 1'b0;
        closing_q[fin_idx] <= 1'b0;
        faulted_q[fin_idx] <= 1'b0;
        shared_q[fin_idx] <= 1'b0;
      end
      // A FORK that copied the tables leaves both sequences shared, even after a memory error
      if (fin_fork_i) begin
        forking_q[fin_idx] <= 1'b0;
        opening_q[fin2_idx] <= 1'b0;
        open_q[fin2_idx] <= fin_ok || fin_err;
        if (fin_ok || fin_err) begin
          shared_q[fin_idx]  <= 1'b1;
          shared_q[fin2_idx] <= 1'b1;
        end
        if (fin_err) faulted_q[fin2_idx] <= 1'b1;
      end
      open_count_q <= open_count_q + OPEN_CNT_W'(open_start_i) + OPEN_CNT_W'(fork_start_i) -
          OPEN_CNT_W'((fin_open_i && !fin_ok && !fin_err) || fin_close_i ||
                      (fin_fork_i && !fin_ok && !fin_err));
    end
  end

  // Count jobs in flight per sequence, where a dispatch and a completion can meet
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inflight_q <= '0;
    end else begin
      for (int s = 0; s < SEQS; s++) begin
        logic inc;
        logic dec;
        inc = dispatch_i && (seq_i == SEQ_W'(s));
        dec = job_done_i && (done_seq_i == SEQ_W'(s));
        if (inc && !dec) inflight_q[s] <= inflight_q[s] + 1'b1;
        else if (dec && !inc) inflight_q[s] <= inflight_q[s] - 1'b1;
      end
    end
  end

  // Lowest free job slot
  always_comb begin
    slot_free_any_o = 1'b0;
    slot_free_idx_o = '0;
    for (int s = SLOTS - 1; s >= 0; s--) begin
      if (!slot_used_q[s]) begin
        slot_free_any_o = 1'b1;
        slot_free_idx_o = JOB_W'(s);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_used_q <= '0;
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        if (dispatch_i && (slot_free_idx_o == JOB_W'(s))) slot_used_q[s] <= 1'b1;
        else if (job_done_i && (done_slot_i == JOB_W'(s))) slot_used_q[s] <= 1'b0;
      end
    end
  end

  assign slots_idle_o = (slot_used_q == '0);

  // Mark the slots of an aborted sequence
  logic [SLOTS-1:0][SEQ_W-1:0] slot_seq_q;
  logic [SLOTS-1:0] cancel_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_seq_q <= '0;
      cancel_q   <= '0;
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        if (dispatch_i && (slot_free_idx_o == JOB_W'(s))) slot_seq_q[s] <= seq_i;
        if (job_done_i && (done_slot_i == JOB_W'(s))) begin
          cancel_q[s] <= 1'b0;
        end else if (abort_start_i && slot_used_q[s] && (slot_seq_q[s] == seq_i)) begin
          cancel_q[s] <= 1'b1;
        end
      end
    end
  end

  assign cancel_o = cancel_q;

  // Address bits past a smaller table, which only hold zeros
  logic unused_high;
  assign unused_high = ^{base_raddr_i, base_waddr_i, fin_seq2_i};

`ifndef SYNTHESIS
  a_done_seq_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      job_done_i |-> {1'b0, done_seq_i} < (SEQ_W + 1)'(SEQS));
  a_done_slot_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      job_done_i |-> {1'b0, done_slot_i} < (JOB_W + 1)'(SLOTS));
  a_remap_seq_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      remap_fault_i |-> {1'b0, remap_fault_seq_i} < (SEQ_W + 1)'(SEQS));
  a_fin_seq_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fin_open_i || fin_close_i || fin_fork_i |-> {1'b0, fin_seq_i} < (SEQ_W + 1)'(SEQS));
  a_no_double_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      job_done_i |-> slot_used_q[done_slot_i[SLOT_IDX_W-1:0]]);
  a_inflight_never_negative :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      job_done_i |-> inflight_q[done_idx] != '0);
  a_inflight_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dispatch_i |-> inflight_q[seq_idx] < INFLIGHT_W'(SLOTS));
  a_slot_before_dispatch :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dispatch_i |-> slot_free_any_o);
  a_dispatch_open_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dispatch_i |-> open_q[seq_idx] && !closing_q[seq_idx]);
  a_open_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      open_start_i |-> !open_q[seq_idx] && !opening_q[seq_idx] && !closing_q[seq_idx]);
  a_close_only_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      close_start_i |-> open_q[seq_idx] && !opening_q[seq_idx] && !closing_q[seq_idx]);
  a_fin_open_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fin_open_i |-> opening_q[fin_idx]);
  a_fin_close_drained :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fin_close_i |-> closing_q[fin_idx] && (inflight_q[fin_idx] == '0));
  a_one_fin :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {fin_open_i, fin_close_i, fin_fork_i}
  ));
  a_fork_start_clean :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fork_start_i |-> open_q[seq_idx] && !forking_q[seq_idx] && !closing_q[seq_idx] &&
      !open_q[seq2_idx] && !opening_q[seq2_idx] && (seq_i != seq2_i));
  a_fin_fork_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fin_fork_i |-> forking_q[fin_idx] && opening_q[fin2_idx]);
  a_no_dispatch_while_forking :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dispatch_i |-> !forking_q[seq_idx]);
  a_cancel_only_used :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (cancel_q & ~slot_used_q) == '0);
  a_abort_is_close :
  assert property (@(posedge clk_i) disable iff (!rst_ni) abort_start_i |-> close_start_i);
  a_open_count_never_negative :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ((fin_open_i && !fin_ok && !fin_err) || fin_close_i || (fin_fork_i && !fin_ok && !fin_err))
      |-> open_count_q != '0);
`endif

endmodule
