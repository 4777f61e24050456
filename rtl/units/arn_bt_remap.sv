// Ring remap of one local table

module arn_bt_remap #(
    parameter int unsigned USER_W = 29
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
    input  logic                                       grow_only_i,
    input  logic                                       anchor_valid_i,
    input  logic                [arn_pkg::LPAGE_W-1:0] anchor_i,
    output logic                                       busy_o,
    output logic                                       done_o,
    output logic                [                10:0] ring_len_o,
    // Pause between chunks while jobs of other tables pass
    input  logic                                       yield_i,
    output logic                                       paused_o,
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
    input  logic                                       cache_idle_i,
    input  logic                                       cache_wr_idle_i,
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
  localparam int unsigned KEEP_WORDS = 1024;
  localparam int unsigned KEEP_AW = $clog2(KEEP_WORDS);
  localparam int unsigned KEEP_W = PAGE_ID_W + 1;
  // Keep three cache lines of reads in flight, so a long ring is read at the fill rate
  localparam int unsigned WINDOW = 48;
  localparam int unsigned OUT_W = $clog2(WINDOW + 1);
  localparam int unsigned DEC_W = 8;
  localparam int unsigned CHUNK = 32;
  localparam int unsigned CHUNK_W = $clog2(CHUNK + 1);

  typedef enum logic [3:0] {
    M_IDLE,
    M_HEAD,
    M_HEAD_RES,
    M_SCAN,
    M_PLACE,
    M_CLEAR,
    M_HEADER,
    M_UNRES,
    M_FINISH
  } remap_state_e;

  remap_state_e state_q;

  // Pause after a chunk once nothing is in flight
  logic pause_q;
  logic paused_q;
  logic [CHUNK_W-1:0] chunk_q;
  logic long_phase;

  assign long_phase = (state_q == M_SCAN) || (state_q == M_PLACE) || (state_q == M_CLEAR);

  // Table
  logic [SEQ_W-1:0] seq_q;
  logic [LAYER_W-1:0] layer_q;
  logic [KVH_W-1:0] head_q;
  logic [ADDR_W-1:0] table_q;
  logic [RING_LEN_W-1:0] new_len_q;
  logic [RING_LEN_W-1:0] old_len_q;
  logic [RING_LEN_W-1:0] keep_len_q;
  logic [RING_LEN_W-1:0] out_len_q;
  logic grow_only_q;
  logic anchor_valid_q;
  logic [LPAGE_W-1:0] anchor_q;

  // Decode the header
  logic [31:0] header;
  logic header_ok;
  logic [RING_LEN_W-1:0] header_len;
  logic [RING_LEN_W-1:0] header_newest;

  assign header = 32'(res_entry_i);
  assign header_len = header[26:16];
  assign header_newest = header[10:0];
  assign header_ok = !res_err_i && header[31] && (header_len != '0) && (header_newest < header_len) &&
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
      (out_q < OUT_W'(WINDOW)) && !pause_q;

  // Scan results
  logic r1_valid_q;
  bt_entry_t r1_entry_q;
  logic r1_err_q;
  logic r1_pop;
  logic [RING_LEN_W:0] taken_q;
  logic top_seen_q;
  logic top_valid_q;
  logic [13:0] top_q;
  logic [LPAGE_W-1:0] expect_q;

  // Place the newest page relative to the job's own page
  logic [13:0] anchor_dist;
  logic [LPAGE_W-1:0] top_full;

  assign anchor_dist = anchor_q[13:0] - r1_entry_q.lpage_lo;
  assign top_full = anchor_valid_q ? anchor_q - LPAGE_W'(anchor_dist) : LPAGE_W'(r1_entry_q.lpage_lo);

  // Keep or release the entry
  logic r1_top;
  logic r1_keep;
  logic r1_release;
  logic r1_buffered;
  logic release_q;
  logic [PAGE_ID_W-1:0] release_page_q;

  assign r1_top = !top_seen_q;
  assign r1_buffered = (taken_q < (RING_LEN_W + 1)'(keep_len_q));
  always_comb begin
    if (r1_top) begin
      r1_keep = !r1_err_q && r1_entry_q.valid;
    end else begin
      r1_keep = top_valid_q && !r1_err_q && r1_entry_q.valid && r1_buffered &&
          (r1_entry_q.lpage_lo == expect_q[13:0]);
    end
  end
  assign r1_release = !r1_err_q && r1_entry_q.valid && !r1_keep;
  assign r1_pop = r1_valid_q && (!r1_release || !release_q);
  assign res_ready_o = (state_q == M_HEAD_RES) ||
      ((state_q == M_SCAN) && (!r1_valid_q || r1_pop));

  // Slot of the newest page
  logic slot_start;
  logic slot_busy;
  logic slot_done;
  logic [RING_LEN_W-1:0] slot_value;
  logic top_slot_ready_q;
  logic [RING_LEN_W-1:0] top_slot_q;

  assign slot_start = r1_pop && r1_top && r1_keep;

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

  // Kept pages by distance from the newest
  logic keep_en;
  logic keep_we;
  logic [KEEP_AW-1:0] keep_addr;
  logic [KEEP_W-1:0] keep_wdata;
  logic [KEEP_W-1:0] keep_rdata;
  logic place_read;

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

  // Place new slots from the newest down
  logic [RING_LEN_W:0] place_q;
  logic [RING_LEN_W-1:0] place_slot_q;
  logic [13:0] place_page_q;
  logic w_valid_q;
  logic w_buffered_q;
  logic [RING_LEN_W-1:0] w_slot_q;
  logic [13:0] w_page_q;
  logic w_fire;
  logic place_go;
  logic [RING_LEN_W:0] clear_q;

  assign w_fire = (state_q == M_PLACE) && w_valid_q && acc_ready_i;
  assign place_go = (state_q == M_PLACE) && (place_q < (RING_LEN_W + 1)'(new_len_q)) &&
      (!w_valid_q || w_fire) && !pause_q;
  assign place_read = place_go && (place_q < (RING_LEN_W + 1)'(keep_len_q));

  always_comb begin
    keep_en = 1'b0;
    keep_we = 1'b0;
    keep_addr = KEEP_AW'(taken_q);
    keep_wdata = {r1_keep, r1_entry_q.page};
    if ((state_q == M_SCAN) && r1_pop && r1_buffered) begin
      keep_en = 1'b1;
      keep_we = 1'b1;
    end else if (place_read) begin
      keep_en   = 1'b1;
      keep_addr = KEEP_AW'(place_q);
    end
  end

  // Cache accesses
  logic keep_hit;
  logic [PAGE_ID_W-1:0] keep_page;

  assign keep_hit = w_buffered_q && keep_rdata[KEEP_W-1];
  assign keep_page = keep_rdata[PAGE_ID_W-1:0];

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
      M_PLACE: begin
        acc_valid_o = w_valid_q;
        acc_write_o = 1'b1;
        acc_lpage_o = LPAGE_W'(RING_ENTRY) + LPAGE_W'(w_slot_q);
        if (keep_hit) begin
          acc_data_o.valid = 1'b1;
          acc_data_o.lpage_lo = w_page_q;
          acc_data_o.page = keep_page;
        end
      end
      M_CLEAR: begin
        acc_valid_o = !pause_q;
        acc_write_o = 1'b1;
        acc_lpage_o = LPAGE_W'(RING_ENTRY) + LPAGE_W'(clear_q);
      end
      M_HEADER: begin
        acc_valid_o = !pause_q;
        acc_write_o = 1'b1;
        acc_data_o  = bt_entry_t'({1'b1, 4'b0, new_len_q, 5'b0, top_valid_q ? top_slot_q : '0});
      end
      default: ;
    endcase
  end

  assign acc_seq_o = seq_q;
  assign acc_layer_o = layer_q;
  assign acc_kv_head_o = head_q;
  assign acc_table_o = table_q;
  assign acc_user_o = USER_W'(acc_lpage_o);

  // Releases and the unreserve
  logic [DEC_W-1:0] alloc_out_q;
  logic alloc_fire;

  always_comb begin
    alloc_req_o = '0;
    alloc_req_o.pool = POOL_LOCAL;
    alloc_req_valid_o = 1'b0;
    if (release_q) begin
      alloc_req_valid_o = (alloc_out_q != '1);
      alloc_req_o.op = AL_DECREF;
      alloc_req_o.page = release_page_q;
    end else if ((state_q == M_UNRES) && !pause_q) begin
      alloc_req_valid_o = (alloc_out_q != '1);
      alloc_req_o.op = AL_UNRESERVE;
      alloc_req_o.amount = RES_W'(old_len_q - new_len_q);
    end
  end

  assign alloc_fire = alloc_req_valid_o && alloc_req_ready_i;
  assign alloc_rsp_ready_o = (alloc_out_q != '0);

  logic quiet;

  assign quiet = (out_q == '0) && !r1_valid_q && !release_q && (alloc_out_q == '0) && !w_valid_q &&
      cache_idle_i && cache_wr_idle_i;

  logic chunk_full;

  assign chunk_full = (32'(chunk_q) >= CHUNK);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pause_q  <= 1'b0;
      paused_q <= 1'b0;
      chunk_q  <= '0;
    end else begin
      if (!yield_i || !busy_o) begin
        pause_q  <= 1'b0;
        paused_q <= 1'b0;
      end else begin
        // Never take back an access that is on offer
        if (long_phase && chunk_full && !(acc_valid_o && !acc_ready_i)) pause_q <= 1'b1;
        if (pause_q && quiet) paused_q <= 1'b1;
      end

      // Count the accesses since the step started or last resumed
      if (start_i || (pause_q && !yield_i)) chunk_q <= '0;
      else if (acc_fire && long_phase && !chunk_full) chunk_q <= chunk_q + CHUNK_W'(1);
    end
  end

  assign paused_o = paused_q;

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
      grow_only_q <= 1'b0;
      anchor_valid_q <= 1'b0;
      anchor_q <= '0;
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
      release_q <= 1'b0;
      release_page_q <= '0;
      top_slot_ready_q <= 1'b0;
      top_slot_q <= '0;
      place_q <= '0;
      place_slot_q <= '0;
      place_page_q <= '0;
      w_valid_q <= 1'b0;
      w_buffered_q <= 1'b0;
      w_slot_q <= '0;
      w_page_q <= '0;
      clear_q <= '0;
      alloc_out_q <= '0;
    end else begin
      // Outstanding reads and allocator answers
      out_q <= out_q + OUT_W'(scan_read && acc_fire) - OUT_W'((state_q == M_SCAN) && res_fire);
      alloc_out_q <= alloc_out_q + DEC_W'(alloc_fire) - DEC_W'(alloc_rsp_valid_i && alloc_rsp_ready_o);
      if (alloc_fire && release_q) release_q <= 1'b0;
      if (slot_done) begin
        top_slot_ready_q <= 1'b1;
        top_slot_q <= slot_value;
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
            grow_only_q <= grow_only_i;
            anchor_valid_q <= anchor_valid_i;
            anchor_q <= anchor_i;
            state_q <= M_HEAD;
          end
        end

        // Read the header
        M_HEAD: begin
          if (acc_fire) state_q <= M_HEAD_RES;
        end

        M_HEAD_RES: begin
          if (res_fire) begin
            issued_q <= '0;
            issue_slot_q <= header_newest;
            taken_q <= '0;
            top_seen_q <= 1'b0;
            top_valid_q <= 1'b0;
            top_slot_ready_q <= 1'b0;
            top_slot_q <= '0;
            old_len_q <= header_len;
            keep_len_q <= (header_len < new_len_q) ? header_len : new_len_q;
            if (!header_ok || (header_len == new_len_q)) begin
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

        // Read the old ring
        M_SCAN: begin
          if (scan_read && acc_fire) begin
            issued_q <= issued_q + (RING_LEN_W + 1)'(1);
            issue_slot_q <= (issue_slot_q == '0) ? old_len_q - RING_LEN_W'(1) :
                issue_slot_q - RING_LEN_W'(1);
          end
          if (res_fire) begin
            r1_valid_q <= 1'b1;
            r1_entry_q <= res_entry_i;
            r1_err_q   <= res_err_i;
          end else if (r1_pop) begin
            r1_valid_q <= 1'b0;
          end
          if (r1_pop) begin
            taken_q <= taken_q + (RING_LEN_W + 1)'(1);
            expect_q <= expect_q - LPAGE_W'(1);
            if (r1_top) begin
              top_seen_q <= 1'b1;
              top_valid_q <= r1_keep;
              top_q <= top_full[13:0];
              expect_q <= top_full - LPAGE_W'(1);
              // Use slot 0 when no ring page is mapped
              if (!r1_keep) top_slot_ready_q <= 1'b1;
            end
            if (r1_release) begin
              release_q <= 1'b1;
              release_page_q <= r1_entry_q.page;
            end
          end
          if ((taken_q == (RING_LEN_W + 1)'(old_len_q)) && !r1_valid_q && top_slot_ready_q) begin
            place_q <= '0;
            place_slot_q <= top_slot_q;
            place_page_q <= top_q;
            w_valid_q <= 1'b0;
            state_q <= M_PLACE;
          end
        end

        // Write the new ring
        M_PLACE: begin
          if (place_go) begin
            w_valid_q <= 1'b1;
            w_buffered_q <= place_read;
            w_slot_q <= place_slot_q;
            w_page_q <= place_page_q;
            place_q <= place_q + (RING_LEN_W + 1)'(1);
            place_slot_q <= (place_slot_q == '0) ? new_len_q - RING_LEN_W'(1) :
                place_slot_q - RING_LEN_W'(1);
            place_page_q <= place_page_q - 14'd1;
          end else if (w_fire) begin
            w_valid_q <= 1'b0;
          end
          if ((place_q == (RING_LEN_W + 1)'(new_len_q)) && (!w_valid_q || w_fire)) begin
            clear_q <= (RING_LEN_W + 1)'(new_len_q);
            state_q <= (old_len_q > new_len_q) ? M_CLEAR : M_HEADER;
          end
        end

        // Clear the entries past the new end
        M_CLEAR: begin
          if (acc_fire) begin
            clear_q <= clear_q + (RING_LEN_W + 1)'(1);
            if (clear_q + (RING_LEN_W + 1)'(1) == (RING_LEN_W + 1)'(old_len_q)) state_q <= M_HEADER;
          end
        end

        M_HEADER: begin
          if (acc_fire) state_q <= (old_len_q > new_len_q) ? M_UNRES : M_FINISH;
        end

        M_UNRES: begin
          if (alloc_fire && !release_q) state_q <= M_FINISH;
        end

        // Wait for every write and allocator answer
        default: begin
          if (cache_idle_i && cache_wr_idle_i && (alloc_out_q == '0) && !release_q && (out_q == '0)) begin
            state_q <= M_IDLE;
          end
        end
      endcase
    end
  end

  assign done_o = (state_q == M_FINISH) && cache_idle_i && cache_wr_idle_i && (alloc_out_q == '0) &&
      !release_q && (out_q == '0);
  assign busy_o = (state_q != M_IDLE);
  assign ring_len_o = out_len_q;

  // Unused fields
  logic unused;
  assign unused = ^{res_user_i, alloc_rsp_i, slot_busy, header[30:27], header[15:11]};

`ifndef SYNTHESIS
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
  a_keep_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == M_SCAN |-> 32'(keep_len_q) <= KEEP_WORDS);
  a_result_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      res_valid_i && busy_o |-> (state_q == M_HEAD_RES) || (state_q == M_SCAN));
  a_scan_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (state_q == M_SCAN) && res_fire |-> 32'(res_user_i) >= RING_ENTRY);
  a_slot_in_ring :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      slot_done |-> slot_value < new_len_q);
  a_no_job_shrink :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (state_q == M_UNRES) |-> !grow_only_q && (old_len_q > new_len_q));
  a_quiet_while_paused :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      paused_q |-> !acc_valid_o && !alloc_req_valid_o && (out_q == '0) && (alloc_out_q == '0));
  a_pause_only_asked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) paused_q |-> $past(yield_i));
  a_answers_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      alloc_rsp_valid_i && busy_o |-> alloc_out_q != '0);
`endif

endmodule
