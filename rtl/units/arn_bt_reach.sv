// Reach of the block tables for the close walk

module arn_bt_reach #(
    parameter  arn_pkg::cfg_t CFG        = arn_pkg::CFG_DEFAULT,
    localparam int unsigned   LAYOUTS    = 2,
    localparam int unsigned   RING_LEN_W = 11
) (
    input  logic                                              clk_i,
    input  logic                                              rst_ni,
    // Global entry written by a job
    input  logic                                              note_valid_i,
    input  logic [  arn_pkg::SEQ_W-1:0]                       note_seq_i,
    input  logic [  arn_pkg::LPAGE_W:0]                       note_pages_i,
    // OPEN sets the reach of its sequence
    input  logic                                              set_valid_i,
    input  logic [  arn_pkg::SEQ_W-1:0]                       set_seq_i,
    input  logic [  arn_pkg::LPAGE_W:0]                       set_pages_i,
    // FORK gives the child the reach of its parent
    input  logic                                              copy_valid_i,
    input  logic [  arn_pkg::SEQ_W-1:0]                       copy_from_i,
    input  logic [  arn_pkg::SEQ_W-1:0]                       copy_to_i,
    // Global reach of a sequence, a cycle after the query
    input  logic [  arn_pkg::SEQ_W-1:0]                       query_seq_i,
    output logic [  arn_pkg::LPAGE_W:0]                       pages_o,
    // Ring lengths that tables are laid out with
    input  logic [         LAYOUTS-1:0]                       layout_valid_i,
    input  logic [         LAYOUTS-1:0][arn_pkg::LAYER_W-1:0] layout_layer_i,
    input  logic [         LAYOUTS-1:0][      RING_LEN_W-1:0] layout_len_i,
    // Largest ring length of a layer
    input  logic [arn_pkg::LAYER_W-1:0]                       ring_layer_i,
    output logic [      RING_LEN_W-1:0]                       ring_len_o
);

  import arn_pkg::*;

  localparam int unsigned SEQS = 1 << SEQ_W;
  localparam int unsigned CNT_W = LPAGE_W + 1;
  localparam int unsigned MAX_PAGES = 1 << LPAGE_W;
  localparam int unsigned MAX_WINDOW = 32768;
  localparam int unsigned MAX_RING_LEN = (MAX_WINDOW + 31) / 32 + 1;

  // A global table maps no page at or above the largest page count that the OPEN, the FORK's
  // parent or a job of its sequence has given any global table of the sequence. A CLOSE reads up
  // to that count, so an entry left invalid by a failed write does not hide the entries after it.

  // Read for a note or a copy, else for the query
  logic op_valid;
  logic op_copy;
  logic [SEQ_W-1:0] rd_seq;

  assign op_valid = note_valid_i || copy_valid_i;
  assign op_copy  = copy_valid_i;
  assign rd_seq   = copy_valid_i ? copy_from_i : (note_valid_i ? note_seq_i : query_seq_i);

  // Write a cycle later, forwarding the write of the cycle before
  logic op_valid_q;
  logic op_copy_q;
  logic [SEQ_W-1:0] op_rd_seq_q;
  logic [SEQ_W-1:0] op_seq_q;
  logic [CNT_W-1:0] op_pages_q;
  logic wr_valid_q;
  logic [SEQ_W-1:0] wr_seq_q;
  logic [CNT_W-1:0] wr_pages_q;
  logic [CNT_W-1:0] rd_pages;
  logic [CNT_W-1:0] base_pages;
  logic we;
  logic [SEQ_W-1:0] wr_seq;
  logic [CNT_W-1:0] wr_pages;

  arn_ram_1r1w #(
      .WORDS(SEQS),
      .WIDTH(CNT_W)
  ) u_pages (
      .clk_i  (clk_i),
      .we_i   (we),
      .waddr_i(wr_seq),
      .wdata_i(wr_pages),
      .re_i   (1'b1),
      .raddr_i(rd_seq),
      .rdata_o(rd_pages)
  );

  assign base_pages = (wr_valid_q && (wr_seq_q == op_rd_seq_q)) ? wr_pages_q : rd_pages;

  always_comb begin
    we = 1'b0;
    wr_seq = op_seq_q;
    wr_pages = base_pages;
    if (set_valid_i) begin
      we = 1'b1;
      wr_seq = set_seq_i;
      wr_pages = set_pages_i;
    end else if (op_valid_q) begin
      we = 1'b1;
      if (!op_copy_q && (op_pages_q > base_pages)) wr_pages = op_pages_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_valid_q <= 1'b0;
      op_copy_q <= 1'b0;
      op_rd_seq_q <= '0;
      op_seq_q <= '0;
      op_pages_q <= '0;
      wr_valid_q <= 1'b0;
      wr_seq_q <= '0;
      wr_pages_q <= '0;
    end else begin
      op_valid_q <= op_valid;
      op_copy_q <= op_copy;
      op_rd_seq_q <= rd_seq;
      op_seq_q <= copy_valid_i ? copy_to_i : note_seq_i;
      op_pages_q <= note_pages_i;
      wr_valid_q <= we;
      wr_seq_q <= wr_seq;
      wr_pages_q <= wr_pages;
    end
  end

  assign pages_o = base_pages;

  // Largest ring length of each layer since reset
  logic [CFG.MAX_LAYERS-1:0][RING_LEN_W-1:0] ring_max_q;

  for (genvar l = 0; l < CFG.MAX_LAYERS; l++) begin : g_layer
    logic [RING_LEN_W-1:0] ring_next;

    always_comb begin
      ring_next = ring_max_q[l];
      for (int unsigned s = 0; s < LAYOUTS; s++) begin
        if (layout_valid_i[s] && (32'(layout_layer_i[s]) == l) && (layout_len_i[s] > ring_next)) begin
          ring_next = layout_len_i[s];
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) ring_max_q[l] <= '0;
      else ring_max_q[l] <= ring_next;
    end
  end

  assign ring_len_o = (32'(ring_layer_i) < CFG.MAX_LAYERS) ? ring_max_q[ring_layer_i] : '0;

`ifndef SYNTHESIS
  a_one_writer :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(set_valid_i && op_valid_q));
  a_one_op :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(note_valid_i && copy_valid_i));
  a_no_set_op :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(set_valid_i && op_valid));
  a_note_grows :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      op_valid_q && !op_copy_q |-> wr_pages >= op_pages_q);
  a_reach_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) we |-> 32'(wr_pages) <= MAX_PAGES);
  for (genvar s = 0; s < LAYOUTS; s++) begin : g_layout_bound
    a_layout_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        layout_valid_i[s] |-> 32'(layout_len_i[s]) <= MAX_RING_LEN);
  end
  for (genvar l = 0; l < CFG.MAX_LAYERS; l++) begin : g_ring_grows
    a_ring_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(ring_max_q[l]) <= MAX_RING_LEN);
    a_ring_grows :
    assert property (@(posedge clk_i) disable iff (!rst_ni) 1'b1 |=> ring_max_q[l] >= $past(
        ring_max_q[l]
    ));
  end
`endif

endmodule
