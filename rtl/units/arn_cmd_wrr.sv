// Weighted round-robin pick over the rings

module arn_cmd_wrr #(
    parameter int unsigned N = 4
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic [        N-1:0]      req_i,
    input  logic [        N-1:0][3:0] weight_i,
    input  logic                      take_i,
    output logic                      grant_valid_o,
    output logic [$clog2(N)-1:0]      grant_o
);

  localparam int unsigned IDX_W = $clog2(N);

  logic [IDX_W-1:0] last_q;
  logic [3:0] used_q;
  logic [3:0] limit;
  logic stay;
  logic [IDX_W-1:0] next_idx;
  logic next_valid;

  // Weight zero acts as one
  assign limit = (weight_i[last_q] == 4'd0) ? 4'd1 : weight_i[last_q];
  assign stay  = req_i[last_q] && (used_q < limit);

  // First requester after the last winner
  always_comb begin
    next_idx   = last_q;
    next_valid = 1'b0;
    for (int unsigned step = N; step >= 1; step--) begin
      if (req_i[IDX_W'(32'(last_q)+step)]) begin
        next_idx   = IDX_W'(32'(last_q) + step);
        next_valid = 1'b1;
      end
    end
  end

  assign grant_valid_o = stay || next_valid;
  assign grant_o = stay ? last_q : next_idx;

  // Count grants of the current ring
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_q <= IDX_W'(N - 1);
      used_q <= '0;
    end else if (take_i && grant_valid_o) begin
      if (stay) begin
        used_q <= used_q + 1'b1;
      end else begin
        last_q <= next_idx;
        used_q <= 4'd1;
      end
    end
  end

`ifndef SYNTHESIS
  a_grant_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni) grant_valid_o |-> req_i[grant_o]);
  a_work_conserving :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (req_i != '0) |-> grant_valid_o);
`endif

endmodule
