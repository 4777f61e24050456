// Entry sequence of a local-layer job

module arn_bt_local (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    // Job
    input  logic                        start_i,
    input  logic [  arn_pkg::POS_W-1:0] pos_i,
    input  logic [  arn_pkg::POS_W-1:0] lo_pos_i,
    input  logic [                 6:0] sinks_i,
    input  logic [                15:0] window_i,
    input  logic [                10:0] ring_len_i,
    output logic                        ready_o,
    output logic                        new_page_o,
    output logic                        tail_sink_o,
    output logic [arn_pkg::LPAGE_W-1:0] tail_entry_o,
    output logic [arn_pkg::LPAGE_W-1:0] tail_lpage_o,
    output logic [                10:0] ring_len_o,
    output logic [                10:0] tail_slot_o,
    // One pass of lookups
    input  logic                        run_i,
    input  logic                        tail_first_i,
    input  logic                        tail_only_i,
    input  logic                        span_i,
    output logic                        acc_valid_o,
    input  logic                        acc_ready_i,
    output logic [arn_pkg::LPAGE_W-1:0] acc_entry_o,
    output logic [arn_pkg::LPAGE_W-1:0] acc_lpage_o,
    output logic                        acc_tail_o,
    output logic                        acc_last_o,
    output logic [  arn_pkg::ROW_W-1:0] acc_row_lo_o,
    output logic [  arn_pkg::ROW_W-1:0] acc_row_hi_o,
    output logic                        pass_done_o
);

  import arn_pkg::*;

  localparam int unsigned RING_LEN_W = 11;
  localparam int unsigned SINK_ENTRY = 1;
  localparam int unsigned RING_ENTRY = 3;

  typedef enum logic [2:0] {
    L_IDLE,
    L_SLOT,
    L_READY,
    L_TAIL,
    L_SINK,
    L_RING
  } local_state_e;

  local_state_e state_q;

  // Job parameters
  logic [POS_W-1:0] pos_q;
  logic below_sinks_q;
  logic new_page_q;
  logic [6:0] sink_end_q;
  logic [1:0] sink_pages_q;
  logic [RING_LEN_W-1:0] ring_len_q;
  logic [ROW_W-1:0] ring_row_lo_q;
  logic [LPAGE_W-1:0] ring_lo_q;
  logic [LPAGE_W-1:0] ring_hi_q;
  logic [RING_LEN_W-1:0] slot_lo_q;
  logic [RING_LEN_W-1:0] tail_slot_q;

  // Compute the sink and window bounds
  logic below_sinks;
  logic [6:0] sink_end;
  logic [POS_W:0] window_top;
  logic [POS_W-1:0] window_lo;
  logic [RING_LEN_W-1:0] ring_len;
  logic new_page;

  assign below_sinks = (pos_i < POS_W'(sinks_i));
  assign sink_end = below_sinks ? 7'(pos_i + POS_W'(1)) : sinks_i;
  // Open the window below the first row of the pass, which is the job's position for one token
  assign window_top = (POS_W + 1)'(lo_pos_i) + (POS_W + 1)'(1);
  assign window_lo = (window_top > (POS_W + 1)'(window_i) + (POS_W + 1)'(sinks_i)) ?
      POS_W'(window_top - (POS_W + 1)'(window_i)) : POS_W'(sinks_i);

  // A chunk's table check spans the ring from its first position instead of a window
  logic [POS_W-1:0] span_lo;

  assign span_lo  = (lo_pos_i > POS_W'(sinks_i)) ? lo_pos_i : POS_W'(sinks_i);
  assign ring_len = ring_len_i;
  assign new_page = (pos_i[ROW_W-1:0] == '0) || (!below_sinks && (pos_i == POS_W'(sinks_i)));

  // Slot of the oldest window page
  logic slot_start;
  logic slot_busy;
  logic slot_done;
  logic [RING_LEN_W-1:0] slot_value;

  assign slot_start = (state_q == L_SLOT) && !slot_busy;

  arn_bt_slot #(
      .VALUE_W(LPAGE_W),
      .RING_W (RING_LEN_W)
  ) u_slot (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .start_i   (slot_start),
      .value_i   (ring_lo_q),
      .ring_len_i(ring_len_q),
      .busy_o    (slot_busy),
      .done_o    (slot_done),
      .slot_o    (slot_value)
  );

  // Slot of the newest page, one wrap past the oldest
  logic [  RING_LEN_W:0] tail_slot_sum;
  logic [RING_LEN_W-1:0] tail_slot;

  assign tail_slot_sum = (RING_LEN_W + 1)'(slot_value) + (RING_LEN_W + 1)'(ring_hi_q - ring_lo_q);
  assign tail_slot = (tail_slot_sum >= (RING_LEN_W + 1)'(ring_len_q)) ?
      RING_LEN_W'(tail_slot_sum - (RING_LEN_W + 1)'(ring_len_q)) : RING_LEN_W'(tail_slot_sum);

  // Item counters of a pass
  logic tail_first_q;
  logic tail_only_q;
  logic [1:0] sink_q;
  logic [LPAGE_W-1:0] page_q;
  logic [RING_LEN_W-1:0] slot_q;
  logic [1:0] sink_count;
  logic ring_any;
  logic [LPAGE_W-1:0] ring_end;
  logic acc_fire;

  assign sink_count = tail_only_q ? '0 : sink_pages_q - 2'(tail_first_q && below_sinks_q);
  assign ring_any   = !tail_only_q && !below_sinks_q && !(tail_first_q && (ring_lo_q == ring_hi_q));
  assign ring_end   = tail_first_q ? ring_hi_q - LPAGE_W'(1) : ring_hi_q;
  assign acc_fire   = acc_valid_o && acc_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= L_IDLE;
      pos_q <= '0;
      below_sinks_q <= 1'b0;
      new_page_q <= 1'b0;
      sink_end_q <= '0;
      sink_pages_q <= '0;
      ring_len_q <= '0;
      ring_row_lo_q <= '0;
      ring_lo_q <= '0;
      ring_hi_q <= '0;
      slot_lo_q <= '0;
      tail_slot_q <= '0;
      tail_first_q <= 1'b0;
      tail_only_q <= 1'b0;
      sink_q <= '0;
      page_q <= '0;
      slot_q <= '0;
    end else if (start_i) begin
      pos_q <= pos_i;
      below_sinks_q <= below_sinks;
      new_page_q <= new_page;
      sink_end_q <= sink_end;
      sink_pages_q <= 2'((sink_end + 7'd31) >> 5);
      ring_len_q <= ring_len;
      ring_row_lo_q <= span_i ? span_lo[ROW_W-1:0] : window_lo[ROW_W-1:0];
      ring_lo_q <= LPAGE_W'((span_i ? span_lo : window_lo) >> 5);
      ring_hi_q <= LPAGE_W'(pos_i >> 5);
      slot_lo_q <= '0;
      tail_slot_q <= '0;
      state_q <= below_sinks ? L_READY : L_SLOT;
    end else begin
      unique case (state_q)
        L_IDLE: ;

        L_SLOT: begin
          if (slot_done) begin
            slot_lo_q <= slot_value;
            tail_slot_q <= tail_slot;
            state_q <= L_READY;
          end
        end

        L_READY: begin
          if (run_i) begin
            tail_first_q <= tail_first_i || tail_only_i;
            tail_only_q <= tail_only_i;
            sink_q <= '0;
            page_q <= ring_lo_q;
            slot_q <= slot_lo_q;
            state_q <= L_TAIL;
            if (!tail_first_i && !tail_only_i) state_q <= (sink_pages_q != '0) ? L_SINK : L_RING;
          end
        end

        L_TAIL: begin
          if (acc_fire) begin
            if (sink_count != '0) state_q <= L_SINK;
            else if (ring_any) state_q <= L_RING;
            else state_q <= L_READY;
          end
        end

        L_SINK: begin
          if (acc_fire) begin
            sink_q <= sink_q + 2'd1;
            if (sink_q + 2'd1 == sink_count) state_q <= ring_any ? L_RING : L_READY;
          end
        end

        default: begin
          if (acc_fire) begin
            page_q <= page_q + LPAGE_W'(1);
            slot_q <= (slot_q + RING_LEN_W'(1) == ring_len_q) ? '0 : slot_q + RING_LEN_W'(1);
            if (page_q == ring_end) state_q <= L_READY;
          end
        end
      endcase
    end
  end

  // Live rows of a sink page and of a ring page
  function automatic logic [ROW_W-1:0] sink_hi(input logic [1:0] sink, input logic [6:0] end_key,
                                               input logic [1:0] pages);
    return (sink + 2'd1 == pages) ? ROW_W'(end_key - 7'd1) : ROW_W'(31);
  endfunction

  logic [LPAGE_W-1:0] tail_lpage;
  logic [LPAGE_W-1:0] tail_entry;
  logic [1:0] tail_sink;

  assign tail_lpage = LPAGE_W'(pos_q >> 5);
  assign tail_sink = tail_lpage[1:0];
  assign tail_entry = below_sinks_q ? LPAGE_W'(SINK_ENTRY) + tail_lpage :
      LPAGE_W'(RING_ENTRY) + LPAGE_W'(tail_slot_q);

  always_comb begin
    acc_valid_o  = 1'b0;
    acc_entry_o  = tail_entry;
    acc_lpage_o  = tail_lpage;
    acc_tail_o   = 1'b0;
    acc_last_o   = 1'b0;
    acc_row_lo_o = '0;
    acc_row_hi_o = pos_q[ROW_W-1:0];
    unique case (state_q)
      L_TAIL: begin
        acc_valid_o = 1'b1;
        acc_tail_o  = 1'b1;
        acc_last_o  = (sink_count == '0) && !ring_any;
        if (!below_sinks_q && (ring_lo_q == ring_hi_q)) acc_row_lo_o = ring_row_lo_q;
      end
      L_SINK: begin
        acc_valid_o  = 1'b1;
        acc_entry_o  = LPAGE_W'(SINK_ENTRY) + LPAGE_W'(sink_q);
        acc_lpage_o  = LPAGE_W'(sink_q);
        acc_tail_o   = below_sinks_q && (sink_q == tail_sink);
        acc_last_o   = (sink_q + 2'd1 == sink_count) && !ring_any;
        acc_row_hi_o = sink_hi(sink_q, sink_end_q, sink_pages_q);
      end
      L_RING: begin
        acc_valid_o  = 1'b1;
        acc_entry_o  = LPAGE_W'(RING_ENTRY) + LPAGE_W'(slot_q);
        acc_lpage_o  = page_q;
        acc_tail_o   = (page_q == ring_hi_q);
        acc_last_o   = (page_q == ring_end);
        acc_row_lo_o = (page_q == ring_lo_q) ? ring_row_lo_q : '0;
        acc_row_hi_o = (page_q == ring_hi_q) ? pos_q[ROW_W-1:0] : ROW_W'(31);
      end
      default: ;
    endcase
  end

  assign pass_done_o = acc_fire && acc_last_o;
  assign ready_o = (state_q == L_READY);
  assign new_page_o = new_page_q;
  assign tail_sink_o = below_sinks_q;
  assign tail_entry_o = tail_entry;
  assign tail_lpage_o = tail_lpage;
  assign ring_len_o = ring_len_q;
  assign tail_slot_o = tail_slot_q;

`ifndef SYNTHESIS
  a_acc_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      acc_valid_o && !acc_ready_i |=> acc_valid_o && $stable(
      acc_entry_o
  ) && $stable(
      acc_lpage_o
  ));
  a_run_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) run_i |-> state_q == L_READY);
  a_start_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      start_i |-> (state_q == L_IDLE) || (state_q == L_READY));
  a_window_in_ring :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (state_q == L_READY) && !below_sinks_q |-> 32'(ring_hi_q - ring_lo_q) < 32'(ring_len_q));
  a_live_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      acc_valid_o |-> acc_row_lo_o <= acc_row_hi_o);
  a_entry_in_ring :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      acc_valid_o && !below_sinks_q && (state_q == L_RING) |->
      32'(acc_entry_o) < 32'(RING_ENTRY) + 32'(ring_len_q));
  a_sink_below_two :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (state_q == L_READY) |-> sink_pages_q <= 2'd2);
`endif

endmodule
