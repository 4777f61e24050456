// Job admission

module arn_cmd_job #(
    parameter int unsigned SEQS      = 1 << arn_pkg::SEQ_W,
    parameter int unsigned MAX_CHUNK = arn_pkg::CHUNK_LIMIT
) (
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    input  logic                [                    4:0] table_log2_i,
    // Commands taken at the ring heads
    input  logic                                          start_i,
    input  logic                [    arn_pkg::RING_W-1:0] start_ring_i,
    input  arn_pkg::desc_t                                start_desc_i,
    input  logic                [arn_pkg::RING_IDX_W-1:0] start_index_i,
    output logic                                          busy_o,
    output logic                                          checking_o,
    output logic                                          alloc_wait_o,
    output logic                [    arn_pkg::RING_W-1:0] ring_o,
    output logic                                          epoch_bank_o,
    // Sequence context
    output logic                [     arn_pkg::SEQ_W-1:0] seq_o,
    input  logic                                          open_i,
    input  logic                                          closing_i,
    input  logic                                          forking_i,
    input  logic                                          faulted_i,
    input  logic                                          shared_i,
    input  logic                [    arn_pkg::ADDR_W-1:0] base_rdata_i,
    input  logic                                          slot_free_any_i,
    input  logic                [     arn_pkg::JOB_W-1:0] slot_free_idx_i,
    // Snapshot
    output logic                                          snap_req_valid_o,
    input  logic                                          snap_req_ready_i,
    output arn_pkg::snap_req_t                            snap_req_o,
    input  logic                                          snap_rsp_valid_i,
    input  arn_pkg::snap_rsp_t                            snap_rsp_i,
    input  logic                [   arn_pkg::EPOCH_W-1:0] epoch_i,
    input  logic                                          flip_hold_i,
    // Admission pages
    input  logic                                          alloc_free_i,
    output logic                                          alloc_req_valid_o,
    input  logic                                          alloc_req_ready_i,
    output arn_pkg::alloc_req_t                           alloc_req_o,
    input  logic                                          alloc_rsp_valid_i,
    output logic                                          alloc_rsp_ready_o,
    input  arn_pkg::alloc_rsp_t                           alloc_rsp_i,
    // Queue pushes
    input  logic                                          bt_room_i,
    input  logic                                          job_room_i,
    output logic                                          dispatch_o,
    output arn_pkg::bt_req_t                              bt_o,
    output arn_pkg::job_t                                 job_o,
    input  logic                                          rec_room_i,
    output logic                                          rec_push_o,
    output arn_pkg::rec_req_t                             rec_o
);

  import arn_pkg::*;

  localparam int unsigned MAX_HEADS = 16;
  localparam int unsigned LAST_W = 33;
  localparam int unsigned PAGE_W = POS_W - 4;

  typedef enum logic [3:0] {
    S_IDLE,
    S_DECODE,
    S_SNAP_REQ,
    S_SNAP_WAIT,
    S_CHECK,
    S_WAIT_SLOT,
    S_ALLOC_REQ,
    S_ALLOC_RSP,
    S_DISPATCH,
    S_REC
  } state_e;

  state_e state_q;
  logic [RING_W-1:0] ring_q;
  desc_t cur_q;
  logic [SEQ_W-1:0] cur_seq;
  logic seq_in_range;
  logic [RING_IDX_W-1:0] index_q;
  logic [ADDR_W-1:0] base_q;
  snap_rsp_t snap_q;
  logic [EPOCH_W-1:0] epoch_q;
  logic [STATUS_W-1:0] status_q;
  adm_pages_t adm_q;
  logic [STATUS_W-1:0] check_status;
  logic bad_param;
  logic beyond_table;
  logic [4:0] entries_log2;
  logic need_spare;
  logic rec_send;
  logic [CHUNK_LEN_W-1:0] chunk_q;
  logic chunk_bad_q;
  logic [LAST_W-1:0] last_q;
  logic [PAGE_W-1:0] first_page_q;
  logic [PAGE_W-1:0] span_q;
  logic [ADM_CNT_W-1:0] new_pages;
  logic [ADM_CNT_W-1:0] new_q;
  logic spare_q;
  logic again_q;
  logic epoch_current;

  assign cur_seq = cur_q.seq[SEQ_W-1:0];
  assign seq_in_range = (cur_q.seq < 16'(SEQS));

  // Find the chunk's last position and the pages that it starts
  // Both follow the descriptor by one and two cycles, well before the checks read them, so that
  // the adders stay apart.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chunk_q <= CHUNK_LEN_W'(1);
      chunk_bad_q <= 1'b0;
      last_q <= '0;
      first_page_q <= '0;
      span_q <= '0;
    end else begin
      chunk_q <= (cur_q.chunk == '0) ? CHUNK_LEN_W'(1) : CHUNK_LEN_W'(cur_q.chunk);
      chunk_bad_q <= (32'(cur_q.chunk) > MAX_CHUNK);
      last_q <= LAST_W'(cur_q.arg) + ((cur_q.chunk == '0) ? '0 : LAST_W'(cur_q.chunk) - 1'b1);
      first_page_q <= PAGE_W'(cur_q.arg[31:5]) + PAGE_W'(cur_q.arg[4:0] != '0);
      span_q <= PAGE_W'(last_q[LAST_W-1:5]) + 1'b1 - first_page_q;
    end
  end

  // Pick the spare, which follows the new pages in the response
  logic [PAGE_ID_W-1:0] spare_page;

  always_comb begin
    spare_page = '0;
    for (int unsigned j = 0; j < ADM_PAGES_MAX; j++) begin
      if (32'(new_q) == j) spare_page = alloc_rsp_i.pages[j];
    end
  end

  // Count the global-pool pages that the chunk starts
  // A global layer starts a page at every multiple of 32 in the chunk. A local layer takes only
  // the sink pages, those below ceil(S/32), at most four.
  logic [2:0] sink_pages;
  logic [2:0] sink_room;

  assign sink_pages = 3'((8'(snap_q.snap.sinks) + 8'd31) >> 5);
  assign sink_room  = (first_page_q >= PAGE_W'(sink_pages)) ? 3'd0 : sink_pages - 3'(first_page_q);

  always_comb begin
    if (snap_q.snap.kind == KIND_GLOBAL) begin
      new_pages = ADM_CNT_W'(span_q);
    end else if (span_q < PAGE_W'(sink_room)) begin
      new_pages = ADM_CNT_W'(span_q);
    end else begin
      new_pages = ADM_CNT_W'(sink_room);
    end
  end

  // The chunk's last page must fall inside a global block table
  assign entries_log2 = (table_log2_i < 5'd2) ? 5'd0 : table_log2_i - 5'd2;
  assign beyond_table = (snap_q.snap.kind == KIND_GLOBAL) &&
      ((32'(last_q[POS_W-1:5]) >> entries_log2) != 32'd0);

  assign bad_param = !seq_in_range || (cur_q.layer >= 8'(1 << LAYER_W)) ||
      (cur_q.kv_head >= 8'(1 << KVH_W)) || !snap_q.layer_ok || !snap_q.head_ok ||
      (cur_q.num_heads == 8'd0) || (cur_q.num_heads > 8'(MAX_HEADS)) || chunk_bad_q ||
      (last_q > LAST_W'(MAX_POS)) || beyond_table;

  // A shared sequence's token that goes into a partly filled global-pool page may copy it, so
  // the job takes a spare. A ring page copy draws on the reservation instead.
  assign need_spare = shared_i && (cur_q.arg[4:0] != 5'd0) &&
      ((snap_q.snap.kind == KIND_GLOBAL) || (cur_q.arg < 32'(snap_q.snap.sinks)));

  // The first check that fails decides the record
  always_comb begin
    check_status = ST_OK;
    if (bad_param) check_status = ST_BAD_PARAM;
    else if (!open_i) check_status = ST_SEQ_NOT_OPEN;
    else if (closing_i) check_status = ST_ABORTED;
    else if (forking_i) check_status = ST_RETRY;
    else if (faulted_i) check_status = ST_SEQ_FAULTED;
  end

  // Dispatch only under the epoch of the queue position
  // A flip between the snapshot and the dispatch sends the job back for a new snapshot, so that
  // it lands after the epoch marker with the new epoch. Its checks and pages stand, because the
  // commit check refuses any change of them while the sequence is open.
  assign epoch_current = (epoch_q == epoch_i) && !flip_hold_i;
  assign dispatch_o = (state_q == S_DISPATCH) && epoch_current && bt_room_i && job_room_i;
  assign rec_send = (state_q == S_REC) && rec_room_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= S_IDLE;
      ring_q <= '0;
      cur_q <= '0;
      index_q <= '0;
      base_q <= '0;
      snap_q <= '0;
      epoch_q <= '0;
      status_q <= ST_OK;
      adm_q <= '0;
      new_q <= '0;
      spare_q <= 1'b0;
      again_q <= 1'b0;
    end else begin
      unique case (state_q)
        S_IDLE: begin
          if (start_i) begin
            state_q <= S_DECODE;
            ring_q  <= start_ring_i;
            cur_q   <= start_desc_i;
            index_q <= start_index_i;
            adm_q   <= '0;
          end
        end

        // Sort the command, with the table base now out of the context RAM, and ask for a
        // job's snapshot at once
        S_DECODE: begin
          base_q   <= base_rdata_i;
          status_q <= ST_OK;
          unique case (cur_q.opcode)
            OP_JOB: begin
              if (snap_req_ready_i) epoch_q <= epoch_i;
              state_q <= snap_req_ready_i ? S_SNAP_WAIT : S_SNAP_REQ;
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
            epoch_q <= epoch_i;
            state_q <= S_SNAP_WAIT;
          end
        end

        S_SNAP_WAIT: begin
          if (snap_rsp_valid_i) begin
            snap_q  <= snap_rsp_i;
            again_q <= 1'b0;
            state_q <= again_q ? S_DISPATCH : S_CHECK;
          end
        end

        // Go on to the pages or the dispatch at once when a slot is free
        S_CHECK: begin
          status_q <= check_status;
          new_q <= new_pages;
          spare_q <= need_spare;
          if (check_status != ST_OK) begin
            state_q <= S_REC;
          end else if (slot_free_any_i && (alloc_free_i || ((new_pages == '0) && !need_spare))) begin
            state_q <= ((new_pages != '0) || need_spare) ? S_ALLOC_REQ : S_DISPATCH;
          end else begin
            state_q <= S_WAIT_SLOT;
          end
        end

        // Wait for a job slot, then ask for the new pages and the spare in one request
        S_WAIT_SLOT: begin
          if (slot_free_any_i && (alloc_free_i || ((new_q == '0) && !need_spare))) begin
            spare_q <= need_spare;
            state_q <= ((new_q != '0) || need_spare) ? S_ALLOC_REQ : S_DISPATCH;
          end
        end

        S_ALLOC_REQ: begin
          if (alloc_req_ready_i) state_q <= S_ALLOC_RSP;
        end

        S_ALLOC_RSP: begin
          if (alloc_rsp_valid_i) begin
            if (alloc_rsp_i.ok) begin
              adm_q.count <= new_q;
              for (int unsigned i = 0; i < ADM_NEW_MAX; i++) begin
                adm_q.pages[i] <= (i < 32'(new_q)) ? alloc_rsp_i.pages[i] : '0;
              end
              adm_q.spare_valid <= spare_q;
              adm_q.spare <= spare_q ? spare_page : '0;
              state_q <= S_DISPATCH;
            end else begin
              status_q <= ST_RETRY;
              state_q  <= S_REC;
            end
          end
        end

        S_DISPATCH: begin
          if (dispatch_o) begin
            state_q <= S_IDLE;
          end else if (epoch_q != epoch_i) begin
            again_q <= 1'b1;
            state_q <= S_SNAP_REQ;
          end
        end

        S_REC: begin
          if (rec_send) state_q <= S_IDLE;
        end

        default: state_q <= S_IDLE;
      endcase
    end
  end

  // Ask for a job's snapshot from its decode on
  assign snap_req_valid_o = (state_q == S_SNAP_REQ) ||
      ((state_q == S_DECODE) && (cur_q.opcode == OP_JOB));

  assign snap_req_o.layer = cur_q.layer[LAYER_W-1:0];
  assign snap_req_o.kv_head = cur_q.kv_head[KVH_W-1:0];
  assign alloc_req_valid_o = (state_q == S_ALLOC_REQ);
  assign alloc_rsp_ready_o = (state_q == S_ALLOC_RSP);

  // Job header
  always_comb begin
    job_o = '0;
    job_o.slot = slot_free_idx_i;
    job_o.ring = ring_q;
    job_o.ring_idx = index_q;
    job_o.seq = cur_seq;
    job_o.layer = cur_q.layer[LAYER_W-1:0];
    job_o.kv_head = cur_q.kv_head[KVH_W-1:0];
    job_o.pos = cur_q.arg[POS_W-1:0];
    job_o.num_heads = cur_q.num_heads[HEADS_W-1:0];
    job_o.chunk = chunk_q;
    job_o.epoch = epoch_q;
    job_o.snap = snap_q.snap;
    job_o.q_addr = cur_q.addr0[ADDR_W-1:0];
    job_o.k_addr = cur_q.addr1[ADDR_W-1:0];
    job_o.v_addr = cur_q.addr2[ADDR_W-1:0];
    job_o.out_addr = cur_q.addr3[ADDR_W-1:0];
    job_o.bt_base = base_q;
    job_o.tag = cur_q.tag;
    job_o.shared = shared_i;
    job_o.adm = adm_q;
  end

  always_comb begin
    bt_o = '0;
    bt_o.op = BT_JOB;
    bt_o.job = job_o;
    bt_o.arg = cur_q.arg;
  end

  // Record of a job that fails its checks, a NOP or an unknown opcode
  always_comb begin
    rec_o = '0;
    rec_o.kind = REC_IMMEDIATE;
    rec_o.rec.ring = 8'(ring_q);
    rec_o.rec.epoch = epoch_i;
    rec_o.rec.status = status_q;
    rec_o.rec.opcode = cur_q.opcode;
    rec_o.rec.tag = cur_q.tag;
    rec_o.rec.seq = cur_q.seq;
    rec_o.rec.arg = cur_q.arg;
  end

  // Ask for the new pages and the spare of the global pool
  always_comb begin
    alloc_req_o = '0;
    alloc_req_o.op = AL_ALLOC;
    alloc_req_o.pool = POOL_GLOBAL;
    alloc_req_o.count = new_q + ADM_CNT_W'(spare_q);
  end

  assign busy_o = (state_q != S_IDLE);
  assign checking_o = !again_q && ((state_q == S_DECODE) || (state_q == S_SNAP_REQ) ||
                                   (state_q == S_SNAP_WAIT) || (state_q == S_CHECK));
  assign alloc_wait_o = (state_q == S_ALLOC_REQ) || (state_q == S_ALLOC_RSP);
  assign rec_push_o = rec_send;
  assign ring_o = ring_q;
  assign epoch_bank_o = epoch_q[0];
  assign seq_o = cur_seq;

  // Fields that other units act on
  logic unused_fields;
  assign unused_fields = ^{cur_q.reserved, cur_q.seq2, alloc_rsp_i.released, last_q[LAST_W-1:POS_W]};

  // Assertions

`ifndef SYNTHESIS
  a_snap_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      snap_req_valid_o && !snap_req_ready_i |=> snap_req_valid_o && $stable(
      snap_req_o
  ));
  a_snap_rsp_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      snap_rsp_valid_i |-> state_q == S_SNAP_WAIT);
  a_start_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> state_q == S_IDLE);
  a_dispatch_with_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dispatch_o |-> slot_free_any_i);
  a_alloc_within_admission :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      alloc_req_valid_o |-> new_q <= ADM_CNT_W'(ADM_NEW_MAX) && alloc_req_o.count != '0);
  a_alloc_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      alloc_req_valid_o && !alloc_req_ready_i |=> alloc_req_valid_o && $stable(
      alloc_req_o
  ));
  a_dispatch_in_epoch :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dispatch_o |-> job_o.epoch == epoch_i && !flip_hold_i);
  a_snapshot_again_keeps_pages :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      again_q && (state_q == S_SNAP_WAIT) && snap_rsp_valid_i |->
      (snap_rsp_i.snap.kind == snap_q.snap.kind) && (snap_rsp_i.snap.sinks == snap_q.snap.sinks));
  a_alloc_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(
      alloc_wait_o
  ) |-> $past(
      alloc_free_i
  ));
  a_chunk_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dispatch_o |-> job_o.chunk != '0 && 32'(job_o.chunk) <= MAX_CHUNK);
`endif

endmodule
