// Pool sizes, free counts, reservations and holds

module arn_alloc_pool #(
    parameter arn_pkg::cfg_t CFG = arn_pkg::CFG_DEFAULT,
    localparam int unsigned TOTAL_W = $clog2(CFG.POOL_PAGES + 1),
    localparam int unsigned NEEDS = 1 << arn_pkg::ADM_CNT_W
) (
    input  logic                                                      clk_i,
    input  logic                                                      rst_ni,
    input  logic                                                      init_start_i,
    input  logic                [TOTAL_W-1:0]                         global_size_i,
    input  logic                [TOTAL_W-1:0]                         local_size_i,
    input  logic                                                      ready_i,
    // The request in the request stage and what it does this cycle
    input  arn_pkg::alloc_req_t                                       req_i,
    input  logic                                                      fire_i,
    input  logic                                                      alloc_pop_i,
    input  logic                [        1:0]                         free_in_i,
    // Checks of the request
    output logic                [        1:0][        1:0][NEEDS-1:0] free_short_o,
    output logic                                                      reserve_ok_o,
    output logic                                                      unreserve_ok_o,
    output logic                                                      move_ok_o,
    output logic                                                      move_fire_o,
    output logic                                                      check_wait_o,
    // Live state
    output logic                [        1:0][TOTAL_W-1:0]            free_o,
    output logic                [TOTAL_W-1:0]                         committed_o,
    output logic                [TOTAL_W-1:0]                         local_size_o,
    output logic                [TOTAL_W-1:0]                         global_size_o
);

  import arn_pkg::*;

  localparam int unsigned POOL = CFG.POOL_PAGES;
  localparam int unsigned AMOUNT_W = RES_W + 1;
  localparam int unsigned MOVE_W = RES_W + 2;
  localparam int unsigned ROOM_W = MOVE_W + 1;

  logic [1:0][TOTAL_W-1:0] free_q;
  logic [TOTAL_W-1:0] held_q;
  logic [TOTAL_W-1:0] committed_q;
  logic [TOTAL_W-1:0] limit_q;
  logic [TOTAL_W-1:0] local_size_q;
  logic [TOTAL_W-1:0] global_size_q;
  logic [ROOM_W-1:0] reserve_room_q;
  logic [ROOM_W-1:0] local_room_q;
  logic [ROOM_W-1:0] global_room_q;
  logic [ROOM_W-1:0] local_spare_q;
  logic sel_pool;
  logic [TOTAL_W-1:0] need;

  // The page field belongs to the count operations
  logic [PAGE_ID_W-1:0] page_unused;

  assign page_unused = req_i.page;
  assign sel_pool = req_i.pool;
  assign need = TOTAL_W'(req_i.count);

  // Global pages held for an OPEN are not free to anyone else
  // Flag each pool, with and without the hold, that has fewer free pages than each count, so
  // that the picked request only selects a flag. The global count net of the holds is a
  // register of its own, kept with the count and the holds.
  logic [TOTAL_W-1:0] global_unheld;
  logic [TOTAL_W-1:0] unheld_q;

  assign global_unheld = unheld_q;

  for (genvar p = 0; p < 2; p++) begin : g_short
    for (genvar h = 0; h < 2; h++) begin : g_hold
      logic [TOTAL_W-1:0] avail;
      assign avail = ((p == POOL_GLOBAL) && (h == 0)) ? global_unheld : free_q[p];
      assign free_short_o[p][h][0] = 1'b0;
      for (genvar k = 1; k < NEEDS; k++) begin : g_need
        assign free_short_o[p][h][k] = (avail < TOTAL_W'(k));
      end
    end
  end

  // Account local reservations and global holds
  // A reservation takes the local amount and holds the global pages of an OPEN in one step, so
  // an OPEN that cannot be served in full changes nothing.
  logic [TOTAL_W-1:0] reserve_sum;
  logic [TOTAL_W-1:0] hold_sum;
  logic hold_take;

  assign reserve_sum = committed_q + TOTAL_W'(req_i.amount);
  assign hold_sum = held_q + TOTAL_W'(req_i.hold_amount);
  assign reserve_ok_o = ready_i && !reserve_room_q[ROOM_W-1] &&
      (ROOM_W'(req_i.amount) <= reserve_room_q) &&
      (AMOUNT_W'(req_i.hold_amount) <= AMOUNT_W'(global_unheld));
  assign unreserve_ok_o = ready_i && (AMOUNT_W'(req_i.amount) <= AMOUNT_W'(committed_q)) &&
      (AMOUNT_W'(req_i.hold_amount) <= AMOUNT_W'(held_q));
  assign hold_take = alloc_pop_i && req_i.from_hold && (sel_pool == POOL_GLOBAL);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      committed_q <= '0;
      held_q <= '0;
    end else if (init_start_i) begin
      committed_q <= '0;
      held_q <= '0;
    end else if (fire_i && req_i.op == AL_RESERVE && reserve_ok_o) begin
      committed_q <= reserve_sum;
      held_q <= hold_sum;
    end else if (fire_i && req_i.op == AL_UNRESERVE && unreserve_ok_o) begin
      committed_q <= committed_q - TOTAL_W'(req_i.amount);
      held_q <= held_q - TOTAL_W'(req_i.hold_amount);
    end else if (hold_take) begin
      held_q <= (held_q > need) ? held_q - need : '0;
    end
  end

  // Follow every change of the global free count and of the holds in the unheld count
  // A hold take keeps it, unless the hold runs out within the allocation.
  logic reserve_fire;
  logic unreserve_fire;
  logic unheld_fire;
  logic [TOTAL_W-1:0] unheld_change;
  logic [TOTAL_W-1:0] unheld_change_in;
  logic [TOTAL_W-1:0] unheld_keep_in;
  logic [TOTAL_W-1:0] unheld_next;

  assign reserve_fire = fire_i && (req_i.op == AL_RESERVE) && reserve_ok_o;
  assign unreserve_fire = fire_i && (req_i.op == AL_UNRESERVE) && unreserve_ok_o;
  assign unheld_fire = reserve_fire || unreserve_fire || alloc_pop_i || move_fire_o;

  always_comb begin
    unheld_change = unheld_q;
    unique case (req_i.op)
      AL_RESERVE: unheld_change = unheld_q - TOTAL_W'(req_i.hold_amount);
      AL_UNRESERVE: unheld_change = unheld_q + TOTAL_W'(req_i.hold_amount);
      AL_ALLOC: begin
        if (sel_pool == POOL_GLOBAL) begin
          if (!req_i.from_hold) unheld_change = unheld_q - need;
          else if (held_q <= need) unheld_change = unheld_q + held_q - need;
        end
      end
      AL_MOVE: begin
        if (sel_pool == POOL_GLOBAL) unheld_change = unheld_q + TOTAL_W'(req_i.amount);
        else unheld_change = unheld_q - TOTAL_W'(req_i.amount);
      end
      default: unheld_change = unheld_q;
    endcase
    unheld_change_in = unheld_change + 1'b1;
    unheld_keep_in   = unheld_q + 1'b1;
    if (unheld_fire) unheld_next = free_in_i[POOL_GLOBAL] ? unheld_change_in : unheld_change;
    else unheld_next = free_in_i[POOL_GLOBAL] ? unheld_keep_in : unheld_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unheld_q <= '0;
    end else if (init_start_i) begin
      unheld_q <= global_size_i;
    end else begin
      unheld_q <= unheld_next;
    end
  end

  // Check a move of free pages between the pools
  // The giving pool must have the pages free beyond its holds, the receiving pool must stay
  // within the configuration, and local pages may leave only while the committed count fits.
  logic [MOVE_W-1:0] move_amount;
  logic [MOVE_W-1:0] give_free;
  logic [ROOM_W-1:0] take_room;

  assign move_amount = MOVE_W'(req_i.amount);
  assign give_free = (sel_pool == POOL_LOCAL) ? MOVE_W'(global_unheld) :
      MOVE_W'(free_q[POOL_LOCAL]);
  assign take_room = (sel_pool == POOL_LOCAL) ? local_room_q : global_room_q;
  assign move_ok_o = ready_i && (move_amount <= give_free) && !take_room[ROOM_W-1] &&
      (ROOM_W'(move_amount) <= take_room) &&
      ((sel_pool == POOL_LOCAL) ||
       (!local_spare_q[ROOM_W-1] && (ROOM_W'(move_amount) <= local_spare_q)));
  assign move_fire_o = fire_i && (req_i.op == AL_MOVE) && move_ok_o;

  // Keep the headroom of the reservations and of the pool sizes, one cycle old
  // Only a reservation, a release, a move or an initialization changes it, so a reservation or a
  // move waits out the cycle after each of those and then sees it exact. The sums stay off the
  // path of the picked amount this way.
  logic room_stale_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      room_stale_q   <= 1'b1;
      reserve_room_q <= '0;
      local_room_q   <= '0;
      global_room_q  <= '0;
      local_spare_q  <= '0;
    end else begin
      room_stale_q   <= init_start_i || reserve_fire || unreserve_fire || move_fire_o;
      reserve_room_q <= ROOM_W'(limit_q) - ROOM_W'(committed_q);
      local_room_q   <= ROOM_W'(POOL) - ROOM_W'(local_size_q);
      global_room_q  <= ROOM_W'(POOL) - ROOM_W'(global_size_q);
      local_spare_q  <= ROOM_W'(local_size_q) - ROOM_W'(committed_q) - ROOM_W'(CFG.HZ_ENTRIES);
    end
  end

  assign check_wait_o = room_stale_q && ((req_i.op == AL_RESERVE) || (req_i.op == AL_MOVE));

  // Track the live pool sizes and the committed-count limit
  logic [TOTAL_W-1:0] local_size_next;

  assign local_size_next = (sel_pool == POOL_LOCAL) ? local_size_q + TOTAL_W'(req_i.amount) :
      local_size_q - TOTAL_W'(req_i.amount);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      local_size_q <= '0;
      global_size_q <= '0;
      limit_q <= '0;
    end else if (init_start_i) begin
      local_size_q <= local_size_i;
      global_size_q <= global_size_i;
      limit_q <= (32'(local_size_i) > CFG.HZ_ENTRIES) ?
          local_size_i - TOTAL_W'(CFG.HZ_ENTRIES) : '0;
    end else if (move_fire_o) begin
      local_size_q <= local_size_next;
      global_size_q <= (sel_pool == POOL_GLOBAL) ? global_size_q + TOTAL_W'(req_i.amount) :
          global_size_q - TOTAL_W'(req_i.amount);
      limit_q <= (32'(local_size_next) > CFG.HZ_ENTRIES) ?
          local_size_next - TOTAL_W'(CFG.HZ_ENTRIES) : '0;
    end
  end

  // Count the free pages of each pool. A move changes the counts at once, while its IDs follow.
  // Every sum is formed from the picked request before the fire decision, which only selects
  // one of them, because that decision arrives last in the cycle.
  logic change_fire;
  logic [1:0][TOTAL_W-1:0] free_change;
  logic [1:0][TOTAL_W-1:0] free_change_in;
  logic [1:0][TOTAL_W-1:0] free_keep_in;
  logic [1:0][TOTAL_W-1:0] free_next;

  assign change_fire = alloc_pop_i || move_fire_o;

  always_comb begin
    for (int unsigned p = 0; p < 2; p++) begin
      free_change[p] = free_q[p];
      if (req_i.op == AL_MOVE) begin
        if (sel_pool == 1'(p)) free_change[p] = free_q[p] + TOTAL_W'(req_i.amount);
        else free_change[p] = free_q[p] - TOTAL_W'(req_i.amount);
      end else if (sel_pool == 1'(p)) begin
        free_change[p] = free_q[p] - need;
      end
      free_change_in[p] = free_change[p] + 1'b1;
      free_keep_in[p]   = free_q[p] + 1'b1;
      if (change_fire) free_next[p] = free_in_i[p] ? free_change_in[p] : free_change[p];
      else free_next[p] = free_in_i[p] ? free_keep_in[p] : free_q[p];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q <= '0;
    end else if (init_start_i) begin
      free_q[POOL_GLOBAL] <= global_size_i;
      free_q[POOL_LOCAL]  <= local_size_i;
    end else begin
      free_q <= free_next;
    end
  end

  assign free_o = free_q;
  assign committed_o = committed_q;
  assign local_size_o = local_size_q;
  assign global_size_o = global_size_q;

`ifndef SYNTHESIS
  a_committed_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ready_i |-> committed_q <= limit_q);
  a_rooms_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !room_stale_q |-> reserve_room_q == ROOM_W'(limit_q) - ROOM_W'(committed_q) &&
      local_room_q == ROOM_W'(POOL) - ROOM_W'(local_size_q) &&
      global_room_q == ROOM_W'(POOL) - ROOM_W'(global_size_q) &&
      local_spare_q == ROOM_W'(local_size_q) - ROOM_W'(committed_q) - ROOM_W'(CFG.HZ_ENTRIES));
  a_unheld_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni) unheld_q == free_q[POOL_GLOBAL] - held_q);
  a_held_within_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ready_i |-> held_q <= free_q[POOL_GLOBAL]);
  a_hold_take_covered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hold_take |-> held_q >= need);
  a_free_within_size :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ready_i |-> free_q[POOL_LOCAL] <= local_size_q && free_q[POOL_GLOBAL] <= global_size_q);
  a_alloc_within_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_pop_i |-> free_q[sel_pool] >= need);
  a_limit_follows_size :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ready_i |-> 32'(limit_q) + CFG.HZ_ENTRIES == 32'(local_size_q) ||
      (limit_q == '0 && 32'(local_size_q) <= CFG.HZ_ENTRIES));
`endif

endmodule
