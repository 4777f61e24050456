// Control-command sequencer

module arn_cmd_ctl #(
    parameter int unsigned RINGS = 4,
    parameter int unsigned SEQS  = 1 << arn_pkg::SEQ_W
) (
    input  logic                                                             clk_i,
    input  logic                                                             rst_ni,
    input  logic                 [                  4:0]                     table_log2_i,
    // Control commands taken at the ring heads
    input  logic                                                             start_i,
    input  logic                 [  arn_pkg::RING_W-1:0]                     start_ring_i,
    input  arn_pkg::desc_t                                                   start_desc_i,
    input  logic                                                             job_checking_i,
    output logic                                                             claim_o,
    output logic                                                             busy_o,
    output logic                                                             admit_ok_o,
    output logic                                                             flip_hold_o,
    output logic                                                             alloc_wait_o,
    output logic                 [  arn_pkg::RING_W-1:0]                     ring_o,
    // Ring holds
    output logic                 [            RINGS-1:0]                     parked_o,
    output logic                                                             commit_active_o,
    output logic                                                             fence_o,
    input  logic                 [            RINGS-1:0]                     records_clear_i,
    // Sequence context
    output logic                 [   arn_pkg::SEQ_W-1:0]                     seq_o,
    output logic                 [   arn_pkg::SEQ_W-1:0]                     seq2_o,
    input  logic                                                             open_i,
    input  logic                                                             opening_i,
    input  logic                                                             closing_i,
    input  logic                                                             faulted_i,
    input  logic                                                             forking_i,
    input  logic                                                             child_open_i,
    input  logic                                                             child_busy_i,
    input  logic                 [  arn_pkg::ADDR_W-1:0]                     base_rdata_i,
    output logic                                                             base_we_o,
    output logic                 [   arn_pkg::SEQ_W-1:0]                     base_waddr_o,
    output logic                 [  arn_pkg::ADDR_W-1:0]                     base_wdata_o,
    output logic                                                             open_start_o,
    output logic                                                             close_start_o,
    output logic                                                             abort_start_o,
    output logic                                                             fork_start_o,
    output logic                                                             fin_open_o,
    output logic                                                             fin_close_o,
    output logic                                                             fin_fork_o,
    output logic                 [   arn_pkg::SEQ_W-1:0]                     fin_seq_o,
    output logic                 [   arn_pkg::SEQ_W-1:0]                     fin_seq2_o,
    output logic                 [arn_pkg::STATUS_W-1:0]                     fin_status_o,
    output logic                 [            RINGS-1:0][arn_pkg::SEQ_W-1:0] drain_seq_o,
    input  logic                 [            RINGS-1:0]                     drained_i,
    input  logic                                                             any_open_i,
    input  logic                 [     arn_pkg::SEQ_W:0]                     open_count_i,
    // Commit and window changes
    output logic                                                             commit_req_valid_o,
    input  logic                                                             commit_req_ready_i,
    output arn_pkg::commit_req_t                                             commit_req_o,
    input  logic                                                             commit_rsp_valid_i,
    input  arn_pkg::commit_rsp_t                                             commit_rsp_i,
    output logic                                                             commit_go_valid_o,
    output arn_pkg::commit_go_t                                              commit_go_o,
    input  logic                                                             remap_busy_i,
    output logic                                                             remap_pending_o,
    input  logic                                                             flip_taken_i,
    input  logic                 [ arn_pkg::EPOCH_W-1:0]                     epoch_i,
    input  arn_pkg::seq_need_t                                               seq_need_i,
    input  logic                 [                  1:0]                     hz_epoch_busy_i,
    // Reservations
    output logic                                                             alloc_req_valid_o,
    input  logic                                                             alloc_req_ready_i,
    output arn_pkg::alloc_req_t                                              alloc_req_o,
    input  logic                                                             alloc_rsp_valid_i,
    output logic                                                             alloc_rsp_ready_o,
    input  arn_pkg::alloc_rsp_t                                              alloc_rsp_i,
    // Queue pushes
    input  logic                                                             bt_room_i,
    input  logic                                                             marker_room_i,
    output logic                                                             bt_push_o,
    output arn_pkg::bt_req_t                                                 bt_o,
    input  logic                                                             rec_room_i,
    output logic                                                             rec_push_o,
    output arn_pkg::rec_req_t                                                rec_o,
    // Control completions from bt
    input  logic                                                             ctrl_room_i,
    output logic                                                             ctrl_send_o,
    input  logic                                                             ctrl_valid_i,
    output logic                                                             ctrl_pop_o,
    input  arn_pkg::ctrl_done_t                                              ctrl_i
);

  import arn_pkg::*;

  localparam int unsigned GROW_PROD_W = RES_W + SEQ_W + 1;

  typedef enum logic [4:0] {
    S_IDLE,
    S_DECODE,
    S_REC,
    S_OPEN_NEED,
    S_OPEN_MUL,
    S_OPEN_SUM,
    S_RES_REQ,
    S_RES_RSP,
    S_OPEN,
    S_FORK_NEED,
    S_FORK_RES,
    S_FORK_RSP,
    S_FORK_SEND,
    S_FORK_FAIL,
    S_UNRES_REQ,
    S_UNRES_RSP,
    S_COMMIT_REQ,
    S_COMMIT_RSP,
    S_FLIP,
    S_GROW_REQ,
    S_GROW_RSP,
    S_GO,
    S_MOVE_REQ,
    S_MOVE_RSP,
    S_CTRL,
    S_CLOSE_SEND,
    S_ACK,
    S_OPEN_ADD
  } state_e;

  typedef struct packed {
    logic [7:0] opcode;
    logic [SEQ_W-1:0] seq;
    logic [SEQ_W-1:0] seq2;
    logic [31:0] tag;
    logic [31:0] arg;
    logic [ADDR_W-1:0] base;
    logic [ADDR_W-1:0] base2;
    logic [EPOCH_W-1:0] epoch;
    logic [STATUS_W-1:0] status;
    logic [RES_W-1:0] reserved;
    logic [RES_W-1:0] held;
  } park_info_t;

  // Commands that change the set of sequences or their reservations
  function automatic logic is_seq_control(input logic [7:0] opcode);
    return (opcode == OP_OPEN) || (opcode == OP_FORK) || (opcode == OP_CLOSE) ||
        (opcode == OP_ABORT);
  endfunction

  function automatic logic is_epoch_change(input logic [7:0] opcode);
    return (opcode == OP_POOL_RESIZE) || (opcode == OP_COMMIT);
  endfunction

  state_e state_q;
  logic [RING_W-1:0] cur_ring_q;
  desc_t cur_q;
  logic [SEQ_W-1:0] cur_seq;
  logic [SEQ_W-1:0] cur_seq2;
  logic seq_in_range;
  logic seq2_in_range;
  park_info_t [RINGS-1:0] park_info;
  logic [EPOCH_W-1:0] new_epoch_q;
  logic [STATUS_W-1:0] status_q;
  logic [RES_W-1:0] reserve_q;
  logic [RES_W-1:0] hold_q;
  logic remap_wait;

  assign cur_seq = cur_q.seq[SEQ_W-1:0];
  assign cur_seq2 = cur_q.seq2[SEQ_W-1:0];
  assign seq_in_range = (cur_q.seq < 16'(SEQS));
  assign seq2_in_range = (cur_q.seq2 < 16'(SEQS));

  logic [RINGS-1:0] wait_open;
  logic [RINGS-1:0] wait_close;
  logic [RINGS-1:0] wait_fork;
  logic seq_busy;
  logic close_valid;
  logic [RING_W-1:0] close_ring;
  logic ack_valid;
  logic [RING_W-1:0] ack_ring;
  logic fence_ready;
  logic fence_take;
  logic [RING_W-1:0] fence_ring;
  logic step_go;

  // Completions and parked steps go ahead of the next command at the ring heads
  // A step waits only while a job is being checked, because a completion changes the sequence
  // flags that the check reads. A job that waits for room holds nothing that a step needs.
  assign claim_o = ctrl_valid_i || close_valid || ack_valid || fence_take;
  assign step_go = (state_q == S_IDLE) && !job_checking_i;

  // Sequencer
  logic close_send;
  logic flip_send;
  logic ctrl_apply;
  logic ack_send;
  logic rec_send;
  logic open_send;
  logic close_park;
  logic abort_park;
  logic fork_park;
  logic fork_state_ok;
  logic fork_send;
  logic fork_fail_send;
  logic fence_park;
  logic open_too_long;
  logic open_sized;
  logic [RES_W-1:0] open_ring_pages;
  logic [RES_W-1:0] open_hold;
  logic [RES_W-1:0] release_amount_q;
  logic [RES_W-1:0] release_hold_q;
  logic ctrl_release;
  logic ctrl_keeps_open;
  logic [RES_W-1:0] ctrl_release_amount;
  logic [RES_W-1:0] ctrl_release_hold;
  logic [RES_W-1:0] grow_q;
  logic [LAYERS_MAX-1:0] layers_q;
  logic [GROW_PROD_W-1:0] grow_prod;
  logic fence_settled;
  logic [RES_W-1:0] grow_amount;
  logic go_flip_q;
  logic move_too_big;

  // Size the reservation of an OPEN and the grow of a COMMIT
  arn_cmd_size u_size (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .table_log2_i   (table_log2_i),
      .arg_i          (cur_q.arg),
      .seq_need_i     (seq_need_i),
      .need_load_i    ((state_q == S_OPEN_NEED) && seq_need_i.valid),
      .mul_i          (state_q == S_OPEN_MUL),
      .add_i          (state_q == S_OPEN_ADD),
      .too_long_o     (open_too_long),
      .sized_o        (open_sized),
      .ring_pages_o   (open_ring_pages),
      .hold_o         (open_hold),
      .fence_i        (fence_o),
      .grow_i         (grow_q),
      .open_count_i   (open_count_i),
      .fence_settled_o(fence_settled),
      .grow_prod_o    (grow_prod),
      .grow_amount_o  (grow_amount)
  );

  // Give back the reservation when CLOSE is done, or when OPEN leaves its sequence closed. A
  // CLOSE gives back what bt found in the tables, which a window change may have moved away from
  // what the OPEN reserved.
  assign ctrl_keeps_open = (ctrl_i.status == ST_OK) || (ctrl_i.status == ST_READ_ERR) ||
      (ctrl_i.status == ST_WRITE_ERR);
  assign ctrl_release_amount = wait_close[ctrl_i.ring] ? ctrl_i.ring_pages :
      (ctrl_keeps_open ? '0 : park_info[ctrl_i.ring].reserved);

  // Give back the global pages of an OPEN's hold that its walk did not draw, whatever its status.
  // Other OPENs may hold pages at the same time, so only this OPEN's undrawn part is returned.
  assign ctrl_release_hold = wait_open[ctrl_i.ring] ?
      park_info[ctrl_i.ring].held - ctrl_i.hold_drawn : '0;
  assign ctrl_release = (wait_close[ctrl_i.ring] || wait_open[ctrl_i.ring] ||
                         wait_fork[ctrl_i.ring]) &&
      ((ctrl_release_amount != '0) || (ctrl_release_hold != '0));

  // A move past the amount field cannot find that many free pages
  assign move_too_big = (cur_q.arg[30:RES_W] != '0);

  assign fence_park = (state_q == S_COMMIT_RSP) && commit_rsp_valid_i && commit_rsp_i.hold;

  assign open_send = (state_q == S_OPEN) && bt_room_i && ctrl_room_i;
  assign close_send = (state_q == S_CLOSE_SEND) && bt_room_i && ctrl_room_i;
  // Queue an epoch marker only for a ring-length change, the one case that bt acts on
  assign flip_send = (state_q == S_FLIP) && ((layers_q == '0) || marker_room_i);
  assign ctrl_apply = (state_q == S_CTRL) && rec_room_i;
  assign ack_send = (state_q == S_ACK) && rec_room_i;
  assign rec_send = (state_q == S_REC) && rec_room_i;
  assign fork_send = (state_q == S_FORK_SEND) && bt_room_i && ctrl_room_i;
  assign fork_fail_send = (state_q == S_FORK_FAIL) && rec_room_i;
  assign close_park = (state_q == S_DECODE) && ((cur_q.opcode == OP_CLOSE) ||
                                                (cur_q.opcode == OP_ABORT)) &&
      seq_in_range && open_i && !closing_i && !opening_i;
  assign abort_park = close_park && (cur_q.opcode == OP_ABORT);
  assign fork_state_ok = open_i && !closing_i && !opening_i && !forking_i && !child_open_i &&
      !child_busy_i;
  assign fork_park = (state_q == S_DECODE) && (cur_q.opcode == OP_FORK) && seq_in_range &&
      seq2_in_range && (cur_seq != cur_seq2) && fork_state_ok && !faulted_i;

  assign ctrl_send_o = open_send || close_send || fork_send;
  assign ctrl_pop_o = ctrl_apply;
  assign bt_push_o = open_send || close_send || (flip_send && (layers_q != '0)) || fork_send;
  assign rec_push_o = rec_send || ctrl_apply || ack_send || fork_fail_send;

  // Write the table base of a new sequence, for OPEN or for a FORK's child
  assign base_we_o = open_send || fork_send;
  assign base_waddr_o = fork_send ? park_info[cur_ring_q].seq2 : cur_seq;
  assign base_wdata_o = fork_send ? park_info[cur_ring_q].base2 : cur_q.addr0[ADDR_W-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= S_IDLE;
      cur_ring_q <= '0;
      cur_q <= '0;
      status_q <= ST_OK;
      new_epoch_q <= '0;
      reserve_q <= '0;
      hold_q <= '0;
      release_amount_q <= '0;
      release_hold_q <= '0;
      grow_q <= '0;
      layers_q <= '0;
      go_flip_q <= 1'b0;
    end else begin
      unique case (state_q)
        S_IDLE: begin
          if (step_go && ctrl_valid_i) begin
            state_q <= ctrl_release ? S_UNRES_REQ : S_CTRL;
            cur_ring_q <= ctrl_i.ring;
            release_amount_q <= ctrl_release_amount;
            release_hold_q <= ctrl_release_hold;
          end else if (step_go && close_valid) begin
            state_q <= (park_info[close_ring].opcode == OP_FORK) ? S_FORK_NEED : S_CLOSE_SEND;
            cur_ring_q <= close_ring;
          end else if (step_go && ack_valid) begin
            state_q <= S_ACK;
            cur_ring_q <= ack_ring;
          end else if (step_go && fence_take) begin
            state_q <= S_GROW_REQ;
            cur_ring_q <= fence_ring;
            cur_q <= '0;
            cur_q.opcode <= park_info[fence_ring].opcode;
            cur_q.seq <= 16'(park_info[fence_ring].seq);
            cur_q.seq2 <= 16'(park_info[fence_ring].seq2);
            cur_q.tag <= park_info[fence_ring].tag;
            cur_q.arg <= park_info[fence_ring].arg;
            cur_q.addr0 <= 64'(park_info[fence_ring].base2);
          end else if (start_i) begin
            state_q <= S_DECODE;
            cur_ring_q <= start_ring_i;
            cur_q <= start_desc_i;
          end
        end

        // Check the command, with the table base now out of the context RAM
        S_DECODE: begin
          status_q <= ST_OK;
          unique case (cur_q.opcode)
            OP_OPEN: begin
              if (!seq_in_range) begin
                status_q <= ST_BAD_PARAM;
                state_q  <= S_REC;
              end else if (open_i) begin
                status_q <= ST_SEQ_STATE;
                state_q  <= S_REC;
              end else begin
                state_q <= S_OPEN_NEED;
              end
            end
            OP_CLOSE, OP_ABORT: begin
              if (!seq_in_range) begin
                status_q <= ST_BAD_PARAM;
                state_q  <= S_REC;
              end else if (!close_park) begin
                status_q <= ST_SEQ_STATE;
                state_q  <= S_REC;
              end else begin
                state_q <= S_IDLE;
              end
            end
            // FORK checks in the specified order, then waits for the parent to drain
            OP_FORK: begin
              if (!seq_in_range || !seq2_in_range || (cur_seq == cur_seq2)) begin
                status_q <= ST_BAD_PARAM;
                state_q  <= S_REC;
              end else if (!fork_state_ok) begin
                status_q <= ST_SEQ_STATE;
                state_q  <= S_REC;
              end else if (faulted_i) begin
                status_q <= ST_SEQ_FAULTED;
                state_q  <= S_REC;
              end else begin
                state_q <= S_IDLE;
              end
            end
            OP_COMMIT: state_q <= S_COMMIT_REQ;
            OP_POOL_RESIZE: begin
              if (move_too_big) begin
                status_q <= ST_RETRY;
                state_q  <= S_REC;
              end else begin
                state_q <= S_MOVE_REQ;
              end
            end
            default:   state_q <= S_IDLE;
          endcase
        end

        S_REC: begin
          if (rec_send) state_q <= S_IDLE;
        end

        // Size the OPEN under the active bank once its sums are settled
        S_OPEN_NEED: begin
          if (seq_need_i.valid) begin
            if (open_too_long) begin
              status_q <= ST_BAD_PARAM;
              state_q  <= S_REC;
            end else begin
              state_q <= S_OPEN_MUL;
            end
          end
        end

        // Wait out the two product steps of the sizing
        S_OPEN_MUL: state_q <= S_OPEN_ADD;

        S_OPEN_ADD: state_q <= S_OPEN_SUM;

        S_OPEN_SUM: begin
          reserve_q <= open_ring_pages;
          hold_q <= open_hold;
          state_q <= S_RES_REQ;
        end

        // Reserve the local pages and hold the global ones in one step
        S_RES_REQ: begin
          if ((reserve_q == '0) && (hold_q == '0)) state_q <= S_OPEN;
          else if (alloc_req_ready_i) state_q <= S_RES_RSP;
        end

        S_RES_RSP: begin
          if (alloc_rsp_valid_i) begin
            if (alloc_rsp_i.ok) begin
              state_q <= S_OPEN;
            end else begin
              status_q <= ST_RETRY;
              state_q  <= S_REC;
            end
          end
        end

        S_OPEN: begin
          if (open_send) state_q <= S_IDLE;
        end

        // Reserve the child's local pages once the parent has drained
        S_FORK_NEED: begin
          if (seq_need_i.valid) begin
            reserve_q <= seq_need_i.ring_pages;
            hold_q <= '0;
            state_q <= S_FORK_RES;
          end
        end

        S_FORK_RES: begin
          if (reserve_q == '0) state_q <= S_FORK_SEND;
          else if (alloc_req_ready_i) state_q <= S_FORK_RSP;
        end

        S_FORK_RSP: begin
          if (alloc_rsp_valid_i) state_q <= alloc_rsp_i.ok ? S_FORK_SEND : S_FORK_FAIL;
        end

        S_FORK_SEND: begin
          if (fork_send) state_q <= S_IDLE;
        end

        S_FORK_FAIL: begin
          if (fork_fail_send) state_q <= S_IDLE;
        end

        S_UNRES_REQ: begin
          if (alloc_req_ready_i) state_q <= S_UNRES_RSP;
        end

        S_UNRES_RSP: begin
          if (alloc_rsp_valid_i) state_q <= S_CTRL;
        end

        S_COMMIT_REQ: begin
          if (commit_req_ready_i) state_q <= S_COMMIT_RSP;
        end

        // Park a held window change on its ring until the fence has settled
        S_COMMIT_RSP: begin
          if (commit_rsp_valid_i) begin
            if (commit_rsp_i.hold) begin
              grow_q   <= commit_rsp_i.grow_pages;
              layers_q <= commit_rsp_i.layers;
              state_q  <= S_IDLE;
            end else if (commit_rsp_i.status == ST_OK) begin
              new_epoch_q <= commit_rsp_i.epoch;
              state_q <= S_FLIP;
            end else begin
              status_q <= commit_rsp_i.status;
              state_q  <= S_REC;
            end
          end
        end

        S_FLIP: begin
          if (flip_send) begin
            layers_q <= '0;
            state_q  <= S_IDLE;
          end
        end

        // Reserve the grow of every open sequence, then tell csr whether to flip
        S_GROW_REQ: begin
          if (grow_prod == '0) begin
            go_flip_q <= 1'b1;
            state_q   <= S_GO;
          end else if (alloc_req_ready_i) begin
            state_q <= S_GROW_RSP;
          end
        end

        S_GROW_RSP: begin
          if (alloc_rsp_valid_i) begin
            go_flip_q <= alloc_rsp_i.ok;
            state_q   <= S_GO;
          end
        end

        S_GO: begin
          if (!go_flip_q) layers_q <= '0;
          state_q <= S_COMMIT_RSP;
        end

        // Move the pages, then step the epoch as a commit does
        S_MOVE_REQ: begin
          if (alloc_req_ready_i) state_q <= S_MOVE_RSP;
        end

        S_MOVE_RSP: begin
          if (alloc_rsp_valid_i) begin
            if (alloc_rsp_i.ok) begin
              state_q <= S_COMMIT_REQ;
            end else begin
              status_q <= ST_RETRY;
              state_q  <= S_REC;
            end
          end
        end

        S_CTRL: begin
          if (ctrl_apply) state_q <= S_IDLE;
        end

        S_CLOSE_SEND: begin
          if (close_send) state_q <= S_IDLE;
        end

        S_ACK: begin
          if (ack_send) state_q <= S_IDLE;
        end

        default: state_q <= S_IDLE;
      endcase
    end
  end

  // Requests to csr and alloc
  assign commit_req_valid_o = (state_q == S_COMMIT_REQ);
  assign commit_req_o.ring = cur_ring_q;
  assign commit_req_o.opcode = cur_q.opcode;
  assign commit_req_o.arg = cur_q.arg;
  assign commit_req_o.any_open = any_open_i;
  assign alloc_req_valid_o = (state_q == S_UNRES_REQ) ||
      ((state_q == S_RES_REQ) && ((reserve_q != '0) || (hold_q != '0))) ||
      ((state_q == S_FORK_RES) && (reserve_q != '0)) ||
      ((state_q == S_GROW_REQ) && (grow_prod != '0)) || (state_q == S_MOVE_REQ);
  assign alloc_rsp_ready_o = (state_q == S_RES_RSP) || (state_q == S_UNRES_RSP) ||
      (state_q == S_FORK_RSP) || (state_q == S_GROW_RSP) || (state_q == S_MOVE_RSP);
  assign alloc_wait_o = (state_q == S_RES_RSP) || (state_q == S_RES_REQ) ||
      (state_q == S_UNRES_RSP) || (state_q == S_UNRES_REQ) || (state_q == S_FORK_RSP) ||
      (state_q == S_FORK_RES) || (state_q == S_GROW_RSP) || (state_q == S_GROW_REQ) ||
      (state_q == S_MOVE_RSP) || (state_q == S_MOVE_REQ);
  assign commit_go_valid_o = (state_q == S_GO);
  assign commit_go_o.flip = go_flip_q;

  always_comb begin
    alloc_req_o = '0;
    alloc_req_o.pool = POOL_LOCAL;
    unique case (state_q)
      S_UNRES_REQ: begin
        alloc_req_o.op = AL_UNRESERVE;
        alloc_req_o.amount = release_amount_q;
        alloc_req_o.hold_amount = release_hold_q;
      end
      S_GROW_REQ: begin
        alloc_req_o.op = AL_RESERVE;
        alloc_req_o.amount = grow_amount;
      end
      // Name the pool that receives the pages
      S_MOVE_REQ: begin
        alloc_req_o.op = AL_MOVE;
        alloc_req_o.pool = cur_q.arg[31] ? POOL_LOCAL : POOL_GLOBAL;
        alloc_req_o.amount = cur_q.arg[RES_W-1:0];
      end
      default: begin
        alloc_req_o.op = AL_RESERVE;
        alloc_req_o.amount = reserve_q;
        alloc_req_o.hold_amount = hold_q;
      end
    endcase
  end

  // Control commands on the bt queue
  always_comb begin
    bt_o = '0;
    bt_o.job.ring = cur_ring_q;
    bt_o.job.epoch = epoch_i;
    if (open_send) begin
      bt_o.op = BT_OPEN;
      bt_o.job.seq = cur_seq;
      bt_o.job.tag = cur_q.tag;
      bt_o.job.bt_base = cur_q.addr0[ADDR_W-1:0];
      bt_o.arg = cur_q.arg;
    end else if (close_send) begin
      bt_o.op = BT_CLOSE;
      bt_o.job.seq = park_info[cur_ring_q].seq;
      bt_o.job.tag = park_info[cur_ring_q].tag;
      bt_o.job.bt_base = park_info[cur_ring_q].base;
      bt_o.arg = park_info[cur_ring_q].arg;
    end else if (fork_send) begin
      bt_o.op = BT_FORK;
      bt_o.job.seq = park_info[cur_ring_q].seq;
      bt_o.job.tag = park_info[cur_ring_q].tag;
      bt_o.job.bt_base = park_info[cur_ring_q].base;
      bt_o.arg = park_info[cur_ring_q].arg;
      bt_o.seq2 = park_info[cur_ring_q].seq2;
      bt_o.base2 = park_info[cur_ring_q].base2;
    end else if (flip_send) begin
      bt_o.op = BT_FLIP;
      bt_o.job.epoch = new_epoch_q;
      bt_o.job.tag = cur_q.tag;
      bt_o.layers = layers_q;
    end
  end

  // Records: failed checks, control completions and commit acknowledgements
  always_comb begin
    rec_o = '0;
    rec_o.kind = REC_CONTROL;
    rec_o.rec.ring = 8'(cur_ring_q);
    rec_o.rec.opcode = park_info[cur_ring_q].opcode;
    rec_o.rec.tag = park_info[cur_ring_q].tag;
    rec_o.rec.seq = 16'(park_info[cur_ring_q].seq);
    rec_o.rec.arg = park_info[cur_ring_q].arg;
    rec_o.rec.epoch = park_info[cur_ring_q].epoch;
    unique case (state_q)
      S_ACK: begin
        rec_o.kind = REC_ACK;
        rec_o.rec.status = ST_OK;
      end
      S_CTRL: begin
        rec_o.rec.status = ctrl_i.status;
        if (wait_open[cur_ring_q] || wait_fork[cur_ring_q]) rec_o.rec.pages_new = ctrl_i.pages;
        else rec_o.rec.pages_freed = ctrl_i.pages;
      end
      S_FORK_FAIL: rec_o.rec.status = ST_RETRY;
      default: begin
        rec_o.kind = REC_IMMEDIATE;
        rec_o.rec.status = status_q;
        rec_o.rec.opcode = cur_q.opcode;
        rec_o.rec.tag = cur_q.tag;
        rec_o.rec.seq = cur_q.seq;
        rec_o.rec.arg = cur_q.arg;
        rec_o.rec.epoch = epoch_i;
      end
    endcase
  end

  // Parked control commands
  park_info_t hold_info;

  always_comb begin
    hold_info = '0;
    hold_info.opcode = cur_q.opcode;
    hold_info.seq = cur_seq;
    hold_info.seq2 = cur_seq2;
    hold_info.base2 = cur_q.addr0[ADDR_W-1:0];
    hold_info.tag = cur_q.tag;
    hold_info.arg = cur_q.arg;
    hold_info.base = (close_park || fork_park) ? base_rdata_i : cur_q.addr0[ADDR_W-1:0];
    hold_info.epoch = flip_send ? new_epoch_q : epoch_i;
    hold_info.status = status_q;
    hold_info.reserved = close_park ? '0 : reserve_q;
    hold_info.held = (close_park || fork_park) ? '0 : hold_q;
  end

  arn_cmd_park #(
      .RINGS (RINGS),
      .info_t(park_info_t)
  ) u_park (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .ring_i         (cur_ring_q),
      .hold_i         (open_send || close_park || fork_park || flip_send || fence_park || rec_send),
      .info_i         (hold_info),
      .open_i         (open_send),
      .drain_i        (close_park || fork_park),
      .fork_i         (fork_send),
      .reserve_i      (reserve_q),
      .fork_fail_i    (fork_fail_send),
      .close_i        (close_send),
      .fence_i        (fence_park),
      .flip_i         (flip_send),
      .rec_i          (rec_send || ack_send),
      .apply_i        (ctrl_apply),
      .apply_status_i (ctrl_i.status),
      .epoch_change_i ((state_q == S_DECODE) && is_epoch_change(cur_q.opcode)),
      .go_i           (state_q == S_GO),
      .info_o         (park_info),
      .parked_o       (parked_o),
      .wait_open_o    (wait_open),
      .wait_close_o   (wait_close),
      .wait_fork_o    (wait_fork),
      .seq_busy_o     (seq_busy),
      .commit_active_o(commit_active_o),
      .fence_o        (fence_o),
      .remap_wait_i   (remap_wait),
      .hz_epoch_busy_i(hz_epoch_busy_i),
      .close_valid_o  (close_valid),
      .close_ring_o   (close_ring),
      .ack_valid_o    (ack_valid),
      .ack_ring_o     (ack_ring),
      .fence_ready_o  (fence_ready),
      .fence_ring_o   (fence_ring),
      .drain_seq_o    (drain_seq_o),
      .drained_i      (drained_i),
      .records_clear_i(records_clear_i),
      .fin_open_o     (fin_open_o),
      .fin_close_o    (fin_close_o),
      .fin_fork_o     (fin_fork_o),
      .fin_seq_o      (fin_seq_o),
      .fin_seq2_o     (fin_seq2_o),
      .fin_status_o   (fin_status_o)
  );

  // Remap after a window flip
  // bt raises remap_busy only once the flip marker leaves the dispatch queue, which can take long
  // behind old jobs, so a window flip counts as a remap from the go until the cycle after bt takes
  // the marker. STATUS.REMAP_BUSY shows both.
  logic flip_queued_q;
  logic flip_taken_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flip_queued_q <= 1'b0;
      flip_taken_q  <= 1'b0;
    end else begin
      flip_taken_q <= flip_taken_i;
      if ((state_q == S_GO) && go_flip_q && (layers_q != '0)) flip_queued_q <= 1'b1;
      else if (flip_taken_q) flip_queued_q <= 1'b0;
    end
  end

  assign remap_wait = remap_busy_i || flip_queued_q;
  assign remap_pending_o = flip_queued_q;

  // Take a settled fence only
  assign fence_take = fence_ready && fence_settled;

  // Context and state
  assign seq_o = cur_seq;
  assign seq2_o = cur_seq2;
  assign open_start_o = open_send;
  assign close_start_o = close_park;
  assign abort_start_o = abort_park;
  assign fork_start_o = fork_park;
  assign busy_o = (state_q != S_IDLE);
  assign ring_o = cur_ring_q;

  // Admit jobs of other rings through an epoch change and an acknowledgement
  // These steps read no sequence flag. A job that meets the flip takes a new snapshot, and none
  // is dispatched while the flip waits for its marker's place.
  assign admit_ok_o = (state_q == S_COMMIT_REQ) || (state_q == S_COMMIT_RSP) ||
      (state_q == S_FLIP) || (state_q == S_GROW_REQ) || (state_q == S_GROW_RSP) ||
      (state_q == S_GO) || (state_q == S_MOVE_REQ) || (state_q == S_MOVE_RSP) ||
      (state_q == S_ACK) || (state_q == S_REC);
  assign flip_hold_o = (state_q == S_FLIP);

  // Fields that other units act on
  logic unused_fields;
  assign unused_fields = ^{alloc_rsp_i.released, alloc_rsp_i.pages, ctrl_i.seq, ctrl_i.opcode,
                           cur_q.reserved, cur_q.chunk, cur_q.addr3, cur_q.addr2, cur_q.addr1,
                           cur_q.kv_head, cur_q.layer, cur_q.num_heads};

  // Assertions

`ifndef SYNTHESIS
  a_commit_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      commit_req_valid_o && !commit_req_ready_i |=> commit_req_valid_o && $stable(
      commit_req_o
  ));
  a_commit_rsp_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      commit_rsp_valid_i |-> state_q == S_COMMIT_RSP);
  a_start_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      start_i |-> step_go && !claim_o &&
      (is_seq_control(
      start_desc_i.opcode
  ) || is_epoch_change(
      start_desc_i.opcode
  )));
  a_fence_holds_seq_control :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fence_o && start_i |-> !is_seq_control(
      start_desc_i.opcode
  ));
  a_grow_product :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (state_q == S_GROW_REQ) |->
      grow_prod == GROW_PROD_W'(grow_q) * GROW_PROD_W'(open_count_i));
  a_grow_with_no_seq_control :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (state_q == S_GROW_REQ) |-> !seq_busy && !remap_busy_i);
  a_flip_with_no_seq_control :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      commit_go_valid_o && commit_go_o.flip |-> !seq_busy && !remap_busy_i);
  a_flip_layers_only_from_commit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      flip_send && (layers_q != '0) |-> cur_q.opcode == OP_COMMIT);
  a_release_accepted :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (state_q == S_UNRES_RSP) && alloc_rsp_valid_i |-> alloc_rsp_i.ok);
  a_open_draws_within_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ctrl_valid_i && step_go && wait_open[ctrl_i.ring] |->
      ctrl_i.hold_drawn <= park_info[ctrl_i.ring].held);
  a_open_sized :
  assert property (@(posedge clk_i) disable iff (!rst_ni) open_send |-> open_sized);
  a_close_drained :
  assert property (@(posedge clk_i) disable iff (!rst_ni) close_send |-> drained_i[cur_ring_q]);
  a_fork_drained :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fork_send |-> drained_i[cur_ring_q]);
  a_one_bt_push :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {open_send, close_send, flip_send, fork_send}
  ));
  a_one_record_push :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {rec_send, ctrl_apply, ack_send, fork_fail_send}
  ));
  a_parked_ring_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> !parked_o[start_ring_i]);
  a_one_commit_at_a_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i && is_epoch_change(
      start_desc_i.opcode
  ) |-> !commit_active_o);
  a_step_clear_of_check :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (state_q == S_IDLE) && job_checking_i |=> state_q == S_IDLE);
  a_marker_own_place :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      flip_send && (layers_q != '0) |-> marker_room_i && bt_push_o && (bt_o.op == BT_FLIP));
  a_no_marker_without_layers :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      bt_push_o |-> bt_o.op != BT_FLIP || layers_q != '0);
`endif

endmodule
