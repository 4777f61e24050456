// Ring slot of a logical page

module arn_bt_slot #(
    parameter int unsigned VALUE_W = 16,
    parameter int unsigned RING_W  = 11
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               start_i,
    input  logic [VALUE_W-1:0] value_i,
    input  logic [ RING_W-1:0] ring_len_i,
    output logic               busy_o,
    output logic               done_o,
    output logic [ RING_W-1:0] slot_o
);

  localparam int unsigned STEPS = VALUE_W / 2;
  localparam int unsigned STEP_W = $clog2(STEPS + 1);

  logic busy_q;
  logic [STEP_W-1:0] step_q;
  logic [VALUE_W-1:0] value_q;
  logic [RING_W-1:0] ring_len_q;
  logic [RING_W-1:0] rem_q;

  // Take two quotient bits a cycle, restoring after each compare
  logic [RING_W:0] rem_a;
  logic [RING_W:0] rem_b;
  logic [RING_W-1:0] rem_a_fit;
  logic [RING_W-1:0] rem_b_fit;

  assign rem_a = {rem_q, value_q[VALUE_W-1]};
  assign rem_a_fit = (rem_a >= {1'b0, ring_len_q}) ? RING_W'(rem_a - {1'b0, ring_len_q}) :
      RING_W'(rem_a);
  assign rem_b = {rem_a_fit, value_q[VALUE_W-2]};
  assign rem_b_fit = (rem_b >= {1'b0, ring_len_q}) ? RING_W'(rem_b - {1'b0, ring_len_q}) :
      RING_W'(rem_b);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      step_q <= '0;
      value_q <= '0;
      ring_len_q <= '0;
      rem_q <= '0;
    end else if (start_i) begin
      busy_q <= 1'b1;
      step_q <= '0;
      value_q <= value_i;
      ring_len_q <= ring_len_i;
      rem_q <= '0;
    end else if (busy_q) begin
      rem_q   <= rem_b_fit;
      value_q <= value_q << 2;
      step_q  <= step_q + STEP_W'(1);
      if (step_q == STEP_W'(STEPS - 1)) busy_q <= 1'b0;
    end
  end

  assign busy_o = busy_q;
  assign done_o = busy_q && (step_q == STEP_W'(STEPS - 1));
  assign slot_o = rem_b_fit;

`ifndef SYNTHESIS
  a_even_width :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> (VALUE_W % 2) == 0);
  a_ring_nonzero :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> ring_len_i != '0);
  a_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> !busy_q || done_o);
  a_slot_in_ring :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_o |-> slot_o < ring_len_q);
`endif

endmodule
