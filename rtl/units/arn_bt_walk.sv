// Open and close walker for block tables

module arn_bt_walk #(
    parameter arn_pkg::cfg_t CFG = arn_pkg::CFG_DEFAULT,
    parameter int unsigned USER_W = 17
) (
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  arn_pkg::glb_cfg_t                          glb_cfg_i,
    // Command
    input  logic                                       start_i,
    input  arn_pkg::bt_req_t                           start_req_i,
    output logic                                       busy_o,
    output logic                                       done_o,
    output arn_pkg::ctrl_done_t                        done_info_o,
    // Layer look-up
    output logic                                       lcfg_req_valid_o,
    input  logic                                       lcfg_req_ready_i,
    output logic                [arn_pkg::LAYER_W-1:0] lcfg_req_layer_o,
    input  logic                                       lcfg_rsp_valid_i,
    input  arn_pkg::layer_cfg_t                        lcfg_rsp_i,
    // Translation cache
    output logic                                       gen_bump_o,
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
    input  logic                                       cache_wr_err_i,
    output logic                                       cache_wr_err_clear_o,
    input  logic                                       wr_done_i,
    input  logic                                       wr_done_err_i,
    // Page allocator
    output logic                                       alloc_req_valid_o,
    input  logic                                       alloc_req_ready_i,
    output arn_pkg::alloc_req_t                        alloc_req_o,
    input  logic                                       alloc_rsp_valid_i,
    output logic                                       alloc_rsp_ready_o,
    input  arn_pkg::alloc_rsp_t                        alloc_rsp_i,
    // Global entries that jobs write
    input  logic                                       note_valid_i,
    input  logic                [  arn_pkg::SEQ_W-1:0] note_seq_i,
    input  logic                [  arn_pkg::LPAGE_W:0] note_pages_i,
    // Ring lengths that remaps lay out
    input  logic                                       layout_valid_i,
    input  logic                [arn_pkg::LAYER_W-1:0] layout_layer_i,
    input  logic                [                10:0] layout_len_i,
    // Ring lengths that OPEN and FORK lay out
    output logic                                       laid_valid_o,
    output logic                [arn_pkg::LAYER_W-1:0] laid_layer_o,
    output logic                [                10:0] laid_len_o,
    // Length that the reservation of the table still counts from before a change
    input  logic                [                10:0] counted_len_i
);

  import arn_pkg::*;

  localparam int unsigned CNT_W = LPAGE_W + 1;
  localparam int unsigned WINDOW = 16;
  localparam int unsigned FORK_WINDOW = 4;
  localparam int unsigned OUT_W = $clog2(WINDOW + 1);
  localparam int unsigned DEC_W = 8;
  localparam int unsigned LAYER_CNT_W = LAYER_W + 1;
  localparam int unsigned HEAD_CNT_W = KVH_W + 1;
  localparam int unsigned RING_LEN_W = 11;
  localparam int unsigned RING_ENTRY = 3;
  localparam int unsigned TRACK_DEPTH = 16;

  typedef enum logic [3:0] {
    W_IDLE,
    W_LAYER,
    W_LCFG,
    W_TABLE,
    W_ALLOC,
    W_ALLOC_RSP,
    W_MAP,
    W_LOCAL,
    W_SLOT,
    W_SEGMENT,
    W_HEADER,
    W_SCAN,
    W_NEXT,
    W_FINISH
  } walk_state_e;

  typedef enum logic [1:0] {
    P_RES,
    P_DECREF,
    P_CLEAR
  } scan_state_e;

  walk_state_e state_q;
  scan_state_e scan_q;

  // Command registers
  bt_req_t req_q;
  logic release_q;
  logic fork_q;
  logic [ADDR_W-1:0] child_table_q;
  bt_entry_t copy_q;
  logic undo_q;
  logic [STATUS_W-1:0] status_q;
  logic [CNT_W-1:0] map_pages_q;
  logic [CNT_W-1:0] table_entries_q;

  // Position
  logic [LAYER_CNT_W-1:0] layer_q;
  logic [HEAD_CNT_W-1:0] head_q;
  logic [HEAD_CNT_W-1:0] kv_heads_q;
  logic [ADDR_W-1:0] table_q;
  logic [CNT_W-1:0] limit_q;
  logic [CNT_W-1:0] issue_q;
  logic [CNT_W-1:0] proc_q;
  logic stop_q;
  logic [OUT_W-1:0] out_q;
  logic [DEC_W-1:0] dec_out_q;
  logic lcfg_sent_q;

  // Failure point of a map walk
  logic [LAYER_CNT_W-1:0] fail_layer_q;
  logic [HEAD_CNT_W-1:0] fail_head_q;
  logic [CNT_W-1:0] fail_page_q;

  // Reach of a closing table
  logic [RING_LEN_W-1:0] ring_reach_q;

  // Chunk of pages from the allocator
  logic [2:0][PAGE_ID_W-1:0] chunk_q;
  logic [1:0] chunk_len_q;
  logic [1:0] count_q;
  logic count_ready_q;
  logic [1:0] chunk_pos_q;

  // Local table of the current layer
  logic local_q;
  logic [6:0] sinks_q;
  logic [15:0] window_q;
  logic [RING_LEN_W-1:0] ring_len_q;
  logic clear_header_q;

  // Header of a local table as read
  bt_header_t header_read;
  logic [RING_LEN_W-1:0] header_len;
  logic [CNT_W-1:0] header_limit;

  assign header_read = bt_header_t'(res_entry_i);
  assign header_len = header_read.ring_len;
  assign header_limit = (CNT_W'(RING_ENTRY) + CNT_W'(header_len) > table_entries_q) ?
      table_entries_q : CNT_W'(RING_ENTRY) + CNT_W'(header_len);

  // Reservation a closed ring gives back
  logic [RING_LEN_W-1:0] header_share;
  logic [RING_LEN_W-1:0] ring_share;

  assign header_share = (!res_err_i && res_entry_i.valid && (header_len > ring_len_q)) ? header_len :
      ring_len_q;
  assign ring_share = (counted_len_i > header_share) ? counted_len_i : header_share;

  // Table size and page count of the command
  logic [CNT_W-1:0] table_entries;
  logic [CNT_W-1:0] arg_pages;
  logic [CNT_W-1:0] remaining;
  logic [1:0] chunk_len;

  assign table_entries = (glb_cfg_i.bt_table_log2 >= 5'd18) ? CNT_W'(1 << LPAGE_W)
                                                              : CNT_W'(1) << (glb_cfg_i.bt_table_log2 - 5'd2);
  assign arg_pages = CNT_W'(start_req_i.arg >> 5) + CNT_W'(start_req_i.arg[4:0] != '0);
  assign remaining = map_pages_q - issue_q;
  assign chunk_len = (remaining >= CNT_W'(3)) ? 2'd3 : 2'(remaining);

  // Reach of the tables a CLOSE walks
  logic [CNT_W-1:0] reach_pages;
  logic [RING_LEN_W-1:0] reach_ring;
  logic [1:0] layout_valid;

  assign layout_valid = {layout_valid_i, (state_q == W_TABLE) && local_q && !release_q};
  assign laid_valid_o = layout_valid[0];
  assign laid_layer_o = LAYER_W'(layer_q);
  assign laid_len_o   = ring_len_q;

  arn_bt_reach #(
      .CFG(CFG)
  ) u_reach (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .note_valid_i  (note_valid_i),
      .note_seq_i    (note_seq_i),
      .note_pages_i  (note_pages_i),
      .set_valid_i   (start_i && (state_q == W_IDLE) && (start_req_i.op == BT_OPEN)),
      .set_seq_i     (start_req_i.job.seq),
      .set_pages_i   (arg_pages),
      .copy_valid_i  (start_i && (state_q == W_IDLE) && (start_req_i.op == BT_FORK)),
      .copy_from_i   (start_req_i.job.seq),
      .copy_to_i     (start_req_i.seq2),
      .query_seq_i   (req_q.job.seq),
      .pages_o       (reach_pages),
      .layout_valid_i(layout_valid),
      .layout_layer_i({layout_layer_i, LAYER_W'(layer_q)}),
      .layout_len_i  ({layout_len_i, ring_len_q}),
      .ring_layer_i  (LAYER_W'(layer_q)),
      .ring_len_o    (reach_ring)
  );

  // Table bound for the current table
  logic last_table;
  logic [CNT_W-1:0] global_reach;
  logic [CNT_W-1:0] table_limit;
  logic [RING_LEN_W-1:0] ring_limit;
  logic [CNT_W-1:0] local_limit;

  assign last_table = undo_q && (layer_q == fail_layer_q) && (head_q == fail_head_q);
  assign global_reach = (reach_pages > table_entries_q) ? table_entries_q : reach_pages;
  assign table_limit = fork_q ? table_entries_q : !release_q ? map_pages_q :
      (last_table ? fail_page_q : (undo_q ? map_pages_q : global_reach));
  // Release a ring up to the longest ring the layer has had, which a failed header write can hide
  assign ring_limit = (release_q && !undo_q && (ring_reach_q > ring_len_q)) ? ring_reach_q :
      ring_len_q;
  assign local_limit = (CNT_W'(RING_ENTRY) + CNT_W'(ring_limit) > table_entries_q) ?
      table_entries_q : CNT_W'(RING_ENTRY) + CNT_W'(ring_limit);

  // Handshakes
  logic lcfg_fire;
  logic acc_fire;
  logic res_fire;
  logic alloc_req_fire;
  logic alloc_rsp_fire;
  logic scan_issue;
  logic scan_write;
  logic table_done;

  assign lcfg_fire = lcfg_req_valid_o && lcfg_req_ready_i;
  assign acc_fire = acc_valid_o && acc_ready_i;
  assign res_fire = res_valid_i && res_ready_o;
  assign alloc_req_fire = alloc_req_valid_o && alloc_req_ready_i;
  assign alloc_rsp_fire = alloc_rsp_valid_i && alloc_rsp_ready_o;

  // Layout of a local table
  logic ring_segment;
  logic ring_any;
  logic slot_done;
  logic segment_more;
  logic [LPAGE_W-1:0] map_entry;
  logic [13:0] map_lpage_lo;
  logic map_last;
  logic [1:0] local_chunk;
  bt_header_t header_word;

  arn_bt_walk_layout u_layout (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .length_i   (req_q.arg),
      .sinks_i    (sinks_q),
      .window_i   (window_q),
      .ring_len_i (ring_len_q),
      .start_i    (state_q == W_LOCAL),
      .ring_any_o (ring_any),
      .slot_done_o(slot_done),
      .segment_i  (state_q == W_SEGMENT),
      .more_o     (segment_more),
      .map_i      ((state_q == W_MAP) && local_q),
      .map_fire_i ((state_q == W_MAP) && local_q && acc_fire),
      .ring_o     (ring_segment),
      .entry_o    (map_entry),
      .lpage_lo_o (map_lpage_lo),
      .last_o     (map_last),
      .chunk_o    (local_chunk),
      .header_o   (header_word)
  );

  // A read once offered stays offered until taken, and the entry write waits for it
  logic read_held_q;
  logic want_write;
  logic new_read;

  // A fork's child line can share a cache index with a parent line that its reads pin, and the
  // child write then waits for those pins. Keep no more parent reads in flight than the cache can
  // answer without this walker taking a result, so the pins always drain.
  logic [OUT_W-1:0] read_window;

  assign read_window = fork_q ? OUT_W'(FORK_WINDOW) : OUT_W'(WINDOW);
  assign want_write = (state_q == W_SCAN) && (scan_q == P_CLEAR);
  assign new_read = (state_q == W_SCAN) && !want_write && !stop_q && (issue_q < limit_q) &&
      (out_q < read_window);
  assign scan_issue = read_held_q || new_read;
  assign scan_write = want_write && !read_held_q;
  assign table_done = (state_q == W_SCAN) && (scan_q == P_RES) && (stop_q || (proc_q == limit_q)) &&
      (out_q == '0) && !read_held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) read_held_q <= 1'b0;
    else read_held_q <= scan_issue && !acc_ready_i;
  end

  // Layer look-up
  logic layer_left;

  assign layer_left = (layer_q < LAYER_CNT_W'(glb_cfg_i.num_layers)) &&
      (layer_q < LAYER_CNT_W'(CFG.MAX_LAYERS)) && !(undo_q && (layer_q > fail_layer_q));
  assign lcfg_req_valid_o = (state_q == W_LAYER) && !lcfg_sent_q && layer_left;
  assign lcfg_req_layer_o = LAYER_W'(layer_q);

  // Entry writes awaiting their response
  logic write_room;
  logic give_q;
  logic give_fire;
  logic [PAGE_ID_W-1:0] give_page;
  logic walk_alloc_valid;
  logic walk_req_fire;
  logic track_idle;

  // Cache accesses
  always_comb begin
    acc_valid_o = 1'b0;
    acc_write_o = 1'b0;
    acc_lpage_o = LPAGE_W'(issue_q);
    acc_data_o  = '0;
    if (state_q == W_MAP) begin
      acc_valid_o = 1'b1;
      acc_write_o = 1'b1;
      acc_data_o.valid = 1'b1;
      acc_data_o.lpage_lo = local_q ? map_lpage_lo : 14'(issue_q);
      acc_data_o.page = (chunk_pos_q == 2'd2) ? chunk_q[2] :
          ((chunk_pos_q == 2'd1) ? chunk_q[1] : chunk_q[0]);
      if (local_q) acc_lpage_o = map_entry;
    end else if (state_q == W_HEADER) begin
      acc_valid_o = 1'b1;
      acc_write_o = 1'b1;
      acc_lpage_o = '0;
      acc_data_o  = bt_entry_t'(header_word);
    end else if (scan_write) begin
      acc_valid_o = 1'b1;
      acc_write_o = 1'b1;
      acc_lpage_o = LPAGE_W'(proc_q - CNT_W'(1));
      if (fork_q) acc_data_o = copy_q;
    end else if (scan_issue) begin
      acc_valid_o = 1'b1;
    end
    // Hold a write back while its response cannot be tracked
    if (acc_write_o && !write_room) acc_valid_o = 1'b0;
  end

  // A fork reads the parent's table and writes the child's
  assign acc_seq_o = (fork_q && acc_write_o) ? req_q.seq2 : req_q.job.seq;
  assign acc_layer_o = LAYER_W'(layer_q);
  assign acc_kv_head_o = KVH_W'(head_q);
  assign acc_table_o = (fork_q && acc_write_o) ? child_table_q : table_q;
  assign acc_user_o = USER_W'(acc_lpage_o);
  assign res_ready_o = (state_q == W_SCAN) && (scan_q == P_RES);

  // Track every entry write of the walk to its response
  arn_bt_walk_track #(
      .DEPTH(TRACK_DEPTH)
  ) u_track (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .busy_i       (busy_o),
      .push_i       (acc_fire && acc_write_o),
      .push_named_i ((state_q == W_MAP) || (fork_q && scan_write && !clear_header_q)),
      .push_page_i  (acc_data_o.page),
      .room_o       (write_room),
      .wr_done_i    (wr_done_i),
      .wr_done_err_i(wr_done_err_i),
      .hold_i       (walk_alloc_valid || (state_q == W_ALLOC_RSP)),
      .give_o       (give_q),
      .give_ready_i (alloc_req_ready_i),
      .give_page_o  (give_page),
      .idle_o       (track_idle)
  );

  assign give_fire = give_q && alloc_req_ready_i;
  assign walk_req_fire = alloc_req_fire && !give_q;

  // Take an allocation only with no release in flight, so its response is the next one
  assign walk_alloc_valid = ((state_q == W_ALLOC) && count_ready_q && (dec_out_q == '0)) ||
      ((state_q == W_SCAN) && (scan_q == P_DECREF) && (dec_out_q != '1));

  // Allocator requests
  always_comb begin
    alloc_req_o = '0;
    alloc_req_o.pool = POOL_GLOBAL;
    alloc_req_valid_o = 1'b0;
    if (give_q) begin
      alloc_req_valid_o = 1'b1;
      alloc_req_o.op = AL_DECREF;
      alloc_req_o.page = give_page;
    end else if (state_q == W_ALLOC) begin
      alloc_req_valid_o = walk_alloc_valid;
      alloc_req_o.op = AL_ALLOC;
      alloc_req_o.count = ADM_CNT_W'(count_q);
      alloc_req_o.pool = (local_q && ring_segment) ? POOL_LOCAL : POOL_GLOBAL;
      // Global pages of an OPEN come out of the pages that admission held for it
      alloc_req_o.from_hold = !(local_q && ring_segment);
    end else if ((state_q == W_SCAN) && (scan_q == P_DECREF)) begin
      alloc_req_valid_o = walk_alloc_valid;
      alloc_req_o.op = fork_q ? AL_INCREF : AL_DECREF;
      alloc_req_o.page = chunk_q[0];
    end
  end

  assign alloc_rsp_ready_o = (state_q == W_ALLOC_RSP) || (dec_out_q != '0);

  // Walk
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= W_IDLE;
      scan_q <= P_RES;
      req_q <= '0;
      release_q <= 1'b0;
      fork_q <= 1'b0;
      child_table_q <= '0;
      copy_q <= '0;
      undo_q <= 1'b0;
      status_q <= ST_OK;
      map_pages_q <= '0;
      table_entries_q <= '0;
      layer_q <= '0;
      head_q <= '0;
      kv_heads_q <= '0;
      table_q <= '0;
      limit_q <= '0;
      issue_q <= '0;
      proc_q <= '0;
      stop_q <= 1'b0;
      out_q <= '0;
      dec_out_q <= '0;
      lcfg_sent_q <= 1'b0;
      fail_layer_q <= '0;
      fail_head_q <= '0;
      fail_page_q <= '0;
      ring_reach_q <= '0;
      chunk_q <= '0;
      chunk_len_q <= '0;
      count_q <= '0;
      count_ready_q <= 1'b0;
      chunk_pos_q <= '0;
      local_q <= 1'b0;
      sinks_q <= '0;
      window_q <= '0;
      ring_len_q <= '0;
      clear_header_q <= 1'b0;
    end else begin
      // Outstanding reads and releases
      out_q <= out_q + OUT_W'(scan_issue && acc_fire) - OUT_W'(res_fire);
      dec_out_q <= dec_out_q + DEC_W'(alloc_req_fire && (alloc_req_o.op != AL_ALLOC)) -
          DEC_W'(alloc_rsp_fire && (state_q != W_ALLOC_RSP));

      unique case (state_q)
        W_IDLE: begin
          if (start_i) begin
            req_q <= start_req_i;
            status_q <= ST_OK;
            layer_q <= '0;
            head_q <= '0;
            undo_q <= 1'b0;
            lcfg_sent_q <= 1'b0;
            table_entries_q <= table_entries;
            map_pages_q <= arg_pages;
            release_q <= (start_req_i.op == BT_CLOSE);
            fork_q <= (start_req_i.op == BT_FORK);
            if ((start_req_i.op == BT_CLOSE) || (start_req_i.op == BT_FORK)) begin
              state_q <= W_LAYER;
            end else if (start_req_i.op == BT_OPEN) begin
              // cmd has refused an n that a global table cannot hold, before it reserved
              state_q <= W_LAYER;
            end else begin
              status_q <= ST_BAD_OPCODE;
              state_q  <= W_FINISH;
            end
          end
        end

        // Ask for the layer kind and head count
        W_LAYER: begin
          if (!layer_left) begin
            state_q <= W_FINISH;
          end else if (lcfg_fire) begin
            lcfg_sent_q <= 1'b1;
            state_q <= W_LCFG;
          end
        end

        W_LCFG: begin
          if (lcfg_rsp_valid_i) begin
            lcfg_sent_q <= 1'b0;
            kv_heads_q <= HEAD_CNT_W'(lcfg_rsp_i.kv_heads);
            head_q <= '0;
            local_q <= (lcfg_rsp_i.kind == KIND_LOCAL);
            sinks_q <= lcfg_rsp_i.sinks;
            window_q <= lcfg_rsp_i.window;
            ring_len_q <= ring_length(lcfg_rsp_i.window);
            ring_reach_q <= reach_ring;
            if (lcfg_rsp_i.kv_heads != '0) begin
              state_q <= W_TABLE;
            end else begin
              layer_q <= layer_q + LAYER_CNT_W'(1);
              state_q <= W_LAYER;
            end
          end
        end

        // Place the table
        W_TABLE: begin
          table_q <= req_q.job.bt_base +
              (ADDR_W'({layer_q[LAYER_W-1:0], head_q[KVH_W-1:0]}) << glb_cfg_i.bt_table_log2);
          child_table_q <= req_q.base2 +
              (ADDR_W'({layer_q[LAYER_W-1:0], head_q[KVH_W-1:0]}) << glb_cfg_i.bt_table_log2);
          limit_q <= table_limit;
          issue_q <= '0;
          proc_q <= '0;
          stop_q <= 1'b0;
          scan_q <= P_RES;
          if (local_q) begin
            limit_q <= local_limit;
            state_q <= (release_q || fork_q) ? W_SCAN : W_LOCAL;
          end else if (release_q || fork_q) begin
            state_q <= W_SCAN;
          end else begin
            state_q <= (map_pages_q == '0) ? W_NEXT : W_ALLOC;
          end
          // Wait for the answers to a failed OPEN's writes before its undo reads them back, so a page
          // whose write fails later is not released twice
          if (undo_q && !track_idle) state_q <= W_TABLE;
        end

        // Lay out a local table: sink pages, ring pages, then the header
        W_LOCAL: begin
          state_q <= ring_any ? W_SLOT : W_SEGMENT;
        end

        W_SLOT: begin
          if (slot_done) state_q <= W_SEGMENT;
        end

        W_SEGMENT: begin
          state_q <= segment_more ? W_ALLOC : W_HEADER;
        end

        W_HEADER: begin
          if (acc_fire) state_q <= W_NEXT;
        end

        // Map fresh pages in chunks of up to three
        // Size the chunk a cycle ahead of the request, off the port's path
        W_ALLOC: begin
          if (!count_ready_q) begin
            count_q <= local_q ? local_chunk : chunk_len;
            count_ready_q <= 1'b1;
          end
          if (walk_req_fire) begin
            count_ready_q <= 1'b0;
            chunk_len_q <= count_q;
            state_q <= W_ALLOC_RSP;
          end
        end

        W_ALLOC_RSP: begin
          if (alloc_rsp_fire) begin
            chunk_q <= alloc_rsp_i.pages[2:0];
            chunk_pos_q <= '0;
            if (alloc_rsp_i.ok) begin
              state_q <= W_MAP;
            end else begin
              // Give back what this walk took, then report a retry
              status_q <= ST_RETRY;
              fail_layer_q <= layer_q;
              fail_head_q <= head_q;
              fail_page_q <= issue_q;
              undo_q <= 1'b1;
              release_q <= 1'b1;
              layer_q <= '0;
              state_q <= W_LAYER;
            end
          end
        end

        W_MAP: begin
          if (acc_fire && local_q) begin
            chunk_pos_q <= chunk_pos_q + 2'd1;
            if (map_last) begin
              state_q <= W_SEGMENT;
            end else if (chunk_pos_q + 2'd1 == chunk_len_q) begin
              state_q <= W_ALLOC;
            end
          end else if (acc_fire) begin
            issue_q <= issue_q + CNT_W'(1);
            chunk_pos_q <= chunk_pos_q + 2'd1;
            if (issue_q + CNT_W'(1) == limit_q) begin
              state_q <= W_NEXT;
            end else if (chunk_pos_q + 2'd1 == chunk_len_q) begin
              state_q <= W_ALLOC;
            end
          end
        end

        // Release every valid entry up to the table's reach, and copy a global table up to its
        // first invalid entry
        W_SCAN: begin
          if (scan_issue && acc_fire) issue_q <= issue_q + CNT_W'(1);
          unique case (scan_q)
            P_RES: begin
              if (table_done) begin
                state_q <= W_NEXT;
              end else if (res_fire && !stop_q) begin
                proc_q <= proc_q + CNT_W'(1);
                clear_header_q <= 1'b0;
                if (res_err_i) begin
                  // Skip an entry that cannot be read and go on, so every readable page is released.
                  // A copy of a global table ends there, because the child's CLOSE stops at the hole.
                  status_q <= ST_READ_ERR;
                  if (fork_q && !local_q) stop_q <= 1'b1;
                end else if (local_q && (proc_q == '0)) begin
                  if (res_entry_i.valid) begin
                    if (header_limit > limit_q) limit_q <= header_limit;
                    clear_header_q <= 1'b1;
                    copy_q <= res_entry_i;
                    scan_q <= P_CLEAR;
                  end
                end else if (res_entry_i.valid) begin
                  chunk_q[0] <= res_entry_i.page;
                  copy_q <= res_entry_i;
                  scan_q <= P_DECREF;
                end else if (!local_q && fork_q) begin
                  stop_q <= 1'b1;
                end
              end
            end
            P_DECREF: begin
              if (walk_req_fire) scan_q <= P_CLEAR;
            end
            default: begin
              if (scan_write && acc_fire) begin
                scan_q <= P_RES;
              end
            end
          endcase
        end

        // Step to the next head, then the next layer
        W_NEXT: begin
          if (last_table) begin
            state_q <= W_FINISH;
          end else if (head_q + HEAD_CNT_W'(1) < kv_heads_q) begin
            head_q  <= head_q + HEAD_CNT_W'(1);
            state_q <= W_TABLE;
          end else begin
            layer_q <= layer_q + LAYER_CNT_W'(1);
            state_q <= W_LAYER;
          end
        end

        // Wait for every write and release to be answered
        default: begin
          if (cache_idle_i && cache_wr_idle_i && (dec_out_q == '0) && (out_q == '0) && track_idle) begin
            state_q <= W_IDLE;
          end
        end
      endcase
    end
  end

  // Completion
  logic finish;
  assign finish = (state_q == W_FINISH) && cache_idle_i && cache_wr_idle_i && (dec_out_q == '0) &&
      (out_q == '0) && track_idle;

  arn_bt_walk_tally u_tally (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .clear_i(start_i && (state_q == W_IDLE)),
      .op_i(req_q.op),
      .ring_i(req_q.job.ring),
      .seq_i(req_q.job.seq),
      .status_i(status_q),
      .wr_err_i(cache_wr_err_i),
      .map_i((state_q == W_MAP) && acc_fire),
      .free_i(scan_write && acc_fire && !clear_header_q),
      .lost_i(give_fire),
      .drawn_i         ((state_q == W_ALLOC_RSP) && alloc_rsp_fire && alloc_rsp_i.ok &&
                        !(local_q && ring_segment)),
      .drawn_count_i(chunk_len_q),
      .ring_add_i      ((state_q == W_SCAN) && (scan_q == P_RES) && !table_done && res_fire &&
                        !stop_q && local_q && (proc_q == '0)),
      .ring_add_count_i(ring_share),
      .done_i(done_o),
      .info_o(done_info_o)
  );

  assign done_o = finish;
  assign busy_o = (state_q != W_IDLE);
  // Drop the cached lines of the sequence that opens, closes or is forked into, so a table rewritten by
  // the host while the sequence was closed is read afresh
  assign gen_bump_o = start_i && (state_q == W_IDLE) &&
      ((start_req_i.op == BT_OPEN) || (start_req_i.op == BT_CLOSE) || (start_req_i.op == BT_FORK));
  assign cache_wr_err_clear_o = start_i && (state_q == W_IDLE);

  // Unused fields
  logic unused;
  assign unused = ^{lcfg_rsp_i.fmt, lcfg_rsp_i.sm_scale,
                    res_user_i, alloc_rsp_i.released, start_req_i, glb_cfg_i, res_entry_i.lpage_lo,
                    header_read, req_q};

`ifndef SYNTHESIS
  a_lcfg_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lcfg_req_valid_o && !lcfg_req_ready_i |=> lcfg_req_valid_o && $stable(
      lcfg_req_layer_o
  ));
  a_acc_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      acc_valid_o && !acc_ready_i |=> acc_valid_o && $stable(
      acc_lpage_o
  ) && $stable(
      acc_data_o
  ));
  a_alloc_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      alloc_req_valid_o && !alloc_req_ready_i |=> alloc_req_valid_o && $stable(
      alloc_req_o
  ));
  a_scan_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      res_fire && !stop_q |-> 32'(res_user_i) == 32'(proc_q));
  a_lcfg_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lcfg_rsp_valid_i |-> (state_q == W_LCFG) && lcfg_sent_q);
  a_release_written :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (state_q == W_SCAN) && (scan_q == P_CLEAR) && !(scan_write && acc_fire) |=>
      (scan_q == P_CLEAR));
  a_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> state_q == W_IDLE);
  a_global_table_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (state_q == W_ALLOC) && !local_q |-> map_pages_q <= table_entries_q);
  a_fork_reference :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fork_q && (state_q == W_SCAN) && (dec_out_q != '0) && alloc_rsp_fire |-> alloc_rsp_i.ok);
  a_fork_scan_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fork_q |-> !release_q && (state_q != W_ALLOC) && (state_q != W_MAP) && (state_q != W_HEADER));
  a_fork_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fork_q |-> out_q <= OUT_W'(FORK_WINDOW));
  a_give_no_alloc :
  assert property (@(posedge clk_i) disable iff (!rst_ni) give_q |-> state_q != W_ALLOC_RSP);
  // An entry that cannot be read is neither released nor written
  a_fail_entry_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (state_q == W_SCAN) && (scan_q == P_RES) && res_fire && !stop_q && res_err_i |=>
      (scan_q == P_RES));
  a_alloc_answered :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      alloc_rsp_valid_i && busy_o |-> (state_q == W_ALLOC_RSP) || (dec_out_q != '0));
`endif

endmodule
