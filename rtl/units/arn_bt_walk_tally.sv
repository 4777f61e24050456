// Page counts and record of a walk

module arn_bt_walk_tally (
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    // Command
    input  logic                                        clear_i,
    input  arn_pkg::bt_op_e                             op_i,
    input  logic                [  arn_pkg::RING_W-1:0] ring_i,
    input  logic                [   arn_pkg::SEQ_W-1:0] seq_i,
    input  logic                [arn_pkg::STATUS_W-1:0] status_i,
    input  logic                                        wr_err_i,
    // Counted events
    input  logic                                        map_i,
    input  logic                                        free_i,
    input  logic                                        lost_i,
    input  logic                                        drawn_i,
    input  logic                [                  1:0] drawn_count_i,
    input  logic                                        ring_add_i,
    input  logic                [                 10:0] ring_add_count_i,
    // Record
    input  logic                                        done_i,
    output arn_pkg::ctrl_done_t                         info_o
);

  import arn_pkg::*;

  logic [15:0] mapped_q;
  logic [15:0] freed_q;
  logic [RES_W-1:0] ring_pages_q;
  logic [RES_W-1:0] hold_drawn_q;
  logic [15:0] lost_q;

  // Count the pages of the command
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mapped_q <= '0;
      freed_q <= '0;
      ring_pages_q <= '0;
      hold_drawn_q <= '0;
      lost_q <= '0;
    end else if (clear_i) begin
      mapped_q <= '0;
      freed_q <= '0;
      ring_pages_q <= '0;
      hold_drawn_q <= '0;
      lost_q <= '0;
    end else begin
      if (map_i) mapped_q <= mapped_q + 16'd1;
      if (free_i) freed_q <= freed_q + 16'd1;
      if (lost_i) lost_q <= lost_q + 16'd1;
      if (drawn_i) hold_drawn_q <= hold_drawn_q + RES_W'(drawn_count_i);
      if (ring_add_i) ring_pages_q <= ring_pages_q + RES_W'(ring_add_count_i);
    end
  end

  // Fill the record
  always_comb begin
    info_o = '0;
    info_o.ring = ring_i;
    info_o.seq = seq_i;
    info_o.opcode = (op_i == BT_OPEN) ? OP_OPEN : ((op_i == BT_CLOSE) ? OP_CLOSE : OP_FORK);
    info_o.status = status_i;
    // A failed fill of a line that the walk only writes is not reported, because an entry write
    // carries its own 4 bytes alone and needs no read
    if ((status_i == ST_OK) && wr_err_i) info_o.status = ST_WRITE_ERR;
    if (op_i == BT_CLOSE) info_o.ring_pages = ring_pages_q;
    // A page released after its entry write failed stays counted as drawn. Its DECREF has already
    // put it back in the free pool, so cmd must not return it to the pool a second time.
    if (op_i == BT_OPEN) info_o.hold_drawn = hold_drawn_q;
    // Leave out the pages whose entry writes failed
    if ((op_i == BT_CLOSE) || (op_i == BT_FORK)) begin
      info_o.pages = freed_q - lost_q;
    end else if (status_i == ST_OK) begin
      info_o.pages = mapped_q - lost_q;
    end
  end

`ifndef SYNTHESIS
  a_lost_counted :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      done_i |-> lost_q <= ((op_i == BT_OPEN) ? mapped_q : freed_q));
`endif

endmodule
