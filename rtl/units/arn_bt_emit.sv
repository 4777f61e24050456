// Page-list emission for block-table jobs

module arn_bt_emit #(
    parameter int unsigned USER_W = 17
) (
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    // Job at the head of the emission queue
    input  logic                                         job_valid_i,
    output logic                                         job_pop_o,
    input  logic                [    arn_pkg::JOB_W-1:0] job_slot_i,
    input  logic                [    arn_pkg::ROW_W-1:0] job_row_i,
    input  logic                [  arn_pkg::LPAGE_W-1:0] job_last_i,
    input  logic                                         job_append_i,
    input  logic                                         job_two_pass_i,
    input  arn_pkg::kv_fmt_e                             job_fmt_i,
    input  logic                                         job_tail_valid_i,
    input  logic                [arn_pkg::PAGE_ID_W-1:0] job_tail_i,
    // Lookup results in order
    input  logic                                         res_valid_i,
    output logic                                         res_ready_o,
    input  arn_pkg::bt_entry_t                           res_entry_i,
    input  logic                                         res_err_i,
    input  logic                [            USER_W-1:0] res_user_i,
    // Append decision for the lookup side
    output logic                                         idle_o,
    output logic                                         dec_post_o,
    output logic                                         dec_write_o,
    // Return of an unused admission page
    output logic                                         alloc_req_valid_o,
    input  logic                                         alloc_req_ready_i,
    output arn_pkg::alloc_req_t                          alloc_req_o,
    input  logic                                         alloc_rsp_valid_i,
    output logic                                         alloc_rsp_ready_o,
    // In-flight registration
    output logic                                         hz_reg_valid_o,
    input  logic                                         hz_reg_ready_i,
    output arn_pkg::hz_page_t                            hz_reg_o,
    // Appends
    output logic                                         app_valid_o,
    input  logic                                         app_ready_i,
    output arn_pkg::app_req_t                            app_req_o,
    // Page list
    output logic                                         ref_valid_o,
    input  logic                                         ref_ready_i,
    output arn_pkg::page_ref_t                           ref_o
);

  import arn_pkg::*;

  localparam int unsigned REF_DEPTH = 4;

  typedef enum logic [2:0] {
    B_IDLE,
    B_RES,
    B_REG,
    B_FIN,
    B_DECREF,
    B_DECREF_RSP,
    B_APP,
    B_END
  } emit_state_e;

  emit_state_e emit_q;
  emit_state_e after_q;
  logic epass_q;
  logic [STATUS_W-1:0] status_q;
  logic [PAGE_ID_W-1:0] page_q;
  logic [LPAGE_W-1:0] lpage_q;
  logic [ROW_W-1:0] row_hi_q;
  logic [PAGE_ID_W-1:0] tail_page_q;
  logic ref_in_ready;
  logic ref_push;
  page_ref_t ref_in;
  logic hz_fire;
  logic app_fire;
  logic job_res_fire;

  // Classify a lookup result
  logic [LPAGE_W-1:0] res_lpage;
  logic res_tail;
  logic res_end;
  logic res_ok;
  logic [STATUS_W-1:0] res_status;
  logic [STATUS_W-1:0] tail_status;

  assign res_lpage = res_user_i[LPAGE_W-1:0];
  assign res_tail = (res_lpage == job_last_i);
  assign res_end = (job_append_i && !epass_q) ?
      ((job_last_i == '0) || (!res_tail && (res_lpage == job_last_i - LPAGE_W'(1)))) : res_tail;
  assign res_ok = !res_err_i && res_entry_i.valid && (res_entry_i.lpage_lo == res_lpage[13:0]);
  assign res_status = res_err_i ? ST_READ_ERR : ST_BT_INVALID;

  // A new tail entry must be free, and the admission page must exist
  always_comb begin
    tail_status = ST_OK;
    if (!job_tail_valid_i) tail_status = ST_BT_INVALID;
    else if (res_err_i) tail_status = ST_READ_ERR;
    else if (res_entry_i.valid) tail_status = ST_SEQ_STATE;
  end

  assign job_res_fire = res_valid_i && res_ready_o;

  // A page before the tail goes to hz straight from the result
  logic direct_page;
  logic direct;

  assign direct_page = !res_tail && (status_q == ST_OK) && res_ok;
  assign direct = (emit_q == B_RES) && res_valid_i && direct_page;
  assign hz_fire = hz_reg_valid_o && hz_reg_ready_i;
  assign app_fire = app_valid_o && app_ready_i;
  assign idle_o = (emit_q == B_IDLE);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      emit_q <= B_IDLE;
      after_q <= B_RES;
      epass_q <= 1'b0;
      status_q <= ST_OK;
      page_q <= '0;
      lpage_q <= '0;
      row_hi_q <= '0;
      tail_page_q <= '0;
    end else begin
      unique case (emit_q)
        B_IDLE: begin
          if (job_valid_i) begin
            epass_q  <= 1'b0;
            status_q <= ST_OK;
            emit_q   <= B_RES;
          end
        end

        B_RES: begin
          if (job_res_fire) begin
            page_q   <= res_entry_i.page;
            lpage_q  <= res_lpage;
            row_hi_q <= 5'd31;
            after_q  <= res_end ? B_FIN : B_RES;
            if (res_tail && job_append_i && !epass_q) begin
              // Tail entry of an appending job, checked before any page goes out
              tail_page_q <= job_tail_i;
              if (status_q == ST_OK) status_q <= tail_status;
              if (res_end) emit_q <= B_FIN;
            end else if (res_tail) begin
              tail_page_q <= res_entry_i.page;
              row_hi_q <= job_row_i;
              if ((status_q == ST_OK) && !res_ok) status_q <= res_status;
              if (!epass_q) begin
                emit_q <= B_FIN;
              end else begin
                after_q <= B_END;
                emit_q  <= ((status_q == ST_OK) && res_ok) ? B_REG : B_END;
              end
            end else if ((status_q == ST_OK) && res_ok) begin
              // Registered with hz in the cycle it is taken
              if (res_end) emit_q <= B_FIN;
            end else begin
              if (status_q == ST_OK) status_q <= res_status;
              if (res_end) emit_q <= B_FIN;
            end
          end
        end

        // Register with hz, then hand the reference on
        B_REG: begin
          if (hz_fire) emit_q <= after_q;
        end

        // End of the first pass: settle the append
        B_FIN: begin
          if (job_append_i && (status_q != ST_OK) && job_tail_valid_i) begin
            emit_q <= B_DECREF;
          end else begin
            emit_q <= B_APP;
          end
        end

        B_DECREF: begin
          if (alloc_req_valid_o && alloc_req_ready_i) emit_q <= B_DECREF_RSP;
        end

        B_DECREF_RSP: begin
          if (alloc_rsp_valid_i) emit_q <= B_APP;
        end

        // The tail page goes out only after app holds the gate entry
        B_APP: begin
          if (app_fire) begin
            if (status_q == ST_OK) begin
              page_q   <= tail_page_q;
              lpage_q  <= job_last_i;
              row_hi_q <= job_row_i;
              after_q  <= B_END;
              emit_q   <= B_REG;
            end else begin
              emit_q <= B_END;
            end
          end
        end

        default: begin
          if (ref_in_ready) begin
            if (!epass_q && job_two_pass_i) begin
              epass_q <= 1'b1;
              emit_q  <= B_RES;
            end else begin
              emit_q <= B_IDLE;
            end
          end
        end
      endcase
    end
  end

  assign dec_post_o = (emit_q == B_FIN) && job_append_i;
  assign dec_write_o = (status_q == ST_OK);
  assign job_pop_o = (emit_q == B_END) && ref_in_ready && !(!epass_q && job_two_pass_i);

  // Emission outputs
  assign hz_reg_valid_o = ((emit_q == B_REG) || direct) && ref_in_ready;
  assign hz_reg_o.page = direct ? res_entry_i.page : page_q;
  assign ref_push = hz_fire || ((emit_q == B_END) && ref_in_ready);

  always_comb begin
    ref_in = '0;
    ref_in.job = job_slot_i;
    ref_in.pass = epass_q;
    ref_in.fmt = job_fmt_i;
    if (emit_q == B_END) begin
      ref_in.end_mark = 1'b1;
      ref_in.status   = status_q;
    end else begin
      ref_in.status = ST_OK;
      ref_in.page   = direct ? res_entry_i.page : page_q;
      ref_in.lpage  = direct ? res_lpage : lpage_q;
      ref_in.row_hi = direct ? 5'd31 : row_hi_q;
    end
  end

  arn_fifo #(
      .T    (page_ref_t),
      .DEPTH(REF_DEPTH)
  ) u_ref_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (ref_push),
      .in_ready_o (ref_in_ready),
      .in_data_i  (ref_in),
      .out_valid_o(ref_valid_o),
      .out_ready_i(ref_ready_i),
      .out_data_o (ref_o),
      .count_o    ()
  );

  // Append request, exactly one per job
  assign app_valid_o = (emit_q == B_APP);

  always_comb begin
    app_req_o = '0;
    app_req_o.job = job_slot_i;
    app_req_o.page = tail_page_q;
    app_req_o.row = job_row_i;
    app_req_o.fmt = job_fmt_i;
    app_req_o.drop = (status_q != ST_OK);
  end

  // Unused admission page back to the allocator
  always_comb begin
    alloc_req_o = '0;
    alloc_req_o.op = AL_DECREF;
    alloc_req_o.pool = POOL_GLOBAL;
    alloc_req_o.page = job_tail_i;
  end

  assign alloc_req_valid_o = (emit_q == B_DECREF);
  assign alloc_rsp_ready_o = (emit_q == B_DECREF_RSP);
  assign res_ready_o = (emit_q == B_RES) && (!direct_page || (hz_reg_ready_i && ref_in_ready));

  // Keep the pass bit for the order check
  logic unused;
  assign unused = res_user_i[LPAGE_W];

`ifndef SYNTHESIS
  a_hz_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      hz_reg_valid_o && !hz_reg_ready_i |=> hz_reg_valid_o && $stable(
      hz_reg_o
  ));
  a_app_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      app_valid_o && !app_ready_i |=> app_valid_o && $stable(
      app_req_o
  ));
  a_ref_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ref_valid_o && !ref_ready_i |=> ref_valid_o && $stable(
      ref_o
  ));
  a_ref_pushed_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ref_push |-> ref_in_ready);
  a_result_pass :
  assert property (@(posedge clk_i) disable iff (!rst_ni) job_res_fire |-> res_user_i[LPAGE_W] == epass_q);
  a_append_tail_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      job_res_fire && job_append_i && !epass_q && (status_q == ST_OK) && !res_tail |->
      tail_page_q == job_tail_i);

  // Page references of a pass leave in logical order
  logic [LPAGE_W-1:0] next_lpage_q;
  logic ref_page_fire;
  assign ref_page_fire = ref_valid_o && ref_ready_i && !ref_o.end_mark;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_lpage_q <= '0;
    end else if (ref_valid_o && ref_ready_i) begin
      next_lpage_q <= ref_o.end_mark ? '0 : ref_o.lpage + LPAGE_W'(1);
    end
  end

  a_page_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ref_page_fire |-> ref_o.lpage == next_lpage_q);
  a_live_rows :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ref_page_fire |-> ref_o.row_lo == '0);
  a_one_end_per_pass :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      job_pop_o |-> (emit_q == B_END) && (epass_q == job_two_pass_i));
`endif

endmodule
