// Ring indices, completion credits and interrupts

module arn_cmd_ring #(
    parameter int unsigned RINGS = 4
) (
    input  logic                                                                  clk_i,
    input  logic                                                                  rst_ni,
    input  arn_pkg::ring_cfg_t [              RINGS-1:0]                          ring_cfg_i,
    // A command leaves its ring
    input  logic                                                                  take_i,
    input  logic               [    arn_pkg::RING_W-1:0]                          take_ring_i,
    // A record of the ring is written
    input  logic                                                                  cpl_valid_i,
    input  logic               [    arn_pkg::RING_W-1:0]                          cpl_ring_i,
    input  logic                                                                  cpl_rec_err_i,
    // Descriptor read errors
    input  logic                                                                  fetch_err_valid_i,
    input  logic               [    arn_pkg::RING_W-1:0]                          fetch_err_ring_i,
    input  logic               [arn_pkg::RING_IDX_W-1:0]                          fetch_err_index_i,
    // State
    output logic               [              RINGS-1:0]                          credit_ok_o,
    output logic               [              RINGS-1:0]                          halted_o,
    input  logic               [              RINGS-1:0][arn_pkg::RING_IDX_W-1:0] read_index_i,
    output logic               [              RINGS-1:0][arn_pkg::RING_IDX_W-1:0] take_index_o,
    output logic                                                                  records_idle_o,
    output arn_pkg::ring_sts_t [              RINGS-1:0]                          ring_sts_o,
    output logic               [              RINGS-1:0]                          irq_ring_o,
    output logic                                                                  err_evt_valid_o,
    output arn_pkg::err_evt_t                                                     err_evt_o
);

  import arn_pkg::*;

  localparam int unsigned CREDIT_W = 17;

  logic [RINGS-1:0][RING_IDX_W-1:0] take_index_q;
  logic [RINGS-1:0][RING_IDX_W-1:0] cq_tail_q;
  logic [RINGS-1:0] halted_q;
  logic [RINGS-1:0][STATUS_W-1:0] halt_code_q;
  logic [RINGS-1:0][CREDIT_W-1:0] reserved_q;
  logic [RINGS-1:0] irq_q;
  logic err_valid_q;
  err_evt_t err_q;

  // Count a take a cycle late to keep the counters off the arbitration path
  logic take_q;
  logic [RING_W-1:0] take_ring_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      take_q <= 1'b0;
      take_ring_q <= '0;
    end else begin
      take_q <= take_i;
      take_ring_q <= take_ring_i;
    end
  end

  // A command is taken only with a free record slot: reserved plus unread records below size.
  // The flag is registered for timing and stays low for the ring of a take until the take is
  // counted. Takes are at least two cycles apart, and frees only make the flag late, never
  // wrong.
  logic [RINGS-1:0] credit_ok_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_ok_q <= '0;
    end else begin
      for (int r = 0; r < RINGS; r++) begin
        logic [CREDIT_W-1:0] size;
        logic [CREDIT_W-1:0] used;
        size = CREDIT_W'(1) << ring_cfg_i[r].size_log2;
        used = reserved_q[r] + CREDIT_W'(RING_IDX_W'(cq_tail_q[r] - ring_cfg_i[r].cq_head));
        credit_ok_q[r] <= (used < size) && !(take_i && (take_ring_i == RING_W'(r))) &&
            !(take_q && (take_ring_q == RING_W'(r)));
      end
    end
  end

  assign credit_ok_o = credit_ok_q;

  // Free a record slot a cycle after its completion
  // The completion comes from a port late in the cycle, and the counter's carry chain does not fit
  // behind it. A late free only keeps the credit flag and the idle flag low a cycle longer.
  logic [RINGS-1:0] freed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      freed_q <= '0;
    end else begin
      for (int r = 0; r < RINGS; r++) begin
        freed_q[r] <= cpl_valid_i && (cpl_ring_i == RING_W'(r));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      take_index_q <= '0;
      cq_tail_q <= '0;
      halted_q <= '0;
      halt_code_q <= '0;
      reserved_q <= '0;
      irq_q <= '0;
    end else begin
      for (int r = 0; r < RINGS; r++) begin
        logic take;
        logic done;
        take = take_q && (take_ring_q == RING_W'(r));
        done = cpl_valid_i && (cpl_ring_i == RING_W'(r));
        if (take) take_index_q[r] <= take_index_q[r] + 1'b1;
        if (done) cq_tail_q[r] <= cq_tail_q[r] + 1'b1;
        if (take && !freed_q[r]) reserved_q[r] <= reserved_q[r] + 1'b1;
        else if (freed_q[r] && !take) reserved_q[r] <= reserved_q[r] - 1'b1;
        if (fetch_err_valid_i && (fetch_err_ring_i == RING_W'(r))) begin
          halted_q[r] <= 1'b1;
          halt_code_q[r] <= ST_READ_ERR;
        end
        if (done && cpl_rec_err_i && !halted_q[r]) begin
          halted_q[r] <= 1'b1;
          halt_code_q[r] <= ST_WRITE_ERR;
        end
        if (ring_cfg_i[r].reset_req) begin
          take_index_q[r] <= '0;
          cq_tail_q[r] <= '0;
          halted_q[r] <= 1'b0;
          halt_code_q[r] <= '0;
        end
        // Hold the interrupt low through a reset, because CQ_HEAD is already zero here while
        // CQ_TAIL is cleared only at this edge
        irq_q[r] <= (cq_tail_q[r] != ring_cfg_i[r].cq_head) && !ring_cfg_i[r].reset_req;
      end
    end
  end

  // Report each halt once. A record write error that meets a descriptor read error waits a cycle
  // in its own register, and a ring already halted by a record error reports no second one.
  logic rec_halt;
  logic rec_pend_q;
  logic [RING_W-1:0] rec_pend_ring_q;
  logic [RING_IDX_W-1:0] rec_pend_index_q;

  assign rec_halt = cpl_valid_i && cpl_rec_err_i && !halted_q[cpl_ring_i];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_q <= 1'b0;
      err_q <= '0;
      rec_pend_q <= 1'b0;
      rec_pend_ring_q <= '0;
      rec_pend_index_q <= '0;
    end else begin
      err_valid_q <= fetch_err_valid_i || rec_pend_q || rec_halt;
      if (fetch_err_valid_i) begin
        err_q.bit_index <= 5'(ERR_BIT_RING_HALT);
        err_q.code <= ST_READ_ERR;
        err_q.ring <= fetch_err_ring_i;
        err_q.seq <= '0;
        err_q.opcode <= '0;
        err_q.info <= 32'(fetch_err_index_i);
      end else if (rec_pend_q) begin
        err_q.bit_index <= 5'(ERR_BIT_RING_HALT);
        err_q.code <= ST_WRITE_ERR;
        err_q.ring <= rec_pend_ring_q;
        err_q.seq <= '0;
        err_q.opcode <= '0;
        err_q.info <= 32'(rec_pend_index_q);
      end else if (rec_halt) begin
        err_q.bit_index <= 5'(ERR_BIT_RING_HALT);
        err_q.code <= ST_WRITE_ERR;
        err_q.ring <= cpl_ring_i;
        err_q.seq <= '0;
        err_q.opcode <= '0;
        err_q.info <= 32'(cq_tail_q[cpl_ring_i]);
      end
      if (rec_halt && (fetch_err_valid_i || rec_pend_q)) begin
        rec_pend_q <= 1'b1;
        rec_pend_ring_q <= cpl_ring_i;
        rec_pend_index_q <= cq_tail_q[cpl_ring_i];
      end else if (!fetch_err_valid_i) begin
        rec_pend_q <= 1'b0;
      end
    end
  end

  always_comb begin
    for (int r = 0; r < RINGS; r++) begin
      ring_sts_o[r].sq_head = read_index_i[r];
      ring_sts_o[r].cq_tail = cq_tail_q[r];
      ring_sts_o[r].halted = halted_q[r];
      ring_sts_o[r].halt_code = halt_code_q[r];
    end
  end

  assign halted_o = halted_q;
  assign take_index_o = take_index_q;
  assign records_idle_o = (reserved_q == '0);
  assign irq_ring_o = irq_q;
  assign err_evt_valid_o = err_valid_q;
  assign err_evt_o = err_q;

  // Fields that the fetch side uses
  logic unused_cfg;
  always_comb begin
    unused_cfg = 1'b0;
    for (int r = 0; r < RINGS; r++) begin
      unused_cfg ^= ^{ring_cfg_i[r].enable, ring_cfg_i[r].weight, ring_cfg_i[r].sq_base,
                      ring_cfg_i[r].cq_base, ring_cfg_i[r].sq_tail};
    end
  end

`ifndef SYNTHESIS
  a_halt_reported_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rec_halt && fetch_err_valid_i |-> !rec_pend_q);
  a_credit_never_negative :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cpl_valid_i |=> reserved_q[$past(
      cpl_ring_i
  )] != '0);
  a_takes_spaced :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_i |=> !take_i);
  a_credit_before_take :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_i |-> credit_ok_o[take_ring_i]);
  a_take_counted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_i |-> !take_q);
  for (genvar r = 0; r < RINGS; r++) begin : g_irq_reset
    a_irq_low_after_reset :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        ring_cfg_i[r].reset_req |=> !irq_q[r] && (cq_tail_q[r] == '0));
  end
  a_records_within_ring :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cpl_valid_i |-> RING_IDX_W'(cq_tail_q[cpl_ring_i] - ring_cfg_i[cpl_ring_i].cq_head) <
      (RING_IDX_W'(1) << ring_cfg_i[cpl_ring_i].size_log2));
`endif

endmodule
