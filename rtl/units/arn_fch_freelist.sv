// Free list of small IDs

module arn_fch_freelist #(
    parameter int unsigned N = 32,
    parameter int unsigned ID_W = (N > 1) ? $clog2(N) : 1,
    localparam int unsigned CNT_W = $clog2(N + 1)
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    output logic             avail_o,
    output logic [ ID_W-1:0] id_o,
    input  logic             take_i,
    input  logic             give_i,
    input  logic [ ID_W-1:0] give_id_i,
    output logic [CNT_W-1:0] count_o
);

  localparam int unsigned PTR_W = (N > 1) ? $clog2(N) : 1;

  logic [ID_W-1:0] ids_q[N];
  logic [PTR_W-1:0] rd_ptr_q;
  logic [PTR_W-1:0] wr_ptr_q;
  logic [CNT_W-1:0] count_q;

  assign avail_o = (count_q != '0);
  assign id_o = ids_q[rd_ptr_q];
  assign count_o = count_q;

  // Hold every ID after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned i = 0; i < N; i++) begin
        ids_q[i] <= ID_W'(i);
      end
      rd_ptr_q <= '0;
      wr_ptr_q <= '0;
      count_q  <= CNT_W'(N);
    end else begin
      if (give_i) begin
        ids_q[wr_ptr_q] <= give_id_i;
        wr_ptr_q <= (wr_ptr_q == PTR_W'(N - 1)) ? '0 : wr_ptr_q + 1'b1;
      end
      if (take_i) begin
        rd_ptr_q <= (rd_ptr_q == PTR_W'(N - 1)) ? '0 : rd_ptr_q + 1'b1;
      end
      count_q <= count_q + CNT_W'(give_i) - CNT_W'(take_i);
    end
  end

`ifndef SYNTHESIS
  // Track which IDs are out
  logic [(1 << ID_W)-1:0] out_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_q <= '0;
    end else begin
      if (take_i) out_q[id_o] <= 1'b1;
      if (give_i) out_q[give_id_i] <= 1'b0;
    end
  end

  a_take_available :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_i |-> avail_o);
  a_give_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      give_i && !take_i |-> count_q < CNT_W'(N));
  a_give_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni) give_i |-> out_q[give_id_i]);
  a_take_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_i |-> !out_q[id_o]);
`endif

endmodule
