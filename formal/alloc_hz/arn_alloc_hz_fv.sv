// Formal harness of the allocator and the in-flight tracker

module arn_alloc_hz_fv (
    input logic                           clk_i,
    input logic                           rst_ni,
    input logic [arn_pkg::PAGE_ID_W-1:0]  local_size_i,
    input logic [arn_pkg::PAGE_ID_W-1:0]  global_size_i,
    input logic                           cmd_req_valid_i,
    input arn_pkg::alloc_req_t            cmd_req_i,
    input logic                           cmd_rsp_ready_i,
    input logic                           bt_req_valid_i,
    input arn_pkg::alloc_req_t            bt_req_i,
    input logic                           bt_rsp_ready_i,
    input logic                           reg_valid_i,
    input arn_pkg::hz_page_t              reg_i,
    input logic                           fch_ret_valid_i,
    input arn_pkg::hz_page_t              fch_ret_i,
    input logic                           app_ret_valid_i,
    input arn_pkg::hz_page_t              app_ret_i
);

  import arn_pkg::*;

  localparam cfg_t CFG = '{
      HEAD_DIM: 128,
      HEADS_PER_PASS: 8,
      NUM_SEQ: 2,
      NUM_RINGS: 4,
      MAX_LAYERS: 64,
      MAX_KV_HEADS: 16,
      POOL_PAGES: 8,
      STAGING_SLOTS: 32,
      TC_ENTRIES: 512,
      HZ_ENTRIES: 2,
      KV_OUTSTANDING: 32,
      JOB_SLOTS: 2,
      MAX_CHUNK: 256
  };

  localparam int unsigned POOL = CFG.POOL_PAGES;
  localparam int unsigned PAGES = POOL;
  localparam int unsigned ENTRIES = CFG.HZ_ENTRIES;
  localparam int unsigned REF_MAX = 3;
  localparam int unsigned PEND_MAX = 3;
  localparam int unsigned WORDS = POOL / 2;
  localparam int unsigned OCC_W = 6;

  typedef logic [PAGE_ID_W-1:0] id_t;

  // Instantiate the pair as the top level connects them
  glb_cfg_t glb_cfg;
  pool_sts_t pool_sts;
  logic init;
  logic cmd_req_ready;
  logic bt_req_ready;
  logic cmd_rsp_valid;
  logic bt_rsp_valid;
  alloc_rsp_t cmd_rsp;
  alloc_rsp_t bt_rsp;
  logic reg_ready;
  logic fch_ret_ready;
  logic app_ret_ready;
  logic free_req_valid;
  logic free_req_ready;
  hz_free_t free_req;
  logic free_push_valid;
  logic free_push_ready;
  hz_free_t free_push;
  logic [1:0] epoch_busy;

  always_comb begin
    glb_cfg = '0;
    glb_cfg.local_size = local_size_i;
    glb_cfg.global_size = global_size_i;
  end

  arn_alloc #(
      .CFG(CFG)
  ) u_alloc (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .glb_cfg_i        (glb_cfg),
      .init_i           (init),
      .pool_sts_o       (pool_sts),
      .cmd_req_valid_i  (cmd_req_valid_i),
      .cmd_req_ready_o  (cmd_req_ready),
      .cmd_req_i        (cmd_req_i),
      .cmd_rsp_valid_o  (cmd_rsp_valid),
      .cmd_rsp_ready_i  (cmd_rsp_ready_i),
      .cmd_rsp_o        (cmd_rsp),
      .bt_req_valid_i   (bt_req_valid_i),
      .bt_req_ready_o   (bt_req_ready),
      .bt_req_i         (bt_req_i),
      .bt_rsp_valid_o   (bt_rsp_valid),
      .bt_rsp_ready_i   (bt_rsp_ready_i),
      .bt_rsp_o         (bt_rsp),
      .free_req_valid_o (free_req_valid),
      .free_req_ready_i (free_req_ready),
      .free_req_o       (free_req),
      .free_push_valid_i(free_push_valid),
      .free_push_ready_o(free_push_ready),
      .free_push_i      (free_push)
  );

  arn_hz #(
      .CFG(CFG)
  ) u_hz (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .reg_valid_i      (reg_valid_i),
      .reg_ready_o      (reg_ready),
      .reg_i            (reg_i),
      .fch_ret_valid_i  (fch_ret_valid_i),
      .fch_ret_ready_o  (fch_ret_ready),
      .fch_ret_i        (fch_ret_i),
      .app_ret_valid_i  (app_ret_valid_i),
      .app_ret_ready_o  (app_ret_ready),
      .app_ret_i        (app_ret_i),
      .free_req_valid_i (free_req_valid),
      .free_req_ready_o (free_req_ready),
      .free_req_i       (free_req),
      .free_push_valid_o(free_push_valid),
      .free_push_ready_i(free_push_ready),
      .free_push_o      (free_push),
      .job_start_i      (1'b0),
      .job_start_epoch_i(1'b0),
      .job_done_i       (1'b0),
      .job_done_epoch_i (1'b0),
      .epoch_busy_o     (epoch_busy)
  );

  // Reset in the first cycle, initialize the pools once in the second
  logic started_q = 1'b0;
  logic init_sent_q;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_ni);
    else assume (rst_ni);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) init_sent_q <= 1'b0;
    else init_sent_q <= 1'b1;
  end

  assign init = !init_sent_q;

  // Keep the pool sizes fixed, together within the pages modelled
  logic [PAGE_ID_W-1:0] local_size_q;
  logic [PAGE_ID_W-1:0] global_size_q;

  always_ff @(posedge clk_i) begin
    local_size_q  <= local_size_i;
    global_size_q <= global_size_i;
  end

  always_comb begin
    assume (32'(local_size_i) + 32'(global_size_i) <= PAGES);
    if (started_q) begin
      assume (local_size_i == local_size_q);
      assume (global_size_i == global_size_q);
    end
  end

  logic [PAGE_ID_W:0] space;
  assign space = (PAGE_ID_W + 1)'(local_size_i) + (PAGE_ID_W + 1)'(global_size_i);

  // Hold each request until it is taken
  logic cmd_held_q;
  logic bt_held_q;
  logic reg_held_q;
  alloc_req_t cmd_req_q;
  alloc_req_t bt_req_q;
  hz_page_t reg_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_held_q <= 1'b0;
      bt_held_q  <= 1'b0;
      reg_held_q <= 1'b0;
    end else begin
      cmd_held_q <= cmd_req_valid_i && !cmd_req_ready;
      bt_held_q  <= bt_req_valid_i && !bt_req_ready;
      reg_held_q <= reg_valid_i && !reg_ready;
    end
  end

  always_ff @(posedge clk_i) begin
    cmd_req_q <= cmd_req_i;
    bt_req_q  <= bt_req_i;
    reg_q     <= reg_i;
  end

  always_comb begin
    if (cmd_held_q) assume (cmd_req_valid_i && cmd_req_i == cmd_req_q);
    if (bt_held_q) assume (bt_req_valid_i && bt_req_i == bt_req_q);
    if (reg_held_q) assume (reg_valid_i && reg_i == reg_q);
  end

  // Model the clients' references and reads of every page
  logic [PAGES-1:0][1:0] refs_q;
  logic [PAGES-1:0][1:0] pending_q;
  logic [PAGES-1:0] busy_q;

  function automatic logic is_count_op(alloc_op_e op);
    return (op == AL_DECREF) || (op == AL_RELEASE_SHARED) || (op == AL_INCREF);
  endfunction

  // A client starts a request only on a page it holds, with one count operation of a page at a
  // time and none while the page's registration waits
  logic cmd_new;
  logic bt_new;
  logic reg_new;
  logic cmd_count;
  logic bt_count;

  assign cmd_new = cmd_req_valid_i && !cmd_held_q;
  assign bt_new = bt_req_valid_i && !bt_held_q;
  assign reg_new = reg_valid_i && !reg_held_q;
  assign cmd_count = cmd_req_valid_i && is_count_op(cmd_req_i.op);
  assign bt_count = bt_req_valid_i && is_count_op(bt_req_i.op);

  always_comb begin
    if (!pool_sts.ready) begin
      assume (!cmd_req_valid_i && !bt_req_valid_i && !reg_valid_i);
    end
    if (cmd_new) begin
      assume (cmd_req_i.op != AL_MOVE);
      if (is_count_op(cmd_req_i.op)) begin
        assume (32'(cmd_req_i.page) < PAGES);
        assume (refs_q[cmd_req_i.page] != '0 && !busy_q[cmd_req_i.page]);
        assume (!(reg_valid_i && reg_i.page == cmd_req_i.page));
        assume (!(bt_count && bt_req_i.page == cmd_req_i.page));
        if (cmd_req_i.op == AL_INCREF) assume (32'(refs_q[cmd_req_i.page]) < REF_MAX);
      end
    end
    if (bt_new) begin
      assume (bt_req_i.op != AL_MOVE);
      if (is_count_op(bt_req_i.op)) begin
        assume (32'(bt_req_i.page) < PAGES);
        assume (refs_q[bt_req_i.page] != '0 && !busy_q[bt_req_i.page]);
        assume (!(reg_valid_i && reg_i.page == bt_req_i.page));
        assume (!(cmd_count && cmd_req_i.page == bt_req_i.page));
        if (bt_req_i.op == AL_INCREF) assume (32'(refs_q[bt_req_i.page]) < REF_MAX);
      end
    end
    if (reg_new) begin
      assume (32'(reg_i.page) < PAGES);
      assume (refs_q[reg_i.page] != '0 && !busy_q[reg_i.page]);
      assume (32'(pending_q[reg_i.page]) < PEND_MAX);
      assume (!(cmd_count && cmd_req_i.page == reg_i.page));
      assume (!(bt_count && bt_req_i.page == reg_i.page));
    end
    if (fch_ret_valid_i) begin
      assume (fch_ret_ready && 32'(fch_ret_i.page) < PAGES);
      assume (pending_q[fch_ret_i.page] != '0);
    end
    if (app_ret_valid_i) begin
      assume (app_ret_ready && 32'(app_ret_i.page) < PAGES);
      assume (pending_q[app_ret_i.page] != '0);
    end
    if (fch_ret_valid_i && app_ret_valid_i && fch_ret_i.page == app_ret_i.page) begin
      assume (pending_q[fch_ret_i.page] >= 2'd2);
    end
  end

  // Follow the requests into the allocator
  logic cmd_take;
  logic bt_take;
  logic reg_fire;
  logic alloc_pop;
  logic count_done;
  alloc_op_e done_op;
  id_t done_page;
  logic [2:0][PAGE_ID_W:0] popped;

  assign cmd_take = cmd_count && cmd_req_ready;
  assign bt_take = bt_count && bt_req_ready;
  assign reg_fire = reg_valid_i && reg_ready;
  assign alloc_pop = u_alloc.alloc_pop;
  assign count_done = u_alloc.s2_count_q && !u_alloc.s2_fix_q;
  assign done_op = u_alloc.s2_op_q;
  assign done_page = u_alloc.s2_page_q;
  assign popped = u_alloc.pop_entries[u_alloc.pop_src];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refs_q <= '0;
      pending_q <= '0;
      busy_q <= '0;
    end else begin
      for (int unsigned p = 0; p < PAGES; p++) begin
        logic [1:0] refs;
        logic [2:0] pending;
        refs = refs_q[p];
        if (count_done && 32'(done_page) == p) begin
          unique case (done_op)
            AL_DECREF: refs = refs - 1'b1;
            AL_RELEASE_SHARED: if (refs > 2'd1) refs = refs - 1'b1;
            AL_INCREF: refs = refs + 1'b1;
            default: ;
          endcase
        end
        for (int unsigned i = 0; i < 3; i++) begin
          if (alloc_pop && i < 32'(u_alloc.step) && 32'(popped[i][PAGE_ID_W-1:0]) == p) begin
            refs = 2'd1;
          end
        end
        refs_q[p] <= refs;
        pending = 3'(pending_q[p]) + 3'(reg_fire && 32'(reg_i.page) == p) -
            3'(fch_ret_valid_i && 32'(fch_ret_i.page) == p) -
            3'(app_ret_valid_i && 32'(app_ret_i.page) == p);
        pending_q[p] <= 2'(pending);
        if ((cmd_take && 32'(cmd_req_i.page) == p) || (bt_take && 32'(bt_req_i.page) == p)) begin
          busy_q[p] <= 1'b1;
        end else if (count_done && 32'(done_page) == p) begin
          busy_q[p] <= 1'b0;
        end
      end
    end
  end

  // No reuse in flight: an allocation never pops a page with reads registered and not retired
  always_comb begin
    if (rst_ni && alloc_pop) begin
      for (int unsigned i = 0; i < 3; i++) begin
        if (i < 32'(u_alloc.step)) begin
          assert (32'(popped[i][PAGE_ID_W-1:0]) < PAGES);
          assert (pending_q[popped[i][PAGE_ID_W-1:0]] == '0);
          assert (refs_q[popped[i][PAGE_ID_W-1:0]] == '0);
        end
      end
    end
  end

`ifdef FV_RESERVE
  // Look for a refused local allocation that the clients' reservation covers: the local pages
  // they hold plus the request fit in the committed count, which itself leaves HZ_ENTRIES spare
  logic [3:0] local_held;

  // Keep the clients to the rule: a local allocation is requested only while the local pages
  // held plus the request fit in the committed count, with no other local allocation on its way
  // and no reservation returned
  function automatic logic local_alloc(alloc_req_t req);
    return (req.op == AL_ALLOC) && (req.pool == POOL_LOCAL);
  endfunction

  logic local_in_flight;

  assign local_in_flight =
      (u_alloc.g_skid[0].u_skid.main_valid_q && local_alloc(u_alloc.g_skid[0].u_skid.main_q)) ||
      (u_alloc.g_skid[0].u_skid.skid_valid_q && local_alloc(u_alloc.g_skid[0].u_skid.skid_q)) ||
      (u_alloc.g_skid[1].u_skid.main_valid_q && local_alloc(u_alloc.g_skid[1].u_skid.main_q)) ||
      (u_alloc.g_skid[1].u_skid.skid_valid_q && local_alloc(u_alloc.g_skid[1].u_skid.skid_q)) ||
      (u_alloc.pick_valid_q && local_alloc(u_alloc.pick_q)) ||
      (u_alloc.spare_valid_q && local_alloc(u_alloc.spare_q)) ||
      (cmd_held_q && local_alloc(cmd_req_q)) || (bt_held_q && local_alloc(bt_req_q));

  always_comb begin
    local_held = '0;
    for (int unsigned p = 0; p < PAGES; p++) begin
      if (p >= 32'(global_size_i) && refs_q[p] != '0) local_held++;
    end
    if (cmd_new) assume (cmd_req_i.op != AL_UNRESERVE);
    if (bt_new) assume (bt_req_i.op != AL_UNRESERVE);

    // Narrow the clients to the traffic of the refusal
    // The search runs deep, and each free input costs the solver most there. A trace found
    // with fewer choices still shows the refusal, and increments, shared releases and global
    // allocations play no part in it.
    if (cmd_new) begin
      assume (cmd_req_i.op == AL_RESERVE || cmd_req_i.op == AL_DECREF || local_alloc(cmd_req_i));
    end
    if (bt_new) begin
      assume (bt_req_i.op == AL_RESERVE || bt_req_i.op == AL_DECREF || local_alloc(bt_req_i));
    end
    if (cmd_new && local_alloc(cmd_req_i)) begin
      assume (!local_in_flight && !(bt_req_valid_i && local_alloc(bt_req_i)));
      assume (32'(local_held) + 32'(cmd_req_i.count) <= 32'(u_alloc.u_pool.committed_q));
    end
    if (bt_new && local_alloc(bt_req_i)) begin
      assume (!local_in_flight && !(cmd_req_valid_i && local_alloc(cmd_req_i)));
      assume (32'(local_held) + 32'(bt_req_i.count) <= 32'(u_alloc.u_pool.committed_q));
    end
    if (rst_ni) begin
      cover (u_alloc.s1_fire && u_alloc.is_alloc && u_alloc.sel.pool == POOL_LOCAL &&
             u_alloc.ready_q && u_alloc.alloc_fail && u_alloc.sel.count != '0 &&
             32'(local_held) + 32'(u_alloc.sel.count) <= 32'(u_alloc.u_pool.committed_q) &&
             32'(u_alloc.u_pool.committed_q) + ENTRIES <= 32'(local_size_i));
    end
  end
`elsif FV_COVER
  // Reach an allocation, a deferred free and the reuse of a page
  always_comb begin
    if (rst_ni) begin
      cover (alloc_pop);
      cover (u_hz.release_fire);
      cover (alloc_pop && u_alloc.sel.pool == POOL_LOCAL && u_alloc.u_pool.committed_q != '0);
      cover (u_alloc.free_accept && u_alloc.free_push_i.pool == POOL_LOCAL);
    end
  end
`else
  `include "arn_alloc_hz_fv_inv.svh"
`endif

endmodule
