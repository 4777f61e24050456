// m_axi_sys multiplexer

module arn_sys_mux #(
    parameter type rd_req_t = arn_pkg::sys_rd_req_t,
    parameter type rd_rsp_t = arn_pkg::sys_rd_rsp_t,
    parameter type wr_req_t = arn_pkg::sys_wr_req_t,
    parameter type wr_rsp_t = arn_pkg::sys_wr_rsp_t,
    parameter type axi_req_t = arn_pkg::sys_axi_req_t,
    parameter type axi_rsp_t = arn_pkg::sys_axi_rsp_t,
    parameter int unsigned RD_N = arn_pkg::SYS_RD_CLIENTS,
    parameter int unsigned WR_N = arn_pkg::SYS_WR_CLIENTS,
    parameter logic [RD_N-1:0] RD_LOW_PRIO = '0,
    parameter logic [RD_N-1:0] RD_HELD = '0,
    parameter logic [RD_N-1:0] RD_LEADS = '0
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                rd_hold_i,
    input  rd_req_t [RD_N-1:0]  rd_req_i,
    output rd_rsp_t [RD_N-1:0]  rd_rsp_o,
    input  wr_req_t [WR_N-1:0]  wr_req_i,
    output wr_rsp_t [WR_N-1:0]  wr_rsp_o,
    output axi_req_t            axi_req_o,
    input  axi_rsp_t            axi_rsp_i
);

  import arn_pkg::*;

  localparam int unsigned RD_IDX_W = $clog2(RD_N > 1 ? RD_N : 2);
  localparam int unsigned WR_IDX_W = $clog2(WR_N > 1 ? WR_N : 2);
  localparam int unsigned W_ORDER_DEPTH = 4;

  // Client read addresses, each behind a skid so that ar_ready is a register
  logic [RD_N-1:0] ar_ask;
  logic [RD_N-1:0] ar_take;
  sys_ax_t [RD_N-1:0] ar_client;

  for (genvar i = 0; i < RD_N; i++) begin : g_ar_in
    arn_skid #(
        .T(sys_ax_t)
    ) u_ar_in (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (rd_req_i[i].ar_valid),
        .in_ready_o (rd_rsp_o[i].ar_ready),
        .in_data_i  (rd_req_i[i].ar),
        .out_valid_o(ar_ask[i]),
        .out_ready_i(ar_take[i]),
        .out_data_o (ar_client[i])
    );
  end

  // Read address arbitration, low-priority clients only when no other asks
  logic ar_hold;
  logic [RD_N-1:0] ar_req;
  logic [RD_N-1:0] ar_req_hi;
  logic [RD_N-1:0] ar_pick;
  logic [RD_N-1:0] ar_grant;
  logic [RD_IDX_W-1:0] ar_idx;
  logic ar_in_ready;
  sys_axi_ax_t ar_in;

  // Keep the held clients off the port while the hold was asserted in the
  // previous cycle, and while a lead client's read still waits here. A
  // client's read reaches the arbiter a cycle after its own port, so the
  // registered hold meets it in the same relation as at that port, and no
  // path runs from the hold input to m_axi_sys. The hold falls once the
  // lead's read has left its own port, which is before it is granted.
  logic hold_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) hold_q <= 1'b0;
    else hold_q <= rd_hold_i;
  end

  assign ar_hold = hold_q || ((ar_ask & RD_LEADS) != '0);
  assign ar_req = ar_ask & ~(RD_HELD & {RD_N{ar_hold}});
  assign ar_req_hi = ar_req & ~RD_LOW_PRIO;
  assign ar_pick = (ar_req_hi != '0) ? ar_req_hi : ar_req;

  arn_rr_arb #(
      .N(RD_N)
  ) u_ar_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (ar_pick),
      .advance_i  (ar_in_ready),
      .grant_o    (ar_grant),
      .grant_idx_o(ar_idx)
  );

  always_comb begin
    ar_in = '0;
    ar_in.id = SYS_ID_W'(ar_idx);
    ar_in.addr = ar_client[ar_idx].addr;
    ar_in.len = ar_client[ar_idx].len;
    ar_in.size = 3'd4;
    ar_in.burst = BURST_INCR;
  end

  assign ar_take = ar_grant & {RD_N{ar_in_ready}};

  // Offer the granted read on the port in the cycle of its grant
  arn_pass_slice #(
      .T(sys_axi_ax_t)
  ) u_ar_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (ar_req != '0),
      .in_ready_o (ar_in_ready),
      .in_data_i  (ar_in),
      .out_valid_o(axi_req_o.ar_valid),
      .out_ready_i(axi_rsp_i.ar_ready),
      .out_data_o (axi_req_o.ar)
  );

  // Open R and B on the first edge after reset. A slice's empty skid would
  // otherwise show ready in reset, which the port rules forbid.
  logic live_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) live_q <= 1'b0;
    else live_q <= 1'b1;
  end

  // Register read data, then route it by ID
  logic r_valid;
  logic r_in_ready;
  logic r_ready;
  sys_axi_r_t r_beat;

  arn_skid #(
      .T(sys_axi_r_t)
  ) u_r_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (axi_rsp_i.r_valid && live_q),
      .in_ready_o (r_in_ready),
      .in_data_i  (axi_rsp_i.r),
      .out_valid_o(r_valid),
      .out_ready_i(r_ready),
      .out_data_o (r_beat)
  );

  assign axi_req_o.r_ready = r_in_ready && live_q;

  logic [RD_IDX_W-1:0] r_idx;
  logic [RD_N-1:0] r_ready_sel;
  assign r_idx = RD_IDX_W'(r_beat.id);

  for (genvar i = 0; i < RD_N; i++) begin : g_rd_rsp
    assign r_ready_sel[i] = (r_idx == RD_IDX_W'(i)) && rd_req_i[i].r_ready;
    assign rd_rsp_o[i].r_valid = r_valid && (r_idx == RD_IDX_W'(i));
    assign rd_rsp_o[i].r.data = r_beat.data;
    assign rd_rsp_o[i].r.resp = r_beat.resp;
    assign rd_rsp_o[i].r.last = r_beat.last;
  end
  assign r_ready = |r_ready_sel;

  // Client write addresses and data, each behind a skid
  logic [WR_N-1:0] aw_ask;
  logic [WR_N-1:0] aw_client_take;
  sys_ax_t [WR_N-1:0] aw_client;
  logic [WR_N-1:0] w_ask;
  logic [WR_N-1:0] w_take;
  sys_w_t [WR_N-1:0] w_client;

  for (genvar i = 0; i < WR_N; i++) begin : g_wr_in
    arn_skid #(
        .T(sys_ax_t)
    ) u_aw_in (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (wr_req_i[i].aw_valid),
        .in_ready_o (wr_rsp_o[i].aw_ready),
        .in_data_i  (wr_req_i[i].aw),
        .out_valid_o(aw_ask[i]),
        .out_ready_i(aw_client_take[i]),
        .out_data_o (aw_client[i])
    );

    arn_skid #(
        .T(sys_w_t)
    ) u_w_in (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (wr_req_i[i].w_valid),
        .in_ready_o (wr_rsp_o[i].w_ready),
        .in_data_i  (wr_req_i[i].w),
        .out_valid_o(w_ask[i]),
        .out_ready_i(w_take[i]),
        .out_data_o (w_client[i])
    );
  end

  // Write address arbitration
  logic [WR_N-1:0] aw_grant;
  logic [WR_IDX_W-1:0] aw_idx;
  logic aw_in_ready;
  logic aw_take;
  logic order_ready;
  sys_axi_ax_t aw_in;

  arn_rr_arb #(
      .N(WR_N)
  ) u_aw_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (aw_ask),
      .advance_i  (aw_take),
      .grant_o    (aw_grant),
      .grant_idx_o(aw_idx)
  );

  always_comb begin
    aw_in = '0;
    aw_in.id = SYS_ID_W'(aw_idx);
    aw_in.addr = aw_client[aw_idx].addr;
    aw_in.len = aw_client[aw_idx].len;
    aw_in.size = 3'd4;
    aw_in.burst = BURST_INCR;
  end

  assign aw_take = (aw_ask != '0) && aw_in_ready && order_ready;
  assign aw_client_take = aw_grant & {WR_N{aw_take}};

  arn_pass_slice #(
      .T(sys_axi_ax_t)
  ) u_aw_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (aw_ask != '0 && order_ready),
      .in_ready_o (aw_in_ready),
      .in_data_i  (aw_in),
      .out_valid_o(axi_req_o.aw_valid),
      .out_ready_i(axi_rsp_i.aw_ready),
      .out_data_o (axi_req_o.aw)
  );

  // Lock W to the order of address grants
  // The burst granted in this cycle sends its data at once when no earlier burst still owes
  // beats, so that its first W beat is offered beside its address. Its data is selected by the
  // grant, apart from the queued bursts' data, which is selected by a register.
  logic [WR_IDX_W-1:0] order_idx;
  logic order_valid;
  logic order_push;
  logic order_pop;
  logic w_lead;
  sys_w_t w_queued;
  sys_w_t w_granted;
  logic w_done;

  arn_fifo #(
      .T    (logic [WR_IDX_W-1:0]),
      .DEPTH(W_ORDER_DEPTH)
  ) u_w_order (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (order_push),
      .in_ready_o (order_ready),
      .in_data_i  (aw_idx),
      .out_valid_o(order_valid),
      .out_ready_i(order_pop),
      .out_data_o (order_idx),
      .count_o    ()
  );

  assign w_lead = !order_valid && aw_take;
  assign w_queued = w_client[order_idx];
  assign w_granted = w_client[aw_idx];
  assign axi_req_o.w_valid = order_valid ? w_ask[order_idx] : (w_lead && w_ask[aw_idx]);
  assign axi_req_o.w = order_valid ? w_queued : w_granted;
  assign w_done = axi_req_o.w_valid && axi_rsp_i.w_ready && axi_req_o.w.last;

  // Queue the granted burst unless it ends in its own grant cycle
  assign order_push = aw_take && !(w_lead && w_done);
  assign order_pop = w_done && order_valid;

  for (genvar i = 0; i < WR_N; i++) begin : g_w_take
    assign w_take[i] = axi_rsp_i.w_ready &&
        (order_valid ? (order_idx == WR_IDX_W'(i)) : (w_lead && (aw_idx == WR_IDX_W'(i))));
  end

  // Register write responses, then route them by ID
  logic b_valid;
  logic b_ready;
  logic b_in_ready;
  sys_axi_b_t b_beat;

  arn_skid #(
      .T(sys_axi_b_t)
  ) u_b_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (axi_rsp_i.b_valid && live_q),
      .in_ready_o (b_in_ready),
      .in_data_i  (axi_rsp_i.b),
      .out_valid_o(b_valid),
      .out_ready_i(b_ready),
      .out_data_o (b_beat)
  );

  assign axi_req_o.b_ready = b_in_ready && live_q;

  logic [WR_IDX_W-1:0] b_idx;
  logic [WR_N-1:0] b_ready_sel;
  assign b_idx = WR_IDX_W'(b_beat.id);

  for (genvar i = 0; i < WR_N; i++) begin : g_wr_rsp
    assign b_ready_sel[i] = (b_idx == WR_IDX_W'(i)) && wr_req_i[i].b_ready;
    assign wr_rsp_o[i].b_valid = b_valid && (b_idx == WR_IDX_W'(i));
    assign wr_rsp_o[i].b_resp = b_beat.resp;
  end
  assign b_ready = |b_ready_sel;

`ifndef SYNTHESIS
  a_r_id_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi_rsp_i.r_valid |-> 32'(axi_rsp_i.r.id) < RD_N);
  a_b_id_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi_rsp_i.b_valid |-> 32'(axi_rsp_i.b.id) < WR_N);
  a_ar_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi_req_o.ar_valid && !axi_rsp_i.ar_ready |=> axi_req_o.ar_valid && $stable(axi_req_o.ar));
  a_w_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi_req_o.w_valid && !axi_rsp_i.w_ready |=> axi_req_o.w_valid && $stable(axi_req_o.w));
  for (genvar i = 0; i < RD_N; i++) begin : g_held_check
    if (RD_HELD[i]) begin : g_held
      a_held_waits :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          ((ar_ask & RD_LEADS) != '0) |-> !ar_take[i]);
      a_held_waits_hold :
      assert property (@(posedge clk_i) disable iff (!rst_ni) hold_q |-> !ar_take[i]);
    end
  end
`endif

endmodule
