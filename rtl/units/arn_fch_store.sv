// Staging store with landing write queue

module arn_fch_store #(
    parameter int unsigned WORDS = 512,
    parameter int unsigned REF_W = 5,
    parameter int unsigned QUEUE_DEPTH = 8,
    parameter int unsigned HOLD_LEVEL = QUEUE_DEPTH / 2,
    parameter int unsigned HOLD_AGE = 8,
    localparam int unsigned ADDR_W = arn_pkg::STG_ADDR_W,
    localparam int unsigned FILL_W = $clog2(QUEUE_DEPTH + 1)
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    // Whole landed words
    input  logic                           wr_valid_i,
    input  logic [             ADDR_W-1:0] wr_addr_i,
    input  logic [arn_pkg::STG_WORD_W-1:0] wr_data_i,
    input  logic [              REF_W-1:0] wr_ref_i,
    // Words written into the store
    output logic                           landed_valid_o,
    output logic [     arn_pkg::STG_W-1:0] landed_stg_o,
    output logic [              REF_W-1:0] landed_ref_o,
    // Read port with fixed latency, closed in the cycle after rd_hold_o is set
    output logic                           rd_hold_o,
    input  logic                           rd_en_i,
    input  logic [             ADDR_W-1:0] rd_addr_i,
    output logic [arn_pkg::STG_WORD_W-1:0] rd_data_o
);

  import arn_pkg::*;

  localparam int unsigned BANKS = 2;
  localparam int unsigned BANK_WORDS = WORDS / BANKS;
  localparam int unsigned BANK_ADDR_W = $clog2(BANK_WORDS);
  localparam int unsigned QUEUE_IDX_W = (QUEUE_DEPTH > 1) ? $clog2(QUEUE_DEPTH) : 1;

  // Alternate banks by word and by slot, so first words of neighbouring slots also spread
  function automatic logic bank_of(input logic word_lsb, input logic slot_lsb);
    return word_lsb ^ slot_lsb;
  endfunction

  // Registered read request
  logic rd_valid_q;
  logic [ADDR_W-1:0] rd_addr_q;
  logic rd_bank;
  logic rd_bank_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q <= 1'b0;
    end else begin
      rd_valid_q <= rd_en_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_en_i) rd_addr_q <= rd_addr_i;
    if (rd_valid_q) rd_bank_q <= rd_bank;
  end

  assign rd_bank = bank_of(rd_addr_q[0], rd_addr_q[4]);

  // Write queue
  logic [QUEUE_DEPTH-1:0] queue_valid_q;
  logic [ADDR_W-1:0] queue_addr_q[QUEUE_DEPTH];
  logic [QUEUE_DEPTH-1:0] queue_bank_q;
  logic [QUEUE_DEPTH-1:0][STG_WORD_W-1:0] queue_data_q;
  logic [REF_W-1:0] queue_ref_q[QUEUE_DEPTH];
  logic [QUEUE_IDX_W-1:0] free_idx;
  logic pick_valid;
  logic [QUEUE_IDX_W-1:0] pick_idx;

  // Find the first empty entry
  always_comb begin
    free_idx = '0;
    for (int i = QUEUE_DEPTH - 1; i >= 0; i--) begin
      if (!queue_valid_q[i]) free_idx = QUEUE_IDX_W'(i);
    end
  end

  // Pick a queued word whose bank is not being read
  always_comb begin
    pick_valid = 1'b0;
    pick_idx   = '0;
    for (int i = QUEUE_DEPTH - 1; i >= 0; i--) begin
      if (queue_valid_q[i] && !(rd_valid_q && (queue_bank_q[i] == rd_bank))) begin
        pick_valid = 1'b1;
        pick_idx   = QUEUE_IDX_W'(i);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_valid_q <= '0;
    end else begin
      if (pick_valid) queue_valid_q[pick_idx] <= 1'b0;
      if (wr_valid_i) queue_valid_q[free_idx] <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (wr_valid_i) begin
      queue_addr_q[free_idx] <= wr_addr_i;
      queue_bank_q[free_idx] <= bank_of(wr_addr_i[0], wr_addr_i[4]);
      queue_data_q[free_idx] <= wr_data_i;
      queue_ref_q[free_idx]  <= wr_ref_i;
    end
  end

  // Count how long each queued word has waited, saturating at HOLD_AGE
  localparam int unsigned AGE_W = $clog2(HOLD_AGE + 1);

  logic [AGE_W-1:0] age_q[QUEUE_DEPTH];
  logic [QUEUE_DEPTH-1:0] aged;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < QUEUE_DEPTH; i++) age_q[i] <= '0;
    end else begin
      for (int i = 0; i < QUEUE_DEPTH; i++) begin
        if (wr_valid_i && (free_idx == QUEUE_IDX_W'(i))) age_q[i] <= '0;
        else if (queue_valid_q[i] && !aged[i]) age_q[i] <= age_q[i] + 1'b1;
      end
    end
  end

  for (genvar i = 0; i < QUEUE_DEPTH; i++) begin : g_aged
    assign aged[i] = (age_q[i] == AGE_W'(HOLD_AGE));
  end

  // Close the read port while the queue backs up or a word has waited HOLD_AGE cycles. Reads
  // stop two cycles after the fill reaches HOLD_LEVEL, and a word lands at most every cycle, so
  // the fill stays at or below HOLD_LEVEL + 2.
  logic [FILL_W-1:0] fill;
  logic hold_next;
  logic hold_q;

  always_comb begin
    fill = '0;
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      fill = fill + FILL_W'(queue_valid_q[i]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) hold_q <= 1'b0;
    else hold_q <= hold_next;
  end

  // Give the hold a cycle ahead, so that the reader takes it from a register
  // and no path runs from this port through the reader back to rd_en_i
  assign hold_next = (fill >= FILL_W'(HOLD_LEVEL)) || ((queue_valid_q & aged) != '0);
  assign rd_hold_o = hold_next;

  // Report each word once it is in the store
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      landed_valid_o <= 1'b0;
    end else begin
      landed_valid_o <= pick_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pick_valid) begin
      landed_stg_o <= queue_addr_q[pick_idx][ADDR_W-1:4];
      landed_ref_o <= queue_ref_q[pick_idx];
    end
  end

  // Two banks, so a run of reads in one slot leaves every other cycle free for writes
  logic [BANKS-1:0] bank_en;
  logic [BANKS-1:0] bank_we;
  logic [BANK_ADDR_W-1:0] bank_addr[BANKS];
  logic [STG_WORD_W-1:0] bank_rdata[BANKS];

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    logic bank_read;
    logic bank_write;

    assign bank_read = rd_valid_q && (rd_bank == 1'(b));
    assign bank_write = pick_valid && (queue_bank_q[pick_idx] == 1'(b));
    assign bank_en[b] = bank_read || bank_write;
    assign bank_we[b] = bank_write;
    assign bank_addr[b] = BANK_ADDR_W'((bank_read ? rd_addr_q : queue_addr_q[pick_idx]) >> 1);

    arn_ram_sp #(
        .WORDS(BANK_WORDS),
        .WIDTH(STG_WORD_W)
    ) u_ram (
        .clk_i  (clk_i),
        .en_i   (bank_en[b]),
        .we_i   (bank_we[b]),
        .addr_i (bank_addr[b]),
        .wdata_i(queue_data_q[pick_idx]),
        .rdata_o(bank_rdata[b])
    );
  end

  assign rd_data_o = bank_rdata[rd_bank_q];

`ifndef SYNTHESIS
  if (HOLD_LEVEL + 3 > QUEUE_DEPTH) begin : g_level_check
    $error("arn_fch_store: HOLD_LEVEL must leave three entries of the queue");
  end

  a_queue_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_valid_i |-> !(&queue_valid_q));
  a_queue_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fill <= FILL_W'(HOLD_LEVEL + 2));
  a_hold_respected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hold_q |-> !rd_en_i);
  a_no_read_write_clash :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (bank_we & ~bank_en) == '0);

  // The request reaches its bank one cycle after it is presented and is never displaced by a write
  a_read_registered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_en_i |=> rd_valid_q);
  a_read_granted :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_valid_q |-> bank_en[rd_bank] && !bank_we[rd_bank] &&
      (bank_addr[rd_bank] == BANK_ADDR_W'(rd_addr_q >> 1)));
`endif

endmodule
