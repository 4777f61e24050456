// Query reads and store

module arn_qk_query #(
    parameter arn_pkg::cfg_t CFG = arn_pkg::CFG_DEFAULT,
    parameter type sys_rd_req_t = arn_pkg::sys_rd_req_t,
    parameter type sys_rd_rsp_t = arn_pkg::sys_rd_rsp_t,
    parameter type ent_t = logic,
    parameter type query_t = logic,
    parameter int unsigned PASSES = 2,
    parameter int unsigned FILL_W = 3
) (
    input  logic                                                   clk_i,
    input  logic                                                   rst_ni,
    input  logic                                                   alive_i,
    // Jobs at dispatch
    input  logic                                                   job_valid_i,
    output logic                                                   job_ready_o,
    // The job header carries fields for other units
    /* verilator lint_off UNUSEDSIGNAL */
    input  arn_pkg::job_t                                          job_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // Query reads
    output sys_rd_req_t                                            sys_rd_req_o,
    input  sys_rd_rsp_t                                            sys_rd_rsp_i,
    // Active entry, one cycle behind its pointer
    output logic                                                   act_valid_o,
    output ent_t                                                   act_job_o,
    output logic        [                   arn_pkg::HEADS_W-1:0] act_heads_o,
    output logic        [                             PASSES-1:0] act_err_o,
    input  logic                                                   release_i,
    // Query store read of the active entry
    input  logic                                                   q_re_i,
    input  logic                                                   q_pass_i,
    input  logic        [                                  FILL_W-1:0] q_head_i,
    output query_t                                                 q_rdata_o
);

  import arn_pkg::*;

  localparam int unsigned HEADS = CFG.HEADS_PER_PASS;
  localparam int unsigned HEAD_BITS = $bits(query_t);
  localparam int unsigned BEAT_BITS = SYS_DATA_W;
  localparam int unsigned BEAT_BYTES = BEAT_BITS / 8;
  localparam int unsigned BEAT_BYTE_W = $clog2(BEAT_BYTES);
  localparam int unsigned BEATS_PER_HEAD = HEAD_BITS / BEAT_BITS;
  localparam int unsigned HEAD_BEAT_W = $clog2(BEATS_PER_HEAD);
  localparam int unsigned MAX_HEADS = 2 * HEADS;
  localparam int unsigned QJOBS = 4;
  localparam int unsigned QJOB_W = $clog2(QJOBS);
  localparam int unsigned QWORDS = QJOBS * MAX_HEADS;
  localparam int unsigned QADDR_W = $clog2(QWORDS);
  localparam int unsigned HEAD_IDX_W = $clog2(MAX_HEADS);
  localparam int unsigned BURST_BEATS = 16;
  localparam int unsigned PAGE_OFFSET_W = 12;
  localparam int unsigned PAGE_BEATS = (1 << PAGE_OFFSET_W) / BEAT_BYTES;
  localparam int unsigned PAGE_BEAT_W = $clog2(PAGE_BEATS) + 1;
  // A beat count also holds the beats left to the end of the page
  localparam int unsigned JOB_BEAT_W = $clog2(MAX_HEADS * BEATS_PER_HEAD + 1);
  localparam int unsigned BEAT_CNT_W = (JOB_BEAT_W > PAGE_BEAT_W) ? JOB_BEAT_W : PAGE_BEAT_W;
  localparam int unsigned AXI_LEN_W = 8;

  typedef struct packed {
    ent_t ent;
    logic [ADDR_W-1:0] q_addr;
  } qjob_t;

  // Queue jobs
  qjob_t job_in;
  logic  job_fifo_ready;
  logic  job_head_valid;
  logic  job_pop;
  qjob_t job_head;

  always_comb begin
    job_in.ent.job       = job_i.slot;
    job_in.ent.num_heads = job_i.num_heads;
    job_in.ent.sm_scale  = job_i.snap.sm_scale;
    job_in.ent.k_scale   = job_i.snap.k_scale;
    job_in.q_addr        = job_i.q_addr;
  end

  arn_fifo #(
      .T    (qjob_t),
      .DEPTH(2)
  ) u_job_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (job_valid_i && alive_i),
      .in_ready_o (job_fifo_ready),
      .in_data_i  (job_in),
      .out_valid_o(job_head_valid),
      .out_ready_i(job_pop),
      .out_data_o (job_head),
      .count_o    ()
  );

  assign job_ready_o = job_fifo_ready && alive_i;

  // Track query store entries
  ent_t [QJOBS-1:0] ent_job_q;
  logic [QJOBS-1:0][PASSES-1:0] ent_err_q;
  logic [QJOBS-1:0][HEADS_W-1:0] ent_heads_q;
  logic [QJOB_W-1:0] alloc_ptr_q;
  logic [QJOB_W-1:0] act_ptr_q;
  logic [QJOB_W:0] ent_count_q;
  logic ent_alloc;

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

  assign ent_alloc = !ar_busy_q && job_head_valid && (ent_count_q != (QJOB_W + 1)'(QJOBS));
  assign job_pop   = ent_alloc;

  // Cut bursts at 16 beats and at 4 KB boundaries
  always_comb begin
    ar_to_page = PAGE_BEAT_W'(PAGE_BEATS) -
        PAGE_BEAT_W'(ar_addr_q[PAGE_OFFSET_W-1:BEAT_BYTE_W]);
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
      ar_addr_q <= job_head.q_addr;
      ar_left_q <= BEAT_CNT_W'(job_head.ent.num_heads) * BEAT_CNT_W'(BEATS_PER_HEAD);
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

  // Read data into the query store, one head per word
  logic [QJOB_W-1:0] rx_ptr_q;
  logic [BEAT_CNT_W-1:0] rx_beat_q;
  logic [QJOB_W:0] rx_count_q;
  logic [BEATS_PER_HEAD-2:0][BEAT_BITS-1:0] rx_asm_q;
  logic rx_fire;
  logic rx_head_done;
  logic rx_entry_done;
  logic [BEAT_CNT_W-1:0] rx_total;
  logic q_we;
  logic [QADDR_W-1:0] q_waddr;
  logic [HEAD_BITS-1:0] q_wdata;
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
  // least one whole head of beats, so its first beat is never its last.
  logic [BEAT_CNT_W-1:0] rx_final_q;

  assign rx_total = BEAT_CNT_W'(ent_job_q[rx_ptr_q].num_heads) * BEAT_CNT_W'(BEATS_PER_HEAD);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rx_final_q <= '0;
    end else begin
      rx_final_q <= rx_total - 1'b1;
    end
  end

  assign rx_head_done = rx_fire &&
      (rx_beat_q[HEAD_BEAT_W-1:0] == HEAD_BEAT_W'(BEATS_PER_HEAD - 1));
  assign rx_entry_done = rx_fire && (rx_beat_q == rx_final_q);
  assign q_we = rx_head_done;
  assign q_waddr = {rx_ptr_q, rx_beat_q[HEAD_IDX_W+HEAD_BEAT_W-1:HEAD_BEAT_W]};
  assign q_wdata = {rx_data_q, rx_asm_q};

  always_ff @(posedge clk_i) begin
    if (rx_fire) rx_asm_q[rx_beat_q[HEAD_BEAT_W-1:0]] <= rx_data_q;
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
      rx_count_q <= rx_count_q + (QJOB_W + 1)'(ent_alloc) - (QJOB_W + 1)'(rx_entry_done);
    end
  end

  // Heads of the second pass follow those of the first
  logic [HEAD_IDX_W-1:0] q_rhead;

  assign q_rhead = q_pass_i ? HEAD_IDX_W'(HEADS) + HEAD_IDX_W'(q_head_i) : HEAD_IDX_W'(q_head_i);
  assign q_raddr = {act_ptr_q, q_rhead};

  arn_ram_1r1w #(
      .WORDS(QWORDS),
      .WIDTH(HEAD_BITS)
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
    if (ent_alloc) ent_job_q[alloc_ptr_q] <= job_head.ent;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ent_err_q   <= '0;
      ent_heads_q <= '0;
      alloc_ptr_q <= '0;
      act_ptr_q   <= '0;
      ent_count_q <= '0;
    end else begin
      if (ent_alloc) begin
        ent_err_q[alloc_ptr_q]   <= '0;
        ent_heads_q[alloc_ptr_q] <= '0;
        alloc_ptr_q              <= alloc_ptr_q + 1'b1;
      end
      if (rx_fire && rx_error_q) begin
        ent_err_q[rx_ptr_q][rx_beat_q[HEAD_IDX_W+HEAD_BEAT_W-1]] <= 1'b1;
      end
      if (rx_head_done) ent_heads_q[rx_ptr_q] <= ent_heads_q[rx_ptr_q] + 1'b1;
      if (release_i) act_ptr_q <= act_ptr_q + 1'b1;
      ent_count_q <= ent_count_q + (QJOB_W + 1)'(ent_alloc) - (QJOB_W + 1)'(release_i);
    end
  end

  // Hold a copy of the active entry, so that the pointer does not fan out into
  // the sequencer. The copy trails by a cycle, and the sequencer leaves
  // ST_IDLE a cycle after the pointer or the entry changes.
  always_ff @(posedge clk_i) begin
    act_job_o <= ent_job_q[act_ptr_q];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      act_heads_o <= '0;
      act_err_o   <= '0;
    end else begin
      act_heads_o <= ent_heads_q[act_ptr_q];
      act_err_o   <= ent_err_q[act_ptr_q];
    end
  end

  assign act_valid_o = (ent_count_q != '0);

`ifndef SYNTHESIS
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
      job_valid_i && job_ready_o |-> job_i.num_heads != '0 && job_i.num_heads <= HEADS_W'(MAX_HEADS));
  a_release_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) release_i |-> ent_count_q != '0);
`endif

endmodule
