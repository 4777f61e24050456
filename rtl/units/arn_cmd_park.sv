// Control commands parked on their rings

module arn_cmd_park #(
    parameter int unsigned RINGS = 4,
    parameter type info_t = logic
) (
    input  logic                                              clk_i,
    input  logic                                              rst_ni,
    // Steps of the command under way on one ring
    input  logic  [  arn_pkg::RING_W-1:0]                     ring_i,
    input  logic                                              hold_i,
    input  info_t                                             info_i,
    input  logic                                              open_i,
    input  logic                                              drain_i,
    input  logic                                              fork_i,
    input  logic  [   arn_pkg::RES_W-1:0]                     reserve_i,
    input  logic                                              fork_fail_i,
    input  logic                                              close_i,
    input  logic                                              fence_i,
    input  logic                                              flip_i,
    input  logic                                              rec_i,
    input  logic                                              apply_i,
    input  logic  [arn_pkg::STATUS_W-1:0]                     apply_status_i,
    input  logic                                              epoch_change_i,
    input  logic                                              go_i,
    // Parked commands
    output info_t [            RINGS-1:0]                     info_o,
    output logic  [            RINGS-1:0]                     parked_o,
    output logic  [            RINGS-1:0]                     wait_open_o,
    output logic  [            RINGS-1:0]                     wait_close_o,
    output logic  [            RINGS-1:0]                     wait_fork_o,
    output logic                                              seq_busy_o,
    output logic                                              commit_active_o,
    output logic                                              fence_o,
    // Steps ready to go
    input  logic                                              remap_wait_i,
    input  logic  [                  1:0]                     hz_epoch_busy_i,
    output logic                                              close_valid_o,
    output logic  [  arn_pkg::RING_W-1:0]                     close_ring_o,
    output logic                                              ack_valid_o,
    output logic  [  arn_pkg::RING_W-1:0]                     ack_ring_o,
    output logic                                              fence_ready_o,
    output logic  [  arn_pkg::RING_W-1:0]                     fence_ring_o,
    // Drain checks and finished commands
    output logic  [            RINGS-1:0][arn_pkg::SEQ_W-1:0] drain_seq_o,
    input  logic  [            RINGS-1:0]                     drained_i,
    input  logic  [            RINGS-1:0]                     records_clear_i,
    output logic                                              fin_open_o,
    output logic                                              fin_close_o,
    output logic                                              fin_fork_o,
    output logic  [   arn_pkg::SEQ_W-1:0]                     fin_seq_o,
    output logic  [   arn_pkg::SEQ_W-1:0]                     fin_seq2_o,
    output logic  [arn_pkg::STATUS_W-1:0]                     fin_status_o
);

  import arn_pkg::*;

  localparam int unsigned EPOCH_GUARD = 3;

  // What a ring waits for while its control command holds it
  typedef enum logic [2:0] {
    P_NONE,
    P_OPEN,
    P_DRAIN,
    P_CLOSE,
    P_EPOCH,
    P_REC,
    P_FORK,
    P_FENCE
  } park_e;

  // What changes once the record of a control command is written
  typedef enum logic [2:0] {
    ACT_NONE,
    ACT_OPEN,
    ACT_CLOSE,
    ACT_COMMIT,
    ACT_FORK
  } act_e;

  // Commands that change the set of sequences or their reservations
  function automatic logic is_seq_control(input logic [7:0] opcode);
    return (opcode == OP_OPEN) || (opcode == OP_FORK) || (opcode == OP_CLOSE) ||
        (opcode == OP_ABORT);
  endfunction

  function automatic logic is_epoch_change(input logic [7:0] opcode);
    return (opcode == OP_POOL_RESIZE) || (opcode == OP_COMMIT);
  endfunction

  park_e [RINGS-1:0] park_q;
  info_t [RINGS-1:0] info_q;
  act_e [RINGS-1:0] act_q;
  logic [RINGS-1:0][1:0] guard_q;
  logic [RINGS-1:0] drained_q;
  logic commit_active_q;
  logic fence_q;
  logic [RING_W-1:0] fence_ring_q;
  logic [RINGS-1:0] close_ready;
  logic [RINGS-1:0] ack_ready;
  logic [RINGS-1:0] seq_busy;
  logic seq_busy_q;
  logic fin_valid;
  logic [RING_W-1:0] fin_ring;

  // Pick the parked steps that may go, lowest ring first
  // hz counts a job a cycle or two after its start pulse, so the epoch check after a flip waits
  // EPOCH_GUARD cycles before it trusts the busy flag. A FORK reserves for its child only once
  // the rings it copies have the current length.
  for (genvar r = 0; r < RINGS; r++) begin : g_ready
    assign close_ready[r] = (park_q[r] == P_DRAIN) && drained_q[r] &&
        !((info_q[r].opcode == OP_FORK) && remap_wait_i);
    assign ack_ready[r] = (park_q[r] == P_EPOCH) && (guard_q[r] == '0) &&
        !hz_epoch_busy_i[!info_q[r].epoch[0]];
  end

  always_comb begin
    close_ring_o = '0;
    ack_ring_o   = '0;
    for (int r = RINGS - 1; r >= 0; r--) begin
      if (close_ready[r]) close_ring_o = RING_W'(r);
      if (ack_ready[r]) ack_ring_o = RING_W'(r);
    end
  end

  assign close_valid_o = (close_ready != '0);
  assign ack_valid_o   = (ack_ready != '0);

  // A held window change goes on once no OPEN, FORK, CLOSE or ABORT is parked on any ring. The
  // fence keeps new ones at their ring heads, so the flag only falls while it waits.
  for (genvar r = 0; r < RINGS; r++) begin : g_seq_busy
    assign seq_busy[r] = (park_q[r] != P_NONE) && is_seq_control(info_q[r].opcode);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) seq_busy_q <= 1'b0;
    else seq_busy_q <= (seq_busy != '0);
  end

  assign fence_ready_o = fence_q && (park_q[fence_ring_q] == P_FENCE) && !seq_busy_q &&
      !remap_wait_i;

  // Finish one parked command a cycle, once every record owed on its ring is written
  always_comb begin
    fin_valid = 1'b0;
    fin_ring  = '0;
    for (int r = RINGS - 1; r >= 0; r--) begin
      if ((park_q[r] == P_REC) && records_clear_i[r]) begin
        fin_valid = 1'b1;
        fin_ring  = RING_W'(r);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int r = 0; r < RINGS; r++) begin
        park_q[r] <= P_NONE;
        act_q[r]  <= ACT_NONE;
      end
      info_q <= '0;
      guard_q <= '0;
      drained_q <= '0;
      commit_active_q <= 1'b0;
      fence_q <= 1'b0;
      fence_ring_q <= '0;
    end else begin
      for (int r = 0; r < RINGS; r++) begin
        drained_q[r] <= (park_q[r] == P_DRAIN) && drained_i[r];
        if (guard_q[r] != '0) guard_q[r] <= guard_q[r] - 1'b1;
      end

      // Set aside the command that holds its ring
      if (hold_i) begin
        info_q[ring_i] <= info_i;
        act_q[ring_i]  <= is_epoch_change(info_i.opcode) ? ACT_COMMIT : ACT_NONE;
      end
      if (open_i) park_q[ring_i] <= P_OPEN;
      if (drain_i) park_q[ring_i] <= P_DRAIN;
      if (fork_i) begin
        park_q[ring_i] <= P_FORK;
        info_q[ring_i].reserved <= reserve_i;
      end
      if (fork_fail_i) begin
        park_q[ring_i] <= P_REC;
        info_q[ring_i].status <= ST_RETRY;
        act_q[ring_i] <= ACT_FORK;
      end
      if (close_i) park_q[ring_i] <= P_CLOSE;
      if (fence_i) begin
        park_q[ring_i] <= P_FENCE;
        fence_ring_q   <= ring_i;
      end
      if (flip_i) begin
        park_q[ring_i]  <= P_EPOCH;
        guard_q[ring_i] <= 2'(EPOCH_GUARD);
      end
      if (rec_i) park_q[ring_i] <= P_REC;
      if (apply_i) begin
        park_q[ring_i] <= P_REC;
        info_q[ring_i].status <= apply_status_i;
        unique case (park_q[ring_i])
          P_OPEN:  act_q[ring_i] <= ACT_OPEN;
          P_FORK:  act_q[ring_i] <= ACT_FORK;
          default: act_q[ring_i] <= ACT_CLOSE;
        endcase
      end
      if (fin_valid) park_q[fin_ring] <= P_NONE;

      if (epoch_change_i) commit_active_q <= 1'b1;
      if (fin_valid && (act_q[fin_ring] == ACT_COMMIT)) commit_active_q <= 1'b0;

      // Keep OPEN, FORK, CLOSE and ABORT out from the hold of a window change to its go
      if (fence_i) fence_q <= 1'b1;
      if (go_i) fence_q <= 1'b0;
    end
  end

  for (genvar r = 0; r < RINGS; r++) begin : g_out
    assign parked_o[r] = (park_q[r] != P_NONE);
    assign wait_open_o[r] = (park_q[r] == P_OPEN);
    assign wait_close_o[r] = (park_q[r] == P_CLOSE);
    assign wait_fork_o[r] = (park_q[r] == P_FORK);
    assign drain_seq_o[r] = info_q[r].seq;
  end

  assign info_o = info_q;
  assign seq_busy_o = (seq_busy != '0);
  assign commit_active_o = commit_active_q;
  assign fence_o = fence_q;
  assign fence_ring_o = fence_ring_q;
  assign fin_open_o = fin_valid && (act_q[fin_ring] == ACT_OPEN);
  assign fin_close_o = fin_valid && (act_q[fin_ring] == ACT_CLOSE);
  assign fin_fork_o = fin_valid && (act_q[fin_ring] == ACT_FORK);
  assign fin_seq_o = info_q[fin_ring].seq;
  assign fin_seq2_o = info_q[fin_ring].seq2;
  assign fin_status_o = info_q[fin_ring].status;

  // Assertions

`ifndef SYNTHESIS
  a_hold_free_ring :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      drain_i || open_i |-> park_q[ring_i] == P_NONE);
  a_apply_parked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      apply_i |-> (park_q[ring_i] == P_OPEN) || (park_q[ring_i] == P_CLOSE) ||
      (park_q[ring_i] == P_FORK));
  a_close_from_drain :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      close_i || fork_i || fork_fail_i |-> park_q[ring_i] == P_DRAIN);
  a_one_fence :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fence_i |-> !fence_q);
  a_go_with_no_seq_control :
  assert property (@(posedge clk_i) disable iff (!rst_ni) go_i |-> seq_busy == '0);
`endif

endmodule
