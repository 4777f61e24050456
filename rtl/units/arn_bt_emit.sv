// Page-list emission for block-table jobs

module arn_bt_emit #(
    parameter int unsigned USER_W = 29
) (
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    // Job at the head of the emission queue
    input  logic                                           job_valid_i,
    output logic                                           job_pop_o,
    input  logic                [      arn_pkg::JOB_W-1:0] job_slot_i,
    input  logic                [      arn_pkg::ROW_W-1:0] job_row_i,
    input  logic                [    arn_pkg::LPAGE_W-1:0] job_last_i,
    input  logic                                           job_append_i,
    input  logic                                           job_two_pass_i,
    input  arn_pkg::kv_fmt_e                               job_fmt_i,
    input  logic                                           job_tail_valid_i,
    input  logic                [  arn_pkg::PAGE_ID_W-1:0] job_tail_i,
    input  logic                                           job_local_i,
    input  logic                                           job_sink_i,
    input  logic                                           job_cow_i,
    input  logic                                           job_spare_valid_i,
    input  logic                [  arn_pkg::PAGE_ID_W-1:0] job_spare_i,
    input  logic                [   arn_pkg::STATUS_W-1:0] job_status_i,
    // Part of a chunk: its table check, a segment's append or a pass's lookups
    input  logic                                           job_first_i,
    input  logic                                           job_final_i,
    input  logic                                           job_check_i,
    input  logic                                           job_seg_i,
    input  logic                                           job_look_i,
    input  logic                [      arn_pkg::POS_W-1:0] job_start_i,
    input  logic                [                     6:0] job_sinks_i,
    input  arn_pkg::pass_id_t                              job_pass_i,
    input  logic                [    arn_pkg::LPAGE_W-1:0] job_first_new_i,
    input  logic                [ arn_pkg::SEG_ROWS_W-1:0] job_rows_i,
    input  logic                [arn_pkg::CHUNK_LEN_W-1:0] job_tok_i,
    input  logic                                           job_app_last_i,
    // Lookup results in order
    input  logic                                           res_valid_i,
    output logic                                           res_ready_o,
    input  arn_pkg::bt_entry_t                             res_entry_i,
    input  logic                                           res_err_i,
    input  logic                [              USER_W-1:0] res_user_i,
    // Append decision for the lookup side
    output logic                                           idle_o,
    output logic                                           dec_post_o,
    output logic                                           dec_write_o,
    output arn_pkg::bt_entry_t                             dec_entry_o,
    output logic                                           dec_header_o,
    // Entry write responses of jobs, in order
    input  logic                                           wr_done_i,
    input  logic                                           wr_done_err_i,
    // Outcome of each job
    output logic                                           sts_valid_o,
    input  logic                                           sts_ready_i,
    output arn_pkg::bt_sts_t                               sts_o,
    // Admission page return, ring page release and ring page allocation
    output logic                                           alloc_req_valid_o,
    input  logic                                           alloc_req_ready_i,
    output arn_pkg::alloc_req_t                            alloc_req_o,
    input  logic                                           alloc_rsp_valid_i,
    output logic                                           alloc_rsp_ready_o,
    input  arn_pkg::alloc_rsp_t                            alloc_rsp_i,
    // In-flight registration
    output logic                                           hz_reg_valid_o,
    input  logic                                           hz_reg_ready_i,
    output arn_pkg::hz_page_t                              hz_reg_o,
    // Appends
    output logic                                           app_valid_o,
    input  logic                                           app_ready_i,
    output arn_pkg::app_req_t                              app_req_o,
    // Page list
    output logic                                           ref_valid_o,
    input  logic                                           ref_ready_i,
    output arn_pkg::page_ref_t                             ref_o,
    // Entry write that displaces a ring page, posted to the lookup side
    output logic                                           slide_o
);

  import arn_pkg::*;

  localparam int unsigned REF_DEPTH = 4;
  localparam int unsigned STS_DEPTH = 8;
  localparam int unsigned WR_RES_DEPTH = 32;

  typedef enum logic [4:0] {
    B_IDLE,
    B_RES,
    B_REG,
    B_FIN,
    B_DECREF,
    B_DECREF_RSP,
    B_APP,
    B_END,
    B_NEW,
    B_NEW_RSP,
    B_NEW_WAIT,
    B_POST,
    B_CREG,
    B_REL,
    B_REL_RSP,
    B_SPARE,
    B_SPARE_RSP,
    B_PUSH,
    B_DONE
  } emit_state_e;

  emit_state_e emit_q;
  emit_state_e after_q;
  logic epass_q;
  logic [STATUS_W-1:0] status_q;
  logic [PAGE_ID_W-1:0] page_q;
  logic [LPAGE_W-1:0] lpage_q;
  logic [ROW_W-1:0] row_hi_q;
  logic [ROW_W-1:0] row_lo_q;
  logic [ROW_W-1:0] tail_row_lo_q;
  logic [PAGE_ID_W-1:0] tail_page_q;
  logic old_valid_q;
  logic [PAGE_ID_W-1:0] old_page_q;
  logic released_q;
  logic mapped_q;
  logic copy_q;
  logic spare_used_q;
  logic [PAGE_ID_W-1:0] src_page_q;
  logic ring_cow;
  emit_state_e settle_next;
  logic [1:0] writes_q;
  logic [31:0] read_count_q;
  logic named_q;
  logic [PAGE_ID_W-1:0] named_page_q;
  logic displaced_q;
  logic [PAGE_ID_W-1:0] displaced_page_q;
  logic ref_in_ready;
  logic ref_push;
  page_ref_t ref_in;
  logic hz_fire;
  logic app_fire;
  logic end_go;
  logic sts_in_ready;
  logic fsm_alloc_fire;
  logic drop_need_q;
  logic wr_res_valid;
  logic drop_req_q;
  logic drop_wait_q;
  logic job_res_fire;
  logic done_go;

  // Status of a chunk across its parts: the job's first error, and the table's, which alone stops
  // the appends and entry writes of later segments
  logic [STATUS_W-1:0] job_status_q;
  logic [STATUS_W-1:0] table_status_q;
  logic second;
  logic prereg_q;
  logic [PAGE_ID_W-1:0] prereg_page_q;

  assign second = epass_q || job_look_i;

  // Classify a lookup result
  logic [LPAGE_W-1:0] res_lpage;
  logic res_tail;
  logic res_end;
  logic res_ok;
  logic [STATUS_W-1:0] res_status;
  logic [STATUS_W-1:0] tail_status;

  logic [ROW_W-1:0] res_row_lo;
  logic [ROW_W-1:0] res_row_hi;
  logic res_skip;

  bt_lookup_t res_tag;

  assign res_tag = bt_lookup_t'(res_user_i);
  assign res_lpage = res_tag.lpage;
  assign res_row_lo = job_local_i ? res_tag.row_lo : '0;
  assign res_row_hi = job_local_i ? res_tag.row_hi : ROW_W'(31);
  assign res_ok = !res_err_i && res_entry_i.valid && (res_entry_i.lpage_lo == res_lpage[13:0]);
  assign res_status = res_err_i ? ST_READ_ERR : ST_BT_INVALID;

  // The entry that the job wrote reads back wrong in its second pass only if the write failed and
  // the cache read the line again, so the record gives the write error, not ST_BT_INVALID
  logic own_lost;

  assign own_lost = epass_q && mapped_q && !res_err_i;

  // Leave out a window or sink page that the table does not map, as only the tail must exist
  assign res_skip = job_local_i && !res_err_i && !res_ok;

  always_comb begin
    if (job_local_i) begin
      res_tail = res_tag.tail;
      res_end  = res_tag.last;
    end else if (job_seg_i) begin
      res_tail = 1'b1;
      res_end  = 1'b1;
    end else begin
      res_tail = (res_lpage == job_last_i);
      res_end = (job_append_i && !epass_q) ?
          ((job_last_i == '0) || (!res_tail && (res_lpage == job_last_i - LPAGE_W'(1)))) : res_tail;
    end
  end

  // A new tail entry must not map its page, and the admission page must exist
  always_comb begin
    tail_status = ST_OK;
    if (!job_tail_valid_i) tail_status = ST_BT_INVALID;
    else if (res_err_i) tail_status = ST_READ_ERR;
    else if (res_entry_i.valid && (!job_local_i || (res_entry_i.lpage_lo == res_lpage[13:0]))) begin
      tail_status = ST_SEQ_STATE;
    end
  end

  assign job_res_fire = res_valid_i && res_ready_o;

  // Entries of a chunk's table check
  logic [STATUS_W-1:0] check_status;

  arn_bt_check u_check (
      .local_i    (job_local_i),
      .sinks_i    (job_sinks_i),
      .start_i    (job_start_i),
      .first_new_i(job_first_new_i),
      .lpage_i    (res_lpage),
      .row_lo_i   (res_tag.row_lo),
      .err_i      (res_err_i),
      .valid_i    (res_entry_i.valid),
      .ok_i       (res_ok),
      .status_o   (check_status)
  );
  assign fsm_alloc_fire = alloc_req_ready_i && !drop_req_q && !drop_wait_q &&
      ((emit_q == B_DECREF) || (emit_q == B_NEW) || (emit_q == B_REL) || (emit_q == B_SPARE));

  // A shared job copies a ring page into a page of the reservation, any other page into its spare
  assign ring_cow = job_local_i && !job_sink_i;
  assign settle_next = (job_spare_valid_i && !spare_used_q) ? B_SPARE : B_APP;

  // A page before the tail goes to hz straight from the result
  logic direct_page;
  logic direct;

  assign direct_page = !res_tail && (status_q == ST_OK) && res_ok && !job_check_i;
  assign direct = (emit_q == B_RES) && res_valid_i && direct_page;

  // A segment's copy source that stayed in place is registered already, so the first pass that
  // reads it only hands it on
  logic direct_pre;

  assign direct_pre = direct && prereg_q && (res_entry_i.page == prereg_page_q);
  assign hz_fire = hz_reg_valid_o && hz_reg_ready_i;
  assign app_fire = app_valid_o && app_ready_i;
  // Count a pending drop as busy, because it still needs the allocator
  // A write response still to be matched can start a drop, so the stage is not idle until it is
  assign idle_o = (emit_q == B_IDLE) && !drop_need_q && !drop_req_q && !drop_wait_q && !wr_res_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      emit_q <= B_IDLE;
      after_q <= B_RES;
      epass_q <= 1'b0;
      status_q <= ST_OK;
      page_q <= '0;
      lpage_q <= '0;
      row_hi_q <= '0;
      row_lo_q <= '0;
      tail_row_lo_q <= '0;
      tail_page_q <= '0;
      old_valid_q <= 1'b0;
      old_page_q <= '0;
      released_q <= 1'b0;
      mapped_q <= 1'b0;
      copy_q <= 1'b0;
      spare_used_q <= 1'b0;
      src_page_q <= '0;
      writes_q <= '0;
      read_count_q <= '0;
      named_q <= 1'b0;
      named_page_q <= '0;
      displaced_q <= 1'b0;
      displaced_page_q <= '0;
      prereg_q <= 1'b0;
      prereg_page_q <= '0;
    end else begin
      // Keep the page that the new entry names, in case its write fails, and the page it displaces
      if (dec_post_o) begin
        named_q <= dec_write_o && dec_entry_o.valid;
        named_page_q <= dec_entry_o.page;
        displaced_q <= dec_write_o && dec_entry_o.valid && old_valid_q;
        displaced_page_q <= old_page_q;
      end

      if (ref_push && !ref_in.end_mark) read_count_q <= read_count_q + 32'd1;

      unique case (emit_q)
        B_IDLE: begin
          if (job_valid_i) begin
            epass_q  <= 1'b0;
            status_q <= job_status_i;
            if (!job_first_i) status_q <= job_seg_i ? table_status_q : job_status_q;
            old_valid_q <= 1'b0;
            released_q <= 1'b0;
            mapped_q <= 1'b0;
            copy_q <= 1'b0;
            spare_used_q <= 1'b0;
            writes_q <= '0;
            if (job_first_i) read_count_q <= '0;
            named_q <= 1'b0;
            displaced_q <= 1'b0;
            emit_q <= B_RES;
          end
        end

        B_RES: begin
          if (job_res_fire) begin
            page_q   <= res_entry_i.page;
            lpage_q  <= res_lpage;
            row_hi_q <= 5'd31;
            row_lo_q <= '0;
            after_q  <= res_end ? B_FIN : B_RES;
            if (job_check_i) begin
              if (status_q == ST_OK) status_q <= check_status;
              if (res_end) emit_q <= B_DONE;
            end else if (res_tail && job_append_i && !epass_q) begin
              // Tail entry of an appending job, checked before any page goes out
              tail_page_q <= job_tail_i;
              tail_row_lo_q <= res_row_lo;
              old_valid_q <= job_local_i && !res_err_i && res_entry_i.valid && !res_ok;
              old_page_q <= res_entry_i.page;
              if (status_q == ST_OK) status_q <= tail_status;
              if (res_end) emit_q <= B_FIN;
            end else if (res_tail) begin
              tail_page_q <= res_entry_i.page;
              tail_row_lo_q <= res_row_lo;
              row_hi_q <= job_row_i;
              row_lo_q <= res_row_lo;
              if ((status_q == ST_OK) && !res_ok) status_q <= own_lost ? ST_WRITE_ERR : res_status;
              if (!second) begin
                emit_q <= B_FIN;
              end else if (prereg_q && (res_entry_i.page == prereg_page_q) && (status_q == ST_OK) &&
                           res_ok) begin
                prereg_q <= 1'b0;
                emit_q   <= B_PUSH;
              end else begin
                after_q <= B_END;
                emit_q  <= ((status_q == ST_OK) && res_ok) ? B_REG : B_END;
              end
            end else if ((status_q == ST_OK) && res_ok) begin
              // Registered with hz in the cycle it is taken
              if (direct_pre) prereg_q <= 1'b0;
              if (res_end) emit_q <= B_FIN;
            end else begin
              if ((status_q == ST_OK) && !res_skip) status_q <= res_status;
              if (res_end) emit_q <= B_FIN;
            end
          end
        end

        // Register with hz, then hand the reference on
        B_REG: begin
          if (hz_fire) emit_q <= after_q;
        end

        // Settle the append at the end of the first pass
        B_FIN: begin
          if (job_local_i && job_append_i) begin
            if (status_q != ST_OK) emit_q <= B_POST;
            else emit_q <= job_sink_i ? B_POST : B_NEW;
          end else if (job_cow_i && (status_q == ST_OK) && (ring_cow || job_spare_valid_i)) begin
            page_q <= tail_page_q;
            src_page_q <= tail_page_q;
            emit_q <= B_CREG;
          end else if (job_cow_i) begin
            if (status_q == ST_OK) status_q <= ST_RETRY;
            emit_q <= B_POST;
          end else if (job_append_i && (status_q != ST_OK) && job_tail_valid_i) begin
            emit_q <= B_DECREF;
          end else begin
            emit_q <= settle_next;
          end
          if (!job_local_i && job_append_i && (status_q == ST_OK)) begin
            mapped_q <= 1'b1;
            writes_q <= 2'd1;
          end
        end

        // Take the new ring page. The page it displaces keeps its entry until the write lands.
        B_NEW: begin
          if (fsm_alloc_fire) emit_q <= B_NEW_RSP;
        end

        // A slide asks here while its ring still maps the displaced page, and a ring copy after
        // it has released its shared page. The local pool can be empty within the committed
        // count, because the HZ_ENTRIES margin does not cover freed pages that are still in the
        // allocator's free queue or the tracker's output queue, nor earlier slides that await
        // their entry writes. All of these return without this job, so a refused request is
        // asked again and never fails the job.
        B_NEW_RSP: begin
          if (alloc_rsp_valid_i && !drop_wait_q) begin
            if (alloc_rsp_i.ok) begin
              tail_page_q <= alloc_rsp_i.pages[0];
              emit_q <= B_POST;
            end else begin
              emit_q <= B_NEW_WAIT;
            end
          end
        end

        // Let a pending drop through before asking again
        B_NEW_WAIT: emit_q <= B_NEW;

        // Register the copy source before its count is touched, so no free can reuse it under the copy
        B_CREG: begin
          if (hz_fire) emit_q <= B_REL;
        end

        B_REL: begin
          if (fsm_alloc_fire) emit_q <= B_REL_RSP;
        end

        B_REL_RSP: begin
          if (alloc_rsp_valid_i && !drop_wait_q) begin
            if (alloc_rsp_i.released) begin
              released_q <= 1'b1;
              copy_q <= 1'b1;
              if (ring_cow) begin
                emit_q <= B_NEW;
              end else begin
                tail_page_q <= job_spare_i;
                spare_used_q <= 1'b1;
                emit_q <= B_POST;
              end
            end else begin
              emit_q <= B_POST;
            end
          end
        end

        // Hand the entry write to the lookup side, and return an unused sink page
        B_POST: begin
          if (job_append_i) begin
            mapped_q <= (status_q == ST_OK);
            writes_q <= (status_q == ST_OK) ? (job_sink_i ? 2'd1 : 2'd2) : 2'(released_q);
          end else begin
            mapped_q <= copy_q && (status_q == ST_OK);
            writes_q <= 2'(copy_q);
          end
          if ((status_q != ST_OK) && job_append_i && job_sink_i && job_tail_valid_i)
            emit_q <= B_DECREF;
          else emit_q <= settle_next;
        end

        B_DECREF: begin
          if (fsm_alloc_fire) emit_q <= B_DECREF_RSP;
        end

        B_DECREF_RSP: begin
          if (alloc_rsp_valid_i && !drop_wait_q) emit_q <= settle_next;
        end

        // Return a spare that no copy took
        B_SPARE: begin
          if (fsm_alloc_fire) emit_q <= B_SPARE_RSP;
        end

        B_SPARE_RSP: begin
          if (alloc_rsp_valid_i && !drop_wait_q) begin
            spare_used_q <= 1'b1;
            emit_q <= B_APP;
          end
        end

        // The copy source's registration covers the read of a page appended in place
        B_PUSH: begin
          if (ref_in_ready) emit_q <= B_END;
        end

        // The tail page goes out only after app holds the gate entry
        B_APP: begin
          if (app_fire && job_seg_i) begin
            if ((status_q == ST_OK) && job_cow_i && !copy_q) begin
              prereg_q <= 1'b1;
              prereg_page_q <= tail_page_q;
            end
            emit_q <= B_DONE;
          end else if (app_fire) begin
            if (status_q == ST_OK) begin
              page_q   <= tail_page_q;
              lpage_q  <= job_last_i;
              row_hi_q <= job_row_i;
              row_lo_q <= tail_row_lo_q;
              after_q  <= B_END;
              emit_q   <= (job_cow_i && !copy_q) ? B_PUSH : B_REG;
            end else begin
              emit_q <= B_END;
            end
          end
        end

        B_DONE: begin
          if (done_go) emit_q <= B_IDLE;
        end

        default: begin
          if (end_go) begin
            if (!epass_q && job_two_pass_i) begin
              epass_q <= 1'b1;
              emit_q  <= B_RES;
            end else begin
              emit_q <= B_IDLE;
            end
          end
        end
      endcase
    end
  end

  assign dec_post_o = (emit_q == B_POST) || ((emit_q == B_FIN) && job_append_i && !job_local_i);
  assign dec_write_o = job_append_i ? ((status_q == ST_OK) || released_q) : copy_q;
  assign dec_header_o = (status_q == ST_OK) && job_append_i && job_local_i && !job_sink_i;
  assign done_go = (emit_q == B_DONE) && sts_in_ready;
  assign job_pop_o = (end_go && !(!epass_q && job_two_pass_i)) || done_go;
  assign slide_o = dec_post_o && dec_write_o && dec_entry_o.valid && old_valid_q;

  // Carry the statuses from part to part
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_status_q   <= ST_OK;
      table_status_q <= ST_OK;
    end else if (job_pop_o) begin
      if (job_first_i || (job_status_q == ST_OK)) job_status_q <= status_q;
      if (job_first_i || job_seg_i) table_status_q <= status_q;
    end
  end

  // The entry maps the new page, or is cleared when its old page went and no new one came
  always_comb begin
    dec_entry_o = '0;
    if ((status_q == ST_OK) && (job_append_i || copy_q)) begin
      dec_entry_o.valid = 1'b1;
      dec_entry_o.lpage_lo = job_last_i[13:0];
      dec_entry_o.page = (job_append_i && job_local_i && job_sink_i) ? job_tail_i : tail_page_q;
    end
  end

  // Emission outputs
  assign hz_reg_valid_o = (emit_q == B_CREG) ||
      (((emit_q == B_REG) || (direct && !direct_pre)) && ref_in_ready);
  assign hz_reg_o.page = direct ? res_entry_i.page : page_q;
  assign end_go = (emit_q == B_END) && ref_in_ready && (sts_in_ready || (!epass_q && job_two_pass_i));
  assign ref_push = (hz_fire && (emit_q != B_CREG)) || end_go || ((emit_q == B_PUSH) && ref_in_ready) ||
      (direct_pre && ref_in_ready);

  always_comb begin
    ref_in = '0;
    ref_in.job = job_slot_i;
    ref_in.pass.num = PASS_W'(epass_q);
    ref_in.pass.last = epass_q || !job_two_pass_i;
    if (job_look_i) ref_in.pass = job_pass_i;
    ref_in.fmt = job_fmt_i;
    if (emit_q == B_END) begin
      ref_in.end_mark = 1'b1;
      ref_in.status   = status_q;
    end else begin
      ref_in.status = ST_OK;
      ref_in.page   = direct ? res_entry_i.page : page_q;
      ref_in.lpage  = direct ? res_lpage : lpage_q;
      ref_in.row_hi = direct ? res_row_hi : row_hi_q;
      ref_in.row_lo = direct ? res_row_lo : row_lo_q;
    end
  end

  arn_fifo #(
      .T    (page_ref_t),
      .DEPTH(REF_DEPTH)
  ) u_ref_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (ref_push),
      .in_ready_o (ref_in_ready),
      .in_data_i  (ref_in),
      .out_valid_o(ref_valid_o),
      .out_ready_i(ref_ready_i),
      .out_data_o (ref_o),
      .count_o    ()
  );

  // Append request, exactly one per job
  assign app_valid_o = (emit_q == B_APP);

  always_comb begin
    app_req_o = '0;
    app_req_o.job = job_slot_i;
    app_req_o.page = tail_page_q;
    app_req_o.row = job_row_i;
    app_req_o.rows = job_rows_i;
    app_req_o.tok = job_tok_i;
    app_req_o.last = job_app_last_i;
    app_req_o.fmt = job_fmt_i;
    app_req_o.drop = (status_q != ST_OK);
    app_req_o.copy = copy_q && (status_q == ST_OK);
    app_req_o.copy_src = src_page_q;
    app_req_o.copy_rows = job_row_i;
  end

  // Allocator requests
  logic fsm_alloc_valid;
  logic fsm_alloc_state;
  logic [PAGE_ID_W-1:0] drop_page_q;
  logic drop_start;
  logic drop_set;
  logic [PAGE_ID_W-1:0] drop_set_page;

  assign fsm_alloc_state = (emit_q == B_DECREF) || (emit_q == B_NEW) || (emit_q == B_REL) ||
      (emit_q == B_SPARE) || (emit_q == B_DECREF_RSP) || (emit_q == B_NEW_RSP) ||
      (emit_q == B_REL_RSP) || (emit_q == B_SPARE_RSP);
  assign drop_start = drop_need_q && !drop_req_q && !drop_wait_q && !fsm_alloc_state;

  // Drop the reference of the page that the new entry displaced once its write has landed, or of the
  // new page when the write failed, between the job's own requests
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drop_need_q <= 1'b0;
      drop_req_q  <= 1'b0;
      drop_wait_q <= 1'b0;
      drop_page_q <= '0;
    end else begin
      if (drop_set) begin
        drop_need_q <= 1'b1;
        drop_page_q <= drop_set_page;
      end
      if (drop_start) begin
        drop_need_q <= 1'b0;
        drop_req_q  <= 1'b1;
      end
      if (drop_req_q && alloc_req_ready_i) begin
        drop_req_q  <= 1'b0;
        drop_wait_q <= 1'b1;
      end
      if (drop_wait_q && alloc_rsp_valid_i) drop_wait_q <= 1'b0;
    end
  end

  always_comb begin
    alloc_req_o = '0;
    alloc_req_o.op = AL_DECREF;
    alloc_req_o.pool = POOL_GLOBAL;
    alloc_req_o.page = job_tail_i;
    if (emit_q == B_REL) begin
      alloc_req_o.op   = AL_RELEASE_SHARED;
      alloc_req_o.page = src_page_q;
    end else if (emit_q == B_SPARE) begin
      alloc_req_o.page = job_spare_i;
    end else if (emit_q == B_NEW) begin
      alloc_req_o.op = AL_ALLOC;
      alloc_req_o.pool = POOL_LOCAL;
      alloc_req_o.count = ADM_CNT_W'(1);
      alloc_req_o.page = '0;
    end
    if (drop_req_q) begin
      alloc_req_o = '0;
      alloc_req_o.op = AL_DECREF;
      alloc_req_o.pool = POOL_GLOBAL;
      alloc_req_o.page = drop_page_q;
    end
  end

  assign fsm_alloc_valid = (emit_q == B_DECREF) || (emit_q == B_NEW) || (emit_q == B_REL) ||
      (emit_q == B_SPARE);
  assign alloc_req_valid_o = drop_req_q || (fsm_alloc_valid && !drop_wait_q);
  assign alloc_rsp_ready_o = drop_wait_q || (emit_q == B_DECREF_RSP) || (emit_q == B_NEW_RSP) ||
      (emit_q == B_REL_RSP) || (emit_q == B_SPARE_RSP);

  // Job outcomes wait for the responses of their entry writes
  bt_sts_t sts_in;

  assign sts_in.job = job_slot_i;
  assign sts_in.status = status_q;
  assign sts_in.pages_read = read_count_q;
  assign sts_in.pages_new = 16'(mapped_q);
  assign sts_in.pages_freed = 16'(released_q);

  arn_bt_outcome #(
      .sts_t       (bt_sts_t),
      .STS_DEPTH   (STS_DEPTH),
      .WR_RES_DEPTH(WR_RES_DEPTH)
  ) u_outcome (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .push_i          (job_pop_o),
      .merge_i         (!job_final_i),
      .push_ready_o    (sts_in_ready),
      .sts_i           (sts_in),
      .writes_i        (writes_q),
      .named_i         (named_q),
      .named_page_i    (named_page_q),
      .displaced_i     (displaced_q),
      .displaced_page_i(displaced_page_q),
      .wr_done_i       (wr_done_i),
      .wr_done_err_i   (wr_done_err_i),
      .wr_res_valid_o  (wr_res_valid),
      .drop_need_i     (drop_need_q),
      .drop_req_i      (drop_req_q),
      .drop_set_o      (drop_set),
      .drop_set_page_o (drop_set_page),
      .sts_valid_o     (sts_valid_o),
      .sts_ready_i     (sts_ready_i),
      .sts_o           (sts_o)
  );

  assign res_ready_o = (emit_q == B_RES) &&
      (!direct_page || ((hz_reg_ready_i || direct_pre) && ref_in_ready));

  // Keep the pass bit for the order check
  logic unused;
  assign unused = ^{res_tag.pass, alloc_rsp_i.pages[2:1]};

`ifndef SYNTHESIS
  a_hz_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      hz_reg_valid_o && !hz_reg_ready_i |=> hz_reg_valid_o && $stable(
      hz_reg_o
  ));
  a_app_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      app_valid_o && !app_ready_i |=> app_valid_o && $stable(
      app_req_o
  ));
  a_ref_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ref_valid_o && !ref_ready_i |=> ref_valid_o && $stable(
      ref_o
  ));
  a_ref_pushed_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ref_push |-> ref_in_ready);
  a_result_pass :
  assert property (@(posedge clk_i) disable iff (!rst_ni) job_res_fire |-> res_tag.pass == epass_q);
  a_drop_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (drop_req_q || drop_wait_q) |-> !fsm_alloc_fire);
  a_drop_between :
  assert property (@(posedge clk_i) disable iff (!rst_ni) drop_start |-> !fsm_alloc_state);
  a_drop_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) drop_set |-> !drop_need_q);
  // Remember a refused local allocation until it is granted
  logic new_rsp_fire;
  logic refused_q;
  logic [JOB_W-1:0] refused_job_q;
  logic refused_copy_q;
  logic refused_released_q;
  logic granted_q;
  logic [PAGE_ID_W-1:0] granted_page_q;

  assign new_rsp_fire = (emit_q == B_NEW_RSP) && alloc_rsp_valid_i && !drop_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refused_q <= 1'b0;
      refused_job_q <= '0;
      refused_copy_q <= 1'b0;
      refused_released_q <= 1'b0;
      granted_q <= 1'b0;
      granted_page_q <= '0;
    end else begin
      if ((emit_q == B_IDLE) && job_valid_i) granted_q <= 1'b0;
      if (new_rsp_fire && !alloc_rsp_i.ok) begin
        refused_q <= 1'b1;
        refused_job_q <= job_slot_i;
        refused_copy_q <= copy_q;
        refused_released_q <= released_q;
      end
      if (new_rsp_fire && alloc_rsp_i.ok) begin
        refused_q <= 1'b0;
        granted_q <= 1'b1;
        granted_page_q <= alloc_rsp_i.pages[0];
      end
    end
  end

  a_new_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (emit_q == B_NEW) && alloc_req_valid_o && !drop_req_q |->
      (alloc_req_o.op == AL_ALLOC) && (alloc_req_o.pool == POOL_LOCAL) && (alloc_req_o.count == ADM_CNT_W'(1)));
  a_new_only_ring :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (emit_q == B_NEW) |-> job_local_i && !job_sink_i && (job_append_i || (copy_q && released_q)));
  a_refused_waits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      new_rsp_fire && !alloc_rsp_i.ok |=> (emit_q == B_NEW_WAIT) && $stable(
      status_q
  ) && $stable(
      tail_page_q
  ));
  a_refused_stays :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      refused_q |-> job_valid_i && (job_slot_i == refused_job_q) && (copy_q == refused_copy_q) &&
      (released_q == refused_released_q) && (status_q == ST_OK) &&
      ((emit_q == B_NEW_WAIT) || (emit_q == B_NEW) || (emit_q == B_NEW_RSP)));
  a_copy_granted :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (emit_q == B_POST) && copy_q && ring_cow |->
      !refused_q && granted_q && (tail_page_q == granted_page_q) && (status_q == ST_OK));
  a_slide_granted :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (emit_q == B_POST) && job_append_i && ring_cow && (status_q == ST_OK) |->
      !refused_q && granted_q && (tail_page_q == granted_page_q));
  a_post_needed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (emit_q == B_POST) |-> (job_local_i && job_append_i) || job_cow_i);
  a_cow_partial_page :
  assert property (@(posedge clk_i) disable iff (!rst_ni) job_valid_i && job_cow_i |-> !job_append_i);
  a_copy_rows :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      app_valid_o && app_req_o.copy |-> (app_req_o.copy_rows != '0) && !app_req_o.drop &&
      (app_req_o.copy_src != app_req_o.page));
  a_spare_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (emit_q == B_SPARE) |-> job_spare_valid_i && !spare_used_q);
  a_append_tail_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      job_res_fire && job_append_i && !epass_q && (status_q == ST_OK) && !res_tail |->
      tail_page_q == job_tail_i);

  // Live keys of a pass leave in increasing order, so their ranges are disjoint
  logic [LPAGE_W+ROW_W-1:0] last_key_q;
  logic first_ref_q;
  logic ref_page_fire;
  assign ref_page_fire = ref_valid_o && ref_ready_i && !ref_o.end_mark;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_key_q  <= '0;
      first_ref_q <= 1'b1;
    end else if (ref_valid_o && ref_ready_i) begin
      last_key_q  <= {ref_o.lpage, ref_o.row_hi};
      first_ref_q <= ref_o.end_mark;
    end
  end

  a_keys_disjoint :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ref_page_fire && !first_ref_q |-> {ref_o.lpage, ref_o.row_lo} > last_key_q);
  a_live_rows :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ref_page_fire |-> ref_o.row_lo <= ref_o.row_hi);

  // No page twice in one pass
  logic [PAGE_ID_W-1:0] pass_pages[$];

  // Clear the list on reset too, since a reset can cut a pass short
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_pages.delete();
    end else if (ref_valid_o && ref_ready_i) begin
      if (ref_o.end_mark) begin
        pass_pages.delete();
      end else begin
        foreach (pass_pages[k]) begin
          a_page_once :
          assert (pass_pages[k] != ref_o.page)
          else $error("page %0d named twice in one pass of job %0d", ref_o.page, ref_o.job);
        end
        pass_pages.push_back(ref_o.page);
      end
    end
  end

  a_one_end_per_pass :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      job_pop_o && !job_check_i && !job_seg_i |-> (emit_q == B_END) && (epass_q == job_two_pass_i));
  a_part_no_marker :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      job_pop_o && (job_check_i || job_seg_i) |-> (emit_q == B_DONE) && !job_final_i);
  a_part_kind :
  assert property (@(posedge clk_i) disable iff (!rst_ni) job_valid_i |-> ($countones(
      {job_check_i, job_seg_i, job_look_i}
  ) <= 1) && (job_first_i || job_check_i || job_seg_i || job_look_i));
  a_prereg_closed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      prereg_q && job_valid_i && job_look_i && (emit_q == B_IDLE) |-> job_pass_i.num == '0);
  a_seg_rows :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      app_valid_o |-> (job_rows_i != '0) &&
      (32'(job_row_i) + 32'(job_rows_i) <= TOKENS_PER_PAGE));
`endif

endmodule
