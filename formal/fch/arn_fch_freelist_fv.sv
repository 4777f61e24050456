// Formal harness of the staging slot free list

module arn_fch_freelist_fv #(
    parameter int unsigned N = 4
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  take_i,
    input logic                  give_i,
    input logic [$clog2(N)-1:0]  give_id_i
);

  localparam int unsigned ID_W = $clog2(N);
  localparam int unsigned CNT_W = $clog2(N + 1);

  logic avail;
  logic [ID_W-1:0] id;
  logic [CNT_W-1:0] count;

  arn_fch_freelist #(
      .N(N)
  ) u_dut (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .avail_o  (avail),
      .id_o     (id),
      .take_i   (take_i),
      .give_i   (give_i),
      .give_id_i(give_id_i),
      .count_o  (count)
  );

  // Hold reset in the first cycle only
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_ni);
    else assume (rst_ni);
  end

  // Model the owners: a slot is taken only when one is listed, and only an owned slot comes back
  logic [N-1:0] owned_q;

  always_comb begin
    if (take_i) assume (avail);
    if (give_i) assume (owned_q[give_id_i]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owned_q <= '0;
    end else begin
      if (give_i) owned_q[give_id_i] <= 1'b0;
      if (take_i) owned_q[id] <= 1'b1;
    end
  end

  // Exclusive ownership: a slot is never handed to a second owner
  always_comb begin
    if (rst_ni && take_i) assert (!owned_q[id]);
  end

  // Every slot is listed exactly once or owned, and the count is exact
  logic [N-1:0][CNT_W-1:0] listed;

  always_comb begin
    for (int unsigned s = 0; s < N; s++) begin
      listed[s] = '0;
      for (int unsigned k = 0; k < N; k++) begin
        if (k < 32'(u_dut.count_q) &&
            32'(u_dut.ids_q[(32'(u_dut.rd_ptr_q) + k) % N]) == s) begin
          listed[s] = listed[s] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      assert (32'(u_dut.count_q) <= N);
      assert (32'(u_dut.wr_ptr_q) == (32'(u_dut.rd_ptr_q) + 32'(u_dut.count_q)) % N);
      assert (32'(u_dut.count_q) + $countones(owned_q) == N);
      for (int unsigned s = 0; s < N; s++) begin
        assert (32'(listed[s]) + 32'(owned_q[s]) == 1);
      end
    end
  end

endmodule
