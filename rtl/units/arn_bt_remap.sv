// Ring remap of one local table

module arn_bt_remap #(
    parameter int unsigned USER_W = 29,
    // Reads kept unanswered, three cache lines, so a long ring is read at the fill rate
    parameter int unsigned WINDOW = 48
) (
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    // Table and the length it must reach
    input  logic                                       start_i,
    input  logic                [  arn_pkg::SEQ_W-1:0] seq_i,
    input  logic                [arn_pkg::LAYER_W-1:0] layer_i,
    input  logic                [  arn_pkg::KVH_W-1:0] kv_head_i,
    input  logic                [ arn_pkg::ADDR_W-1:0] table_i,
    input  logic                [                10:0] ring_len_i,
    input  logic                [                10:0] counted_len_i,
    input  logic                                       grow_only_i,
    input  logic                                       anchor_valid_i,
    input  logic                [arn_pkg::LPAGE_W-1:0] anchor_i,
    // Sequences that open afresh
    input  logic                                       seq_open_i,
    input  logic                [  arn_pkg::SEQ_W-1:0] seq_open_seq_i,
    output logic                                       busy_o,
    output logic                                       done_o,
    output logic                [                10:0] ring_len_o,
    output logic                [arn_pkg::STATUS_W-1:0] status_o,
    // Translation cache
    output logic                                       acc_valid_o,
    input  logic                                       acc_ready_i,
    output logic                                       acc_write_o,
    output logic                [  arn_pkg::SEQ_W-1:0] acc_seq_o,
    output logic                [arn_pkg::LAYER_W-1:0] acc_layer_o,
    output logic                [  arn_pkg::KVH_W-1:0] acc_kv_head_o,
    output logic                [arn_pkg::LPAGE_W-1:0] acc_lpage_o,
    output logic                [ arn_pkg::ADDR_W-1:0] acc_table_o,
    output arn_pkg::bt_entry_t                         acc_data_o,
    output logic                [          USER_W-1:0] acc_user_o,
    input  logic                                       res_valid_i,
    output logic                                       res_ready_o,
    input  arn_pkg::bt_entry_t                         res_entry_i,
    input  logic                                       res_err_i,
    input  logic                [          USER_W-1:0] res_user_i,
    input  logic                                       wr_queue_empty_i,
    // Entry write responses of the step, in order
    input  logic                                       wr_done_i,
    input  logic                                       wr_done_err_i,
    // Page releases and the committed count
    output logic                                       alloc_req_valid_o,
    input  logic                                       alloc_req_ready_i,
    output arn_pkg::alloc_req_t                        alloc_req_o,
    input  logic                                       alloc_rsp_valid_i,
    output logic                                       alloc_rsp_ready_o,
    input  arn_pkg::alloc_rsp_t                        alloc_rsp_i
);

  import arn_pkg::*;

  localparam int unsigned RING_LEN_W = 11;
  localparam int unsigned RING_ENTRY = 3;
  localparam int unsigned RING_MAX = 1025;
  localparam int unsigned KEEP_WORDS = 2048;
  localparam int unsigned KEEP_AW = $clog2(KEEP_WORDS);
  localparam int unsigned KEEP_W = PAGE_ID_W + 2;
  localparam int unsigned OUT_W = $clog2(WINDOW + 1);
  localparam int unsigned WR_DEPTH = 32;
  // Leave four of the cache's sixteen unanswered writes to jobs of other tables
  localparam int unsigned WR_SHARE = 12;

  typedef enum logic [3:0] {
    M_IDLE,
    M_CHECK,
    M_HEAD,
    M_HEAD_RES,
    M_SCAN,
    M_TAKE,
    M_UNDO,
    M_PLACE,
    M_HEADER,
    M_UNRES,
    M_FINISH
  } remap_state_e;

  remap_state_e state_q;

  // Table
  logic [SEQ_W-1:0] seq_q;
  logic [LAYER_W-1:0] layer_q;
  logic [KVH_W-1:0] head_q;
  logic [ADDR_W-1:0] table_q;
  logic [RING_LEN_W-1:0] new_len_q;
  logic [RING_LEN_W-1:0] old_len_q;
  logic [RING_LEN_W-1:0] keep_len_q;
  logic [RING_LEN_W-1:0] out_len_q;
  logic [RING_LEN_W-1:0] counted_len_q;
  logic skipped_q;
  logic [RING_LEN_W-1:0] old_newest_q;
  logic [1:0] header_hi_q;
  logic grow_only_q;
  logic anchor_valid_q;
  logic [LPAGE_W-1:0] anchor_q;
  logic [STATUS_W-1:0] status_q;

  // Table of each sequence whose own job's remap failed, which the walker then leaves as it is
  localparam int unsigned MARK_W = 1 + LAYER_W + KVH_W;

  logic mark_we;
  logic [SEQ_W-1:0] mark_waddr;
  logic [MARK_W-1:0] mark_wdata;
  logic [MARK_W-1:0] mark_rdata;
  logic mark_hit;

  always_comb begin
    mark_we = seq_open_i;
    mark_waddr = seq_open_seq_i;
    mark_wdata = '0;
    if (done_o && grow_only_q && (status_q != ST_OK)) begin
      mark_we = 1'b1;
      mark_waddr = seq_q;
      mark_wdata = {1'b1, layer_q, head_q};
    end
  end

  arn_ram_1r1w #(
      .WORDS(1 << SEQ_W),
      .WIDTH(MARK_W)
  ) u_mark (
      .clk_i  (clk_i),
      .we_i   (mark_we),
      .waddr_i(mark_waddr),
      .wdata_i(mark_wdata),
      .re_i   (start_i),
      .raddr_i(seq_i),
      .rdata_o(mark_rdata)
  );

  assign mark_hit = !grow_only_q && (mark_rdata == {1'b1, layer_q, head_q});

  // Decode the header
  bt_header_t header;
  logic header_ok;
  logic [RING_LEN_W-1:0] header_len;
  logic [RING_LEN_W-1:0] header_newest;

  assign header = bt_header_t'(res_entry_i);
  assign header_len = header.ring_len;
  assign header_newest = header.newest;
  assign header_ok = header.valid && (header_len != '0) && (header_newest < header_len) &&
      (header_len <= RING_LEN_W'(RING_MAX));

  // Scan the old ring from the newest slot down
  logic [RING_LEN_W:0] issued_q;
  logic [RING_LEN_W-1:0] issue_slot_q;
  logic [OUT_W-1:0] out_q;
  logic scan_read;
  logic acc_fire;
  logic res_fire;

  assign acc_fire = acc_valid_o && acc_ready_i;
  assign res_fire = res_valid_i && res_ready_o;
  assign scan_read = (state_q == M_SCAN) && (issued_q < (RING_LEN_W + 1)'(old_len_q)) &&
      (out_q < OUT_W'(WINDOW));

  // Scan results
  logic r1_valid_q;
  bt_entry_t r1_entry_q;
  logic r1_err_q;
  logic [RING_LEN_W:0] taken_q;
  logic top_seen_q;
  logic top_valid_q;
  logic [LPAGE_W-1:0] top_q;
  logic [LPAGE_W-1:0] expect_q;
  logic scan_err_q;

  // Place the newest page relative to the job's own page, or by the header's high bits
  logic [13:0] anchor_dist;
  logic [LPAGE_W-1:0] top_full;

  assign anchor_dist = anchor_q[13:0] - r1_entry_q.lpage_lo;
  assign top_full = anchor_valid_q ? anchor_q - LPAGE_W'(anchor_dist) :
      LPAGE_W'({header_hi_q, r1_entry_q.lpage_lo});

  // Keep the entry or release it later
  logic r1_top;
  logic r1_keep;
  logic r1_mapped;
  logic r1_buffered;

  assign r1_top = !top_seen_q;
  assign r1_mapped = !r1_err_q && r1_entry_q.valid;
  assign r1_buffered = (taken_q < (RING_LEN_W + 1)'(keep_len_q));
  always_comb begin
    if (r1_top) begin
      r1_keep = r1_mapped && r1_buffered;
    end else begin
      r1_keep = top_valid_q && r1_mapped && r1_buffered &&
          (r1_entry_q.lpage_lo == expect_q[13:0]);
    end
  end
  assign res_ready_o = (state_q == M_HEAD_RES) || (state_q == M_SCAN);

  // Slot of the newest page
  logic slot_start;
  logic slot_busy;
  logic slot_done;
  logic [RING_LEN_W-1:0] slot_value;
  logic top_slot_ready_q;
  logic [RING_LEN_W-1:0] top_slot_q;

  assign slot_start = r1_valid_q && r1_top && r1_keep;

  arn_bt_slot #(
      .VALUE_W(LPAGE_W),
      .RING_W (RING_LEN_W)
  ) u_slot (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .start_i   (slot_start),
      .value_i   (top_full),
      .ring_len_i(new_len_q),
      .busy_o    (slot_busy),
      .done_o    (slot_done),
      .slot_o    (slot_value)
  );

  // Old entries by distance from the newest
  logic keep_en;
  logic keep_we;
  logic [KEEP_AW-1:0] keep_addr;
  logic [KEEP_W-1:0] keep_wdata;
  logic [KEEP_W-1:0] keep_rdata;

  arn_ram_sp #(
      .WORDS(KEEP_WORDS),
      .WIDTH(KEEP_W)
  ) u_keep (
      .clk_i  (clk_i),
      .en_i   (keep_en),
      .we_i   (keep_we),
      .addr_i (keep_addr),
      .wdata_i(keep_wdata),
      .rdata_o(keep_rdata)
  );

  // Walk the stored entries to take pages out, give them back or place them
  logic walk_phase;
  logic [RING_LEN_W:0] it_q;
  logic [RING_LEN_W:0] it_end;
  logic [RING_LEN_W-1:0] it_old_q;
  logic [RING_LEN_W-1:0] it_new_q;
  logic [RING_LEN_W:0] take_end_q;
  logic w_valid_q;
  logic [RING_LEN_W-1:0] w_dist_q;
  logic [RING_LEN_W-1:0] w_old_q;
  logic [RING_LEN_W-1:0] w_new_q;
  logic k_mapped;
  logic k_keep;
  logic [PAGE_ID_W-1:0] k_page;
  logic w_moves;
  logic w_write;
  logic w_done;
  logic it_go;
  logic stop_q;
  logic hdr_sent_q;

  assign walk_phase = (state_q == M_TAKE) || (state_q == M_UNDO) || (state_q == M_PLACE);
  assign k_mapped = keep_rdata[KEEP_W-1];
  assign k_keep = keep_rdata[KEEP_W-2];
  assign k_page = keep_rdata[PAGE_ID_W-1:0];
  assign w_moves = k_keep && (w_old_q != w_new_q);

  always_comb begin
    unique case (state_q)
      M_TAKE: it_end = (RING_LEN_W + 1)'(old_len_q);
      M_UNDO: it_end = take_end_q;
      default: it_end = (RING_LEN_W + 1)'(keep_len_q);
    endcase
  end

  // Clear every old entry but a kept page that stays, then write each kept page to its new entry
  always_comb begin
    unique case (state_q)
      M_TAKE: w_write = !k_keep || w_moves;
      M_PLACE: w_write = k_keep;
      default: w_write = 1'b0;
    endcase
  end

  // Write bookkeeping
  logic rel_in_ready;
  logic rel_valid;
  logic fail_valid;
  logic fail_pop;
  logic [RING_LEN_W-1:0] fail_dist;
  logic room;
  logic noted_idle;
  logic answers_idle;
  logic undo_release;
  logic undo_kept;

  // Give back every held page but those whose clear failed, which are still in the table
  assign undo_kept = fail_valid && (fail_dist == w_dist_q);
  assign undo_release = (state_q == M_UNDO) && w_valid_q && w_moves && !undo_kept;
  assign fail_pop = (state_q == M_UNDO) && w_valid_q && w_moves && undo_kept;

  always_comb begin
    w_done = 1'b0;
    if (w_valid_q) begin
      if (state_q == M_UNDO) w_done = !undo_release || rel_in_ready;
      else w_done = !w_write || acc_ready_i;
    end
  end

  // Step on only while the cache has sent every queued write, so that a step write never waits at
  // the head of the cache's input for the sys write port while a job's lookup waits behind it
  assign it_go = walk_phase && (it_q < it_end) && (!w_valid_q || w_done) &&
      ((state_q == M_UNDO) || (room && wr_queue_empty_i)) && !((state_q == M_TAKE) && stop_q);

  always_comb begin
    keep_en = 1'b0;
    keep_we = 1'b0;
    keep_addr = KEEP_AW'(taken_q);
    keep_wdata = {r1_mapped, r1_keep, r1_entry_q.page};
    if ((state_q == M_SCAN) && r1_valid_q) begin
      keep_en = 1'b1;
      keep_we = 1'b1;
    end else if (it_go) begin
      keep_en   = 1'b1;
      keep_addr = KEEP_AW'(it_q);
    end
  end

  // Build the new header
  bt_header_t new_header;

  always_comb begin
    new_header = '0;
    new_header.valid = 1'b1;
    new_header.ring_len = new_len_q;
    if (top_valid_q) begin
      new_header.newest_hi = top_q[15:14];
      new_header.newest = top_slot_q;
    end
  end

  // Cache accesses
  logic [13:0] place_lpage;

  assign place_lpage = top_q[13:0] - 14'(w_dist_q);

  always_comb begin
    acc_valid_o = 1'b0;
    acc_write_o = 1'b0;
    acc_lpage_o = '0;
    acc_data_o  = '0;
    unique case (state_q)
      M_HEAD: acc_valid_o = 1'b1;
      M_SCAN: begin
        acc_valid_o = scan_read;
        acc_lpage_o = LPAGE_W'(RING_ENTRY) + LPAGE_W'(issue_slot_q);
      end
      M_TAKE: begin
        acc_valid_o = w_valid_q && w_write;
        acc_write_o = 1'b1;
        acc_lpage_o = LPAGE_W'(RING_ENTRY) + LPAGE_W'(w_old_q);
      end
      M_PLACE: begin
        acc_valid_o = w_valid_q && w_write;
        acc_write_o = 1'b1;
        acc_lpage_o = LPAGE_W'(RING_ENTRY) + LPAGE_W'(w_new_q);
        acc_data_o.valid = 1'b1;
        acc_data_o.lpage_lo = place_lpage;
        acc_data_o.page = k_page;
      end
      M_HEADER: begin
        acc_valid_o = !hdr_sent_q;
        acc_write_o = 1'b1;
        acc_data_o  = bt_entry_t'(new_header);
      end
      default: ;
    endcase
  end

  assign acc_seq_o = seq_q;
  assign acc_layer_o = layer_q;
  assign acc_kv_head_o = head_q;
  assign acc_table_o = table_q;
  assign acc_user_o = USER_W'(acc_lpage_o);

  // Note each write as it goes, and release pages on the responses
  arn_bt_remap_wr #(
      .WR_DEPTH(WR_DEPTH),
      .WR_SHARE(WR_SHARE)
  ) u_wr (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .note_i           (acc_fire && acc_write_o),
      .take_i           (state_q == M_TAKE),
      .place_i          (state_q == M_PLACE),
      .keep_i           (k_keep),
      .mapped_i         (k_mapped),
      .moves_i          (w_moves),
      .distance_i       (w_dist_q),
      .page_i           (k_page),
      .wr_done_i        (wr_done_i),
      .wr_done_err_i    (wr_done_err_i),
      .room_o           (room),
      .noted_idle_o     (noted_idle),
      .undo_i           (state_q == M_UNDO),
      .undo_release_i   (undo_release),
      .rel_in_ready_o   (rel_in_ready),
      .fail_pop_i       (fail_pop),
      .fail_valid_o     (fail_valid),
      .fail_dist_o      (fail_dist),
      .unres_i          (state_q == M_UNRES),
      .unres_amount_i   (RES_W'(old_len_q - new_len_q)),
      .rel_valid_o      (rel_valid),
      .answers_idle_o   (answers_idle),
      .alloc_req_valid_o(alloc_req_valid_o),
      .alloc_req_ready_i(alloc_req_ready_i),
      .alloc_req_o      (alloc_req_o),
      .alloc_rsp_valid_i(alloc_rsp_valid_i),
      .alloc_rsp_ready_o(alloc_rsp_ready_o)
  );

  logic alloc_fire;

  assign alloc_fire = alloc_req_valid_o && alloc_req_ready_i;

  // Count only the step's own reads, writes and allocator answers, because jobs of other tables
  // share the cache and the allocator with it
  logic writes_idle;
  logic quiet;

  assign writes_idle = !w_valid_q && noted_idle;
  assign quiet = (out_q == '0) && !r1_valid_q && !rel_valid && answers_idle && writes_idle;

  // Step
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= M_IDLE;
      seq_q <= '0;
      layer_q <= '0;
      head_q <= '0;
      table_q <= '0;
      new_len_q <= '0;
      old_len_q <= '0;
      keep_len_q <= '0;
      out_len_q <= '0;
      counted_len_q <= '0;
      skipped_q <= 1'b0;
      old_newest_q <= '0;
      header_hi_q <= '0;
      grow_only_q <= 1'b0;
      anchor_valid_q <= 1'b0;
      anchor_q <= '0;
      status_q <= ST_OK;
      issued_q <= '0;
      issue_slot_q <= '0;
      out_q <= '0;
      r1_valid_q <= 1'b0;
      r1_entry_q <= '0;
      r1_err_q <= 1'b0;
      taken_q <= '0;
      top_seen_q <= 1'b0;
      top_valid_q <= 1'b0;
      top_q <= '0;
      expect_q <= '0;
      scan_err_q <= 1'b0;
      top_slot_ready_q <= 1'b0;
      top_slot_q <= '0;
      it_q <= '0;
      it_old_q <= '0;
      it_new_q <= '0;
      take_end_q <= '0;
      w_valid_q <= 1'b0;
      w_dist_q <= '0;
      w_old_q <= '0;
      w_new_q <= '0;
      stop_q <= 1'b0;
      hdr_sent_q <= 1'b0;
    end else begin
      // Outstanding reads
      out_q <= out_q + OUT_W'(scan_read && acc_fire) - OUT_W'((state_q == M_SCAN) && res_fire);
      if (slot_done) begin
        top_slot_ready_q <= 1'b1;
        top_slot_q <= slot_value;
      end

      // Stop at the first failed write
      if (wr_done_i && wr_done_err_i) begin
        stop_q <= 1'b1;
        if (status_q == ST_OK) status_q <= ST_WRITE_ERR;
      end

      // Step through the stored entries with both slots
      if (it_go) begin
        w_valid_q <= 1'b1;
        w_dist_q <= RING_LEN_W'(it_q);
        w_old_q <= it_old_q;
        w_new_q <= it_new_q;
        it_q <= it_q + (RING_LEN_W + 1)'(1);
        it_old_q <= (it_old_q == '0) ? old_len_q - RING_LEN_W'(1) : it_old_q - RING_LEN_W'(1);
        it_new_q <= (it_new_q == '0) ? new_len_q - RING_LEN_W'(1) : it_new_q - RING_LEN_W'(1);
      end else if (w_done) begin
        w_valid_q <= 1'b0;
      end

      unique case (state_q)
        M_IDLE: begin
          if (start_i) begin
            seq_q <= seq_i;
            layer_q <= layer_i;
            head_q <= kv_head_i;
            table_q <= table_i;
            new_len_q <= ring_len_i;
            out_len_q <= ring_len_i;
            counted_len_q <= counted_len_i;
            skipped_q <= 1'b0;
            grow_only_q <= grow_only_i;
            anchor_valid_q <= anchor_valid_i;
            anchor_q <= anchor_i;
            status_q <= ST_OK;
            stop_q <= 1'b0;
            hdr_sent_q <= 1'b0;
            state_q <= M_CHECK;
          end
        end

        M_CHECK: state_q <= mark_hit ? M_FINISH : M_HEAD;

        // Read the header
        M_HEAD: begin
          if (acc_fire) state_q <= M_HEAD_RES;
        end

        M_HEAD_RES: begin
          if (res_fire) begin
            issued_q <= '0;
            issue_slot_q <= header_newest;
            old_newest_q <= header_newest;
            header_hi_q <= header.newest_hi;
            taken_q <= '0;
            top_seen_q <= 1'b0;
            top_valid_q <= 1'b0;
            scan_err_q <= 1'b0;
            top_slot_ready_q <= 1'b0;
            top_slot_q <= '0;
            old_len_q <= header_len;
            keep_len_q <= (header_len < new_len_q) ? header_len : new_len_q;
            if (res_err_i) begin
              // Leave a table whose header cannot be read as it is
              status_q <= ST_READ_ERR;
              state_q  <= M_FINISH;
            end else if (!header.valid && !grow_only_q && (counted_len_q > new_len_q)) begin
              // Return the shrink's share of a table whose header is invalid, which no remap lays out
              old_len_q <= counted_len_q;
              skipped_q <= 1'b1;
              state_q   <= M_UNRES;
            end else if (!header_ok || (header_len == new_len_q)) begin
              state_q <= M_FINISH;
            end else if (grow_only_q && (header_len > new_len_q)) begin
              // Leave a shrink to the walker, so a job runs on the old layout
              out_len_q <= header_len;
              state_q   <= M_FINISH;
            end else begin
              state_q <= M_SCAN;
            end
          end
        end

        // Read the whole old ring before any write
        M_SCAN: begin
          if (scan_read && acc_fire) begin
            issued_q <= issued_q + (RING_LEN_W + 1)'(1);
            issue_slot_q <= (issue_slot_q == '0) ? old_len_q - RING_LEN_W'(1) :
                issue_slot_q - RING_LEN_W'(1);
          end
          r1_valid_q <= res_fire;
          if (res_fire) begin
            r1_entry_q <= res_entry_i;
            r1_err_q   <= res_err_i;
          end
          if (r1_valid_q) begin
            taken_q <= taken_q + (RING_LEN_W + 1)'(1);
            expect_q <= expect_q - LPAGE_W'(1);
            if (r1_err_q) scan_err_q <= 1'b1;
            if (r1_top) begin
              top_seen_q <= 1'b1;
              top_valid_q <= r1_keep;
              top_q <= top_full;
              expect_q <= top_full - LPAGE_W'(1);
              // Use slot 0 when no ring page is mapped
              if (!r1_keep) top_slot_ready_q <= 1'b1;
            end
          end
          if ((taken_q == (RING_LEN_W + 1)'(old_len_q)) && !r1_valid_q && top_slot_ready_q) begin
            it_q <= '0;
            it_old_q <= old_newest_q;
            it_new_q <= top_slot_q;
            if (scan_err_q) begin
              // Leave a table with an unreadable entry as it is
              status_q <= ST_READ_ERR;
              state_q  <= M_FINISH;
            end else begin
              state_q <= M_TAKE;
            end
          end
        end

        // Take out every page that goes or moves
        M_TAKE: begin
          if ((stop_q || (it_q == (RING_LEN_W + 1)'(old_len_q))) && writes_idle) begin
            take_end_q <= it_q;
            it_q <= '0;
            it_old_q <= old_newest_q;
            it_new_q <= top_slot_q;
            state_q <= stop_q ? M_UNDO : M_PLACE;
          end
        end

        // After a failed clear, give back the kept pages already taken out
        M_UNDO: begin
          if ((it_q == take_end_q) && !w_valid_q) state_q <= M_FINISH;
        end

        // Write each kept page into its new slot
        M_PLACE: begin
          if ((it_q == (RING_LEN_W + 1)'(keep_len_q)) && writes_idle) begin
            state_q <= stop_q ? M_FINISH : M_HEADER;
          end
        end

        M_HEADER: begin
          if (acc_fire) hdr_sent_q <= 1'b1;
          if (hdr_sent_q && writes_idle) begin
            if (stop_q) state_q <= M_FINISH;
            else state_q <= (old_len_q > new_len_q) ? M_UNRES : M_FINISH;
          end
        end

        // Return the shrink's reservation once the header names the new length
        M_UNRES: begin
          if (alloc_fire && !rel_valid) state_q <= M_FINISH;
        end

        // Wait for every write and allocator answer
        default: begin
          if (quiet) state_q <= M_IDLE;
        end
      endcase
    end
  end

  assign done_o = (state_q == M_FINISH) && quiet;
  assign busy_o = (state_q != M_IDLE);
  assign ring_len_o = out_len_q;
  assign status_o = status_q;

  // Unused fields
  logic unused;
  assign unused = ^{res_user_i, alloc_rsp_i, slot_busy, header.reserved_hi, header.reserved_lo};

`ifndef SYNTHESIS
  a_mark_one_writer :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      seq_open_i |-> !(done_o && grow_only_q && (status_q != ST_OK)));
  a_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> state_q == M_IDLE);
  a_ring_len :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      start_i |-> (ring_len_i >= RING_LEN_W'(2)) && (ring_len_i <= RING_LEN_W'(RING_MAX)));
  a_acc_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      acc_valid_o && !acc_ready_i |=> acc_valid_o && $stable(
      acc_lpage_o
  ) && $stable(
      acc_data_o
  ) && $stable(
      acc_write_o
  ));
  a_alloc_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      alloc_req_valid_o && !alloc_req_ready_i |=> alloc_req_valid_o && $stable(
      alloc_req_o
  ));
  a_write_in_ring :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      acc_valid_o && acc_write_o && (acc_lpage_o != '0) |-> (32'(acc_lpage_o) >= RING_ENTRY) &&
      ((32'(acc_lpage_o) < RING_ENTRY + 32'(old_len_q)) ||
       (32'(acc_lpage_o) < RING_ENTRY + 32'(new_len_q))));
  a_header_only_at_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      acc_valid_o && acc_write_o && (acc_lpage_o == '0) |-> state_q == M_HEADER);
  a_old_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == M_SCAN |-> 32'(old_len_q) <= KEEP_WORDS);
  a_result_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      res_valid_i && busy_o |-> (state_q == M_HEAD_RES) || (state_q == M_SCAN));
  a_scan_answers_issued :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (state_q == M_SCAN) && res_fire |-> (out_q != '0));
  a_slot_in_ring :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      slot_done |-> slot_value < new_len_q);
  a_no_job_shrink :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (state_q == M_UNRES) |-> !grow_only_q && (old_len_q > new_len_q) && (status_q == ST_OK));
  a_skipped_share :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (state_q == M_UNRES) && skipped_q |-> (old_len_q == counted_len_q) && !hdr_sent_q &&
      (taken_q == '0) && !top_seen_q);
  a_done_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      done_o |-> !acc_valid_o && !alloc_req_valid_o && (out_q == '0) && answers_idle &&
      noted_idle && !w_valid_q && !rel_valid);
  a_idle_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !busy_o |-> !acc_valid_o && !alloc_req_valid_o && (out_q == '0) && answers_idle &&
      noted_idle);
  a_answers_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      alloc_rsp_valid_i && busy_o |-> !answers_idle);
  a_undo_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (state_q == M_UNDO) |-> !wr_done_i);
  a_no_write_after_read_error :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      acc_fire && acc_write_o |-> !scan_err_q && (status_q != ST_READ_ERR));
`endif

endmodule
