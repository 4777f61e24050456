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

  // Each ring has WEIGHT turns per round, and weight zero acts as one. A ring that cannot take
  // its turn for a few cycles keeps the turns it has left, and a new round starts only when no
  // requesting ring has a turn left.
  logic [IDX_W-1:0] last_q;
  logic [N-1:0][3:0] turns_q;
  logic [N-1:0][3:0] weight_q;
  logic [N-1:0][3:0] weight_in_q;
  logic weight_changed;

  // Take the weights through a register, off the grant path
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) weight_in_q <= '0;
    else weight_in_q <= weight_i;
  end
  logic [N-1:0][3:0] full;
  logic [N-1:0] with_turns;
  logic new_round;
  logic [N-1:0] candidates;
  logic [IDX_W-1:0] next_idx;
  logic next_valid;

  for (genvar r = 0; r < N; r++) begin : g_turns
    assign full[r] = (weight_in_q[r] == 4'd0) ? 4'd1 : weight_in_q[r];
    assign with_turns[r] = req_i[r] && (turns_q[r] != 4'd0);
  end

  // A changed weight ends the round, so no ring keeps turns of its old weight
  assign weight_changed = (weight_q != weight_in_q);
  assign new_round = (with_turns == '0) || weight_changed;
  assign candidates = new_round ? req_i : with_turns;

  // First candidate from the last winner on, so a ring uses its turns back to back
  always_comb begin
    next_idx   = last_q;
    next_valid = 1'b0;
    for (int unsigned step = N; step >= 1; step--) begin
      if (candidates[IDX_W'(32'(last_q)+step)]) begin
        next_idx   = IDX_W'(32'(last_q) + step);
        next_valid = 1'b1;
      end
    end
  end

  assign grant_valid_o = next_valid;
  assign grant_o = next_idx;

  // Count the turns of the round
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_q   <= IDX_W'(N - 1);
      turns_q  <= '0;
      weight_q <= '0;
    end else if (take_i && grant_valid_o) begin
      weight_q <= weight_in_q;
      for (int r = 0; r < N; r++) begin
        if (new_round) turns_q[r] <= full[r] - 4'((IDX_W'(r) == next_idx) ? 1 : 0);
        else if (IDX_W'(r) == next_idx) turns_q[r] <= turns_q[r] - 1'b1;
      end
      // Stay on the winner while it has turns, so its next grant comes first
      last_q <= next_idx - 1'b1;
    end else if (weight_changed) begin
      weight_q <= weight_in_q;
      turns_q  <= '0;
    end
  end

`ifndef SYNTHESIS
  a_grant_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni) grant_valid_o |-> req_i[grant_o]);
  a_work_conserving :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (req_i != '0) |-> grant_valid_o);
  a_turn_spent :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      take_i && grant_valid_o && !new_round |-> turns_q[grant_o] != 4'd0);

  // Count the grants to other rings while each ring requests, with the weights in use unchanged.
  // A waiting ring is granted before the others take two rounds of their turns.
  logic weights_steady;
  logic [N-1:0][7:0] passed_q;
  logic [N-1:0][7:0] passed_bound;

  assign weights_steady = !weight_changed && (weight_i == weight_in_q);

  always_comb begin
    for (int unsigned r = 0; r < N; r++) begin
      passed_bound[r] = '0;
      for (int unsigned q = 0; q < N; q++) begin
        if (q != r) passed_bound[r] = passed_bound[r] + 8'(2) * 8'(full[q]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      passed_q <= '0;
    end else begin
      for (int unsigned r = 0; r < N; r++) begin
        if (!req_i[r] || !weights_steady || (take_i && grant_valid_o && grant_o == IDX_W'(r))) begin
          passed_q[r] <= '0;
        end else if (take_i && grant_valid_o) begin
          passed_q[r] <= passed_q[r] + 1'b1;
        end
      end
    end
  end

  for (genvar r = 0; r < N; r++) begin : g_progress
    a_wait_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni) passed_q[r] <= passed_bound[r]);
  end
`endif

endmodule
