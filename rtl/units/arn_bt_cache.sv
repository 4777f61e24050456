// Block-table translation cache

module arn_bt_cache #(
    parameter arn_pkg::cfg_t CFG = arn_pkg::CFG_DEFAULT,
    parameter type sys_rd_req_t = arn_pkg::sys_rd_req_t,
    parameter type sys_rd_rsp_t = arn_pkg::sys_rd_rsp_t,
    parameter type sys_wr_req_t = arn_pkg::sys_wr_req_t,
    parameter type sys_wr_rsp_t = arn_pkg::sys_wr_rsp_t,
    parameter int unsigned USER_W = 17,
    // Reads that a background walker step keeps unanswered at most
    parameter int unsigned ASIDE_READS = 48
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    // Drop every line of a sequence
    input  logic                                      drop_i,
    input  logic               [  arn_pkg::SEQ_W-1:0] drop_seq_i,
    // Drop the walker lines as a walker step starts
    input  logic                                      aside_flush_i,
    // Accesses
    input  logic                                      acc_valid_i,
    output logic                                      acc_ready_o,
    input  logic                                      acc_write_i,
    input  logic                                      acc_start_i,
    input  logic                                      acc_client_i,
    // Access of a background walker step, which keeps to the walker lines unless its table line
    // is in a shared line, and whose read result carries no user field
    input  logic                                      acc_aside_i,
    input  logic               [  arn_pkg::SEQ_W-1:0] acc_seq_i,
    input  logic               [arn_pkg::LAYER_W-1:0] acc_layer_i,
    input  logic               [  arn_pkg::KVH_W-1:0] acc_kv_head_i,
    input  logic               [arn_pkg::LPAGE_W-1:0] acc_lpage_i,
    input  logic               [ arn_pkg::ADDR_W-1:0] acc_table_i,
    input  arn_pkg::bt_entry_t                        acc_data_i,
    input  logic               [          USER_W-1:0] acc_user_i,
    // Read results in access order
    output logic                                      res_valid_o,
    input  logic                                      res_ready_i,
    output arn_pkg::bt_entry_t                        res_entry_o,
    output logic                                      res_err_o,
    output logic               [          USER_W-1:0] res_user_o,
    output logic                                      res_client_o,
    // State
    output logic                                      idle_o,
    output logic                                      wr_idle_o,
    output logic                                      wr_queue_empty_o,
    output logic                                      wr_err_o,
    input  logic                                      wr_err_clear_i,
    output logic                                      wr_done_o,
    output logic                                      wr_done_err_o,
    output logic                                      wr_done_client_o,
    // Fills and entry writes
    output sys_rd_req_t                               sys_rd_req_o,
    input  sys_rd_rsp_t                               sys_rd_rsp_i,
    output sys_wr_req_t                               sys_wr_req_o,
    input  sys_wr_rsp_t                               sys_wr_rsp_i
);

  import arn_pkg::*;

  localparam int unsigned LINE_ENTRIES = 16;
  localparam int unsigned BEATS = 4;
  localparam int unsigned LINES = CFG.TC_ENTRIES / LINE_ENTRIES;
  localparam int unsigned HASH_W = $clog2(LINES);
  // Walker lines follow the shared lines, so a walker step never evicts a line that a job has
  // filled. A step's reads come before its writes, and the other reads that it keeps unanswered
  // span at most the table lines of ASIDE_READS - 1 running entries and the table's first line,
  // where the scan wraps round the ring. One line more than that, any of which takes any table
  // line, lets a new table line find one that nothing waits on, or one whose fill is ending.
  localparam int unsigned ASIDE_LINES = (ASIDE_READS + LINE_ENTRIES - 3) / LINE_ENTRIES + 3;
  localparam int unsigned SIDE_W = $clog2(ASIDE_LINES);
  localparam int unsigned ALL_LINES = LINES + ASIDE_LINES;
  localparam int unsigned IDX_W = $clog2(ALL_LINES);
  localparam int unsigned LNUM_W = LPAGE_W - 4;
  localparam int unsigned LADDR_W = ADDR_W - 6;
  localparam int unsigned PIN_W = 7;
  localparam int unsigned WAIT_DEPTH = 64;
  localparam int unsigned FILL_DEPTH = 8;
  localparam int unsigned WR_DEPTH = 16;
  localparam int unsigned RES_DEPTH = 4;
  localparam int unsigned WRP_W = $clog2(WR_DEPTH + 1);
  localparam int unsigned MARK_W = $clog2(WR_DEPTH) + 2;
  localparam int unsigned RES_CNT_W = $clog2(RES_DEPTH + 1);

  typedef enum logic [1:0] {
    LN_INV,
    LN_PEND,
    LN_VAL
  } line_state_e;

  typedef struct packed {
    logic [SEQ_W-1:0]   seq;
    logic [LAYER_W-1:0] layer;
    logic [KVH_W-1:0]   kv_head;
    logic [LNUM_W-1:0]  lnum;
  } tag_t;

  typedef struct packed {
    logic               write;
    logic               start;
    logic               client;
    logic               aside;
    logic [SEQ_W-1:0]   seq;
    logic [LAYER_W-1:0] layer;
    logic [KVH_W-1:0]   kv_head;
    logic [LPAGE_W-1:0] lpage;
    logic [ADDR_W-1:0]  table_addr;
    bt_entry_t          data;
    logic [USER_W-1:0]  user;
  } acc_t;

  typedef struct packed {
    logic [IDX_W-1:0]  idx;
    logic [1:0]        word;
    logic [1:0]        bank;
    logic              hold;
    logic [MARK_W-1:0] mark;
    logic              client;
    logic [USER_W-1:0] user;
  } wait_t;

  // A read of a background walker step, which waits apart from the jobs' reads in a walker line.
  // A step's results carry no user field, because a step takes its results in order.
  typedef struct packed {
    logic [SIDE_W-1:0] slot;
    logic [1:0]        word;
    logic [1:0]        bank;
  } side_wait_t;

  // What the access stage needs to know of one line
  typedef struct packed {
    line_state_e state;
    logic        hit;
    logic        beat_err;
    logic        stale;
    logic        unpinned;
    logic        pins_full;
    logic        unwritten;
    logic        writes_full;
  } line_view_t;

  typedef struct packed {
    bt_entry_t         entry;
    logic              err;
    logic              client;
    logic [USER_W-1:0] user;
  } res_t;

  // What the access stage sees of a line
  function automatic line_view_t view_of(line_state_e state, logic hit, logic beat_err, logic stale,
                                         logic [PIN_W-1:0] pins, logic [WRP_W-1:0] wr_pend);
    view_of.state = state;
    view_of.hit = hit;
    view_of.beat_err = beat_err;
    view_of.stale = stale;
    view_of.unpinned = (pins == '0);
    view_of.pins_full = (pins == '1);
    view_of.unwritten = (wr_pend == '0);
    view_of.writes_full = (wr_pend == WRP_W'(WR_DEPTH));
  endfunction

  // Registered input
  acc_t acc_in;
  acc_t s1;
  logic s1_valid;
  logic s1_go;
  logic in_ready;
  logic live_q;

  // Hold every ready low until reset has been released
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) live_q <= 1'b0;
    else live_q <= 1'b1;
  end

  assign acc_in.write = acc_write_i;
  assign acc_in.start = acc_start_i;
  assign acc_in.client = acc_client_i;
  assign acc_in.aside = acc_aside_i;
  assign acc_in.seq = acc_seq_i;
  assign acc_in.layer = acc_layer_i;
  assign acc_in.kv_head = acc_kv_head_i;
  assign acc_in.lpage = acc_lpage_i;
  assign acc_in.table_addr = acc_table_i;
  assign acc_in.data = acc_data_i;
  assign acc_in.user = acc_user_i;
  assign acc_ready_o = in_ready && live_q;

  arn_skid #(
      .T(acc_t)
  ) u_in_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (acc_valid_i && live_q),
      .in_ready_o (in_ready),
      .in_data_i  (acc_in),
      .out_valid_o(s1_valid),
      .out_ready_i(s1_go),
      .out_data_o (s1)
  );

  // Line state
  line_state_e [ALL_LINES-1:0] state_q;
  tag_t [ALL_LINES-1:0] tag_q;
  logic [ALL_LINES-1:0][PIN_W-1:0] pins_q;
  logic [ALL_LINES-1:0][WRP_W-1:0] wr_pend_q;
  logic [ALL_LINES-1:0][LINE_ENTRIES-1:0] mask_q;
  logic [ALL_LINES-1:0] stale_q;
  logic [ALL_LINES-1:0][BEATS-1:0] beat_err_q;

  // Form index and tag
  tag_t s1_tag;
  logic [IDX_W-1:0] s1_idx;
  logic [HASH_W-1:0] s1_hash;
  logic [IDX_W-1:0] s1_home;
  logic [IDX_W-1:0] s1_side;
  logic [LNUM_W-1:0] s1_lnum;
  logic s1_home_hit;
  logic home_drop;
  logic s1_line;

  assign s1_lnum = s1.lpage[LPAGE_W-1:4];
  assign s1_tag.seq = s1.seq;
  assign s1_tag.layer = s1.layer;
  assign s1_tag.kv_head = s1.kv_head;
  assign s1_tag.lnum = s1_lnum;
  assign s1_hash = HASH_W'(s1_lnum) ^ HASH_W'(s1.seq) ^ HASH_W'({s1.layer, 1'b0}) ^
      HASH_W'({s1.kv_head, 2'b00});
  assign s1_home = IDX_W'(s1_hash);

  // A walker step's access takes the walker line that holds its table line, or else an empty one,
  // or else the first that nothing waits on. A shared line that holds its table line is dropped,
  // so a table line is never in two lines.
  logic [ASIDE_LINES-1:0] side_match;
  logic [ASIDE_LINES-1:0] side_empty;
  logic [ASIDE_LINES-1:0] side_free;
  logic [SIDE_W-1:0] side_pick;
  line_state_e [ASIDE_LINES-1:0] side_state;
  logic [ASIDE_LINES-1:0][BEATS-1:0] side_beat_err_all;
  logic [ASIDE_LINES-1:0] side_stale;
  logic [ASIDE_LINES-1:0][PIN_W-1:0] side_pins;
  logic [ASIDE_LINES-1:0][WRP_W-1:0] side_wr_pend;

  for (genvar j = 0; j < ASIDE_LINES; j++) begin : g_side_pick
    assign side_state[j] = state_q[LINES+j];
    assign side_beat_err_all[j] = beat_err_q[LINES+j];
    assign side_stale[j] = stale_q[LINES+j];
    assign side_pins[j] = pins_q[LINES+j];
    assign side_wr_pend[j] = wr_pend_q[LINES+j];
    assign side_match[j] = (state_q[LINES+j] != LN_INV) && (tag_q[LINES+j] == s1_tag);
    assign side_empty[j] = (state_q[LINES+j] == LN_INV) && (pins_q[LINES+j] == '0) &&
        (wr_pend_q[LINES+j] == '0);
    assign side_free[j] = (state_q[LINES+j] != LN_PEND) && (pins_q[LINES+j] == '0) &&
        (wr_pend_q[LINES+j] == '0);
  end

  always_comb begin
    side_pick = '0;
    for (int j = ASIDE_LINES - 1; j >= 0; j--) begin
      if (side_free[j]) side_pick = SIDE_W'(j);
    end
    for (int j = ASIDE_LINES - 1; j >= 0; j--) begin
      if (side_empty[j]) side_pick = SIDE_W'(j);
    end
    for (int j = 0; j < ASIDE_LINES; j++) begin
      if (side_match[j]) side_pick = SIDE_W'(j);
    end
  end

  assign s1_side = IDX_W'(LINES) + IDX_W'(side_pick);
  assign s1_home_hit = (state_q[s1_home] != LN_INV) && (tag_q[s1_home] == s1_tag);
  assign s1_idx = s1.aside ? s1_side : s1_home;
  assign home_drop = s1.aside && s1_home_hit;

  // Lines that an earlier job has written
  logic [MARK_W-1:0] wr_sent_q;
  logic [MARK_W-1:0] wr_back_q;
  logic [MARK_W-1:0] start_mark_q;
  logic [ALL_LINES-1:0] older_q;
  logic [ALL_LINES-1:0] line_busy;
  logic s1_hold;
  logic [MARK_W-1:0] s1_mark;

  for (genvar i = 0; i < ALL_LINES; i++) begin : g_line_busy
    assign line_busy[i] = (wr_pend_q[i] != '0);
  end

  // A job's read of a line with an earlier job's write unanswered waits until every write sent
  // before the job started is answered. A failed write has then made the line stale, so the read
  // is answered from memory. The job's own writes never hold its reads.
  assign s1_hold = !s1.write && (s1.start ? line_busy[s1_home] : older_q[s1_home]);
  assign s1_mark = s1.start ? wr_sent_q : start_mark_q;

  // Hit and fill decision
  line_state_e s1_state;
  logic s1_hit;
  logic s1_evictable;
  logic s1_need_fill;
  logic s1_alloc;
  logic s1_direct;
  logic s1_rd_go;
  logic s1_wr_go;
  logic wait_in_ready;
  logic side_in_ready;
  side_wait_t side_in;
  side_wait_t side_head;
  logic side_valid;
  logic side_pop;
  logic [IDX_W-1:0] side_head_idx;
  logic fill_in_ready;
  logic wr_in_ready;
  logic ar_free;
  logic s1_resources;
  logic s1_beat_err;

  // Look at the shared line and at the picked walker line side by side, and choose by the client
  line_view_t home_view;
  line_view_t side_view;
  line_view_t s1_view;
  logic home_free;

  assign home_view = view_of(
      state_q[s1_home],
      s1_home_hit,
      beat_err_q[s1_home][s1.lpage[3:2]],
      stale_q[s1_home],
      pins_q[s1_home],
      wr_pend_q[s1_home]
  );
  assign side_view = view_of(
      side_state[side_pick],
      side_match != '0,
      side_beat_err_all[side_pick][s1.lpage[3:2]],
      side_stale[side_pick],
      side_pins[side_pick],
      side_wr_pend[side_pick]
  );
  assign s1_view = s1.aside ? side_view : home_view;
  assign s1_state = s1_view.state;
  assign s1_beat_err = s1_view.beat_err;
  assign s1_hit = s1_view.hit;
  assign s1_evictable = s1_view.unpinned && s1_view.unwritten && (s1_view.state != LN_PEND);
  assign home_free = home_view.unpinned && home_view.unwritten && (home_view.state != LN_PEND);
  // A walker step's write to a table line that no walker line holds goes to memory alone, because
  // the step reads nothing after its first write
  assign s1_line = !(s1.aside && s1.write && !s1_hit);
  // An access to an entry whose beat failed in the last fill reads the line again. One on a line in
  // flight waits for its fill and takes that beat's outcome.
  assign s1_need_fill = s1_line &&
      (!s1_hit || ((s1_state == LN_VAL) && s1_beat_err) || s1_view.stale);
  // An entry write waits while a fill beat lands, so the bank write ports never collide
  assign s1_resources = s1.write ? (wr_in_ready && !sys_rd_rsp_i.r_valid &&
                                    !(s1_line && s1_view.writes_full))
                                 : ((s1.aside ? side_in_ready : wait_in_ready) &&
                                    !s1_view.pins_full);
  assign s1_go = s1_valid && s1_resources && !(home_drop && !home_free) &&
      (!s1_need_fill || (s1_evictable && fill_in_ready && ar_free));
  assign s1_alloc = s1_go && s1_need_fill;
  assign s1_rd_go = s1_go && !s1.write;
  assign s1_wr_go = s1_go && s1.write;

  // Line fills on the sys read client
  logic fill_valid;
  logic [IDX_W-1:0] fill_idx;
  logic [1:0] beat_q;
  logic r_fire;
  logic beat_ok;
  logic fill_last;
  logic ar_pending;
  logic [LADDR_W-1:0] s1_laddr;
  logic [LADDR_W-1:0] head_laddr;
  logic refill_go;
  logic fill_go;
  logic [IDX_W-1:0] fill_in_idx;

  assign s1_laddr = LADDR_W'((s1.table_addr + ADDR_W'({s1_lnum, 6'b0})) >> 6);
  assign fill_go  = s1_alloc || refill_go;

  arn_bt_cache_fill #(
      .sys_rd_req_t(sys_rd_req_t),
      .sys_rd_rsp_t(sys_rd_rsp_t),
      .IDX_W       (IDX_W),
      .DEPTH       (FILL_DEPTH)
  ) u_fill (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .live_i      (live_q),
      .fill_i      (fill_go),
      .fill_idx_i  (fill_in_idx),
      .fill_addr_i ({s1_alloc ? s1_laddr : head_laddr, 6'b0}),
      .room_o      (fill_in_ready),
      .ar_free_o   (ar_free),
      .valid_o     (fill_valid),
      .idx_o       (fill_idx),
      .beat_o      (beat_q),
      .beat_fire_o (r_fire),
      .beat_ok_o   (beat_ok),
      .last_o      (fill_last),
      .ar_pending_o(ar_pending),
      .sys_rd_req_o(sys_rd_req_o),
      .sys_rd_rsp_i(sys_rd_rsp_i)
  );

  // Entry banks of the shared and the walker lines
  logic rd_en;
  logic main_rd;
  logic s1_fresh_q;
  logic [IDX_W-1:0] rd_idx;
  logic [3:0] rd_entry;
  bt_entry_t rd_data;
  logic [3:0] fill_keep;

  // Keep the bytes of a failed beat out of the line, and the entries written during the fill
  assign fill_keep = beat_ok ? ~mask_q[fill_idx][beat_q*4+:4] : 4'b0;

  arn_bt_cache_data #(
      .LINES      (LINES),
      .ASIDE_LINES(ASIDE_LINES),
      .IDX_W      (IDX_W),
      .DATA_W     ($bits(sys_rd_rsp_i.r.data))
  ) u_data (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .fill_i      (r_fire),
      .fill_idx_i  (fill_idx),
      .fill_beat_i (beat_q),
      .fill_keep_i (fill_keep),
      .fill_data_i (sys_rd_rsp_i.r.data),
      .upd_i       (s1_wr_go && s1_line),
      .upd_idx_i   (s1_idx),
      .upd_entry_i (s1.lpage[3:0]),
      .upd_data_i  (s1.data),
      .rd_i        (main_rd),
      .rd_idx_i    (rd_idx),
      .rd_entry_i  (rd_entry),
      .side_rd_i   (side_pop),
      .side_slot_i (side_head.slot),
      .side_entry_i({side_head.word, side_head.bank}),
      .rd_data_o   (rd_data)
  );

  // Waiting reads, in access order
  wait_t wait_in;
  wait_t wait_head;
  logic wait_valid;
  logic wait_pop;
  logic [$clog2(WAIT_DEPTH+1)-1:0] wait_count;

  assign wait_in.idx    = s1_idx;
  assign wait_in.word   = s1.lpage[3:2];
  assign wait_in.bank   = s1.lpage[1:0];
  assign wait_in.hold   = s1_hold;
  assign wait_in.mark   = s1_mark;
  assign wait_in.client = s1.client;
  assign wait_in.user   = s1.user;

  arn_fifo #(
      .T    (wait_t),
      .DEPTH(WAIT_DEPTH)
  ) u_wait_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (s1_rd_go && !s1_direct && !s1.aside),
      .in_ready_o (wait_in_ready),
      .in_data_i  (wait_in),
      .out_valid_o(wait_valid),
      .out_ready_i(wait_pop),
      .out_data_o (wait_head),
      .count_o    (wait_count)
  );

  // Reads of a background walker step, in access order. A step keeps at most ASIDE_READS reads
  // unanswered, so a read never waits for room here.
  assign side_in.slot  = side_pick;
  assign side_in.word  = s1.lpage[3:2];
  assign side_in.bank  = s1.lpage[1:0];
  assign side_head_idx = IDX_W'(LINES) + IDX_W'(side_head.slot);

  arn_fifo #(
      .T    (side_wait_t),
      .DEPTH(ASIDE_READS)
  ) u_side_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (s1_rd_go && s1.aside),
      .in_ready_o (side_in_ready),
      .in_data_i  (side_in),
      .out_valid_o(side_valid),
      .out_ready_i(side_pop),
      .out_data_o (side_head),
      .count_o    ()
  );

  // Block address of each shared line, for a line read again under its waiting reads
  logic [IDX_W-1:0] head_laddr_idx_q;
  logic head_laddr_live_q;

  arn_ram_1r1w #(
      .WORDS(LINES),
      .WIDTH(LADDR_W)
  ) u_line_addr (
      .clk_i  (clk_i),
      .we_i   (s1_alloc && !s1.aside),
      .waddr_i(HASH_W'(s1_idx)),
      .wdata_i(s1_laddr),
      .re_i   (1'b1),
      .raddr_i(HASH_W'(wait_head.idx)),
      .rdata_o(head_laddr)
  );

  // Use the address only if a read waited a cycle ago, because an empty queue's head names no line
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_laddr_idx_q  <= '0;
      head_laddr_live_q <= 1'b0;
    end else begin
      head_laddr_idx_q  <= wait_head.idx;
      head_laddr_live_q <= wait_valid;
    end
  end

  assign fill_in_idx = s1_alloc ? s1_idx : wait_head.idx;

  // Read the head entry once its line has landed
  line_state_e head_state;
  logic [RES_CNT_W-1:0] res_count;
  logic r1_valid_q;
  logic r1_err_q;
  logic r1_client_q;
  logic [USER_W-1:0] r1_user_q;
  logic res_in_ready;
  res_t res_in;
  res_t res_out;

  // A word of the line in flight may be read once its beat has landed
  logic head_landed;
  logic head_beat_err;
  logic [MARK_W-1:0] head_ahead;
  logic head_held;

  assign head_ahead = wait_head.mark - wr_back_q;
  assign head_held = wait_head.hold && !head_ahead[MARK_W-1] && (head_ahead != '0);

  assign head_state = state_q[wait_head.idx];
  assign head_landed = fill_valid && (fill_idx == wait_head.idx) && (wait_head.word < beat_q);
  assign head_beat_err = beat_err_q[wait_head.idx][wait_head.word];
  assign wait_pop = wait_valid && !stale_q[wait_head.idx] && !head_held &&
      ((head_state == LN_VAL) || head_landed) &&
      (32'(res_count) + 32'(r1_valid_q) < RES_DEPTH);

  // A read that waits on a line whose entry write failed is answered from memory's content. Read
  // the line again under its tag once its other writes are answered, so no write lands after the
  // read. Its pins keep the line from being evicted meanwhile.
  assign refill_go = wait_valid && stale_q[wait_head.idx] && head_laddr_live_q &&
      (head_laddr_idx_q == wait_head.idx) &&
      (wr_pend_q[wait_head.idx] == '0) && (head_state != LN_PEND) && !s1_alloc && ar_free &&
      fill_in_ready;
  // A hit on a landed shared line with nothing waiting and no earlier job's write is read at once
  assign s1_direct = !s1.aside && !wait_valid && (home_view.state == LN_VAL) && home_view.hit &&
      !home_view.beat_err && !home_view.stale && !s1_hold && !side_pop &&
      (32'(res_count) + 32'(r1_valid_q) < RES_DEPTH);

  // A walker step's read takes the result stage in a cycle that the jobs' reads leave. It gives way
  // to a job's read only in that read's first cycle in the access stage, so a job's read that waits
  // there for a fill slot or for its line never holds the step back.
  logic side_state_val;
  logic side_landed;
  logic side_beat_err;

  assign side_state_val = (state_q[side_head_idx] == LN_VAL);
  assign side_landed = fill_valid && (fill_idx == side_head_idx) && (side_head.word < beat_q);
  assign side_beat_err = beat_err_q[side_head_idx][side_head.word];
  assign side_pop = side_valid && (side_state_val || side_landed) && !wait_pop &&
      !(s1_valid && !s1.write && !s1.aside && s1_fresh_q) &&
      (32'(res_count) + 32'(r1_valid_q) < RES_DEPTH);
  assign rd_en = wait_pop || side_pop || (s1_rd_go && s1_direct);

  // The shared banks read a job's entry in the access stage ahead of its hit check, and the
  // result stage takes it only for a direct read
  assign main_rd = wait_pop || (s1_valid && !s1.write && !s1.aside);
  assign rd_idx = wait_pop ? wait_head.idx : s1_home;
  assign rd_entry = wait_pop ? {wait_head.word, wait_head.bank} : s1.lpage[3:0];

  // A job's access is fresh in its first cycle in the access stage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) s1_fresh_q <= 1'b1;
    else s1_fresh_q <= !s1_valid || s1_go;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r1_valid_q <= 1'b0;
    end else begin
      r1_valid_q <= rd_en;
    end
  end

  always_ff @(posedge clk_i) begin
    if (wait_pop) begin
      r1_err_q    <= head_beat_err;
      r1_client_q <= wait_head.client;
      r1_user_q   <= wait_head.user;
    end else if (side_pop) begin
      r1_err_q    <= side_beat_err;
      r1_client_q <= 1'b1;
      r1_user_q   <= '0;
    end else if (rd_en) begin
      r1_err_q    <= 1'b0;
      r1_client_q <= s1.client;
      r1_user_q   <= s1.user;
    end
  end

  assign res_in.entry  = rd_data;
  assign res_in.err    = r1_err_q;
  assign res_in.client = r1_client_q;
  assign res_in.user   = r1_user_q;

  // Hand a fresh result straight on when none waits, else queue it
  logic res_q_valid;
  logic res_push;
  logic res_pop;
  res_t res_q_out;

  assign res_valid_o = res_q_valid || r1_valid_q;
  assign res_out = res_q_valid ? res_q_out : res_in;
  assign res_pop = res_q_valid && res_ready_i;
  assign res_push = r1_valid_q && (res_q_valid || !res_ready_i);

  arn_fifo #(
      .T    (res_t),
      .DEPTH(RES_DEPTH)
  ) u_res_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (res_push),
      .in_ready_o (res_in_ready),
      .in_data_i  (res_in),
      .out_valid_o(res_q_valid),
      .out_ready_i(res_pop),
      .out_data_o (res_q_out),
      .count_o    (res_count)
  );

  assign res_entry_o  = res_out.entry;
  assign res_err_o    = res_out.err;
  assign res_user_o   = res_out.user;
  assign res_client_o = res_out.client;

  // Entry writes on the sys write client
  logic b_fire;
  logic wline_line;
  logic [IDX_W-1:0] wline_idx;
  logic [$clog2(WR_DEPTH+1)-1:0] wline_count;

  arn_bt_cache_wr #(
      .sys_wr_req_t(sys_wr_req_t),
      .sys_wr_rsp_t(sys_wr_rsp_t),
      .IDX_W       (IDX_W),
      .WR_DEPTH    (WR_DEPTH)
  ) u_wr (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .live_i       (live_q),
      .wr_valid_i   (s1_wr_go),
      .wr_ready_o   (wr_in_ready),
      .wr_table_i   (s1.table_addr),
      .wr_lpage_i   (s1.lpage),
      .wr_data_i    (s1.data),
      .wr_client_i  (s1.client),
      .wr_line_i    (s1_line),
      .wr_idx_i     (s1_idx),
      .done_o       (b_fire),
      .done_err_o   (wr_done_err_o),
      .done_client_o(wr_done_client_o),
      .done_line_o  (wline_line),
      .done_idx_o   (wline_idx),
      .pending_o    (wline_count),
      .idle_o       (wr_idle_o),
      .queue_empty_o(wr_queue_empty_o),
      .err_o        (wr_err_o),
      .err_clear_i  (wr_err_clear_i),
      .sys_wr_req_o (sys_wr_req_o),
      .sys_wr_rsp_i (sys_wr_rsp_i)
  );

  assign wr_done_o = b_fire;

  // Count the writes sent and answered, and mark the lines that a job finds written at its start
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_sent_q <= '0;
      wr_back_q <= '0;
      start_mark_q <= '0;
      older_q <= '0;
    end else begin
      if (s1_wr_go) wr_sent_q <= wr_sent_q + MARK_W'(1);
      if (b_fire) wr_back_q <= wr_back_q + MARK_W'(1);
      if (s1_go && s1.start) begin
        start_mark_q <= wr_sent_q;
        older_q <= line_busy;
      end else if (wr_back_q == start_mark_q) begin
        older_q <= '0;
      end
    end
  end

  // Count pins and writes per line
  logic [ALL_LINES-1:0] pin_up;
  logic [ALL_LINES-1:0] pin_down;
  logic [ALL_LINES-1:0] wr_up;
  logic [ALL_LINES-1:0] wr_down;

  for (genvar i = 0; i < ALL_LINES; i++) begin : g_line_evt
    assign pin_up[i] = s1_rd_go && !s1_direct && (s1_idx == IDX_W'(i));
    assign pin_down[i] = (wait_pop && (wait_head.idx == IDX_W'(i))) ||
        (side_pop && (side_head_idx == IDX_W'(i)));
    assign wr_up[i] = s1_wr_go && s1_line && (s1_idx == IDX_W'(i));
    assign wr_down[i] = b_fire && wline_line && (wline_idx == IDX_W'(i));
  end

  // Update line state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned i = 0; i < ALL_LINES; i++) begin
        state_q[i] <= LN_INV;
        tag_q[i] <= '0;
        pins_q[i] <= '0;
        wr_pend_q[i] <= '0;
        mask_q[i] <= '0;
        stale_q[i] <= 1'b0;
        beat_err_q[i] <= '0;
      end
    end else begin
      for (int unsigned i = 0; i < ALL_LINES; i++) begin
        pins_q[i] <= pins_q[i] + PIN_W'(pin_up[i]) - PIN_W'(pin_down[i]);
        wr_pend_q[i] <= wr_pend_q[i] + WRP_W'(wr_up[i]) - WRP_W'(wr_down[i]);

        // Record each fill beat's outcome, and land the line with its last beat
        if (r_fire && (fill_idx == IDX_W'(i))) beat_err_q[i][beat_q] <= !beat_ok;
        if (fill_last && (fill_idx == IDX_W'(i))) begin
          state_q[i] <= LN_VAL;
          mask_q[i]  <= '0;
        end

        // Read a line again from memory once an entry write to it has failed, whoever wrote it and
        // whether or not its fill has landed, so the line never keeps a value that memory lacks
        if (b_fire && wr_done_err_o && wline_line && (wline_idx == IDX_W'(i))) begin
          stale_q[i] <= 1'b1;
        end

        // Drop the lines of a sequence that opens or closes, so a table rewritten while it was closed
        // is read afresh. The walker drops only with no fill in flight, so no pending line is hit.
        if (drop_i && (tag_q[i].seq == drop_seq_i) && (state_q[i] != LN_PEND)) begin
          state_q[i] <= LN_INV;
        end
        // Drop the walker lines as a step starts, which it does with the cache idle, and a
        // shared line that holds the table line of a walker step's access
        if (aside_flush_i && (i >= LINES)) begin
          state_q[i] <= LN_INV;
          stale_q[i] <= 1'b0;
        end
        if (s1_go && home_drop && (s1_home == IDX_W'(i))) state_q[i] <= LN_INV;

        // Clear the mark when the line is filled again
        if (s1_alloc && (s1_idx == IDX_W'(i))) stale_q[i] <= 1'b0;

        // Read the line again under the reads that wait on it
        if (refill_go && (wait_head.idx == IDX_W'(i))) begin
          stale_q[i] <= 1'b0;
          state_q[i] <= LN_PEND;
          mask_q[i] <= '0;
          beat_err_q[i] <= '0;
        end

        // Mark entries written while their line fills, so the older fill data never lands on them
        if (s1_alloc && (s1_idx == IDX_W'(i))) begin
          state_q[i] <= LN_PEND;
          tag_q[i] <= s1_tag;
          mask_q[i] <= s1.write ? (LINE_ENTRIES'(1) << s1.lpage[3:0]) : '0;
          beat_err_q[i] <= '0;
        end else if (wr_up[i] && (state_q[i] == LN_PEND)) begin
          mask_q[i][s1.lpage[3:0]] <= 1'b1;
        end
      end
    end
  end

  assign idle_o = !s1_valid && !wait_valid && !side_valid && !r1_valid_q && !res_q_valid &&
      !fill_valid && !ar_pending;

  // Unused fields
  logic unused;
  assign unused = ^{sys_rd_rsp_i.r.last, wait_count, res_in_ready};

`ifndef SYNTHESIS
  line_state_e fill_state;
  assign fill_state = state_q[fill_idx];

  a_acc_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      acc_valid_i && !acc_ready_o |=> acc_valid_i && $stable(
      acc_in
  ));
  a_res_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      res_valid_o && !res_ready_i |=> res_valid_o && $stable(
      res_out
  ));
  a_res_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) res_push |-> res_in_ready);
  a_bank_port_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(r_fire && s1_wr_go));
  a_fill_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fill_valid |-> fill_state == LN_PEND);
  a_stale_not_direct :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s1_rd_go && s1_direct |-> !stale_q[s1_idx]);
  a_stale_head_waits :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wait_pop |-> !stale_q[wait_head.idx]);
  a_refill_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      refill_go |-> (wr_pend_q[wait_head.idx] == '0) && !(b_fire && (wline_idx == wait_head.idx)));
  a_refill_one_fill :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(refill_go && s1_alloc));
  a_stale_refill_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s1_alloc |-> !(b_fire && (wline_idx == s1_idx)));
  a_no_evict_pinned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s1_alloc |-> pins_q[s1_idx] == '0 && wr_pend_q[s1_idx] == '0);
  a_head_pinned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wait_valid |-> pins_q[wait_head.idx] != '0);
  a_drop_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni) drop_i |-> idle_o);
  logic [SEQ_W-1:0] dropped_seq_q;
  logic [ALL_LINES-1:0] dropped_live;

  always_ff @(posedge clk_i) begin
    if (drop_i) dropped_seq_q <= drop_seq_i;
  end

  for (genvar i = 0; i < ALL_LINES; i++) begin : g_dropped
    assign dropped_live[i] = (state_q[i] != LN_INV) && (tag_q[i].seq == dropped_seq_q);
  end

  a_no_line_after_drop :
  assert property (@(posedge clk_i) disable iff (!rst_ni) drop_i |=> dropped_live == '0);
  // A failed fill beat writes no byte into the line, and each answer carries its own beat's outcome
  a_fail_beat_not_direct :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s1_rd_go && s1_direct |-> !s1_beat_err);
  a_fail_beat_answered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wait_pop |=> r1_err_q == $past(
      head_beat_err
  ));
  a_fail_beat_landed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wait_pop && (head_state != LN_VAL) |-> head_landed);
  // A read held by an earlier job's writes leaves only once they are answered
  a_start_reads :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s1_valid && s1.start |-> !s1.write);
  a_hold_not_direct :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s1_rd_go && s1_direct |-> !s1_hold);
  a_held_answered :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wait_pop && wait_head.hold |-> head_ahead[MARK_W-1] || (head_ahead == '0));
  a_mark_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wait_valid && wait_head.hold |-> (head_ahead + MARK_W'(WR_DEPTH)) <= MARK_W'(2 * WR_DEPTH));
  a_writes_counted :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      MARK_W'(wline_count) == wr_sent_q - wr_back_q);
  // A walker step keeps to the walker lines, finds a free one for a new table line, and finds no
  // copy of its table line in a shared line that a walker line also holds
  logic [ASIDE_LINES-1:0] side_busy;
  logic [ASIDE_LINES-1:0] side_ending;

  for (genvar i = 0; i < ASIDE_LINES; i++) begin : g_side_busy
    assign side_busy[i] = (pins_q[LINES+i] != '0) || (wr_pend_q[LINES+i] != '0) ||
        (state_q[LINES+i] == LN_PEND);
    assign side_ending[i] = (state_q[LINES+i] == LN_PEND) && (pins_q[LINES+i] == '0) &&
        (wr_pend_q[LINES+i] == '0);
  end

  a_side_one_copy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s1_valid && s1.aside |-> $onehot0(
      side_match
  ) && !(s1_home_hit && (side_match != '0)));
  a_side_line_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s1_valid && s1.aside && s1_line && (side_match == '0) |-> (side_free | side_ending) != '0);
  a_side_home_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s1_valid && home_drop |-> home_free);
  a_side_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s1_valid && s1.aside && !s1.write |-> side_in_ready);
  a_side_head_pinned :
  assert property (@(posedge clk_i) disable iff (!rst_ni) side_valid |-> pins_q[side_head_idx] != '0);
  a_side_head_fresh :
  assert property (@(posedge clk_i) disable iff (!rst_ni) side_valid |-> !stale_q[side_head_idx]);
  a_side_answered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) side_pop |=> r1_err_q == $past(
      side_beat_err
  ));
  a_flush_between_steps :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      aside_flush_i |-> !s1_valid && !side_valid && (side_busy == '0));
  a_wait_shared :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wait_valid |-> (32'(wait_head.idx) < LINES));
`endif

endmodule
