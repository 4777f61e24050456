// Pool sizes, free counts, reservations and holds

module arn_alloc_pool #(
    parameter arn_pkg::cfg_t CFG = arn_pkg::CFG_DEFAULT,
    localparam int unsigned TOTAL_W = $clog2(CFG.POOL_PAGES + 1)
) (
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    input  logic                                           init_start_i,
    input  logic                [TOTAL_W-1:0]              global_size_i,
    input  logic                [TOTAL_W-1:0]              local_size_i,
    input  logic                                           ready_i,
    // The request in the request stage and what it does this cycle
    input  arn_pkg::alloc_req_t                            req_i,
    input  logic                                           fire_i,
    input  logic                                           alloc_pop_i,
    input  logic                [        1:0]              free_in_i,
    // Checks of the request
    output logic                [TOTAL_W-1:0]              sel_free_o,
    output logic                                           reserve_ok_o,
    output logic                                           unreserve_ok_o,
    output logic                                           move_ok_o,
    output logic                                           move_fire_o,
    // Live state
    output logic                [        1:0][TOTAL_W-1:0] free_o,
    output logic                [TOTAL_W-1:0]              committed_o,
    output logic                [TOTAL_W-1:0]              local_size_o,
    output logic                [TOTAL_W-1:0]              global_size_o
);

  import arn_pkg::*;

  localparam int unsigned POOL = CFG.POOL_PAGES;
  localparam int unsigned AMOUNT_W = RES_W + 1;
  localparam int unsigned MOVE_W = RES_W + 2;

  logic [1:0][TOTAL_W-1:0] free_q;
  logic [TOTAL_W-1:0] held_q;
  logic [TOTAL_W-1:0] committed_q;
  logic [TOTAL_W-1:0] limit_q;
  logic [TOTAL_W-1:0] local_size_q;
  logic [TOTAL_W-1:0] global_size_q;
  logic sel_pool;
  logic [TOTAL_W-1:0] need;

  // The page field belongs to the count operations
  logic [PAGE_ID_W-1:0] page_unused;

  assign page_unused = req_i.page;
  assign sel_pool = req_i.pool;
  assign need = TOTAL_W'(req_i.count);

  // Global pages held for an OPEN are not free to anyone else
  assign sel_free_o = ((sel_pool == POOL_GLOBAL) && !req_i.from_hold) ?
      free_q[POOL_GLOBAL] - held_q : free_q[sel_pool];

  // Account local reservations and global holds
  // A reservation takes the local amount and holds the global pages of an OPEN in one step, so
  // an OPEN that cannot be served in full changes nothing.
  logic [AMOUNT_W-1:0] reserve_sum;
  logic [AMOUNT_W-1:0] hold_sum;
  logic hold_take;

  assign reserve_sum = AMOUNT_W'(committed_q) + AMOUNT_W'(req_i.amount);
  assign hold_sum = AMOUNT_W'(held_q) + AMOUNT_W'(req_i.hold_amount);
  assign reserve_ok_o = ready_i && (reserve_sum <= AMOUNT_W'(limit_q)) &&
      (hold_sum <= AMOUNT_W'(free_q[POOL_GLOBAL]));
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
      committed_q <= TOTAL_W'(reserve_sum);
      held_q <= TOTAL_W'(hold_sum);
    end else if (fire_i && req_i.op == AL_UNRESERVE && unreserve_ok_o) begin
      committed_q <= committed_q - TOTAL_W'(req_i.amount);
      held_q <= held_q - TOTAL_W'(req_i.hold_amount);
    end else if (hold_take) begin
      held_q <= (held_q > need) ? held_q - need : '0;
    end
  end

  // Check a move of free pages between the pools
  // The giving pool must have the pages free beyond its holds, the receiving pool must stay
  // within the configuration, and local pages may leave only while the committed count fits.
  logic [MOVE_W-1:0] move_amount;
  logic [MOVE_W-1:0] give_free;
  logic [MOVE_W-1:0] take_size;
  logic [MOVE_W-1:0] keep_local;

  assign move_amount = MOVE_W'(req_i.amount);
  assign give_free = (sel_pool == POOL_LOCAL) ?
      MOVE_W'(free_q[POOL_GLOBAL]) - MOVE_W'(held_q) : MOVE_W'(free_q[POOL_LOCAL]);
  assign take_size = ((sel_pool == POOL_LOCAL) ? MOVE_W'(local_size_q) : MOVE_W'(global_size_q)) +
      move_amount;
  assign keep_local = MOVE_W'(committed_q) + MOVE_W'(CFG.HZ_ENTRIES) + move_amount;
  assign move_ok_o = ready_i && (move_amount <= give_free) && (take_size <= MOVE_W'(POOL)) &&
      ((sel_pool == POOL_LOCAL) || (keep_local <= MOVE_W'(local_size_q)));
  assign move_fire_o = fire_i && (req_i.op == AL_MOVE) && move_ok_o;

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
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q <= '0;
    end else if (init_start_i) begin
      free_q[POOL_GLOBAL] <= global_size_i;
      free_q[POOL_LOCAL]  <= local_size_i;
    end else begin
      for (int unsigned p = 0; p < 2; p++) begin
        logic [TOTAL_W-1:0] free;
        free = free_q[p] + TOTAL_W'(free_in_i[p]);
        if (alloc_pop_i && sel_pool == 1'(p)) free = free - need;
        if (move_fire_o) begin
          if (sel_pool == 1'(p)) free = free + TOTAL_W'(req_i.amount);
          else free = free - TOTAL_W'(req_i.amount);
        end
        free_q[p] <= free;
      end
    end
  end

  assign free_o = free_q;
  assign committed_o = committed_q;
  assign local_size_o = local_size_q;
  assign global_size_o = global_size_q;

`ifndef SYNTHESIS
  a_committed_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ready_i |-> committed_q <= limit_q);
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
