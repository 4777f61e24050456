// Descriptor fetch from the submission rings

module arn_cmd_fetch #(
    parameter type sys_rd_req_t = arn_pkg::sys_rd_req_t,
    parameter type sys_rd_rsp_t = arn_pkg::sys_rd_rsp_t,
    parameter int unsigned DEPTH = 64,
    parameter int unsigned BURSTS = 32
) (
    input  logic                                                                  clk_i,
    input  logic                                                                  rst_ni,
    input  logic                                                                  enable_i,
    input  arn_pkg::ring_cfg_t [                    3:0]                          ring_cfg_i,
    input  logic               [                    3:0]                          halted_i,
    // Descriptor reads
    output sys_rd_req_t                                                           sys_rd_req_o,
    input  sys_rd_rsp_t                                                           sys_rd_rsp_i,
    // Ring heads
    output logic               [                    3:0]                          head_valid_o,
    output arn_pkg::desc_t     [                    3:0]                          head_o,
    input  logic               [                    3:0]                          head_pop_i,
    // Read errors
    output logic                                                                  err_valid_o,
    output logic               [    arn_pkg::RING_W-1:0]                          err_ring_o,
    output logic               [arn_pkg::RING_IDX_W-1:0]                          err_index_o,
    // Descriptors read into the engine, per ring
    output logic               [                    3:0][arn_pkg::RING_IDX_W-1:0] read_index_o,
    output logic                                                                  idle_o
);

  import arn_pkg::*;

  localparam int unsigned RINGS = 4;
  localparam int unsigned BEATS = 4;
  localparam int unsigned OCC_W = $clog2(DEPTH + 2);
  localparam int unsigned HOLD_W = OCC_W + 1;
  localparam int unsigned CAPACITY = DEPTH + 1;
  localparam int unsigned MAX_BURST = 4;
  localparam int unsigned SIZE_W = 13;
  localparam int unsigned GEN_W = 2;
  localparam int unsigned SLOT_TOP = 6 + SIZE_W;

  // A ring reset steps the ring's generation, and bursts of an older one land unused
  typedef struct packed {
    logic [RING_W-1:0] ring;
    logic [GEN_W-1:0] gen;
    logic [RING_IDX_W-1:0] start;
    logic [2:0] count;
  } burst_t;

  // Per ring room, pending work and distance to the ring end
  logic [RINGS-1:0][RING_IDX_W-1:0] fetch_ptr_q;
  logic [RINGS-1:0][GEN_W-1:0] gen_q;
  logic [RINGS-1:0] dead_q;
  logic [RINGS-1:0][HOLD_W-1:0] asked_q;
  logic [RINGS-1:0][OCC_W-1:0] occupied;
  logic [RINGS-1:0] fifo_push;
  logic stale;
  logic [RINGS-1:0][2:0] burst_count;
  logic [RINGS-1:0][2:0] burst_count_q;
  logic [RINGS-1:0][ADDR_W-1:0] burst_addr_q;
  logic [RINGS-1:0] want;
  logic [RINGS-1:0] want_q;
  logic pick_valid;
  logic [RING_W-1:0] pick;
  logic ar_load;

  // Hold one round of turns per ring, registered because WEIGHT changes only under software
  // control and a change taking a cycle longer is harmless
  logic [RINGS-1:0][HOLD_W-1:0] limit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      limit_q <= '0;
    end else begin
      for (int r = 0; r < RINGS; r++) begin
        logic [HOLD_W-1:0] limit;
        limit = HOLD_W'(MAX_BURST) * ((ring_cfg_i[r].weight == 4'd0) ? HOLD_W'(1) :
                                                                         HOLD_W'(ring_cfg_i[r].weight));
        limit_q[r] <= (limit > HOLD_W'(CAPACITY)) ? HOLD_W'(CAPACITY) : limit;
      end
    end
  end

  // Step each fetch pointer by every burst size
  // The doorbell check and the pointer update both select from these, so neither waits for an
  // adder behind a late select.
  logic [RINGS-1:0][MAX_BURST:0][RING_IDX_W-1:0] ptr_step;

  always_comb begin
    for (int r = 0; r < RINGS; r++) begin
      for (int k = 0; k <= MAX_BURST; k++) begin
        ptr_step[r][k] = fetch_ptr_q[r] + RING_IDX_W'(k);
      end
    end
  end

  // Size and place each ring's next burst a cycle ahead, then gate it by halt and reset. Room
  // counts every descriptor asked for and not yet taken, so several bursts of a ring can be in
  // flight at once. A ring holds at most one round of its turns (four descriptors per unit of
  // WEIGHT), so the descriptors read follow the weights also while dispatch is the bottleneck.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      want_q <= '0;
      burst_count_q <= '0;
      burst_addr_q <= '0;
    end else begin
      for (int r = 0; r < RINGS; r++) begin
        logic [2:0] unfetched;
        logic [SIZE_W-1:0] size;
        logic [SIZE_W-1:0] slot;
        logic [SIZE_W-1:0] to_end;
        logic [2:0] count;
        logic [HOLD_W-1:0] room;
        logic [6:0] to_page;
        logic [ADDR_W-1:0] addr;
        logic carry;
        logic ones_below;
        logic [SIZE_W-1:0] addr_low;
        logic [ADDR_W-SLOT_TOP-1:0] addr_high;

        size   = SIZE_W'(1) << ring_cfg_i[r].size_log2;
        slot   = SIZE_W'(fetch_ptr_q[r]) & (size - 1'b1);
        to_end = size - slot;
        room   = (asked_q[r] < limit_q[r]) ? limit_q[r] - asked_q[r] : '0;
        count  = (room > HOLD_W'(MAX_BURST)) ? 3'(MAX_BURST) : 3'(room);
        if (to_end < SIZE_W'(count)) count = 3'(to_end);
        // Add the slot offset in the low bits and select the carried high bits
        {carry, addr_low} = {1'b0, ring_cfg_i[r].sq_base[SLOT_TOP-1:6]} + {1'b0, slot};
        // Flip each high bit whose lower bits are all ones, so the carry meets one gate a bit
        ones_below = 1'b1;
        for (int b = 0; b < ADDR_W - SLOT_TOP; b++) begin
          addr_high[b] = ring_cfg_i[r].sq_base[SLOT_TOP+b] ^ (carry && ones_below);
          ones_below   = ones_below && ring_cfg_i[r].sq_base[SLOT_TOP+b];
        end
        addr = {addr_high, addr_low, ring_cfg_i[r].sq_base[5:0]};
        // Stop at a 4 KB boundary
        to_page = 7'd64 - 7'(addr[11:6]);
        if (to_page < 7'(count)) count = 3'(to_page);
        // Compare the doorbell with the pointer steps instead of subtracting
        // SQ_TAIL arrives straight from the register port, late in the cycle, so only equality
        // tests follow it. A tail more than a burst ahead counts as a full burst.
        unfetched = 3'(MAX_BURST);
        for (int k = MAX_BURST - 1; k >= 0; k--) begin
          if (ring_cfg_i[r].sq_tail == ptr_step[r][k]) unfetched = 3'(k);
        end
        if (unfetched < count) count = unfetched;
        burst_count_q[r] <= count;
        burst_addr_q[r] <= addr;
        want_q[r] <= enable_i && ring_cfg_i[r].enable && (count != 3'd0) &&
            !ring_cfg_i[r].reset_req && !(ar_load && (pick == RING_W'(r)));
      end
    end
  end

  always_comb begin
    for (int r = 0; r < RINGS; r++) begin
      burst_count[r] = burst_count_q[r];
      want[r] = want_q[r] && !dead_q[r] && !halted_i[r] && !ring_cfg_i[r].reset_req;
    end
  end

  // Pick a ring by weight
  logic [RINGS-1:0][3:0] weights;
  logic ar_valid_q;
  sys_ax_t ar_q;
  logic out_ready;
  burst_t in_burst;
  burst_t out_burst;
  logic out_valid;
  logic out_pop;

  for (genvar r = 0; r < RINGS; r++) begin : g_weight
    assign weights[r] = ring_cfg_i[r].weight;
  end

  arn_cmd_wrr #(
      .N(RINGS)
  ) u_wrr (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (want),
      .weight_i     (weights),
      .take_i       (ar_load),
      .grant_valid_o(pick_valid),
      .grant_o      (pick)
  );

  // Keep the bursts in flight in issue order
  assign ar_load = pick_valid && !ar_valid_q && out_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q <= 1'b0;
      ar_q <= '0;
    end else if (ar_load) begin
      ar_valid_q <= 1'b1;
      ar_q.addr  <= burst_addr_q[pick];
      ar_q.len   <= 8'((32'(burst_count[pick]) * BEATS) - 1);
    end else if (ar_valid_q && sys_rd_rsp_i.ar_ready) begin
      ar_valid_q <= 1'b0;
    end
  end

  assign in_burst.ring  = pick;
  assign in_burst.gen   = gen_q[pick];
  assign in_burst.start = fetch_ptr_q[pick];
  assign in_burst.count = burst_count[pick];

  // Keep the oldest burst in a register ahead of the queue
  // The landing check runs from the burst through its generation to the ring buffers, and a read
  // through the queue's multiplexer does not fit in front of it. A burst reaches the register in
  // the cycle after its issue, as it would reach the head of the queue.
  logic   queue_valid;
  logic   queue_in_valid;
  logic   queue_pop;
  logic   front_load;
  logic   front_valid_q;
  burst_t queue_burst;
  burst_t front_q;

  assign front_load = !front_valid_q || out_pop;
  assign queue_in_valid = ar_load && !(front_load && !queue_valid);
  assign queue_pop = front_load && queue_valid;

  arn_fifo #(
      .T    (burst_t),
      .DEPTH(BURSTS)
  ) u_order (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (queue_in_valid),
      .in_ready_o (out_ready),
      .in_data_i  (in_burst),
      .out_valid_o(queue_valid),
      .out_ready_i(queue_pop),
      .out_data_o (queue_burst),
      .count_o    ()
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      front_valid_q <= 1'b0;
      front_q <= '0;
    end else if (front_load) begin
      front_valid_q <= queue_valid || ar_load;
      front_q <= queue_valid ? queue_burst : in_burst;
    end
  end

  assign out_valid = front_valid_q;
  assign out_burst = front_q;

  // Assemble four beats into a descriptor. Room was held at issue, so R is never held off.
  logic [BEATS-2:0][SYS_DATA_W-1:0] beats_q;
  logic [1:0] beat_q;
  logic [2:0] desc_q;
  logic desc_err_q;
  logic burst_err_q;
  logic r_take;
  logic desc_done;
  logic beat_err;
  desc_t desc_full;

  assign r_take = sys_rd_rsp_i.r_valid && out_valid;
  assign beat_err = (sys_rd_rsp_i.r.resp != RESP_OKAY);
  assign desc_done = r_take && (beat_q == 2'(BEATS - 1));
  assign desc_full = {sys_rd_rsp_i.r.data, beats_q[2], beats_q[1], beats_q[0]};
  assign out_pop = r_take && sys_rd_rsp_i.r.last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q <= '0;
      desc_q <= '0;
      desc_err_q <= 1'b0;
      burst_err_q <= 1'b0;
    end else if (r_take) begin
      beat_q <= beat_q + 1'b1;
      desc_err_q <= (desc_done ? 1'b0 : desc_err_q | beat_err);
      if (desc_done) desc_q <= desc_q + 1'b1;
      if (desc_done && (desc_err_q || beat_err)) burst_err_q <= 1'b1;
      if (sys_rd_rsp_i.r.last) begin
        beat_q <= '0;
        desc_q <= '0;
        desc_err_q <= 1'b0;
        burst_err_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (r_take && (beat_q != 2'(BEATS - 1))) beats_q[beat_q] <= sys_rd_rsp_i.r.data;
  end

  // Report the first bad descriptor of a burst and drop the rest
  logic err_valid_q;
  logic [RING_W-1:0] err_ring_q;
  logic [RING_IDX_W-1:0] err_index_q;
  logic desc_bad;

  assign desc_bad = desc_err_q || beat_err;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_q <= 1'b0;
      err_ring_q  <= '0;
      err_index_q <= '0;
    end else begin
      err_valid_q <= desc_done && desc_bad && !burst_err_q && !stale && !dead_q[out_burst.ring];
      if (desc_done && desc_bad && !burst_err_q) begin
        err_ring_q  <= out_burst.ring;
        err_index_q <= out_burst.start + RING_IDX_W'(desc_q);
      end
    end
  end

  assign err_valid_o = err_valid_q;
  assign err_ring_o  = err_ring_q;
  assign err_index_o = err_index_q;

  // Ring buffers
  // After a failed descriptor nothing more of its ring is taken, so SQ_HEAD stops at it.
  logic [RINGS-1:0] flush;

  assign stale = (out_burst.gen != gen_q[out_burst.ring]);

  for (genvar r = 0; r < RINGS; r++) begin : g_ring
    assign fifo_push[r] = desc_done && !desc_bad && !burst_err_q && !stale && !dead_q[r] &&
        (out_burst.ring == RING_W'(r));
    assign flush[r] = ring_cfg_i[r].reset_req;
  end

  arn_cmd_heads #(
      .RINGS(RINGS),
      .DEPTH(DEPTH)
  ) u_heads (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (flush),
      .push_i      (fifo_push != '0),
      .push_ring_i (out_burst.ring),
      .push_data_i (desc_full),
      .head_valid_o(head_valid_o),
      .head_o      (head_o),
      .head_pop_i  (head_pop_i),
      .occupied_o  (occupied)
  );

  // Count descriptors that landed whole, leaving out a failed one
  logic [RINGS-1:0][RING_IDX_W-1:0] read_index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_index_q <= '0;
    end else begin
      for (int r = 0; r < RINGS; r++) begin
        if (ring_cfg_i[r].reset_req) read_index_q[r] <= '0;
        else if (fifo_push[r]) read_index_q[r] <= read_index_q[r] + 1'b1;
      end
    end
  end

  assign read_index_o = read_index_q;

  // Fetch pointers, descriptors asked for, and the generation that a ring reset steps
  logic [RINGS-1:0][2:0] landed;

  always_comb begin
    for (int r = 0; r < RINGS; r++) begin
      landed[r] = (desc_done && !stale && (out_burst.ring == RING_W'(r))) ? 3'd1 : 3'd0;
    end
  end

  // Asked counts the descriptors in flight and those held in the buffer, so it falls only when
  // a descriptor leaves the buffer or a landing is thrown away
  logic [RINGS-1:0] dropped;

  for (genvar r = 0; r < RINGS; r++) begin : g_drop
    assign dropped[r] = (landed[r] != '0) && !fifo_push[r];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_ptr_q <= '0;
      gen_q <= '0;
      dead_q <= '0;
      asked_q <= '0;
    end else begin
      for (int r = 0; r < RINGS; r++) begin
        if (ar_load && (pick == RING_W'(r))) begin
          fetch_ptr_q[r] <= ptr_step[r][(burst_count[r] > 3'(MAX_BURST)) ? 3'(MAX_BURST) :
                                               burst_count[r]];
        end
        asked_q[r] <= asked_q[r] + ((ar_load && (pick == RING_W'(r))) ?
            HOLD_W'(burst_count[r]) : '0) - HOLD_W'(head_pop_i[r]) - HOLD_W'(dropped[r]);
        if (fifo_push[r] == 1'b0 && desc_done && desc_bad && !burst_err_q && !stale &&
            (out_burst.ring == RING_W'(r))) begin
          dead_q[r] <= 1'b1;
        end
        if (ring_cfg_i[r].reset_req) begin
          fetch_ptr_q[r] <= '0;
          asked_q[r] <= '0;
          dead_q[r] <= 1'b0;
          gen_q[r] <= gen_q[r] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    sys_rd_req_o = '0;
    sys_rd_req_o.ar_valid = ar_valid_q;
    sys_rd_req_o.ar = ar_q;
    sys_rd_req_o.r_ready = out_valid;
  end

  logic any_held;

  always_comb begin
    any_held = 1'b0;
    for (int r = 0; r < RINGS; r++) begin
      if (occupied[r] != '0) any_held = 1'b1;
    end
  end

  assign idle_o = !ar_valid_q && !out_valid && !any_held;

`ifndef SYNTHESIS
  a_ar_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ar_valid_q && !sys_rd_rsp_i.ar_ready |=> ar_valid_q && $stable(
      ar_q
  ));
  a_front_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) queue_valid |-> front_valid_q);
  a_r_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sys_rd_rsp_i.r_valid |-> out_valid);
  a_room_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fifo_push != '0 |-> 32'(occupied[out_burst.ring]) < CAPACITY);
  a_asked_covers_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      asked_q[0] >= HOLD_W'(occupied[0]) && asked_q[1] >= HOLD_W'(occupied[1]) &&
      asked_q[2] >= HOLD_W'(occupied[2]) && asked_q[3] >= HOLD_W'(occupied[3]));
  a_asked_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      asked_q[0] <= HOLD_W'(CAPACITY) && asked_q[1] <= HOLD_W'(CAPACITY) &&
      asked_q[2] <= HOLD_W'(CAPACITY) && asked_q[3] <= HOLD_W'(CAPACITY));
  a_one_push :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(fifo_push));
  a_burst_size :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ar_load |-> burst_count[pick] != 3'd0 && burst_count[pick] <= 3'(MAX_BURST));
  a_last_on_boundary :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      r_take && sys_rd_rsp_i.r.last |-> desc_done && (desc_q + 1'b1 == out_burst.count));
`endif

endmodule
