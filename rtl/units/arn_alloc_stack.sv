// Page stack of one pool

module arn_alloc_stack #(
    parameter  int unsigned DEPTH   = 65536,
    localparam int unsigned ENTRY_W = arn_pkg::PAGE_ID_W + 1,
    localparam int unsigned WORDS   = DEPTH / 2,
    localparam int unsigned WORD_AW = $clog2(WORDS),
    localparam int unsigned TOTAL_W = $clog2(DEPTH + 1)
) (
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    // Initialization
    input  logic                                       init_start_i,
    input  logic                                       init_pool_i,
    input  logic [arn_pkg::PAGE_ID_W-1:0]              init_base_i,
    input  logic [           TOTAL_W-1:0]              init_size_i,
    output logic                                       init_busy_o,
    // Pops from the top, up to three a cycle
    input  logic [                   1:0]              pop_count_i,
    output logic [                   2:0][ENTRY_W-1:0] pop_entries_o,
    output logic [                   3:0]              at_least_o,
    output logic [           TOTAL_W-1:0]              total_o,
    output logic [                   3:0]              short_o,
    // One push a cycle
    input  logic                                       push_valid_i,
    input  logic [           ENTRY_W-1:0]              push_entry_i,
    // Whole words for the pool resize mover, below the register part
    output logic                                       ram_want_o,
    output logic                                       has_word_o,
    input  logic                                       take_i,
    output logic [         2*ENTRY_W-1:0]              take_word_o,
    input  logic                                       hold_i,
    input  logic [         2*ENTRY_W-1:0]              hold_word_i
);

  import arn_pkg::*;

  localparam int unsigned CACHE_N = 8;
  localparam int unsigned CNT_W = 4;
  localparam int unsigned WORDS_W = WORD_AW + 1;
  localparam logic [CNT_W-1:0] REFILL_LEVEL = CNT_W'(4);
  localparam logic [CNT_W-1:0] SPILL_LEVEL = CNT_W'(7);

  // An entry is a page ID and the pool that its count word names
  typedef logic [ENTRY_W-1:0] entry_t;
  typedef logic [PAGE_ID_W-1:0] id_t;

  // Top of stack in registers, entry 0 next to the RAM
  entry_t [CACHE_N-1:0] cache_q;
  logic [CNT_W-1:0] cache_count_q;
  logic [WORDS_W-1:0] mem_words_q;
  logic has_word_q;
  logic few_words_q;
  logic arriving_q;

  // Initialization state
  logic init_busy_q;
  logic [WORDS_W-1:0] init_word_q;
  logic [WORDS_W-1:0] init_words_q;
  id_t init_id_q;
  id_t init_base_q;
  logic init_pool_q;
  logic init_odd_q;
  logic init_last;

  // RAM port
  logic ram_en;
  logic ram_we;
  logic [WORD_AW-1:0] ram_addr;
  logic [2*ENTRY_W-1:0] ram_wdata;
  logic [2*ENTRY_W-1:0] ram_rdata;
  logic refill;
  logic spill;
  logic [CNT_W-1:0] level;

  assign level = cache_count_q + (arriving_q ? CNT_W'(2) : CNT_W'(0));
  assign refill = !init_busy_q && !hold_i && has_word_q && (level <= REFILL_LEVEL);
  assign spill = !init_busy_q && !hold_i && (cache_count_q >= SPILL_LEVEL);
  assign init_last = (init_word_q + 1'b1 >= init_words_q);

  // The mover gets the port only in a cycle that needs no spill or refill
  // A refill landing this cycle counts as wanting the port too, so that the register part holds
  // at most seven entries in the cycle of a mover write and cannot overflow while its spill waits.
  assign ram_want_o = !init_busy_q && ((cache_count_q >= SPILL_LEVEL) || arriving_q ||
      (has_word_q && (level <= REFILL_LEVEL)));
  assign has_word_o = has_word_q;
  assign take_word_o = ram_rdata;

  // Select the RAM access
  // A mover write goes ahead of a spill. The spill waits one cycle at most, because the mover
  // takes no word while the receiving stack wants its port.
  always_comb begin
    ram_en = 1'b0;
    ram_we = 1'b0;
    ram_addr = '0;
    ram_wdata = {cache_q[1], cache_q[0]};
    if (init_busy_q) begin
      ram_en = (init_word_q < init_words_q);
      ram_we = 1'b1;
      ram_addr = WORD_AW'(init_word_q);
      ram_wdata = {init_pool_q, init_id_q - 1'b1, init_pool_q, init_id_q};
    end else if (hold_i) begin
      ram_en = 1'b1;
      ram_we = 1'b1;
      ram_addr = WORD_AW'(mem_words_q);
      ram_wdata = hold_word_i;
    end else if (spill) begin
      ram_en   = 1'b1;
      ram_we   = 1'b1;
      ram_addr = WORD_AW'(mem_words_q);
    end else if (refill) begin
      ram_en   = 1'b1;
      ram_addr = WORD_AW'(mem_words_q - 1'b1);
    end else if (take_i) begin
      ram_en   = 1'b1;
      ram_addr = WORD_AW'(mem_words_q - 1'b1);
    end
  end

  arn_ram_sp #(
      .WORDS(WORDS),
      .WIDTH(2 * ENTRY_W)
  ) u_ram (
      .clk_i  (clk_i),
      .en_i   (ram_en),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata)
  );

  // Read the top three entries
  for (genvar i = 0; i < 3; i++) begin : g_pop
    logic [2:0] index;
    assign index = cache_count_q[2:0] - 3'(i + 1);
    assign pop_entries_o[i] = cache_q[index];
  end

  assign total_o = TOTAL_W'(cache_count_q) + (arriving_q ? TOTAL_W'(2) : TOTAL_W'(0)) +
      TOTAL_W'({mem_words_q, 1'b0});
  assign init_busy_o = init_busy_q;

  // Flag the register part holding each count and the total below it
  // The flags are registered for the request stage, and only the lowest totals need the sum.
  function automatic logic [7:0] low_flags(logic [CNT_W-1:0] count, logic arriving, logic word_odd,
                                           logic few);
    logic [CNT_W:0] few_total;
    logic [3:0] at_least;
    logic [3:0] short;
    few_total = (CNT_W + 1)'(count) + (arriving ? (CNT_W + 1)'(2) : '0) +
        (word_odd ? (CNT_W + 1)'(2) : '0);
    for (int unsigned k = 0; k < 4; k++) begin
      at_least[k] = (count >= CNT_W'(k));
      short[k] = few && (few_total < (CNT_W + 1)'(k));
    end
    return {short, at_least};
  endfunction

  logic [3:0] at_least_q;
  logic [3:0] short_q;

  assign at_least_o = at_least_q;
  assign short_o = short_q;

  // Shift, refill, pop and push the register part
  // The push slot is matched against every pop count first, because the pops arrive last
  entry_t [CACHE_N-1:0]      cache_next;
  logic   [  CNT_W-1:0]      count_next;
  logic   [  CNT_W-1:0]      count_base;
  logic   [        2:0]      push_base;
  logic   [CACHE_N-1:0][3:0] push_at;

  always_comb begin
    cache_next = cache_q;
    count_next = cache_count_q;
    if (spill) begin
      for (int unsigned i = 0; i < CACHE_N - 2; i++) cache_next[i] = cache_q[i+2];
      count_next = count_next - CNT_W'(2);
    end
    if (arriving_q) begin
      for (int unsigned i = CACHE_N - 1; i >= 2; i--) cache_next[i] = cache_next[i-2];
      cache_next[0] = ram_rdata[ENTRY_W-1:0];
      cache_next[1] = ram_rdata[2*ENTRY_W-1:ENTRY_W];
      count_next = count_next + CNT_W'(2);
    end
    count_base = count_next;
    push_base  = count_next[2:0];
    for (int unsigned i = 0; i < CACHE_N; i++) begin
      for (int unsigned v = 0; v < 4; v++) push_at[i][v] = (push_base == 3'(i + v));
    end
    count_next = count_next - CNT_W'(pop_count_i);
    if (push_valid_i) begin
      for (int unsigned i = 0; i < CACHE_N; i++) begin
        if (push_at[i][pop_count_i]) cache_next[i] = push_entry_i;
      end
      count_next = count_next + 1'b1;
    end
  end

  // Keep flags of an empty RAM part and of one word at most beside the word count
  // The flags follow from the old count and the single word that moves, without the new sum.
  logic [WORDS_W-1:0] mem_words_next;
  logic words_up;
  logic words_down;
  logic has_word_next;
  logic few_words_next;

  assign mem_words_next = mem_words_q - WORDS_W'(refill) + WORDS_W'(spill) - WORDS_W'(take_i) +
      WORDS_W'(hold_i);
  assign words_up = spill || hold_i;
  assign words_down = refill || take_i;
  assign has_word_next = (has_word_q && !few_words_q) ||
      (has_word_q && !(words_down && !words_up)) || (words_up && !words_down);
  assign few_words_next = !has_word_q || (few_words_q && !(words_up && !words_down)) ||
      ((mem_words_q == WORDS_W'(2)) && words_down && !words_up);

  // Form the low-count flags for every pop count and push, which arrive last
  logic [3:0][1:0][7:0] flags_at;

  for (genvar v = 0; v < 4; v++) begin : g_flags_pop
    for (genvar b = 0; b < 2; b++) begin : g_flags_push
      assign flags_at[v][b] = low_flags(
          count_base - CNT_W'(v) + CNT_W'(b),
          refill,
          mem_words_q[0] ^ (words_up || words_down),
          few_words_next
      );
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cache_count_q <= '0;
      mem_words_q <= '0;
      has_word_q <= 1'b0;
      few_words_q <= 1'b1;
      {short_q, at_least_q} <= low_flags('0, 1'b0, 1'b0, 1'b1);
      arriving_q <= 1'b0;
    end else if (init_start_i) begin
      cache_count_q <= '0;
      mem_words_q <= '0;
      has_word_q <= 1'b0;
      few_words_q <= 1'b1;
      {short_q, at_least_q} <= low_flags('0, 1'b0, 1'b0, 1'b1);
      arriving_q <= 1'b0;
    end else if (init_busy_q) begin
      if (init_last) begin
        cache_count_q <= CNT_W'(init_odd_q);
        mem_words_q <= init_words_q;
        has_word_q <= (init_words_q != '0);
        few_words_q <= (init_words_q[WORDS_W-1:1] == '0);
        {short_q, at_least_q} <= low_flags(
            CNT_W'(init_odd_q), 1'b0, init_words_q[0], (init_words_q[WORDS_W-1:1] == '0)
        );
      end
    end else begin
      cache_count_q <= count_next;
      mem_words_q <= mem_words_next;
      has_word_q <= has_word_next;
      few_words_q <= few_words_next;
      {short_q, at_least_q} <= flags_at[pop_count_i][push_valid_i];
      arriving_q <= refill;
    end
  end

  // Entry data needs no reset; the odd bottom entry is the base ID
  always_ff @(posedge clk_i) begin
    if (init_busy_q && init_last) begin
      cache_q[0] <= {init_pool_q, init_base_q};
    end else if (!init_busy_q) begin
      cache_q <= cache_next;
    end
  end

  // Write the stack in decreasing ID order so that the base is on top
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_busy_q <= 1'b0;
      init_word_q <= '0;
      init_words_q <= '0;
      init_id_q <= '0;
      init_base_q <= '0;
      init_pool_q <= 1'b0;
      init_odd_q <= 1'b0;
    end else if (init_start_i) begin
      init_busy_q <= 1'b1;
      init_word_q <= '0;
      init_words_q <= WORDS_W'(init_size_i >> 1);
      init_id_q <= init_base_i + PAGE_ID_W'(init_size_i) - 1'b1;
      init_base_q <= init_base_i;
      init_pool_q <= init_pool_i;
      init_odd_q <= init_size_i[0];
    end else if (init_busy_q) begin
      init_word_q <= init_word_q + 1'b1;
      init_id_q   <= init_id_q - PAGE_ID_W'(2);
      if (init_last) init_busy_q <= 1'b0;
    end
  end

`ifndef SYNTHESIS
  a_short_matches_total :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !init_busy_q |-> short_o == {total_o < 3, total_o < 2, total_o < 1, 1'b0} &&
      at_least_o == {cache_count_q >= 3, cache_count_q >= 2, cache_count_q >= 1, 1'b1});
  a_one_word_move :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !init_busy_q |-> $onehot0(
      {refill, spill, take_i, hold_i}
  ));
  a_word_flags :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      has_word_q == (mem_words_q != '0) && few_words_q == (mem_words_q <= WORDS_W'(1)));
  a_cache_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cache_count_q <= CNT_W'(CACHE_N));
  a_mem_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mem_words_q <= WORDS_W'(WORDS));
  a_pop_available :
  assert property (@(posedge clk_i) disable iff (!rst_ni) CNT_W'(pop_count_i) <= cache_count_q);
  a_no_push_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_valid_i |-> 32'(total_o) < DEPTH);
  a_push_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      push_valid_i |-> 32'(cache_count_q) - 32'(pop_count_i) < CACHE_N || spill);
  a_no_traffic_in_init :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      init_busy_q |-> !push_valid_i && pop_count_i == '0 && !take_i && !hold_i);
  a_spill_refill_exclusive :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(spill && arriving_q));
  a_take_idle_port :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      take_i |-> !ram_want_o && !hold_i && mem_words_q != '0);
  a_hold_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      hold_i |-> 32'(mem_words_q) < WORDS && !arriving_q && cache_count_q < CNT_W'(CACHE_N));
  a_hold_not_twice :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hold_i && ram_want_o |=> !hold_i);
`endif

endmodule
