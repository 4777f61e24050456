// Query reads and store

module arn_qk_query #(
    parameter arn_pkg::cfg_t CFG = arn_pkg::CFG_DEFAULT,
    parameter type sys_rd_req_t = arn_pkg::sys_rd_req_t,
    parameter type sys_rd_rsp_t = arn_pkg::sys_rd_rsp_t,
    parameter type ent_t = logic,
    parameter type query_t = logic,
    parameter int unsigned FILL_W = 3
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  logic                                     alive_i,
    // Jobs at dispatch
    input  logic                                     job_valid_i,
    output logic                                     job_ready_o,
    // The job header carries fields for other units
    /* verilator lint_off UNUSEDSIGNAL */
    input  arn_pkg::job_t                            job_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // Query reads
    output sys_rd_req_t                              sys_rd_req_o,
    input  sys_rd_rsp_t                              sys_rd_rsp_i,
    // Active pass, one cycle behind its pointer
    output logic                                     act_valid_o,
    output logic                                     act_more_o,
    output ent_t                                     act_ent_o,
    output logic          [arn_pkg::LANE_ROWS_W-1:0] act_rows_o,
    output logic                                     act_err_o,
    input  logic                                     release_i,
    // Query store read of the active pass
    input  logic                                     q_re_i,
    input  logic          [              FILL_W-1:0] q_row_i,
    output query_t                                   q_rdata_o
);

  import arn_pkg::*;

  localparam int unsigned HEADS = CFG.HEADS_PER_PASS;
  localparam int unsigned ROW_BITS = $bits(query_t);
  localparam int unsigned ROW_BYTE_W = $clog2(ROW_BITS / 8);
  localparam int unsigned BEAT_BITS = SYS_DATA_W;
  localparam int unsigned BEAT_BYTES = BEAT_BITS / 8;
  localparam int unsigned BEAT_BYTE_W = $clog2(BEAT_BYTES);
  localparam int unsigned BEATS_PER_ROW = ROW_BITS / BEAT_BITS;
  localparam int unsigned ROW_BEAT_W = $clog2(BEATS_PER_ROW);
  localparam int unsigned ENT_ROW_W = $clog2(HEADS);
  localparam int unsigned LANE_IDX_W = $clog2(PASS_HEADS);
  // Hold eight passes, the rows of four two-pass jobs
  localparam int unsigned QPASSES = 8;
  localparam int unsigned QPASS_W = $clog2(QPASSES);
  localparam int unsigned QJOBS = 4;
  localparam int unsigned QJOB_W = $clog2(QJOBS + 1);
  localparam int unsigned QWORDS = QPASSES * HEADS;
  localparam int unsigned QADDR_W = QPASS_W + ENT_ROW_W;
  localparam int unsigned BURST_BEATS = 16;
  localparam int unsigned PAGE_OFFSET_W = 12;
  localparam int unsigned PAGE_BEATS = (1 << PAGE_OFFSET_W) / BEAT_BYTES;
  localparam int unsigned PAGE_BEAT_W = $clog2(PAGE_BEATS) + 1;
  // A beat count also holds the beats left to the end of the page
  localparam int unsigned PASS_BEAT_W = $clog2(PASS_HEADS * BEATS_PER_ROW + 1);
  localparam int unsigned BEAT_CNT_W = (PASS_BEAT_W > PAGE_BEAT_W) ? PASS_BEAT_W : PAGE_BEAT_W;
  localparam int unsigned AXI_LEN_W = 8;

  if (BEATS_PER_ROW < 2 || (HEADS & (HEADS - 1)) != 0) begin : g_cfg_check
    $error(
        "arn_qk_query: a query row must take two beats or more and HEADS_PER_PASS be a power of 2"
    );
  end

  // Job fields that the passes of a job share
  typedef struct packed {
    logic [JOB_W-1:0] slot;
    logic [ADDR_W-1:0] q_addr;
    logic [POS_W-1:0] pos;
    logic [CHUNK_LEN_W-1:0] chunk;
    logic [HEADS_W-1:0] num_heads;
    logic [31:0] sm_scale;
    logic [31:0] k_scale;
    layer_kind_e kind;
    logic [6:0] sinks;
    logic [15:0] window;
  } qjob_t;

  // Queue jobs
  qjob_t job_in;
  logic  job_fifo_ready;
  logic  job_head_valid;
  logic  job_pop;
  logic  job_push;
  qjob_t job_head;

  always_comb begin
    job_in.slot      = job_i.slot;
    job_in.q_addr    = job_i.q_addr;
    job_in.pos       = job_i.pos;
    job_in.chunk     = job_i.chunk;
    job_in.num_heads = job_i.num_heads;
    job_in.sm_scale  = job_i.snap.sm_scale;
    job_in.k_scale   = job_i.snap.k_scale;
    job_in.kind      = job_i.snap.kind;
    job_in.sinks     = job_i.snap.sinks;
    job_in.window    = job_i.snap.window;
  end

  arn_fifo #(
      .T    (qjob_t),
      .DEPTH(2)
  ) u_job_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (job_push),
      .in_ready_o (job_fifo_ready),
      .in_data_i  (job_in),
      .out_valid_o(job_head_valid),
      .out_ready_i(job_pop),
      .out_data_o (job_head),
      .count_o    ()
  );

  assign job_ready_o = job_fifo_ready && alive_i;

  // Walk the passes of one job at a time. A job that meets an empty queue and a free walk
  // skips the queue, so that its first query read costs no extra cycle. The walk loads the
  // next job only once the generator reports it idle, in the cycle after the last pass was
  // taken. That cycle is free, because a pass's reads keep the address generator busy for
  // longer.
  logic  gen_valid;
  // The lane heads and the page fields of a pass are not needed for its queries
  /* verilator lint_off UNUSEDSIGNAL */
  pass_t gen_pass;
  /* verilator lint_on UNUSEDSIGNAL */
  logic  gen_busy;
  logic  gen_free;
  logic  gen_load;
  logic  take_queued;
  logic  take_direct;
  qjob_t load_job;
  qjob_t walk_job_q;
  logic  ent_alloc;

  assign gen_free = !gen_busy;
  assign take_queued = gen_free && job_head_valid;
  assign take_direct = gen_free && !job_head_valid && job_valid_i && alive_i;
  assign gen_load = take_queued || take_direct;
  assign job_pop = take_queued;
  assign job_push = job_valid_i && alive_i && !take_direct;
  assign load_job = job_head_valid ? job_head : job_in;

  arn_pass_gen #(
      .LANES(CFG.HEADS_PER_PASS)
  ) u_pass_gen (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .load_i (gen_load),
      .pos_i  (load_job.pos),
      .chunk_i(load_job.chunk),
      .heads_i(load_job.num_heads),
      .next_i (ent_alloc),
      .busy_o (gen_busy),
      .valid_o(gen_valid),
      .pass_o (gen_pass)
  );

  always_ff @(posedge clk_i) begin
    if (gen_load) walk_job_q <= load_job;
  end

  // Track query store entries, one a pass
  ent_t ent_in;
  ent_t [QPASSES-1:0] ent_job_q;
  logic [QPASSES-1:0] ent_err_q;
  logic [QPASSES-1:0][LANE_ROWS_W-1:0] ent_rows_q;
  logic [QPASS_W-1:0] alloc_ptr_q;
  logic [QPASS_W-1:0] act_ptr_q;
  logic [QPASS_W-1:0] act_ptr_d;
  logic [QPASS_W:0] ent_count_q;
  logic [QJOB_W-1:0] job_count_q;
  logic job_room;

  always_comb begin
    ent_in = '0;
    ent_in.job = walk_job_q.slot;
    ent_in.pass.num = gen_pass.num;
    ent_in.pass.last = gen_pass.last;
    ent_in.rows = gen_pass.rows;
    ent_in.sm_scale = walk_job_q.sm_scale;
    ent_in.k_scale = walk_job_q.k_scale;
    ent_in.mask.kind = walk_job_q.kind;
    ent_in.mask.sinks = walk_job_q.sinks;
    ent_in.mask.window = walk_job_q.window;
    ent_in.mask.qa = gen_pass.qa;
    ent_in.mask.dtok = gen_pass.dtok;
  end

  // Generate query addresses
  logic ar_busy_q;
  logic ar_low_done_q;
  logic ar_prepared_q;
  logic [PAGE_OFFSET_W:0] ar_low_q;
  logic [ADDR_W-1:0] ar_addr_q;
  logic [BEAT_CNT_W-1:0] ar_left_q;
  logic [AXI_LEN_W-1:0] ar_len_q;
  logic [ADDR_W-1:0] ar_next_addr_q;
  logic [BEAT_CNT_W-1:0] ar_next_left_q;
  logic ar_more_q;
  logic [BEAT_CNT_W-1:0] ar_burst;
  logic [PAGE_BEAT_W-1:0] ar_to_page;
  logic ar_fire;
  logic [ADDR_W-1:0] pass_addr;

  // Start no fifth job in the store. One-token jobs then read their queries at most four
  // jobs ahead, and the read data cycles stay with the table and new K and V reads of
  // nearer jobs.
  assign job_room = (gen_pass.num != '0) || (job_count_q != QJOB_W'(QJOBS));
  assign ent_alloc = !ar_busy_q && gen_valid && job_room &&
      (ent_count_q != (QPASS_W + 1)'(QPASSES));
  assign pass_addr = walk_job_q.q_addr + (ADDR_W'(gen_pass.row0) << ROW_BYTE_W);

  // Cut bursts at 16 beats and at 4 KB boundaries
  always_comb begin
    ar_to_page = PAGE_BEAT_W'(PAGE_BEATS) - PAGE_BEAT_W'(ar_addr_q[PAGE_OFFSET_W-1:BEAT_BYTE_W]);
    ar_burst   = (ar_left_q < BEAT_CNT_W'(BURST_BEATS)) ? ar_left_q : BEAT_CNT_W'(BURST_BEATS);
    if (BEAT_CNT_W'(ar_to_page) < ar_burst) ar_burst = BEAT_CNT_W'(ar_to_page);
  end

  always_comb begin
    sys_rd_req_o          = '0;
    sys_rd_req_o.ar_valid = ar_busy_q && ar_prepared_q;
    sys_rd_req_o.ar.addr  = ar_addr_q;
    sys_rd_req_o.ar.len   = ar_len_q;
    sys_rd_req_o.r_ready  = alive_i;
  end

  assign ar_fire = ar_busy_q && ar_prepared_q && sys_rd_rsp_i.ar_ready;

  // Prepare each burst over two cycles before it is offered, so that AR ready
  // only selects registered values. A burst never crosses 4 KB, so the page
  // number above the offset only takes the carry. A burst carries 16 beats,
  // so the idle cycles between requests cost nothing.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_busy_q <= 1'b0;
      ar_low_done_q <= 1'b0;
      ar_prepared_q <= 1'b0;
      ar_addr_q <= '0;
      ar_left_q <= '0;
    end else if (ent_alloc) begin
      ar_busy_q <= 1'b1;
      ar_low_done_q <= 1'b0;
      ar_prepared_q <= 1'b0;
      ar_addr_q <= pass_addr;
      ar_left_q <= BEAT_CNT_W'(gen_pass.rows) * BEAT_CNT_W'(BEATS_PER_ROW);
    end else if (ar_fire) begin
      ar_busy_q <= ar_more_q;
      ar_low_done_q <= 1'b0;
      ar_prepared_q <= 1'b0;
      ar_addr_q <= ar_next_addr_q;
      ar_left_q <= ar_next_left_q;
    end else if (ar_busy_q) begin
      ar_low_done_q <= 1'b1;
      ar_prepared_q <= ar_low_done_q;
    end
  end

  // The two preparation steps run only while AR valid is low
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_low_q <= '0;
      ar_len_q <= '0;
      ar_next_addr_q <= '0;
      ar_next_left_q <= '0;
      ar_more_q <= 1'b0;
    end else if (ar_busy_q && !ar_low_done_q) begin
      ar_low_q <= (PAGE_OFFSET_W + 1)'(ar_addr_q[PAGE_OFFSET_W-1:0]) +
          ((PAGE_OFFSET_W + 1)'(ar_burst) << BEAT_BYTE_W);
      ar_len_q <= AXI_LEN_W'(ar_burst - 1'b1);
      ar_next_left_q <= ar_left_q - ar_burst;
      ar_more_q <= (ar_left_q != ar_burst);
    end else if (ar_busy_q && !ar_prepared_q) begin
      ar_next_addr_q <= {
        ar_addr_q[ADDR_W-1:PAGE_OFFSET_W] + (ADDR_W - PAGE_OFFSET_W)'(ar_low_q[PAGE_OFFSET_W]),
        ar_low_q[PAGE_OFFSET_W-1:0]
      };
    end
  end

  // Read data into the query store, one row per word
  logic [QPASS_W-1:0] rx_ptr_q;
  logic [BEAT_CNT_W-1:0] rx_beat_q;
  logic [QPASS_W:0] rx_count_q;
  logic [BEATS_PER_ROW-2:0][BEAT_BITS-1:0] rx_asm_q;
  logic rx_fire;
  logic rx_row_done;
  logic rx_entry_done;
  logic [BEAT_CNT_W-1:0] rx_total;
  logic [LANE_IDX_W-1:0] rx_row;
  logic q_we;
  logic [QADDR_W-1:0] q_waddr;
  logic [ROW_BITS-1:0] q_wdata;
  logic [QADDR_W-1:0] q_raddr;

  // Register each read beat before it reaches the store
  logic rx_valid_q;
  logic [BEAT_BITS-1:0] rx_data_q;
  logic rx_error_q;
  logic rx_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rx_valid_q <= 1'b0;
    end else begin
      rx_valid_q <= sys_rd_rsp_i.r_valid && alive_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (sys_rd_rsp_i.r_valid) begin
      rx_data_q  <= sys_rd_rsp_i.r.data;
      rx_error_q <= sys_rd_rsp_i.r.resp != RESP_OKAY;
      rx_last_q  <= sys_rd_rsp_i.r.last;
    end
  end

  assign rx_fire = rx_valid_q;
  // The final beat index trails the pointer by a cycle. An entry takes at
  // least one whole row of beats, so its first beat is never its last.
  logic [BEAT_CNT_W-1:0] rx_final_q;

  assign rx_total = BEAT_CNT_W'(ent_job_q[rx_ptr_q].rows) * BEAT_CNT_W'(BEATS_PER_ROW);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rx_final_q <= '0;
    end else begin
      rx_final_q <= rx_total - 1'b1;
    end
  end

  assign rx_row_done = rx_fire && (rx_beat_q[ROW_BEAT_W-1:0] == ROW_BEAT_W'(BEATS_PER_ROW - 1));
  assign rx_entry_done = rx_fire && (rx_beat_q == rx_final_q);
  assign rx_row = rx_beat_q[LANE_IDX_W+ROW_BEAT_W-1:ROW_BEAT_W];
  assign q_we = rx_row_done;
  assign q_wdata = {rx_data_q, rx_asm_q};

  always_ff @(posedge clk_i) begin
    if (rx_fire) rx_asm_q[rx_beat_q[ROW_BEAT_W-1:0]] <= rx_data_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rx_ptr_q   <= '0;
      rx_beat_q  <= '0;
      rx_count_q <= '0;
    end else begin
      if (rx_fire) begin
        rx_beat_q <= rx_entry_done ? '0 : rx_beat_q + 1'b1;
        if (rx_entry_done) rx_ptr_q <= rx_ptr_q + 1'b1;
      end
      rx_count_q <= rx_count_q + (QPASS_W + 1)'(ent_alloc) - (QPASS_W + 1)'(rx_entry_done);
    end
  end

  // Address rows within their pass entry
  if (ENT_ROW_W == 0) begin : g_one_row
    assign q_waddr = rx_ptr_q;
    assign q_raddr = act_ptr_q;
  end else begin : g_rows
    assign q_waddr = {rx_ptr_q, rx_row[ENT_ROW_W-1:0]};
    assign q_raddr = {act_ptr_q, q_row_i[ENT_ROW_W-1:0]};
  end

  arn_ram_1r1w #(
      .WORDS(QWORDS),
      .WIDTH(ROW_BITS)
  ) u_qstore (
      .clk_i  (clk_i),
      .we_i   (q_we),
      .waddr_i(q_waddr),
      .wdata_i(q_wdata),
      .re_i   (q_re_i),
      .raddr_i(q_raddr),
      .rdata_o(q_rdata_o)
  );

  // Allocate and release entries
  always_ff @(posedge clk_i) begin
    if (ent_alloc) ent_job_q[alloc_ptr_q] <= ent_in;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ent_err_q   <= '0;
      ent_rows_q  <= '0;
      alloc_ptr_q <= '0;
      act_ptr_q   <= '0;
      ent_count_q <= '0;
      job_count_q <= '0;
    end else begin
      if (ent_alloc) begin
        ent_err_q[alloc_ptr_q]  <= 1'b0;
        ent_rows_q[alloc_ptr_q] <= '0;
        alloc_ptr_q             <= alloc_ptr_q + 1'b1;
      end
      if (rx_fire && rx_error_q) ent_err_q[rx_ptr_q] <= 1'b1;
      if (rx_row_done) ent_rows_q[rx_ptr_q] <= ent_rows_q[rx_ptr_q] + 1'b1;
      act_ptr_q <= act_ptr_d;
      ent_count_q <= ent_count_q + (QPASS_W + 1)'(ent_alloc) - (QPASS_W + 1)'(release_i);
      job_count_q <= job_count_q + QJOB_W'(ent_alloc && (gen_pass.num == '0)) -
          QJOB_W'(release_i && act_ent_o.pass.last);
    end
  end

  // Hold a copy of the active entry, so that the pointer does not fan out into
  // the sequencer. The copy follows the pointer's next value, so it shows the
  // following pass in the cycle after a release when that pass was allocated
  // a cycle or more earlier. A pass allocated later reaches the copy a cycle
  // after its entry is written, and the sequencer waits for it in ST_IDLE.
  assign act_ptr_d = release_i ? act_ptr_q + 1'b1 : act_ptr_q;

  always_ff @(posedge clk_i) begin
    act_ent_o <= ent_job_q[act_ptr_d];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      act_rows_o <= '0;
      act_err_o  <= 1'b0;
    end else begin
      act_rows_o <= ent_rows_q[act_ptr_d];
      act_err_o  <= ent_err_q[act_ptr_d];
    end
  end

  assign act_valid_o = (ent_count_q != '0);
  assign act_more_o  = (ent_count_q > (QPASS_W + 1)'(1));

`ifndef SYNTHESIS
  // Follow the rows of the walk: each pass starts where the one before it ended
  logic [ADDR_W-1:0] next_addr_q;
  logic [  QROW_W:0] walk_rows_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_addr_q <= '0;
      walk_rows_q <= '0;
    end else if (ent_alloc) begin
      next_addr_q <= pass_addr + (ADDR_W'(gen_pass.rows) << ROW_BYTE_W);
      walk_rows_q <= gen_pass.last ? '0 : walk_rows_q + (QROW_W + 1)'(gen_pass.rows);
    end
  end

  a_rx_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rx_fire |-> rx_count_q != '0);
  a_rx_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rx_fire && rx_entry_done |-> rx_last_q);
  a_ar_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sys_rd_req_o.ar_valid && !sys_rd_rsp_i.ar_ready |=> sys_rd_req_o.ar_valid && $stable(
      sys_rd_req_o.ar
  ));
  a_job_heads :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      job_valid_i && job_ready_o |-> job_i.num_heads != '0 && job_i.num_heads <= HEADS_W'(2 * PASS_HEADS));
  a_job_chunk :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      job_valid_i && job_ready_o |-> 32'(job_i.chunk) <= CHUNK_LIMIT);
  a_release_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) release_i |-> ent_count_q != '0);
  a_job_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      job_count_q <= QJOB_W'(QJOBS) && (ent_count_q == '0) == (job_count_q == '0));
  a_pass_rows :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ent_alloc |-> gen_pass.rows != '0 && 32'(gen_pass.rows) <= HEADS);
  a_pass_first_row :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ent_alloc && gen_pass.num == '0 |-> gen_pass.row0 == '0 && pass_addr == walk_job_q.q_addr);
  a_pass_contiguous :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ent_alloc && gen_pass.num != '0 |->
      pass_addr == next_addr_q && (QROW_W + 1)'(gen_pass.row0) == walk_rows_q);
  a_pass_all_rows :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ent_alloc && gen_pass.last |->
      32'(gen_pass.row0) + 32'(gen_pass.rows) ==
      ((walk_job_q.chunk == '0) ? 32'd1 : 32'(walk_job_q.chunk)) *
      ((walk_job_q.num_heads == '0) ? 32'd1 : 32'(walk_job_q.num_heads)));
  a_one_token_passes :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ent_alloc && walk_job_q.chunk <= CHUNK_LEN_W'(1) |->
      gen_pass.qa == walk_job_q.pos && gen_pass.dtok == '0 &&
      gen_pass.last == (gen_pass.num != '0 || walk_job_q.num_heads <= HEADS_W'(CFG.HEADS_PER_PASS)));
`endif

endmodule
