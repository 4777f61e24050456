// Page pools and reference counts

module arn_alloc #(
    parameter arn_pkg::cfg_t CFG = arn_pkg::CFG_DEFAULT
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  arn_pkg::glb_cfg_t   glb_cfg_i,
    input  logic                init_i,
    output arn_pkg::pool_sts_t  pool_sts_o,
    // Admission client
    input  logic                cmd_req_valid_i,
    output logic                cmd_req_ready_o,
    input  arn_pkg::alloc_req_t cmd_req_i,
    output logic                cmd_rsp_valid_o,
    input  logic                cmd_rsp_ready_i,
    output arn_pkg::alloc_rsp_t cmd_rsp_o,
    // Translation client
    input  logic                bt_req_valid_i,
    output logic                bt_req_ready_o,
    input  arn_pkg::alloc_req_t bt_req_i,
    output logic                bt_rsp_valid_o,
    input  logic                bt_rsp_ready_i,
    output arn_pkg::alloc_rsp_t bt_rsp_o,
    // Frees pass through the in-flight tracker
    output logic                free_req_valid_o,
    input  logic                free_req_ready_i,
    output arn_pkg::hz_free_t   free_req_o,
    input  logic                free_push_valid_i,
    output logic                free_push_ready_o,
    input  arn_pkg::hz_free_t   free_push_i
);

  import arn_pkg::*;

  localparam int unsigned POOL = CFG.POOL_PAGES;
  localparam int unsigned TOTAL_W = $clog2(POOL + 1);
  localparam int unsigned SPACE_W = TOTAL_W + 1;
  localparam int unsigned LANES = 4;
  localparam int unsigned COUNT_WORDS = 2 * POOL / LANES;
  localparam int unsigned COUNT_AW = $clog2(COUNT_WORDS);
  localparam int unsigned CLEAR_W = COUNT_AW + 1;
  localparam int unsigned CLIENTS = 2;
  localparam int unsigned CLIENT_CMD = 0;
  localparam int unsigned CLIENT_BT = 1;
  localparam int unsigned RSP_DEPTH = 4;
  localparam int unsigned RSP_CNT_W = $clog2(RSP_DEPTH + 1);
  localparam int unsigned FREE_DEPTH = 4;
  localparam int unsigned FREE_CNT_W = $clog2(FREE_DEPTH + 1);
  localparam int unsigned ENTRY_W = PAGE_ID_W + 1;
  localparam int unsigned STEP_MAX = 3;
  localparam int unsigned PARTS = (ADM_PAGES_MAX + STEP_MAX - 1) / STEP_MAX;
  localparam int unsigned PART_W = $clog2(PARTS);
  localparam int unsigned NEEDS = 1 << ADM_CNT_W;

  typedef logic [PAGE_ID_W-1:0] id_t;
  typedef logic [ENTRY_W-1:0] entry_t;
  typedef logic [COUNT_AW-1:0] word_t;

  // Leave reset before any ready rises
  logic alive_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) alive_q <= 1'b0;
    else alive_q <= 1'b1;
  end

  // Register both request streams
  logic [CLIENTS-1:0] in_valid;
  logic [CLIENTS-1:0] in_ready;
  alloc_req_t [CLIENTS-1:0] in_req;
  logic [CLIENTS-1:0] req_valid;
  logic [CLIENTS-1:0] req_ready;
  alloc_req_t [CLIENTS-1:0] req;

  assign in_valid[CLIENT_CMD] = cmd_req_valid_i && alive_q;
  assign in_valid[CLIENT_BT] = bt_req_valid_i && alive_q;
  assign in_req[CLIENT_CMD] = cmd_req_i;
  assign in_req[CLIENT_BT] = bt_req_i;
  assign cmd_req_ready_o = in_ready[CLIENT_CMD] && alive_q;
  assign bt_req_ready_o = in_ready[CLIENT_BT] && alive_q;

  for (genvar c = 0; c < CLIENTS; c++) begin : g_skid
    arn_skid #(
        .T(alloc_req_t)
    ) u_skid (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (in_valid[c]),
        .in_ready_o (in_ready[c]),
        .in_data_i  (in_req[c]),
        .out_valid_o(req_valid[c]),
        .out_ready_i(req_ready[c]),
        .out_data_o (req[c])
    );
  end

  // Clamp the configured pool sizes
  // The clamped sizes are registered, because only an initialization reads them, and it starts
  // a cycle after its request at the earliest.
  logic [TOTAL_W-1:0] global_size_cfg_q;
  logic [TOTAL_W-1:0] local_size_cfg_q;
  glb_cfg_t glb_cfg_unused;

  // Only the pool sizes are used here
  assign glb_cfg_unused = glb_cfg_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      global_size_cfg_q <= '0;
      local_size_cfg_q  <= '0;
    end else begin
      global_size_cfg_q <= (32'(glb_cfg_i.global_size) > POOL) ? TOTAL_W'(POOL) :
          TOTAL_W'(glb_cfg_i.global_size);
      local_size_cfg_q <= (32'(glb_cfg_i.local_size) > POOL) ? TOTAL_W'(POOL) :
          TOTAL_W'(glb_cfg_i.local_size);
    end
  end

  // Sequence the initialization
  logic [SPACE_W-1:0] space_q;
  logic [TOTAL_W-1:0] init_global_q;
  logic init_req_q;
  logic init_start;
  logic init_run_q;
  logic clear_busy_q;
  logic [CLEAR_W-1:0] clear_word_q;
  logic ready_q;
  logic [1:0] stack_busy;
  logic init_active;
  logic s2_valid_q;

  assign init_start  = init_req_q && !s2_valid_q;
  assign init_active = init_req_q || clear_busy_q || (stack_busy != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_req_q <= 1'b0;
      init_run_q <= 1'b0;
      clear_busy_q <= 1'b0;
      clear_word_q <= '0;
      ready_q <= 1'b0;
      space_q <= '0;
      init_global_q <= '0;
    end else begin
      if (init_i) init_req_q <= 1'b1;
      if (init_start) begin
        init_req_q <= 1'b0;
        clear_busy_q <= 1'b1;
        clear_word_q <= '0;
        ready_q <= 1'b0;
        space_q <= SPACE_W'(global_size_cfg_q) + SPACE_W'(local_size_cfg_q);
        init_global_q <= global_size_cfg_q;
      end else if (clear_busy_q) begin
        clear_word_q <= clear_word_q + 1'b1;
        if (clear_word_q == CLEAR_W'(COUNT_WORDS - 1)) clear_busy_q <= 1'b0;
      end else if (init_run_q && stack_busy == '0) begin
        ready_q <= 1'b1;
      end
      if (init_start) init_run_q <= 1'b1;
      else if (!clear_busy_q && stack_busy == '0) init_run_q <= 1'b0;
    end
  end

  // Keep one stack per pool
  entry_t [1:0][2:0] pop_entries;
  logic [1:0][3:0] stack_at_least;
  logic [1:0][TOTAL_W-1:0] stack_total;
  logic [1:0][3:0] stack_short;
  logic [1:0][1:0] pop_count;
  logic [1:0] push_valid;
  entry_t [1:0] push_entry;
  logic [1:0] stack_ram_want;
  logic [1:0] stack_has_word;
  logic [1:0] take;
  logic [1:0] hold;
  logic [1:0][2*ENTRY_W-1:0] take_word;

  for (genvar p = 0; p < 2; p++) begin : g_stack
    arn_alloc_stack #(
        .DEPTH(POOL)
    ) u_stack (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .init_start_i (init_start),
        .init_pool_i  (1'(p)),
        .init_base_i  ((p == POOL_LOCAL) ? PAGE_ID_W'(global_size_cfg_q) : '0),
        .init_size_i  ((p == POOL_LOCAL) ? local_size_cfg_q : global_size_cfg_q),
        .init_busy_o  (stack_busy[p]),
        .pop_count_i  (pop_count[p]),
        .pop_entries_o(pop_entries[p]),
        .at_least_o   (stack_at_least[p]),
        .total_o      (stack_total[p]),
        .short_o      (stack_short[p]),
        .push_valid_i (push_valid[p]),
        .push_entry_i (push_entry[p]),
        .ram_want_o   (stack_ram_want[p]),
        .has_word_o   (stack_has_word[p]),
        .take_i       (take[p]),
        .take_word_o  (take_word[p]),
        .hold_i       (hold[p]),
        .hold_word_i  (take_word[1-p])
    );
  end

  // Pick one request, only from a client with response room
  // The pick is registered ahead of the request stage, so that the arbiter and the response
  // counts stay off the path from the fire decision into the free counts. A spare slot behind
  // it lets the pick load on registered room alone. Room counts both slots, the response stage
  // and the queue.
  logic [CLIENTS-1:0][RSP_CNT_W-1:0] rsp_count;
  logic [CLIENTS-1:0] rsp_room;
  logic [CLIENTS-1:0] eligible;
  logic [CLIENTS-1:0] grant;
  logic grant_idx;
  logic s2_client_q;
  logic s1_fire;
  logic pick_load;
  logic pick_valid_q;
  logic pick_client_q;
  alloc_req_t pick_q;
  logic spare_valid_q;
  logic spare_client_q;
  alloc_req_t spare_q;

  for (genvar c = 0; c < CLIENTS; c++) begin : g_room
    assign rsp_room[c] = (32'(rsp_count[c]) + 32'(s2_valid_q && (s2_client_q == 1'(c))) +
        32'(pick_valid_q && (pick_client_q == 1'(c))) +
        32'(spare_valid_q && (spare_client_q == 1'(c)))) < RSP_DEPTH;
    assign eligible[c] = req_valid[c] && rsp_room[c];
    assign req_ready[c] = pick_load && grant[c];
  end

  arn_rr_arb #(
      .N(CLIENTS)
  ) u_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (eligible),
      .advance_i  (pick_load),
      .grant_o    (grant),
      .grant_idx_o(grant_idx)
  );

  // Hold the picked requests until they fire, the older one in the request stage
  logic pick_to_spare;
  logic pick_to_head;
  logic pick_from_spare;

  assign pick_load = (eligible != '0) && !spare_valid_q;
  assign pick_to_spare = pick_load && pick_valid_q && !s1_fire;
  assign pick_to_head = pick_load && !pick_to_spare;
  assign pick_from_spare = s1_fire && spare_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_valid_q  <= 1'b0;
      spare_valid_q <= 1'b0;
    end else begin
      if (s1_fire) pick_valid_q <= spare_valid_q || pick_load;
      else if (pick_load) pick_valid_q <= 1'b1;
      if (s1_fire) spare_valid_q <= 1'b0;
      else if (pick_to_spare) spare_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pick_from_spare) begin
      pick_q <= spare_q;
      pick_client_q <= spare_client_q;
    end else if (pick_to_head) begin
      pick_q <= req[grant_idx];
      pick_client_q <= grant_idx;
    end
    if (pick_to_spare) begin
      spare_q <= req[grant_idx];
      spare_client_q <= grant_idx;
    end
  end

  // Decode the chosen request
  // Every request is refused until the first initialization
  alloc_req_t sel;
  logic is_alloc;
  logic is_count_op;
  logic in_range;
  word_t sel_word;
  logic read_want;
  logic alloc_fail;
  logic alloc_wait;
  logic count_go;
  logic hit;
  logic flush_forced;
  logic free_room;
  logic stall;
  logic check_wait;
  logic fix_pending;
  logic [FREE_CNT_W-1:0] free_count;

  logic sel_pool;
  logic [1:0][TOTAL_W-1:0] pool_free;
  logic [1:0][1:0][NEEDS-1:0] free_short;
  logic alloc_ok;
  logic count_bad;
  logic [ADM_CNT_W-1:0] left_q;
  logic [PART_W-1:0] part_q;
  logic [1:0] step;
  logic step_last;
  logic gather;
  logic part_pop;

  assign sel = pick_q;
  assign sel_pool = sel.pool;
  assign is_alloc = (sel.op == AL_ALLOC);
  assign is_count_op = (sel.op == AL_DECREF) || (sel.op == AL_RELEASE_SHARED) ||
      (sel.op == AL_INCREF);
  assign in_range = (32'(sel.page) < 32'(space_q));
  assign sel_word = word_t'(sel.page >> 2);
  assign count_go = ready_q && is_count_op && in_range;
  assign read_want = fix_pending || (pick_valid_q && ready_q && is_count_op);
  assign free_room = (32'(free_count) + 2) <= FREE_DEPTH;
  assign stall = (ready_q && is_alloc && (alloc_wait || gather)) ||
      (count_go && !hit && flush_forced) || check_wait;
  assign s1_fire = pick_valid_q && !init_active && free_room && !stall && !fix_pending;

  // Take an allocation in steps of up to three pages
  // The free count is checked for the whole allocation in its first step only, and no other
  // request fires until its last step, so every later step finds its pages. The steps before
  // the last keep their pages here and leave the request in the request stage.
  assign count_bad = (sel.count == '0) || (sel.count > ADM_CNT_W'(ADM_PAGES_MAX));
  assign alloc_fail = (part_q == '0) &&
      (count_bad || free_short[sel_pool][sel.from_hold][sel.count]);
  assign step_last = (left_q <= ADM_CNT_W'(STEP_MAX));
  assign step = step_last ? left_q[1:0] : 2'(STEP_MAX);
  assign gather = !alloc_fail && !step_last;
  assign part_pop = pick_valid_q && !init_active && !fix_pending && ready_q && is_alloc &&
      gather && !alloc_wait;

  // Borrow from the giving stack while this pool is owed pages it does not hold yet
  // Borrows are flagged for every pool and step size from registers alone, and the picked step
  // selects its own. A word taken this cycle is no longer owed.
  logic [TOTAL_W-1:0] owed;
  pool_e owed_pool;
  logic flight;
  pool_e flight_pool;
  logic [3:0] owed_enough;
  logic [1:0][3:0] borrow_at;
  logic [1:0][3:0] src_at;
  logic borrow;
  logic pop_src;

  for (genvar k = 0; k < 4; k++) begin : g_need
    for (genvar p = 0; p < 2; p++) begin : g_pool
      assign borrow_at[p][k] = (owed_pool == pool_e'(p)) && stack_short[p][k] && owed_enough[k];
      assign src_at[p][k] = borrow_at[p][k] ? 1'(1 - p) : 1'(p);
    end
  end

  assign borrow = borrow_at[sel_pool][step];
  assign pop_src = src_at[sel_pool][step];
  assign alloc_wait = !alloc_fail && !stack_at_least[pop_src][step];

  // Keep the pool sizes, free counts, reservations and holds
  logic [TOTAL_W-1:0] committed;
  logic [TOTAL_W-1:0] local_size;
  logic [TOTAL_W-1:0] global_size;
  logic [1:0] free_in;
  logic reserve_ok;
  logic unreserve_ok;
  logic move_ok;
  logic move_fire;
  logic alloc_pop;
  alloc_req_t step_req;

  // The pool accounts each step as an allocation of its own pages
  always_comb begin
    step_req = sel;
    if (is_alloc) step_req.count = ADM_CNT_W'(step);
  end

  arn_alloc_pool #(
      .CFG(CFG)
  ) u_pool (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .init_start_i  (init_start),
      .global_size_i (global_size_cfg_q),
      .local_size_i  (local_size_cfg_q),
      .ready_i       (ready_q),
      .req_i         (step_req),
      .fire_i        (s1_fire),
      .alloc_pop_i   (alloc_pop),
      .free_in_i     (free_in),
      .free_short_o  (free_short),
      .reserve_ok_o  (reserve_ok),
      .unreserve_ok_o(unreserve_ok),
      .move_ok_o     (move_ok),
      .move_fire_o   (move_fire),
      .check_wait_o  (check_wait),
      .free_o        (pool_free),
      .committed_o   (committed),
      .local_size_o  (local_size),
      .global_size_o (global_size)
  );

  // Pop the pages of an allocation, from the giving stack when borrowing. A free page always
  // holds count 0, because only a decrement at 0 frees it and initialization clears every count.
  alloc_rsp_t s1_rsp;
  logic [1:0] single_pop;
  logic [1:0] single_push;

  assign alloc_ok  = ready_q && is_alloc && !alloc_fail;
  assign alloc_pop = (s1_fire && alloc_ok) || part_pop;

  for (genvar p = 0; p < 2; p++) begin : g_pop
    assign pop_count[p] = (alloc_pop && pop_src == 1'(p)) ? step : 2'(single_pop[p]);
  end

  // Keep the pages of the steps before the last
  id_t [PARTS-2:0][STEP_MAX-1:0] part_pages_q;
  id_t [ADM_PAGES_MAX-1:0] alloc_pages;

  for (genvar g = 0; g < PARTS - 1; g++) begin : g_part
    always_ff @(posedge clk_i) begin
      if (part_pop && (part_q == PART_W'(g))) begin
        for (int unsigned i = 0; i < STEP_MAX; i++) begin
          part_pages_q[g][i] <= pop_entries[pop_src][i][PAGE_ID_W-1:0];
        end
      end
    end
  end

  // Place the kept pages ahead of those of the last step
  for (genvar i = 0; i < ADM_PAGES_MAX; i++) begin : g_page
    localparam int unsigned PART = i / STEP_MAX;
    localparam int unsigned SLOT = i % STEP_MAX;
    if (PART < PARTS - 1) begin : g_kept
      assign alloc_pages[i] = (PART_W'(PART) < part_q) ? part_pages_q[PART][SLOT] :
          pop_entries[pop_src][SLOT][PAGE_ID_W-1:0];
    end else begin : g_last
      assign alloc_pages[i] = pop_entries[pop_src][SLOT][PAGE_ID_W-1:0];
    end
  end

  // Count the steps and the pages left, and start over after an initialization
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      left_q <= '0;
      part_q <= '0;
    end else if (pick_from_spare) begin
      left_q <= spare_q.count;
      part_q <= '0;
    end else if (pick_to_head) begin
      left_q <= req[grant_idx].count;
      part_q <= '0;
    end else if (init_start) begin
      left_q <= sel.count;
      part_q <= '0;
    end else if (s1_fire) begin
      part_q <= '0;
    end else if (part_pop) begin
      left_q <= left_q - ADM_CNT_W'(STEP_MAX);
      part_q <= part_q + 1'b1;
    end
  end

  always_comb begin
    s1_rsp = '0;
    unique case (sel.op)
      AL_ALLOC: begin
        s1_rsp.ok = alloc_ok;
        for (int unsigned i = 0; i < ADM_PAGES_MAX; i++) begin
          if (alloc_ok && i < 32'(sel.count)) s1_rsp.pages[i] = alloc_pages[i];
        end
      end
      AL_RESERVE: s1_rsp.ok = reserve_ok;
      AL_UNRESERVE: s1_rsp.ok = unreserve_ok;
      AL_MOVE: s1_rsp.ok = move_ok;
      default: s1_rsp.ok = 1'b0;
    endcase
  end

  // Move the owed IDs in the background
  arn_alloc_move #(
      .DEPTH(POOL)
  ) u_move (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .init_start_i    (init_start),
      .move_valid_i    (move_fire),
      .move_pool_i     (pool_e'(sel_pool)),
      .move_amount_i   (TOTAL_W'(sel.amount)),
      .borrow_valid_i  (alloc_pop && borrow),
      .borrow_count_i  (step),
      .alloc_pop_i     (alloc_pop),
      .free_push_i     (free_in),
      .stack_at_least_i(stack_at_least),
      .stack_ram_want_i(stack_ram_want),
      .stack_has_word_i(stack_has_word),
      .owed_o          (owed),
      .owed_enough_o   (owed_enough),
      .owed_pool_o     (owed_pool),
      .flight_o        (flight),
      .flight_pool_o   (flight_pool),
      .take_o          (take),
      .hold_o          (hold),
      .single_pop_o    (single_pop),
      .single_push_o   (single_push)
  );

  // Queue the pool-bit fixes of the pages just allocated
  // An entry whose pool bit names the other pool was moved or borrowed, so its count word is
  // rewritten before any later request can free it. Fixes take the count path ahead of clients.
  logic [2:0] fix_valid_q;
  id_t [2:0] fix_page_q;
  logic fix_pool_q;
  logic [2:0] fix_first;
  logic fix_go;
  logic fix_hit;
  word_t fix_word;
  id_t fix_page;

  assign fix_pending = (fix_valid_q != '0);
  assign fix_first = fix_valid_q & ~(fix_valid_q << 1) & ~(fix_valid_q << 2);
  assign fix_page = fix_valid_q[0] ? fix_page_q[0] : (fix_valid_q[1] ? fix_page_q[1] : fix_page_q[2]);
  assign fix_word = word_t'(fix_page >> 2);
  assign fix_go = fix_pending && !init_active && !(!fix_hit && flush_forced);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fix_valid_q <= '0;
    end else if (init_start) begin
      fix_valid_q <= '0;
    end else if (alloc_pop) begin
      for (int unsigned i = 0; i < 3; i++) begin
        fix_valid_q[i] <= (i < 32'(step)) && (pop_entries[pop_src][i][PAGE_ID_W] != sel_pool);
      end
    end else if (fix_go) begin
      fix_valid_q <= fix_valid_q & ~fix_first;
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc_pop) begin
      for (int unsigned i = 0; i < 3; i++) fix_page_q[i] <= pop_entries[pop_src][i][PAGE_ID_W-1:0];
      fix_pool_q <= sel_pool;
    end
  end

  // Hold the response stage
  logic s2_count_q;
  logic s2_fix_q;
  logic s2_fix_pool_q;
  logic s2_from_wb_q;
  alloc_op_e s2_op_q;
  id_t s2_page_q;
  word_t s2_word_q;
  alloc_rsp_t s2_rsp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
      s2_count_q <= 1'b0;
      s2_fix_q   <= 1'b0;
    end else begin
      s2_valid_q <= s1_fire;
      s2_count_q <= (s1_fire && count_go) || fix_go;
      s2_fix_q   <= fix_go;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fix_go) begin
      s2_from_wb_q <= fix_hit;
      s2_page_q <= fix_page;
      s2_word_q <= fix_word;
      s2_fix_pool_q <= fix_pool_q;
    end else if (s1_fire) begin
      s2_client_q <= pick_client_q;
      s2_from_wb_q <= hit;
      s2_op_q <= sel.op;
      s2_page_q <= sel.page;
      s2_word_q <= sel_word;
      s2_rsp_q <= s1_rsp;
    end
  end

  // Keep the reference counts
  logic count_ok;
  logic released;
  logic freed;
  logic old_pool;
  alloc_rsp_t s2_rsp;

  arn_alloc_count #(
      .CFG(CFG)
  ) u_count (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .init_start_i  (init_start),
      .clear_busy_i  (clear_busy_q),
      .clear_word_i  (clear_word_q),
      .init_global_i (init_global_q),
      .sel_word_i    (sel_word),
      .fix_word_i    (fix_word),
      .fix_pending_i (fix_pending),
      .client_read_i (s1_fire && count_go),
      .read_want_i   (read_want),
      .fix_go_i      (fix_go),
      .hit_o         (hit),
      .fix_hit_o     (fix_hit),
      .flush_forced_o(flush_forced),
      .s2_count_i    (s2_count_q),
      .s2_fix_i      (s2_fix_q),
      .s2_fix_pool_i (s2_fix_pool_q),
      .s2_from_wb_i  (s2_from_wb_q),
      .s2_op_i       (s2_op_q),
      .s2_lane_i     (s2_page_q[1:0]),
      .s2_word_i     (s2_word_q),
      .count_ok_o    (count_ok),
      .released_o    (released),
      .freed_o       (freed),
      .old_pool_o    (old_pool)
  );

  always_comb begin
    s2_rsp = s2_rsp_q;
    if (s2_count_q) begin
      s2_rsp.ok = count_ok;
      s2_rsp.released = released;
    end
  end

  // Queue responses in order per client
  logic [CLIENTS-1:0] rsp_push;
  logic [CLIENTS-1:0] rsp_in_ready;
  logic [CLIENTS-1:0] rsp_valid;
  logic [CLIENTS-1:0] rsp_ready;
  alloc_rsp_t [CLIENTS-1:0] rsp_data;

  assign rsp_ready[CLIENT_CMD] = cmd_rsp_ready_i;
  assign rsp_ready[CLIENT_BT] = bt_rsp_ready_i;
  assign cmd_rsp_valid_o = rsp_valid[CLIENT_CMD];
  assign bt_rsp_valid_o = rsp_valid[CLIENT_BT];
  assign cmd_rsp_o = rsp_data[CLIENT_CMD];
  assign bt_rsp_o = rsp_data[CLIENT_BT];

  // Keep three pages a response for the translation client, which asks for three at most
  for (genvar c = 0; c < CLIENTS; c++) begin : g_rsp
    localparam int unsigned KEEP = (c == CLIENT_BT) ? STEP_MAX : ADM_PAGES_MAX;

    typedef struct packed {
      logic ok;
      logic released;
      id_t [KEEP-1:0] pages;
    } kept_t;

    kept_t kept_in;
    kept_t kept_out;

    assign rsp_push[c] = s2_valid_q && (s2_client_q == 1'(c));
    assign kept_in.ok = s2_rsp.ok;
    assign kept_in.released = s2_rsp.released;
    assign kept_in.pages = s2_rsp.pages[KEEP-1:0];

    arn_fifo #(
        .T    (kept_t),
        .DEPTH(RSP_DEPTH)
    ) u_rsp_fifo (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (1'b0),
        .in_valid_i (rsp_push[c]),
        .in_ready_o (rsp_in_ready[c]),
        .in_data_i  (kept_in),
        .out_valid_o(rsp_valid[c]),
        .out_ready_i(rsp_ready[c]),
        .out_data_o (kept_out),
        .count_o    (rsp_count[c])
    );

    always_comb begin
      rsp_data[c] = '0;
      rsp_data[c].ok = kept_out.ok;
      rsp_data[c].released = kept_out.released;
      rsp_data[c].pages[KEEP-1:0] = kept_out.pages;
    end
  end

  // Send freed pages to the tracker with the pool they were allocated from
  logic free_push_in;
  logic free_in_ready;
  hz_free_t free_page;

  assign free_push_in   = s2_count_q && freed;
  assign free_page.page = s2_page_q;
  assign free_page.pool = pool_e'(old_pool);

  arn_fifo #(
      .T    (hz_free_t),
      .DEPTH(FREE_DEPTH)
  ) u_free_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (free_push_in),
      .in_ready_o (free_in_ready),
      .in_data_i  (free_page),
      .out_valid_o(free_req_valid_o),
      .out_ready_i(free_req_ready_i),
      .out_data_o (free_req_o),
      .count_o    (free_count)
  );

  // Return freed pages to the pool named by their pool bit
  // A single move of the resize enters the receiving stack only in a cycle without a freed page.
  logic free_accept;

  assign free_push_ready_o = alive_q && ready_q && !init_active;
  assign free_accept = free_push_valid_i && free_push_ready_o;

  for (genvar p = 0; p < 2; p++) begin : g_push
    assign free_in[p] = free_accept && (free_push_i.pool == pool_e'(p));
    assign push_valid[p] = free_in[p] || single_push[p];
    assign push_entry[p] = free_in[p] ? {free_push_i.pool, free_push_i.page} : pop_entries[1-p][0];
  end

  // Report pool state
  // Mark the first report that includes a move, so that the register view can hold it back
  // until the epoch flips.
  pool_sts_t pool_sts_q;
  logic move_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pool_sts_q  <= '0;
      move_done_q <= 1'b0;
    end else begin
      move_done_q <= move_fire;
      pool_sts_q.moved <= move_done_q;
      pool_sts_q.ready <= ready_q;
      pool_sts_q.init_busy <= init_active;
      pool_sts_q.local_free <= PAGE_ID_W'(pool_free[POOL_LOCAL]);
      pool_sts_q.global_free <= PAGE_ID_W'(pool_free[POOL_GLOBAL]);
      pool_sts_q.local_committed <= PAGE_ID_W'(committed);
      pool_sts_q.local_size <= PAGE_ID_W'(local_size);
      pool_sts_q.global_size <= PAGE_ID_W'(global_size);
    end
  end

  assign pool_sts_o = pool_sts_q;

`ifndef SYNTHESIS
  a_cmd_req_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cmd_req_valid_i && !cmd_req_ready_o |=> cmd_req_valid_i && $stable(
      cmd_req_i
  ));
  a_bt_alloc_small :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      bt_req_valid_i && (bt_req_i.op == AL_ALLOC) |-> bt_req_i.count <= ADM_CNT_W'(STEP_MAX));
  a_bt_req_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      bt_req_valid_i && !bt_req_ready_o |=> bt_req_valid_i && $stable(
      bt_req_i
  ));
  a_free_push_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      free_push_valid_i && !free_push_ready_o |=> free_push_valid_i && $stable(
      free_push_i
  ));
  a_rsp_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (rsp_push & ~rsp_in_ready) == '0);
  a_free_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) free_push_in |-> free_in_ready);
  a_push_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      free_push_valid_i && free_push_ready_o |-> 32'(free_push_i.page) < 32'(space_q));
  a_no_fire_in_init :
  assert property (@(posedge clk_i) disable iff (!rst_ni) init_active |-> !s1_fire);
  a_sizes_fill_space :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ready_q |-> 32'(local_size) + 32'(global_size) == 32'(space_q));
  a_spare_behind_pick :
  assert property (@(posedge clk_i) disable iff (!rst_ni) spare_valid_q |-> pick_valid_q);
  a_fix_before_clients :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fix_pending |-> !s1_fire && !part_pop);
  a_part_only_alloc :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      part_q != '0 |-> pick_valid_q && is_alloc && ready_q && !alloc_fail);
  a_part_holds_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni) part_pop |=> pick_valid_q && $stable(
      pick_q
  ) && $stable(
      pick_client_q
  ));
  a_part_left :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pick_valid_q && is_alloc && !count_bad |->
      32'(left_q) + STEP_MAX * 32'(part_q) == 32'(sel.count));
  a_part_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      part_q != '0 |-> 32'(pool_free[sel_pool]) >= 32'(left_q));
  a_move_no_pop_clash :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (single_pop != '0) |-> !alloc_pop && (single_push & free_in) == '0);

  // Every free ID sits on a stack or in the mover, and the owed ones are the difference
  for (genvar p = 0; p < 2; p++) begin : g_conserve
    int signed owed_in;
    assign owed_in = (owed_pool == pool_e'(p)) ? int'(owed) : -int'(owed);
    a_stack_matches_free :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        ready_q && !init_active |->
        int'(stack_total[p]) + ((flight && flight_pool == pool_e'(p)) ? 2 : 0) + owed_in ==
        int'(pool_free[p]));
  end

  // Mark the pages on the free stacks, so that no page is handed out twice, returned twice, or
  // freed by a count operation while it is free
  // Only an initialization starts the marks, because no page moves before the first one
  logic page_free_q[2*POOL];

  always_ff @(posedge clk_i) begin
    if (init_start) begin
      for (int unsigned i = 0; i < 2 * POOL; i++) begin
        page_free_q[i] <= (i < 32'(global_size_cfg_q) + 32'(local_size_cfg_q));
      end
    end else begin
      if (alloc_pop) begin
        for (int unsigned i = 0; i < 3; i++) begin
          if (i < 32'(step)) page_free_q[pop_entries[pop_src][i][PAGE_ID_W-1:0]] <= 1'b0;
        end
      end
      if (free_accept) page_free_q[free_push_i.page] <= 1'b1;
    end
  end

  logic [2:0] pop_not_free;

  for (genvar i = 0; i < 3; i++) begin : g_pop_check
    assign pop_not_free[i] = (i < 32'(step)) &&
        !page_free_q[pop_entries[pop_src][i][PAGE_ID_W-1:0]];
  end

  a_pop_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_pop |-> pop_not_free == '0);
  a_pop_distinct :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      alloc_pop && step >= 2'd2 |->
      pop_entries[pop_src][0][PAGE_ID_W-1:0] != pop_entries[pop_src][1][PAGE_ID_W-1:0] &&
      (step == 2'd2 ||
       (pop_entries[pop_src][2][PAGE_ID_W-1:0] != pop_entries[pop_src][0][PAGE_ID_W-1:0] &&
        pop_entries[pop_src][2][PAGE_ID_W-1:0] != pop_entries[pop_src][1][PAGE_ID_W-1:0])));
  a_push_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      free_accept |-> !page_free_q[free_push_i.page]);
  a_freed_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) free_push_in |-> !page_free_q[s2_page_q]);
`endif

endmodule
