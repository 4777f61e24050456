// Background page mover of the pool resize

module arn_alloc_move #(
    parameter  int unsigned DEPTH   = 65536,
    localparam int unsigned TOTAL_W = $clog2(DEPTH + 1)
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic                              init_start_i,
    // A granted move and the pages that allocations borrow
    input  logic                              move_valid_i,
    input  arn_pkg::pool_e                    move_pool_i,
    input  logic           [TOTAL_W-1:0]      move_amount_i,
    input  logic                              borrow_valid_i,
    input  logic           [        1:0]      borrow_count_i,
    // Stack traffic of this cycle
    input  logic                              alloc_pop_i,
    input  logic           [        1:0]      free_push_i,
    input  logic           [        1:0][3:0] stack_at_least_i,
    input  logic           [        1:0]      stack_ram_want_i,
    input  logic           [        1:0]      stack_has_word_i,
    // Pages owed to the receiving pool
    output logic           [TOTAL_W-1:0]      owed_o,
    output logic           [        3:0]      owed_enough_o,
    output arn_pkg::pool_e                    owed_pool_o,
    output logic                              flight_o,
    output arn_pkg::pool_e                    flight_pool_o,
    // Word moves below the registers, single moves from the top
    output logic           [        1:0]      take_o,
    output logic           [        1:0]      hold_o,
    output logic           [        1:0]      single_pop_o,
    output logic           [        1:0]      single_push_o
);

  import arn_pkg::*;

  logic [TOTAL_W-1:0] owed_q;
  logic [1:0] pend_q;
  logic [TOTAL_W-1:0] owed_now;
  pool_e owed_pool_q;
  logic flight_q;
  pool_e flight_pool_q;
  pool_e giving;
  pool_e receiving;

  assign receiving = owed_pool_q;
  assign giving = pool_e'(~owed_pool_q);

  // Take a borrow or a single move off the owed count a cycle late
  // Both are known too late for the sums of the owed count, so they wait in a register. Every
  // decision compares against the count net of it.
  assign owed_now = owed_q - TOTAL_W'(pend_q);

  // Move a whole word when neither port is wanted by its own stack
  logic take;
  logic single;

  assign take = (owed_q >= TOTAL_W'(pend_q) + TOTAL_W'(2)) && stack_has_word_i[giving] &&
      !stack_ram_want_i[giving] && !stack_ram_want_i[receiving] &&
      !(flight_q && (flight_pool_q == giving));

  // Move one entry in a cycle without an allocation, a move or a free into the receiving stack
  logic single_ready;

  assign single_ready = (owed_q != TOTAL_W'(pend_q)) && !take && stack_at_least_i[giving][1];
  assign single = single_ready && !alloc_pop_i && !move_valid_i && !free_push_i[receiving];

  for (genvar p = 0; p < 2; p++) begin : g_port
    assign take_o[p] = take && (giving == pool_e'(p));
    assign hold_o[p] = flight_q && (flight_pool_q == pool_e'(p));
    assign single_pop_o[p] = single && (giving == pool_e'(p));
    assign single_push_o[p] = single && (receiving == pool_e'(p));
  end

  // Flag the pages that a borrow of each count can take, net of a word taken this cycle
  for (genvar k = 0; k < 4; k++) begin : g_enough
    if (k == 0) begin : g_none
      assign owed_enough_o[k] = 1'b1;
    end else begin : g_some
      assign owed_enough_o[k] = (owed_q >= TOTAL_W'(pend_q) + TOTAL_W'(k) +
          (take ? TOTAL_W'(2) : '0));
    end
  end

  // Net a new move against the pages still owed
  // The outcome is formed ahead of the fire decision, which only selects it. A move never meets a
  // borrow or a single move.
  logic [TOTAL_W-1:0] owed_base;
  logic [TOTAL_W-1:0] owed_moved;
  pool_e owed_pool_moved;
  logic [TOTAL_W-1:0] owed_next;
  pool_e owed_pool_next;

  assign owed_base = owed_now - (take ? TOTAL_W'(2) : '0);

  always_comb begin
    owed_moved = owed_base;
    owed_pool_moved = owed_pool_q;
    if (move_pool_i == owed_pool_q) begin
      owed_moved = owed_base + move_amount_i;
    end else if (move_amount_i <= owed_base) begin
      owed_moved = owed_base - move_amount_i;
    end else begin
      owed_moved = move_amount_i - owed_base;
      owed_pool_moved = move_pool_i;
    end
  end

  assign owed_next = move_valid_i ? owed_moved : owed_base;
  assign owed_pool_next = move_valid_i ? owed_pool_moved : owed_pool_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q <= '0;
      pend_q <= '0;
      owed_pool_q <= POOL_GLOBAL;
      flight_q <= 1'b0;
      flight_pool_q <= POOL_GLOBAL;
    end else if (init_start_i) begin
      owed_q <= '0;
      pend_q <= '0;
      owed_pool_q <= POOL_GLOBAL;
      flight_q <= 1'b0;
      flight_pool_q <= POOL_GLOBAL;
    end else begin
      owed_q <= owed_next;
      pend_q <= borrow_valid_i ? borrow_count_i : 2'(single);
      owed_pool_q <= owed_pool_next;
      flight_q <= take;
      if (take) flight_pool_q <= receiving;
    end
  end

  assign owed_o = owed_now;
  assign owed_pool_o = owed_pool_q;
  assign flight_o = flight_q;
  assign flight_pool_o = flight_pool_q;

`ifndef SYNTHESIS
  a_owed_not_negative :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(owed_now) >= 32'(take) * 2 + 32'(single) +
      (borrow_valid_i ? 32'(borrow_count_i) : 0));
  a_pend_covered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) owed_q >= TOTAL_W'(pend_q));
  a_owed_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(owed_q) <= DEPTH);
  a_single_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) single |-> !borrow_valid_i);
  a_borrow_foreseen :
  assert property (@(posedge clk_i) disable iff (!rst_ni) borrow_valid_i |-> alloc_pop_i);
  a_single_no_move :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(single && move_valid_i));
  a_borrow_no_move :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(borrow_valid_i && move_valid_i));
  a_flight_lands :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take |=> hold_o != '0);
`endif

endmodule
