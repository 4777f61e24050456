// Register bus port

module arn_csr_bus #(
    parameter type axil_req_t = arn_pkg::axil_req_t,
    parameter type axil_rsp_t = arn_pkg::axil_rsp_t,
    localparam int unsigned SCALE_W = arn_pkg::LAYER_W + arn_pkg::KVH_W
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  logic                                 alive_i,
    // Register bus
    input  axil_req_t                            axil_req_i,
    output axil_rsp_t                            axil_rsp_o,
    // Write, decoded outside
    output logic      [arn_pkg::AXIL_ADDR_W-1:0] wr_addr_o,
    output logic      [                    31:0] wr_data_o,
    output logic      [                     3:0] wr_strb_o,
    input  logic                                 wr_scale_i,
    input  logic                                 wr_shadow_i,
    input  logic                                 commit_hold_i,
    input  logic                                 commit_take_i,
    input  logic                                 shadow_lock_i,
    input  logic                                 act_free_i,
    output logic                                 wr_now_o,
    output logic                                 wr_drop_o,
    output logic                                 wr_idle_o,
    // Read, decoded outside
    output logic      [arn_pkg::AXIL_ADDR_W-1:0] rd_addr_o,
    input  logic                                 rd_scale_i,
    input  logic      [                    31:0] rd_value_i,
    // Shadow scale pairs
    output logic                                 scale_rmw_o,
    output logic                                 scale_re_o,
    output logic      [             SCALE_W-1:0] scale_raddr_o,
    input  logic      [                    63:0] scale_rdata_i,
    output logic                                 scale_we_o,
    output logic      [             SCALE_W-1:0] scale_waddr_o,
    output logic      [                    63:0] scale_wdata_o
);

  import arn_pkg::*;

  typedef enum logic [0:0] {
    WR_IDLE,
    WR_MERGE
  } wr_state_e;

  typedef enum logic [0:0] {
    RD_IDLE,
    RD_WAIT
  } rd_state_e;

  // Write side
  logic aw_full_q;
  logic [AXIL_ADDR_W-1:0] aw_addr_q;
  logic w_full_q;
  logic [31:0] w_data_q;
  logic [3:0] w_strb_q;
  logic b_valid_q;
  wr_state_e wr_state_q;
  logic wr_start;
  logic wr_now;
  logic wr_drop;
  logic scale_rmw;
  logic [SCALE_W-1:0] wr_scale_idx;

  assign wr_scale_idx = aw_addr_q[SCALE_W+2:3];

  // Commit takes precedence over a write that would start in the same cycle, and a
  // snapshot over the active-bank read of a scale write
  assign wr_start = aw_full_q && w_full_q && !b_valid_q && (wr_state_q == WR_IDLE) &&
      !commit_hold_i && !commit_take_i && !(wr_scale_i && !shadow_lock_i && !act_free_i);
  assign wr_drop = wr_start && wr_shadow_i && shadow_lock_i;
  assign wr_now = wr_start && !wr_drop && !wr_scale_i;
  assign scale_rmw = wr_start && !wr_drop && wr_scale_i;

  // Accept address and data
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_full_q <= 1'b0;
      w_full_q  <= 1'b0;
      aw_addr_q <= '0;
      w_data_q  <= '0;
      w_strb_q  <= '0;
    end else begin
      if (axil_req_i.aw_valid && axil_rsp_o.aw_ready) begin
        aw_full_q <= 1'b1;
        aw_addr_q <= axil_req_i.aw_addr;
      end else if (wr_start) begin
        aw_full_q <= 1'b0;
      end
      if (axil_req_i.w_valid && axil_rsp_o.w_ready) begin
        w_full_q <= 1'b1;
        w_data_q <= axil_req_i.w_data;
        w_strb_q <= axil_req_i.w_strb;
      end else if (wr_start) begin
        w_full_q <= 1'b0;
      end
    end
  end

  // Scale writes read the old pair first because the RAM has no byte mask
  logic [SCALE_W-1:0] merge_idx_q;
  logic merge_half_q;
  logic [31:0] merge_data_q;
  logic [3:0] merge_strb_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_state_q <= WR_IDLE;
      b_valid_q <= 1'b0;
      merge_idx_q <= '0;
      merge_half_q <= 1'b0;
      merge_data_q <= '0;
      merge_strb_q <= '0;
    end else begin
      if (b_valid_q && axil_req_i.b_ready) b_valid_q <= 1'b0;
      unique case (wr_state_q)
        WR_IDLE: begin
          if (scale_rmw) begin
            wr_state_q   <= WR_MERGE;
            merge_idx_q  <= wr_scale_idx;
            merge_half_q <= aw_addr_q[2];
            merge_data_q <= w_data_q;
            merge_strb_q <= w_strb_q;
          end else if (wr_start) begin
            b_valid_q <= 1'b1;
          end
        end
        WR_MERGE: begin
          wr_state_q <= WR_IDLE;
          b_valid_q  <= 1'b1;
        end
        default: wr_state_q <= WR_IDLE;
      endcase
    end
  end

  // Merge the written bytes into the half of the pair
  always_comb begin
    scale_wdata_o = scale_rdata_i;
    for (int b = 0; b < 4; b++) begin
      if (merge_strb_q[b] && merge_half_q) scale_wdata_o[32+8*b+:8] = merge_data_q[8*b+:8];
      if (merge_strb_q[b] && !merge_half_q) scale_wdata_o[8*b+:8] = merge_data_q[8*b+:8];
    end
  end

  assign scale_we_o = (wr_state_q == WR_MERGE);
  assign scale_waddr_o = merge_idx_q;

  // Read side
  logic ar_full_q;
  logic [AXIL_ADDR_W-1:0] ar_addr_q;
  logic r_valid_q;
  logic [31:0] r_data_q;
  rd_state_e rd_state_q;
  logic rd_go;
  logic rd_scale_go;
  logic rd_half_q;

  assign rd_go = ar_full_q && !r_valid_q && (rd_state_q == RD_IDLE);

  // The write merge owns the shadow read port when both ask
  assign rd_scale_go = rd_go && rd_scale_i && !scale_rmw;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_full_q  <= 1'b0;
      ar_addr_q  <= '0;
      r_valid_q  <= 1'b0;
      r_data_q   <= '0;
      rd_state_q <= RD_IDLE;
      rd_half_q  <= 1'b0;
    end else begin
      if (axil_req_i.ar_valid && axil_rsp_o.ar_ready) begin
        ar_full_q <= 1'b1;
        ar_addr_q <= axil_req_i.ar_addr;
      end
      if (r_valid_q && axil_req_i.r_ready) r_valid_q <= 1'b0;
      unique case (rd_state_q)
        RD_IDLE: begin
          if (rd_scale_go) begin
            rd_state_q <= RD_WAIT;
            rd_half_q  <= ar_addr_q[2];
          end else if (rd_go && !rd_scale_i) begin
            ar_full_q <= 1'b0;
            r_valid_q <= 1'b1;
            r_data_q  <= rd_value_i;
          end
        end
        RD_WAIT: begin
          rd_state_q <= RD_IDLE;
          ar_full_q  <= 1'b0;
          r_valid_q  <= 1'b1;
          r_data_q   <= rd_half_q ? scale_rdata_i[63:32] : scale_rdata_i[31:0];
        end
        default: rd_state_q <= RD_IDLE;
      endcase
    end
  end

  // Shadow read port
  assign scale_re_o = scale_rmw || rd_scale_go;
  assign scale_raddr_o = scale_rmw ? wr_scale_idx : ar_addr_q[SCALE_W+2:3];

  always_comb begin
    axil_rsp_o = '0;
    axil_rsp_o.aw_ready = alive_i && !aw_full_q;
    axil_rsp_o.w_ready = alive_i && !w_full_q;
    axil_rsp_o.b_valid = b_valid_q;
    axil_rsp_o.b_resp = RESP_OKAY;
    axil_rsp_o.ar_ready = alive_i && !ar_full_q;
    axil_rsp_o.r_valid = r_valid_q;
    axil_rsp_o.r_data = r_data_q;
    axil_rsp_o.r_resp = RESP_OKAY;
  end

  assign wr_addr_o = aw_addr_q;
  assign wr_data_o = w_data_q;
  assign wr_strb_o = w_strb_q;
  assign wr_now_o = wr_now;
  assign wr_drop_o = wr_drop;
  assign wr_idle_o = (wr_state_q == WR_IDLE);
  assign rd_addr_o = ar_addr_q;
  assign scale_rmw_o = scale_rmw;

`ifndef SYNTHESIS
  a_b_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axil_rsp_o.b_valid && !axil_req_i.b_ready |=> axil_rsp_o.b_valid);
  a_r_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axil_rsp_o.r_valid && !axil_req_i.r_ready |=> axil_rsp_o.r_valid);
  a_r_data_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axil_rsp_o.r_valid && !axil_req_i.r_ready |=> $stable(
      axil_rsp_o.r_data
  ));
  a_commit_beats_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) commit_take_i |-> !wr_start);
`endif

endmodule
