// Formal harness of the ring arbiter

module arn_cmd_wrr_fv #(
    parameter int unsigned N = 4
) (
    input logic                clk_i,
    input logic                rst_ni,
    input logic [N-1:0]        req_i,
    input logic [N-1:0][3:0]   weight_i,
    input logic                take_i,
    input logic [$clog2(N)-1:0] watch_i
);

  localparam int unsigned IDX_W = $clog2(N);

  logic grant_valid;
  logic [IDX_W-1:0] grant;

  arn_cmd_wrr #(
      .N(N)
  ) u_dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (req_i),
      .weight_i     (weight_i),
      .take_i       (take_i),
      .grant_valid_o(grant_valid),
      .grant_o      (grant)
  );

  // Hold reset in the first cycle only
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_ni);
    else assume (rst_ni);
  end

  // Keep the watched ring fixed
  logic [IDX_W-1:0] watch_q;

  always_ff @(posedge clk_i) watch_q <= watch_i;

  always_comb begin
    if (started_q) assume (watch_i == watch_q);
  end

  // Count grants to other rings while the watched ring requests with the weights in use unchanged
  logic steady;
  logic [7:0] others_q;
  logic granted;

  assign steady = (u_dut.weight_q == u_dut.weight_in_q) && (weight_i == u_dut.weight_in_q);
  assign granted = take_i && grant_valid && (grant == watch_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      others_q <= '0;
    end else begin
      if (!req_i[watch_i] || !steady || granted) others_q <= '0;
      else if (take_i && grant_valid) others_q <= others_q + 1'b1;
    end
  end

  // Sum the turns of one round of the other rings
  logic [N-1:0][3:0] full;
  logic [7:0] others_full;
  logic [7:0] others_turns;

  always_comb begin
    others_full  = '0;
    others_turns = '0;
    for (int unsigned r = 0; r < N; r++) begin
      full[r] = (u_dut.weight_in_q[r] == 4'd0) ? 4'd1 : u_dut.weight_in_q[r];
      if (IDX_W'(r) != watch_i) begin
        others_full  = others_full + 8'(full[r]);
        others_turns = others_turns + 8'(u_dut.turns_q[r]);
      end
    end
  end

  // Prove the bound of two rounds of the other rings, with the turns left as its invariant
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      assert (others_q <= 8'(2) * others_full);
      if (others_q != '0) assert (u_dut.weight_q == u_dut.weight_in_q);
      if (u_dut.weight_q == u_dut.weight_in_q) begin
        for (int unsigned r = 0; r < N; r++) assert (u_dut.turns_q[r] <= full[r]);
        if (u_dut.turns_q[watch_i] != 4'd0) assert (others_q + others_turns <= 8'(2) * others_full);
        else assert (others_q + others_turns <= others_full);
      end
    end
  end

endmodule
