// Layout of a local table that OPEN maps

module arn_bt_walk_layout (
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    // Layer and initial length
    input  logic                [                31:0] length_i,
    input  logic                [                 6:0] sinks_i,
    input  logic                [                15:0] window_i,
    input  logic                [                10:0] ring_len_i,
    // Table start and the slot of its first ring page
    input  logic                                       start_i,
    output logic                                       ring_any_o,
    output logic                                       slot_done_o,
    // Segment choice, sink pages then ring pages
    input  logic                                       segment_i,
    output logic                                       more_o,
    // Entry writes of the segment
    input  logic                                       map_i,
    input  logic                                       map_fire_i,
    output logic                                       ring_o,
    output logic                [arn_pkg::LPAGE_W-1:0] entry_o,
    output logic                [                13:0] lpage_lo_o,
    output logic                                       last_o,
    output logic                [                 1:0] chunk_o,
    output arn_pkg::bt_header_t                        header_o
);

  import arn_pkg::*;

  localparam int unsigned CNT_W = LPAGE_W + 1;
  localparam int unsigned RING_LEN_W = 11;
  localparam int unsigned RING_ENTRY = 3;

  // Pages that OPEN maps in a local table
  logic [6:0] sink_end;
  logic [CNT_W-1:0] sink_pages;
  logic [31:0] ring_lo;
  logic tail_page;
  logic ring_any;
  logic [LPAGE_W-1:0] ring_first;
  logic [CNT_W-1:0] ring_pages;

  assign sink_end = (length_i < 32'(sinks_i)) ? 7'(length_i) : sinks_i;
  assign sink_pages = CNT_W'(7'(sink_end + 7'd31) >> 5);
  assign ring_lo = (length_i + 32'd1 > 32'(window_i) + 32'(sinks_i)) ?
      length_i + 32'd1 - 32'(window_i) : 32'(sinks_i);
  // Map the ring page of position n too when the first job cannot start it. With a window of two
  // or more that is already the page of n - 1, so only the empty range of W = 1 grows, and the
  // page count below needs no change because (n - 1) >> 5 is n >> 5 there.
  assign tail_page = (length_i > 32'(sinks_i)) && (length_i[4:0] != '0);
  assign ring_any = (ring_lo < length_i) || tail_page;
  assign ring_first = LPAGE_W'(ring_lo >> 5);
  assign ring_pages = CNT_W'(((length_i - 32'd1) >> 5) - (ring_lo >> 5)) + CNT_W'(1);

  // Slot of the first ring page
  logic slot_busy;
  logic slot_done;
  logic [RING_LEN_W-1:0] slot_value;

  arn_bt_slot #(
      .VALUE_W(LPAGE_W),
      .RING_W (RING_LEN_W)
  ) u_slot (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .start_i   (start_i && ring_any),
      .value_i   (ring_first),
      .ring_len_i(ring_len_i),
      .busy_o    (slot_busy),
      .done_o    (slot_done),
      .slot_o    (slot_value)
  );

  // Segment and entry position
  logic ring_segment_q;
  logic ring_done_q;
  logic sink_done_q;
  logic [LPAGE_W-1:0] map_entry_q;
  logic [LPAGE_W-1:0] map_lpage_q;
  logic [CNT_W-1:0] map_left_q;
  logic [RING_LEN_W-1:0] slot_lo_q;
  logic [RING_LEN_W-1:0] newest_q;
  logic [1:0] newest_hi_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ring_segment_q <= 1'b0;
      ring_done_q <= 1'b0;
      sink_done_q <= 1'b0;
      map_entry_q <= '0;
      map_lpage_q <= '0;
      map_left_q <= '0;
      slot_lo_q <= '0;
      newest_q <= '0;
      newest_hi_q <= '0;
    end else begin
      // Start a table
      if (start_i) begin
        sink_done_q <= (sink_pages == '0);
        ring_done_q <= !ring_any;
        ring_segment_q <= 1'b0;
        newest_q <= '0;
        newest_hi_q <= '0;
      end

      if (slot_done) slot_lo_q <= slot_value;

      // Take the next segment
      if (segment_i) begin
        if (!sink_done_q) begin
          sink_done_q <= 1'b1;
          ring_segment_q <= 1'b0;
          map_left_q <= sink_pages;
          map_entry_q <= LPAGE_W'(1);
          map_lpage_q <= '0;
        end else if (!ring_done_q) begin
          ring_done_q <= 1'b1;
          ring_segment_q <= 1'b1;
          map_left_q <= ring_pages;
          map_entry_q <= LPAGE_W'(RING_ENTRY) + LPAGE_W'(slot_lo_q);
          map_lpage_q <= ring_first;
        end
      end

      // Step to the next entry, wrapping around the ring
      if (map_fire_i) begin
        map_left_q  <= map_left_q - CNT_W'(1);
        map_lpage_q <= map_lpage_q + LPAGE_W'(1);
        map_entry_q <= map_entry_q + LPAGE_W'(1);
        if (ring_segment_q) begin
          newest_q <= RING_LEN_W'(map_entry_q - LPAGE_W'(RING_ENTRY));
          newest_hi_q <= map_lpage_q[15:14];
          if (map_entry_q + LPAGE_W'(1) == LPAGE_W'(RING_ENTRY) + LPAGE_W'(ring_len_i)) begin
            map_entry_q <= LPAGE_W'(RING_ENTRY);
          end
        end
      end
    end
  end

  assign ring_any_o = ring_any;
  assign slot_done_o = slot_done;
  assign more_o = !sink_done_q || !ring_done_q;
  assign ring_o = ring_segment_q;
  assign entry_o = map_entry_q;
  assign lpage_lo_o = map_lpage_q[13:0];
  assign last_o = (map_left_q == CNT_W'(1));
  assign chunk_o = (map_left_q >= CNT_W'(3)) ? 2'd3 : 2'(map_left_q);

  // Build the header
  always_comb begin
    header_o = '0;
    header_o.valid = 1'b1;
    header_o.ring_len = ring_len_i;
    header_o.newest_hi = newest_hi_q;
    header_o.newest = newest_q;
  end

  // Unused fields
  logic unused;
  assign unused = slot_busy;

`ifndef SYNTHESIS
  a_ring_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      map_i && ring_segment_q |->
      32'(map_entry_q) >= RING_ENTRY && 32'(map_entry_q) < RING_ENTRY + 32'(ring_len_i));
  a_sink_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      map_i && !ring_segment_q |-> (map_entry_q == LPAGE_W'(1)) || (map_entry_q == LPAGE_W'(2)));
  a_ring_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      segment_i && !ring_done_q && !sink_done_q |-> 32'(ring_pages) <= 32'(ring_len_i));
  a_map_fire_in_map :
  assert property (@(posedge clk_i) disable iff (!rst_ni) map_fire_i |-> map_i);
  a_tail_page_mapped :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      start_i && tail_page |->
      ring_any && ((ring_lo >> 5) <= (length_i >> 5)) &&
      (LPAGE_W'(32'(ring_first) + 32'(ring_pages) - 32'd1) == LPAGE_W'(length_i >> 5)));
  a_ring_ends_at_n :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      map_fire_i && ring_segment_q && last_o |->
      map_lpage_q == LPAGE_W'((tail_page ? length_i : length_i - 32'd1) >> 5));
  a_ring_no_lap :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      map_fire_i && ring_segment_q |-> 32'(LPAGE_W'(map_lpage_q - ring_first)) < 32'(ring_len_i));
  a_unit_window_one_page :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      start_i && (window_i == 16'd1) |->
      (ring_any == tail_page) && (!ring_any || (ring_pages == CNT_W'(1))));
`endif

endmodule
