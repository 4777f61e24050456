// In-flight page tracker and epoch retirement

module arn_hz #(
    parameter arn_pkg::cfg_t CFG = arn_pkg::CFG_DEFAULT
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    // Registration from bt
    input  logic                    reg_valid_i,
    output logic                    reg_ready_o,
    input  arn_pkg::hz_page_t       reg_i,
    // Retirement on the last landed beat
    input  logic                    fch_ret_valid_i,
    output logic                    fch_ret_ready_o,
    input  arn_pkg::hz_page_t       fch_ret_i,
    input  logic                    app_ret_valid_i,
    output logic                    app_ret_ready_o,
    input  arn_pkg::hz_page_t       app_ret_i,
    // Frees from alloc, deferred while a read is pending
    input  logic                    free_req_valid_i,
    output logic                    free_req_ready_o,
    input  arn_pkg::hz_free_t       free_req_i,
    output logic                    free_push_valid_o,
    input  logic                    free_push_ready_i,
    output arn_pkg::hz_free_t       free_push_o,
    // Jobs per epoch
    input  logic                    job_start_i,
    input  logic                    job_start_epoch_i,
    input  logic                    job_done_i,
    input  logic                    job_done_epoch_i,
    output logic              [1:0] epoch_busy_o
);

  import arn_pkg::*;

  localparam int unsigned ENTRIES = CFG.HZ_ENTRIES;
  localparam int unsigned IDX_W = $clog2(ENTRIES);
  localparam int unsigned PEND_W = 8;
  localparam int unsigned JOBS_W = $clog2(CFG.JOB_SLOTS + 1) + 1;
  localparam int unsigned OUT_DEPTH = 2;
  localparam logic [PEND_W-1:0] PEND_MAX = '1;
  localparam logic [JOBS_W-1:0] JOBS_MAX = '1;

  typedef logic [PAGE_ID_W-1:0] id_t;

  // Leave reset before any ready rises
  logic alive_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) alive_q <= 1'b0;
    else alive_q <= 1'b1;
  end

  // Tracker entries
  logic [ENTRIES-1:0] valid_q;
  id_t [ENTRIES-1:0] page_q;
  logic [ENTRIES-1:0][PEND_W-1:0] pending_q;
  logic [ENTRIES-1:0] deferred_q;
  pool_e [ENTRIES-1:0] pool_q;

  // Compare every entry against the four requests
  logic [ENTRIES-1:0] reg_match;
  logic [ENTRIES-1:0] fch_match;
  logic [ENTRIES-1:0] app_match;
  logic [ENTRIES-1:0] free_match;

  for (genvar i = 0; i < ENTRIES; i++) begin : g_match
    assign reg_match[i]  = valid_q[i] && (page_q[i] == reg_i.page);
    assign fch_match[i]  = valid_q[i] && (page_q[i] == fch_ret_i.page);
    assign app_match[i]  = valid_q[i] && (page_q[i] == app_ret_i.page);
    assign free_match[i] = valid_q[i] && (page_q[i] == free_req_i.page);
  end

  // Find a free entry and a deferred free ready to go
  logic [ENTRIES-1:0] release_vec;
  logic [IDX_W-1:0] free_idx;
  logic [IDX_W-1:0] release_idx;
  logic has_free;
  logic release_any;

  for (genvar i = 0; i < ENTRIES; i++) begin : g_release
    assign release_vec[i] = valid_q[i] && deferred_q[i] && (pending_q[i] == '0);
  end

  assign has_free = !(&valid_q);
  assign release_any = (release_vec != '0);

  always_comb begin
    free_idx = '0;
    release_idx = '0;
    for (int i = ENTRIES - 1; i >= 0; i--) begin
      if (!valid_q[i]) free_idx = IDX_W'(i);
      if (release_vec[i]) release_idx = IDX_W'(i);
    end
  end

  // Accept the handshakes
  logic reg_hit;
  logic free_hit;
  logic reg_fire;
  logic fch_fire;
  logic app_fire;
  logic free_fire;
  logic alloc_new;
  logic new_deferred;
  logic free_now;
  logic out_ready;
  logic release_fire;

  assign reg_hit  = (reg_match != '0);
  assign free_hit = (free_match != '0);

  // A held registration of a present page goes on the registered compare, so that ready
  // never waits on the 64-way compare of this cycle's request
  logic held_hit_q;
  logic [IDX_W-1:0] held_idx_q;
  logic [IDX_W-1:0] reg_idx;

  always_comb begin
    reg_idx = '0;
    for (int i = 0; i < ENTRIES; i++) begin
      if (reg_match[i]) reg_idx = IDX_W'(i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_hit_q <= 1'b0;
      held_idx_q <= '0;
    end else begin
      held_hit_q <= reg_valid_i && !reg_ready_o && reg_hit;
      held_idx_q <= reg_idx;
    end
  end

  assign reg_ready_o = alive_q && (has_free || (held_hit_q && valid_q[held_idx_q]));
  assign fch_ret_ready_o = alive_q;
  assign app_ret_ready_o = alive_q;
  assign free_req_ready_o = alive_q && out_ready && !release_any;

  assign reg_fire = reg_valid_i && reg_ready_o;
  assign fch_fire = fch_ret_valid_i && fch_ret_ready_o;
  assign app_fire = app_ret_valid_i && app_ret_ready_o;
  assign free_fire = free_req_valid_i && free_req_ready_o;
  assign alloc_new = reg_fire && !reg_hit;
  assign release_fire = release_any && out_ready && alive_q;

  // A free that meets the first registration of its page counts as after it. The
  // registration bus keeps its last page while idle, so only a registration that
  // allocates an entry in this cycle can take the free.
  assign new_deferred = alloc_new && free_fire && !free_hit && (free_req_i.page == reg_i.page);
  assign free_now = free_fire && !free_hit && !new_deferred;

  // Update every entry
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      pending_q <= '0;
      deferred_q <= '0;
    end else begin
      for (int unsigned i = 0; i < ENTRIES; i++) begin
        logic [PEND_W-1:0] pending;
        logic deferred;
        pending = pending_q[i] + PEND_W'(reg_fire && reg_match[i]) -
            PEND_W'(fch_fire && fch_match[i]) - PEND_W'(app_fire && app_match[i]);
        deferred = deferred_q[i] || (free_fire && free_match[i]);
        if (alloc_new && (free_idx == IDX_W'(i))) begin
          valid_q[i] <= 1'b1;
          pending_q[i] <= PEND_W'(1);
          deferred_q[i] <= new_deferred;
        end else if (valid_q[i]) begin
          pending_q[i]  <= pending;
          deferred_q[i] <= deferred;
          if (release_fire && (release_idx == IDX_W'(i))) valid_q[i] <= 1'b0;
          else if (pending == '0 && !deferred) valid_q[i] <= 1'b0;
        end
      end
    end
  end

  // Store entry pages at registration and pools at a deferred free, without reset
  always_ff @(posedge clk_i) begin
    if (alloc_new) page_q[free_idx] <= reg_i.page;
    for (int unsigned i = 0; i < ENTRIES; i++) begin
      if (free_fire && (free_match[i] || (new_deferred && free_idx == IDX_W'(i)))) begin
        pool_q[i] <= free_req_i.pool;
      end
    end
  end

  // Return freed pages to alloc one a cycle
  logic out_push;
  hz_free_t out_page;

  assign out_push = release_fire || free_now;
  assign out_page.page = release_fire ? page_q[release_idx] : free_req_i.page;
  assign out_page.pool = release_fire ? pool_q[release_idx] : free_req_i.pool;

  arn_fifo #(
      .T    (hz_free_t),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (out_push),
      .in_ready_o (out_ready),
      .in_data_i  (out_page),
      .out_valid_o(free_push_valid_o),
      .out_ready_i(free_push_ready_i),
      .out_data_o (free_push_o),
      .count_o    ()
  );

  // Count jobs in flight per epoch parity
  logic [1:0][JOBS_W-1:0] jobs_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      jobs_q <= '0;
    end else begin
      for (int unsigned e = 0; e < 2; e++) begin
        jobs_q[e] <= jobs_q[e] + JOBS_W'(job_start_i && (job_start_epoch_i == 1'(e))) -
            JOBS_W'(job_done_i && (job_done_epoch_i == 1'(e)));
      end
    end
  end

  for (genvar e = 0; e < 2; e++) begin : g_busy
    assign epoch_busy_o[e] = (jobs_q[e] != '0);
  end

`ifndef SYNTHESIS
  a_reg_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      reg_valid_i && !reg_ready_o |=> reg_valid_i && $stable(
      reg_i
  ));
  a_free_req_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      free_req_valid_i && !free_req_ready_o |=> free_req_valid_i && $stable(
      free_req_i
  ));
  a_free_push_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      free_push_valid_o && !free_push_ready_i |=> free_push_valid_o && $stable(
      free_push_o
  ));
  a_fch_ret_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fch_fire |-> fch_match != '0);
  a_app_ret_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) app_fire |-> app_match != '0);
  a_match_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      reg_match
  ) && $onehot0(
      fch_match
  ) && $onehot0(
      app_match
  ) && $onehot0(
      free_match
  ));
  a_out_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_push |-> out_ready);
  a_held_hit_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      reg_fire && !has_free |-> reg_match[held_idx_q]);
  a_reg_not_released :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      reg_fire |-> (reg_match & release_vec) == '0);
  a_free_not_twice :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      free_fire |-> (free_match & deferred_q) == '0);
  a_jobs_no_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      job_done_i |-> jobs_q[job_done_epoch_i] != '0 ||
      (job_start_i && job_start_epoch_i == job_done_epoch_i));
  a_jobs_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      job_start_i |-> jobs_q[job_start_epoch_i] != JOBS_MAX);

  // A page leaves for the free stack only with no read registered and not retired
  logic [ENTRIES-1:0] out_reads;

  for (genvar i = 0; i < ENTRIES; i++) begin : g_out_check
    assign out_reads[i] = valid_q[i] && (page_q[i] == out_page.page) && (pending_q[i] != '0);
  end

  a_out_no_reads :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_push |-> out_reads == '0);

  // Pending counts never wrap in either direction
  for (genvar i = 0; i < ENTRIES; i++) begin : g_pending_check
    logic [1:0] retires;
    assign retires = 2'(fch_fire && fch_match[i]) + 2'(app_fire && app_match[i]);
    a_pending_no_underflow :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        valid_q[i] |-> 32'(pending_q[i]) + 32'(reg_fire && reg_match[i]) >= 32'(retires));
    a_pending_no_overflow :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        reg_fire && reg_match[i] |-> pending_q[i] != PEND_MAX);
  end
`endif

endmodule
