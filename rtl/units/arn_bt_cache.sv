// Block-table translation cache

module arn_bt_cache #(
    parameter arn_pkg::cfg_t CFG = arn_pkg::CFG_DEFAULT,
    parameter type sys_rd_req_t = arn_pkg::sys_rd_req_t,
    parameter type sys_rd_rsp_t = arn_pkg::sys_rd_rsp_t,
    parameter type sys_wr_req_t = arn_pkg::sys_wr_req_t,
    parameter type sys_wr_rsp_t = arn_pkg::sys_wr_rsp_t,
    parameter int unsigned USER_W = 17
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    // Drop every line of a sequence
    input  logic                                      drop_i,
    input  logic               [  arn_pkg::SEQ_W-1:0] drop_seq_i,
    // Accesses
    input  logic                                      acc_valid_i,
    output logic                                      acc_ready_o,
    input  logic                                      acc_write_i,
    input  logic                                      acc_start_i,
    input  logic                                      acc_client_i,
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
  localparam int unsigned BANKS = 4;
  localparam int unsigned LINES = CFG.TC_ENTRIES / LINE_ENTRIES;
  localparam int unsigned IDX_W = $clog2(LINES);
  localparam int unsigned WORDS = LINES * BEATS;
  localparam int unsigned WORD_W = $clog2(WORDS);
  localparam int unsigned LNUM_W = LPAGE_W - 4;
  localparam int unsigned LADDR_W = ADDR_W - 6;
  localparam int unsigned PIN_W = 7;
  localparam int unsigned WAIT_DEPTH = 64;
  localparam int unsigned FILL_DEPTH = 8;
  localparam int unsigned WR_DEPTH = 16;
  localparam int unsigned WQ_DEPTH = 4;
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

  typedef struct packed {
    logic [ADDR_W-1:0]     addr;
    bt_entry_t             data;
    logic [SYS_STRB_W-1:0] strb;
  } wr_t;

  typedef struct packed {
    bt_entry_t         entry;
    logic              err;
    logic              client;
    logic [USER_W-1:0] user;
  } res_t;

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
  line_state_e [LINES-1:0] state_q;
  tag_t [LINES-1:0] tag_q;
  logic [LINES-1:0][PIN_W-1:0] pins_q;
  logic [LINES-1:0][WRP_W-1:0] wr_pend_q;
  logic [LINES-1:0][LINE_ENTRIES-1:0] mask_q;
  logic [LINES-1:0] stale_q;
  logic [LINES-1:0][BEATS-1:0] beat_err_q;

  // Form index and tag
  tag_t s1_tag;
  logic [IDX_W-1:0] s1_idx;
  logic [LNUM_W-1:0] s1_lnum;

  assign s1_lnum = s1.lpage[LPAGE_W-1:4];
  assign s1_tag.seq = s1.seq;
  assign s1_tag.layer = s1.layer;
  assign s1_tag.kv_head = s1.kv_head;
  assign s1_tag.lnum = s1_lnum;
  assign s1_idx = IDX_W'(s1_lnum) ^ IDX_W'(s1.seq) ^ IDX_W'({s1.layer, 1'b0}) ^
      IDX_W'({s1.kv_head, 2'b00});

  // Lines that an earlier job has written
  logic [MARK_W-1:0] wr_sent_q;
  logic [MARK_W-1:0] wr_back_q;
  logic [MARK_W-1:0] start_mark_q;
  logic [LINES-1:0] older_q;
  logic [LINES-1:0] line_busy;
  logic s1_hold;
  logic [MARK_W-1:0] s1_mark;

  for (genvar i = 0; i < LINES; i++) begin : g_line_busy
    assign line_busy[i] = (wr_pend_q[i] != '0);
  end

  // A job's read of a line with an earlier job's write unanswered waits until every write sent
  // before the job started is answered. A failed write has then made the line stale, so the read
  // is answered from memory. The job's own writes never hold its reads.
  assign s1_hold = !s1.write && (s1.start ? line_busy[s1_idx] : older_q[s1_idx]);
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
  logic fill_in_ready;
  logic wq_in_ready;
  logic wline_in_ready;
  logic ar_valid_q;
  logic ar_free;
  logic s1_resources;
  logic s1_beat_err;

  assign s1_state = state_q[s1_idx];
  assign s1_beat_err = beat_err_q[s1_idx][s1.lpage[3:2]];
  assign s1_hit = (s1_state != LN_INV) && (tag_q[s1_idx] == s1_tag);
  assign s1_evictable = (pins_q[s1_idx] == '0) && (wr_pend_q[s1_idx] == '0) &&
      (s1_state != LN_PEND);
  // An access to an entry whose beat failed in the last fill reads the line again. One on a line in
  // flight waits for its fill and takes that beat's outcome.
  assign s1_need_fill = !s1_hit || ((s1_state == LN_VAL) && s1_beat_err) || stale_q[s1_idx];
  // An entry write waits while a fill beat lands, so the bank write ports never collide
  assign s1_resources = s1.write ? (wq_in_ready && wline_in_ready && !sys_rd_rsp_i.r_valid &&
                                    (wr_pend_q[s1_idx] != WRP_W'(WR_DEPTH)))
                                 : (wait_in_ready && (pins_q[s1_idx] != '1));
  assign s1_go = s1_valid && s1_resources &&
      (!s1_need_fill || (s1_evictable && fill_in_ready && ar_free));
  assign s1_alloc = s1_go && s1_need_fill;
  assign s1_rd_go = s1_go && !s1.write;
  assign s1_wr_go = s1_go && s1.write;

  // Line fills on the sys read client
  logic [ADDR_W-1:0] ar_addr_q;
  logic ar_fire;
  logic fill_valid;
  logic [IDX_W-1:0] fill_idx;
  logic [1:0] beat_q;
  logic r_fire;
  logic beat_ok;
  logic fill_last;

  assign ar_fire = ar_valid_q && sys_rd_rsp_i.ar_ready;
  assign ar_free = !ar_valid_q || sys_rd_rsp_i.ar_ready;

  logic [LADDR_W-1:0] s1_laddr;
  logic [LADDR_W-1:0] head_laddr;
  logic refill_go;
  logic fill_go;
  logic [IDX_W-1:0] fill_in_idx;

  assign s1_laddr = LADDR_W'((s1.table_addr + ADDR_W'({s1_lnum, 6'b0})) >> 6);
  assign fill_go = s1_alloc || refill_go;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q <= 1'b0;
    end else if (fill_go) begin
      ar_valid_q <= 1'b1;
    end else if (ar_fire) begin
      ar_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_alloc) ar_addr_q <= {s1_laddr, 6'b0};
    else if (refill_go) ar_addr_q <= {head_laddr, 6'b0};
  end

  arn_fifo #(
      .T    (logic [IDX_W-1:0]),
      .DEPTH(FILL_DEPTH)
  ) u_fill_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (fill_go),
      .in_ready_o (fill_in_ready),
      .in_data_i  (fill_in_idx),
      .out_valid_o(fill_valid),
      .out_ready_i(fill_last),
      .out_data_o (fill_idx),
      .count_o    ()
  );

  logic r_ready;
  assign r_ready = live_q;
  assign r_fire = sys_rd_rsp_i.r_valid && r_ready;
  assign fill_last = r_fire && (beat_q == 2'd3);
  assign beat_ok = (sys_rd_rsp_i.r.resp == RESP_OKAY);

  always_comb begin
    sys_rd_req_o = '0;
    sys_rd_req_o.ar_valid = ar_valid_q;
    sys_rd_req_o.ar.addr = ar_addr_q;
    sys_rd_req_o.ar.len = 8'(BEATS - 1);
    sys_rd_req_o.r_ready = r_ready;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q <= '0;
    end else if (r_fire) begin
      beat_q <= beat_q + 2'd1;
    end
  end

  // Entry banks, one 32-bit entry of each beat per bank
  logic [BANKS-1:0] bank_we;
  logic [BANKS-1:0][WORD_W-1:0] bank_waddr;
  logic [BANKS-1:0][31:0] bank_wdata;
  logic [BANKS-1:0][31:0] bank_rdata;
  logic rd_en;
  logic [WORD_W-1:0] rd_addr;
  logic [WORD_W-1:0] fill_word;
  logic [WORD_W-1:0] upd_word;
  logic [3:0] fill_mask;

  assign fill_word = {fill_idx, beat_q};
  assign upd_word  = {s1_idx, s1.lpage[3:2]};
  assign fill_mask = mask_q[fill_idx][beat_q*4+:4];

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    always_comb begin
      bank_we[b] = 1'b0;
      bank_waddr[b] = fill_word;
      bank_wdata[b] = sys_rd_rsp_i.r.data[b*32+:32];
      // Keep the bytes of a failed beat out of the line, and the entries written during the fill
      if (r_fire) begin
        bank_we[b] = !fill_mask[b] && beat_ok;
      end else if (s1_wr_go && (s1.lpage[1:0] == 2'(b))) begin
        bank_we[b] = 1'b1;
        bank_waddr[b] = upd_word;
        bank_wdata[b] = s1.data;
      end
    end

    arn_ram_1r1w #(
        .WORDS(WORDS),
        .WIDTH(32)
    ) u_bank (
        .clk_i  (clk_i),
        .we_i   (bank_we[b]),
        .waddr_i(bank_waddr[b]),
        .wdata_i(bank_wdata[b]),
        .re_i   (rd_en),
        .raddr_i(rd_addr),
        .rdata_o(bank_rdata[b])
    );
  end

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
      .in_valid_i (s1_rd_go && !s1_direct),
      .in_ready_o (wait_in_ready),
      .in_data_i  (wait_in),
      .out_valid_o(wait_valid),
      .out_ready_i(wait_pop),
      .out_data_o (wait_head),
      .count_o    (wait_count)
  );

  // Block address of each line, for a line read again under its waiting reads
  logic [IDX_W-1:0] head_laddr_idx_q;
  logic head_laddr_live_q;

  arn_ram_1r1w #(
      .WORDS(LINES),
      .WIDTH(LADDR_W)
  ) u_line_addr (
      .clk_i  (clk_i),
      .we_i   (s1_alloc),
      .waddr_i(s1_idx),
      .wdata_i(s1_laddr),
      .re_i   (1'b1),
      .raddr_i(wait_head.idx),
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
  logic [1:0] r1_bank_q;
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
  // A hit on a landed line with nothing waiting and no earlier job's write is read at once
  assign s1_direct = !wait_valid && (s1_state == LN_VAL) && !s1_need_fill && !s1_hold &&
      (32'(res_count) + 32'(r1_valid_q) < RES_DEPTH);
  assign rd_en = wait_pop || (s1_rd_go && s1_direct);
  assign rd_addr = wait_pop ? {wait_head.idx, wait_head.word} : {s1_idx, s1.lpage[3:2]};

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
      r1_bank_q   <= wait_head.bank;
      r1_client_q <= wait_head.client;
      r1_user_q   <= wait_head.user;
    end else if (rd_en) begin
      r1_err_q    <= 1'b0;
      r1_bank_q   <= s1.lpage[1:0];
      r1_client_q <= s1.client;
      r1_user_q   <= s1.user;
    end
  end

  assign res_in.entry  = bank_rdata[r1_bank_q];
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

  // Entry writes on the sys write client, one strobed beat each
  wr_t wq_in;
  wr_t wq_head;
  logic wq_valid;
  logic wq_pop;
  logic aw_done_q;
  logic w_done_q;
  logic aw_fire;
  logic w_fire;
  logic b_fire;
  logic wline_valid;
  logic [IDX_W-1:0] wline_idx;
  logic wline_client;
  logic [$clog2(WR_DEPTH+1)-1:0] wline_count;
  logic wr_err_q;

  assign wq_in.addr = {s1.table_addr[ADDR_W-1:4] + (ADDR_W - 4)'(s1.lpage[LPAGE_W-1:2]), 4'b0};
  assign wq_in.data = s1.data;
  assign wq_in.strb = SYS_STRB_W'(4'hF) << (4 * s1.lpage[1:0]);

  arn_fifo #(
      .T    (wr_t),
      .DEPTH(WQ_DEPTH)
  ) u_wq_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (s1_wr_go),
      .in_ready_o (wq_in_ready),
      .in_data_i  (wq_in),
      .out_valid_o(wq_valid),
      .out_ready_i(wq_pop),
      .out_data_o (wq_head),
      .count_o    ()
  );

  // Lines and clients of the writes awaiting their response, in issue order
  arn_fifo #(
      .T    (logic [IDX_W:0]),
      .DEPTH(WR_DEPTH)
  ) u_wline_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (s1_wr_go),
      .in_ready_o (wline_in_ready),
      .in_data_i  ({s1.client, s1_idx}),
      .out_valid_o(wline_valid),
      .out_ready_i(b_fire),
      .out_data_o ({wline_client, wline_idx}),
      .count_o    (wline_count)
  );

  assign aw_fire = wq_valid && !aw_done_q && sys_wr_rsp_i.aw_ready;
  assign w_fire  = wq_valid && !w_done_q && sys_wr_rsp_i.w_ready;
  assign wq_pop  = wq_valid && (aw_done_q || aw_fire) && (w_done_q || w_fire);
  assign b_fire  = sys_wr_rsp_i.b_valid && live_q;
  assign wr_done_o = b_fire;
  assign wr_done_err_o = (sys_wr_rsp_i.b_resp != RESP_OKAY);
  assign wr_done_client_o = wline_client;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_done_q <= 1'b0;
      w_done_q  <= 1'b0;
    end else if (wq_pop) begin
      aw_done_q <= 1'b0;
      w_done_q  <= 1'b0;
    end else begin
      if (aw_fire) aw_done_q <= 1'b1;
      if (w_fire) w_done_q <= 1'b1;
    end
  end

  always_comb begin
    sys_wr_req_o = '0;
    sys_wr_req_o.aw_valid = wq_valid && !aw_done_q;
    sys_wr_req_o.aw.addr = wq_head.addr;
    sys_wr_req_o.aw.len = 8'd0;
    sys_wr_req_o.w_valid = wq_valid && !w_done_q;
    sys_wr_req_o.w.data = {BANKS{wq_head.data}};
    sys_wr_req_o.w.strb = wq_head.strb;
    sys_wr_req_o.w.last = 1'b1;
    sys_wr_req_o.b_ready = live_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_err_q <= 1'b0;
    end else if (b_fire && (sys_wr_rsp_i.b_resp != RESP_OKAY)) begin
      wr_err_q <= 1'b1;
    end else if (wr_err_clear_i) begin
      wr_err_q <= 1'b0;
    end
  end

  assign wr_err_o = wr_err_q;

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
  logic [LINES-1:0] pin_up;
  logic [LINES-1:0] pin_down;
  logic [LINES-1:0] wr_up;
  logic [LINES-1:0] wr_down;

  for (genvar i = 0; i < LINES; i++) begin : g_line_evt
    assign pin_up[i] = s1_rd_go && !s1_direct && (s1_idx == IDX_W'(i));
    assign pin_down[i] = wait_pop && (wait_head.idx == IDX_W'(i));
    assign wr_up[i] = s1_wr_go && (s1_idx == IDX_W'(i));
    assign wr_down[i] = b_fire && (wline_idx == IDX_W'(i));
  end

  // Update line state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned i = 0; i < LINES; i++) begin
        state_q[i] <= LN_INV;
        tag_q[i] <= '0;
        pins_q[i] <= '0;
        wr_pend_q[i] <= '0;
        mask_q[i] <= '0;
        stale_q[i] <= 1'b0;
        beat_err_q[i] <= '0;
      end
    end else begin
      for (int unsigned i = 0; i < LINES; i++) begin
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
        if (b_fire && (sys_wr_rsp_i.b_resp != RESP_OKAY) && (wline_idx == IDX_W'(i))) begin
          stale_q[i] <= 1'b1;
        end

        // Drop the lines of a sequence that opens or closes, so a table rewritten while it was closed
        // is read afresh. The walker drops only with no fill in flight, so no pending line is hit.
        if (drop_i && (tag_q[i].seq == drop_seq_i) && (state_q[i] != LN_PEND)) begin
          state_q[i] <= LN_INV;
        end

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

  assign idle_o = !s1_valid && !wait_valid && !r1_valid_q && !res_q_valid && !fill_valid &&
      !ar_valid_q;
  assign wr_idle_o = !wline_valid && !wq_valid;
  assign wr_queue_empty_o = !wq_valid;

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
  a_beat_has_fill :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sys_rd_rsp_i.r_valid |-> fill_valid);
  a_fill_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni) r_fire |-> (sys_rd_rsp_i.r.last == fill_last));
  a_fill_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fill_valid |-> fill_state == LN_PEND);
  a_b_has_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sys_wr_rsp_i.b_valid |-> wline_valid);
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
  logic [LINES-1:0] dropped_live;

  always_ff @(posedge clk_i) begin
    if (drop_i) dropped_seq_q <= drop_seq_i;
  end

  for (genvar i = 0; i < LINES; i++) begin : g_dropped
    assign dropped_live[i] = (state_q[i] != LN_INV) && (tag_q[i].seq == dropped_seq_q);
  end

  a_no_line_after_drop :
  assert property (@(posedge clk_i) disable iff (!rst_ni) drop_i |=> dropped_live == '0);
  // A failed fill beat writes no byte into the line, and each answer carries its own beat's outcome
  a_fail_beat_unwritten :
  assert property (@(posedge clk_i) disable iff (!rst_ni) r_fire && !beat_ok |-> !(|bank_we));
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
  a_ar_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sys_rd_req_o.ar_valid && !sys_rd_rsp_i.ar_ready |=> sys_rd_req_o.ar_valid &&
      $stable(
      sys_rd_req_o.ar
  ));
  a_aw_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sys_wr_req_o.aw_valid && !sys_wr_rsp_i.aw_ready |=> sys_wr_req_o.aw_valid &&
      $stable(
      sys_wr_req_o.aw
  ));
`endif

endmodule
