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
    input  logic           [        1:0][3:0] stack_avail_i,
    input  logic           [        1:0]      stack_ram_want_i,
    input  logic           [        1:0]      stack_has_word_i,
    // Pages owed to the receiving pool
    output logic           [TOTAL_W-1:0]      owed_o,
    output arn_pkg::pool_e                    owed_pool_o,
    output logic           [TOTAL_W-1:0]      owed_avail_o,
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
  pool_e owed_pool_q;
  logic flight_q;
  pool_e flight_pool_q;
  pool_e giving;
  pool_e receiving;

  assign receiving = owed_pool_q;
  assign giving = pool_e'(~owed_pool_q);

  // Move a whole word when neither port is wanted by its own stack
  logic take;
  logic single;

  assign take = (owed_q >= TOTAL_W'(2)) && stack_has_word_i[giving] &&
      !stack_ram_want_i[giving] && !stack_ram_want_i[receiving] &&
      !(flight_q && (flight_pool_q == giving));

  // Move one entry in a cycle without an allocation or a free into the receiving stack
  assign single = (owed_q != '0) && !take && (stack_avail_i[giving] != '0) && !alloc_pop_i &&
      !free_push_i[receiving];

  for (genvar p = 0; p < 2; p++) begin : g_port
    assign take_o[p] = take && (giving == pool_e'(p));
    assign hold_o[p] = flight_q && (flight_pool_q == pool_e'(p));
    assign single_pop_o[p] = single && (giving == pool_e'(p));
    assign single_push_o[p] = single && (receiving == pool_e'(p));
  end

  // Net a new move against the pages still owed
  logic [TOTAL_W-1:0] owed_left;
  logic [TOTAL_W-1:0] owed_next;
  pool_e owed_pool_next;

  assign owed_left = owed_q - (take ? TOTAL_W'(2) : '0) - TOTAL_W'(single) -
      (borrow_valid_i ? TOTAL_W'(borrow_count_i) : '0);
  assign owed_avail_o = owed_q - (take ? TOTAL_W'(2) : '0);

  always_comb begin
    owed_next = owed_left;
    owed_pool_next = owed_pool_q;
    if (move_valid_i) begin
      if (move_pool_i == owed_pool_q) begin
        owed_next = owed_left + move_amount_i;
      end else if (move_amount_i <= owed_left) begin
        owed_next = owed_left - move_amount_i;
      end else begin
        owed_next = move_amount_i - owed_left;
        owed_pool_next = move_pool_i;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q <= '0;
      owed_pool_q <= POOL_GLOBAL;
      flight_q <= 1'b0;
      flight_pool_q <= POOL_GLOBAL;
    end else if (init_start_i) begin
      owed_q <= '0;
      owed_pool_q <= POOL_GLOBAL;
      flight_q <= 1'b0;
      flight_pool_q <= POOL_GLOBAL;
    end else begin
      owed_q <= owed_next;
      owed_pool_q <= owed_pool_next;
      flight_q <= take;
      if (take) flight_pool_q <= receiving;
    end
  end

  assign owed_o = owed_q;
  assign owed_pool_o = owed_pool_q;
  assign flight_o = flight_q;
  assign flight_pool_o = flight_pool_q;

`ifndef SYNTHESIS
  a_owed_not_negative :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(owed_q) >= 32'(take) * 2 + 32'(single) +
      (borrow_valid_i ? 32'(borrow_count_i) : 0));
  a_owed_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(owed_q) <= DEPTH);
  a_single_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) single |-> !borrow_valid_i);
  a_flight_lands :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take |=> hold_o != '0);
`endif

endmodule
