// Fall-through slice with registered ready

module arn_pass_slice #(
    parameter type T = logic
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic in_valid_i,
    output logic in_ready_o,
    input  T     in_data_i,
    output logic out_valid_o,
    input  logic out_ready_i,
    output T     out_data_o
);

  T held_q;
  logic held_valid_q;

  // Pass a beat straight through, and keep it when the output stalls, so
  // that a beat once offered stays offered and unchanged
  assign in_ready_o  = !held_valid_q;
  assign out_valid_o = held_valid_q || in_valid_i;
  assign out_data_o  = held_valid_q ? held_q : in_data_i;

  // Track the held beat
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_valid_q <= 1'b0;
    end else if (held_valid_q) begin
      held_valid_q <= !out_ready_i;
    end else begin
      held_valid_q <= in_valid_i && !out_ready_i;
    end
  end

  // Capture a stalled beat
  always_ff @(posedge clk_i) begin
    if (!held_valid_q && in_valid_i && !out_ready_i) begin
      held_q <= in_data_i;
    end
  end

`ifndef SYNTHESIS
  a_out_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_o && !out_ready_i |=> out_valid_o && $stable(out_data_o));
  a_in_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      held_valid_q |-> !in_ready_o);
`endif

endmodule
