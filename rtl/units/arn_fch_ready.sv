// Staging slot ready list in landing order

module arn_fch_ready #(
    parameter int unsigned SLOTS = 32,
    parameter int unsigned END_DEPTH = 16,
    parameter int unsigned WORD_CNT_W = 6,
    localparam int unsigned STG_W = arn_pkg::STG_W
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    // Slot allocation, in page-list order
    input  logic                            alloc_valid_i,
    input  arn_pkg::slot_t                  alloc_i,
    input  logic           [WORD_CNT_W-1:0] alloc_words_i,
    // End of a job pass, after its last slot
    input  logic                            end_valid_i,
    output logic                            end_ready_o,
    input  arn_pkg::slot_t                  end_i,
    // Words written into the stores
    input  logic                            k_landed_i,
    input  logic           [     STG_W-1:0] k_landed_stg_i,
    input  logic                            v_landed_i,
    input  logic           [     STG_W-1:0] v_landed_stg_i,
    // Read errors by slot
    input  logic                            k_err_i,
    input  logic           [     STG_W-1:0] k_err_stg_i,
    input  logic                            v_err_i,
    input  logic           [     STG_W-1:0] v_err_stg_i,
    // Ready slots and end markers to compute
    output logic                            slot_valid_o,
    input  logic                            slot_ready_i,
    output arn_pkg::slot_t                  slot_o
);

  import arn_pkg::*;

  localparam int unsigned GRP_W = $clog2(END_DEPTH + 1) + 1;
  localparam int unsigned IDX_W = $clog2(SLOTS);

  // Slots that landed in the same cycle are ordered by index
  function automatic logic [SLOTS-1:0] below(input int unsigned index);
    logic [SLOTS-1:0] mask;
    for (int unsigned j = 0; j < SLOTS; j++) mask[j] = (j < index);
    return mask;
  endfunction

  // Slot records and state
  slot_t info_q[SLOTS];
  logic [GRP_W-1:0] grp_q[SLOTS];
  logic [WORD_CNT_W-1:0] left_q[SLOTS];
  logic [SLOTS-1:0] pend_q;
  logic [SLOTS-1:0] done_q;
  logic [SLOTS-1:0] err_q;
  logic [SLOTS-1:0][SLOTS-1:0] older_q;
  logic [GRP_W-1:0] alloc_grp_q;
  logic [GRP_W-1:0] hand_grp_q;
  logic [SLOTS-1:0] cur_q;

  // Count words landed this cycle per slot
  logic [SLOTS-1:0][1:0] dec;
  logic [SLOTS-1:0] land;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      dec[s] = 2'(k_landed_i && (k_landed_stg_i == STG_W'(s))) +
          2'(v_landed_i && (v_landed_stg_i == STG_W'(s)));
      land[s] = pend_q[s] && !done_q[s] && (dec[s] != '0) && (left_q[s] == WORD_CNT_W'(dec[s]));
    end
  end

  // Queue end markers
  logic  end_head_valid;
  logic  end_pop;
  slot_t end_head;
  logic  end_push;

  assign end_push = end_valid_i && end_ready_o;

  arn_fifo #(
      .T    (slot_t),
      .DEPTH(END_DEPTH)
  ) u_ends (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (end_valid_i),
      .in_ready_o (end_ready_o),
      .in_data_i  (end_i),
      .out_valid_o(end_head_valid),
      .out_ready_i(end_pop),
      .out_data_o (end_head),
      .count_o    ()
  );

  // Pick the oldest landed slot of the pass being handed over
  logic [SLOTS-1:0] elig;
  logic [SLOTS-1:0] oldest;
  logic [SLOTS-1:0] grp_pend;
  logic pick_valid;
  logic [IDX_W-1:0] pick;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      grp_pend[s] = pend_q[s] && cur_q[s];
      elig[s] = done_q[s] && cur_q[s];
    end
    for (int s = 0; s < SLOTS; s++) begin
      oldest[s] = elig[s] && ((older_q[s] & elig) == '0);
    end
    pick_valid = 1'b0;
    pick = '0;
    for (int s = SLOTS - 1; s >= 0; s--) begin
      if (oldest[s]) begin
        pick_valid = 1'b1;
        pick = IDX_W'(s);
      end
    end
  end

  // Hand over a slot, or the end marker once the pass has no slot left
  logic  slot_valid_q;
  slot_t slot_q;
  logic  pass_err_q;
  logic  out_free;
  logic  take;

  assign out_free = !slot_valid_q || slot_ready_i;
  assign take = pick_valid && out_free;
  assign end_pop = end_head_valid && (grp_pend == '0) && out_free;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_q <= 1'b0;
      pass_err_q   <= 1'b0;
      hand_grp_q   <= '0;
    end else begin
      if (take) begin
        slot_valid_q <= 1'b1;
        pass_err_q   <= pass_err_q || err_q[pick];
      end else if (end_pop) begin
        slot_valid_q <= 1'b1;
        pass_err_q   <= 1'b0;
        hand_grp_q   <= hand_grp_q + 1'b1;
      end else if (slot_ready_i) begin
        slot_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      slot_q <= info_q[pick];
      slot_q.stg <= STG_W'(pick);
    end else if (end_pop) begin
      slot_q <= end_head;
      if ((end_head.status == ST_OK) && pass_err_q) slot_q.status <= ST_READ_ERR;
    end
  end

  assign slot_valid_o = slot_valid_q;
  assign slot_o = slot_q;

  // Allocate, count landed words and age the landed slots. cur_q marks the slots of the pass
  // being handed over, so that no group compare sits in front of the pick.
  logic [GRP_W-1:0] hand_after;
  logic [GRP_W-1:0] hand_next;

  assign hand_after = hand_grp_q + 1'b1;
  assign hand_next  = end_pop ? hand_after : hand_grp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < SLOTS; s++) begin
        left_q[s] <= '0;
        grp_q[s]  <= '0;
      end
      pend_q <= '0;
      done_q <= '0;
      err_q <= '0;
      older_q <= '0;
      alloc_grp_q <= '0;
      cur_q <= '0;
    end else begin
      if (end_push) alloc_grp_q <= alloc_grp_q + 1'b1;
      for (int s = 0; s < SLOTS; s++) begin
        if (alloc_valid_i && (alloc_i.stg == STG_W'(s))) begin
          left_q[s] <= alloc_words_i;
          grp_q[s]  <= alloc_grp_q;
          cur_q[s]  <= (alloc_grp_q == hand_next);
          pend_q[s] <= 1'b1;
          err_q[s]  <= 1'b0;
        end else begin
          if (end_pop) cur_q[s] <= (grp_q[s] == hand_after);
          left_q[s] <= left_q[s] - WORD_CNT_W'(dec[s]);
          if ((k_err_i && (k_err_stg_i == STG_W'(s))) || (v_err_i && (v_err_stg_i == STG_W'(s)))) begin
            err_q[s] <= 1'b1;
          end
        end
        if (take && (pick == IDX_W'(s))) begin
          pend_q[s] <= 1'b0;
          done_q[s] <= 1'b0;
        end else if (land[s]) begin
          done_q[s] <= 1'b1;
        end
        if (land[s]) older_q[s] <= done_q | (land & below(s));
        else older_q[s] <= older_q[s] & ~land;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc_valid_i) info_q[alloc_i.stg] <= alloc_i;
  end

  // The formatter splits call arguments inside properties onto lines of their own, so the checks
  // below are laid out by hand
  // verilog_format: off
`ifndef SYNTHESIS
  a_alloc_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      alloc_valid_i |-> !pend_q[alloc_i.stg] && (dec[alloc_i.stg] == '0) && !alloc_i.end_mark);
  a_alloc_words :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_valid_i |-> alloc_words_i != '0);
  a_k_land_counted :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      k_landed_i |-> pend_q[k_landed_stg_i] && !done_q[k_landed_stg_i] && left_q[k_landed_stg_i] != '0);
  a_v_land_counted :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      v_landed_i |-> pend_q[v_landed_stg_i] && !done_q[v_landed_stg_i] && left_q[v_landed_stg_i] != '0);
  a_one_oldest :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(oldest));
  a_oldest_found :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (elig != '0) |-> pick_valid);
  a_take_landed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take |-> left_q[pick] == '0 && cur_q[pick]);
  a_done_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (done_q & ~pend_q) == '0);
  a_end_marker :
  assert property (@(posedge clk_i) disable iff (!rst_ni) end_valid_i |-> end_i.end_mark);
  a_slot_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      slot_valid_o && !slot_ready_i |=> slot_valid_o && $stable(slot_o));
  for (genvar g = 0; g < SLOTS; g++) begin : g_cur_check
    a_cur_group :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        pend_q[g] |-> cur_q[g] == (grp_q[g] == hand_grp_q));
  end
  // Hand each allocated slot over once, and an end marker only after every slot of its pass
  logic [SLOTS-1:0] handed_q;
  logic [SLOTS-1:0] pass_left;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      handed_q <= '0;
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        if (alloc_valid_i && (alloc_i.stg == STG_W'(s))) handed_q[s] <= 1'b0;
        else if (take && (pick == IDX_W'(s))) handed_q[s] <= 1'b1;
      end
    end
  end

  for (genvar g = 0; g < SLOTS; g++) begin : g_pass_left
    assign pass_left[g] = pend_q[g] && (grp_q[g] == hand_grp_q);
  end

  a_take_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take |-> pend_q[pick] && !handed_q[pick]);
  a_take_in_pass :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take |-> grp_q[pick] == hand_grp_q);
  a_end_after_pass :
  assert property (@(posedge clk_i) disable iff (!rst_ni) end_pop |-> pass_left == '0);
  // Groups alive at once stay within the tag space
  a_groups_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      GRP_W'(alloc_grp_q - hand_grp_q) <= GRP_W'(END_DEPTH));
`endif
// verilog_format: on

endmodule
