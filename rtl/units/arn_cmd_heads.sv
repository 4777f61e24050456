// Descriptor buffers of the rings

module arn_cmd_heads #(
    parameter int unsigned RINGS = 4,
    parameter int unsigned DEPTH = 16,
    localparam int unsigned OCC_W = $clog2(DEPTH + 2)
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic           [RINGS-1:0]            flush_i,
    // Descriptors that landed
    input  logic                                  push_i,
    input  logic           [$clog2(RINGS)-1:0]    push_ring_i,
    input  arn_pkg::desc_t                        push_data_i,
    // Ring heads
    output logic           [RINGS-1:0]            head_valid_o,
    output arn_pkg::desc_t [RINGS-1:0]            head_o,
    input  logic           [RINGS-1:0]            head_pop_i,
    // Descriptors held per ring, head included
    output logic           [RINGS-1:0][OCC_W-1:0] occupied_o
);

  import arn_pkg::*;

  localparam int unsigned RING_IDX = $clog2(RINGS);
  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned CNT_W = $clog2(DEPTH + 1);
  localparam int unsigned WORDS = RINGS * DEPTH;
  localparam int unsigned ADDR_W_RAM = $clog2(WORDS);
  // The reserved bytes are ignored, so they are not stored
  localparam int unsigned STORE_W = $bits(desc_t) - DESC_RESERVED_W;

  logic [RINGS-1:0] head_valid_q;
  desc_t [RINGS-1:0] head_q;
  logic [RINGS-1:0][CNT_W-1:0] count_q;
  logic [RINGS-1:0][PTR_W-1:0] wr_ptr_q;
  logic [RINGS-1:0][PTR_W-1:0] rd_ptr_q;
  logic [RINGS-1:0] refill_q;

  // Load an empty head straight from the landing descriptor when nothing is queued before it
  logic [RINGS-1:0] head_free;
  logic bypass;
  logic ram_we;

  for (genvar r = 0; r < RINGS; r++) begin : g_free
    assign head_free[r] = !head_valid_q[r] || head_pop_i[r];
  end

  assign bypass = push_i && head_free[push_ring_i] && (count_q[push_ring_i] == '0) &&
      !refill_q[push_ring_i];
  assign ram_we = push_i && !bypass;

  // Refill one head a cycle from the RAM, lowest ring first
  // Only a head that is already empty is refilled, so a pop shows a cycle later and the RAM's
  // read address comes from registers alone. A refill still lands well within the cycles that
  // admission takes for one descriptor.
  logic [RINGS-1:0] need;
  logic refill;
  logic [RING_IDX-1:0] refill_ring;

  always_comb begin
    refill = 1'b0;
    refill_ring = '0;
    for (int r = RINGS - 1; r >= 0; r--) begin
      need[r] = !head_valid_q[r] && (count_q[r] != '0) && !refill_q[r] && !flush_i[r];
      if (need[r]) begin
        refill = 1'b1;
        refill_ring = RING_IDX'(r);
      end
    end
  end

  logic [STORE_W-1:0] ram_rdata;

  arn_ram_1r1w #(
      .WORDS(WORDS),
      .WIDTH(STORE_W)
  ) u_ram (
      .clk_i  (clk_i),
      .we_i   (ram_we),
      .waddr_i(ADDR_W_RAM'({push_ring_i, wr_ptr_q[push_ring_i]})),
      .wdata_i(push_data_i[STORE_W-1:0]),
      .re_i   (refill),
      .raddr_i(ADDR_W_RAM'({refill_ring, rd_ptr_q[refill_ring]})),
      .rdata_o(ram_rdata)
  );

  // Track pointers, counts and heads
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_valid_q <= '0;
      count_q <= '0;
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      refill_q <= '0;
    end else begin
      refill_q <= '0;
      if (refill) begin
        refill_q[refill_ring] <= 1'b1;
      end
      for (int r = 0; r < RINGS; r++) begin
        logic wr;
        logic rd;
        wr = ram_we && (push_ring_i == RING_IDX'(r));
        rd = refill && (refill_ring == RING_IDX'(r));
        if (head_pop_i[r]) head_valid_q[r] <= 1'b0;
        if (bypass && (push_ring_i == RING_IDX'(r))) head_valid_q[r] <= 1'b1;
        if (refill_q[r]) head_valid_q[r] <= 1'b1;
        if (wr) wr_ptr_q[r] <= wr_ptr_q[r] + 1'b1;
        if (rd) rd_ptr_q[r] <= rd_ptr_q[r] + 1'b1;
        count_q[r] <= count_q[r] + CNT_W'(wr) - CNT_W'(rd);
        if (flush_i[r]) begin
          head_valid_q[r] <= 1'b0;
          count_q[r] <= '0;
          wr_ptr_q[r] <= '0;
          rd_ptr_q[r] <= '0;
          refill_q[r] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int r = 0; r < RINGS; r++) begin
      if (bypass && (push_ring_i == RING_IDX'(r))) head_q[r] <= push_data_i;
      if (refill_q[r]) head_q[r] <= {DESC_RESERVED_W'(0), ram_rdata};
    end
  end

  for (genvar r = 0; r < RINGS; r++) begin : g_out
    assign head_valid_o[r] = head_valid_q[r];
    assign head_o[r] = head_q[r];
    assign occupied_o[r] = OCC_W'(head_valid_q[r]) + OCC_W'(count_q[r]) + OCC_W'(refill_q[r]);
  end

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ram_we |-> count_q[push_ring_i] < CNT_W'(DEPTH));
  a_pop_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (head_pop_i & ~head_valid_q) == '0);
  a_refill_lands_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      refill_q != '0 |-> (refill_q & head_valid_q & ~head_pop_i) == '0);
  a_one_refill :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(refill_q));
  a_bypass_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      bypass |-> count_q[push_ring_i] == '0);
`endif

endmodule
