// Formal harness of the staging slot handoff

module arn_fch_ready_fv #(
    parameter int unsigned SLOTS = 4,
    parameter int unsigned END_DEPTH = 2,
    parameter int unsigned WORD_CNT_W = 2
) (
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic                          alloc_valid_i,
    input logic [arn_pkg::STG_W-1:0]     alloc_stg_i,
    input logic [WORD_CNT_W-1:0]         alloc_words_i,
    input logic                          end_valid_i,
    input logic                          k_landed_i,
    input logic [arn_pkg::STG_W-1:0]     k_landed_stg_i,
    input logic                          v_landed_i,
    input logic [arn_pkg::STG_W-1:0]     v_landed_stg_i,
    input logic                          k_err_i,
    input logic [arn_pkg::STG_W-1:0]     k_err_stg_i,
    input logic                          v_err_i,
    input logic [arn_pkg::STG_W-1:0]     v_err_stg_i,
    input logic                          slot_ready_i
);

  import arn_pkg::*;

  localparam int unsigned TAG_W = 3;

  typedef enum logic [1:0] {
    S_FREE,
    S_PENDING
  } slot_state_e;

  // Number the passes by their end markers
  logic [TAG_W-1:0] pushed_q;
  logic [TAG_W-1:0] handed_q;
  slot_t alloc;
  slot_t end_marker;
  logic end_ready;
  logic slot_valid;
  slot_t slot;

  always_comb begin
    alloc = '0;
    alloc.stg = alloc_stg_i;
    end_marker = '0;
    end_marker.end_mark = 1'b1;
    end_marker.job = JOB_W'(pushed_q);
  end

  arn_fch_ready #(
      .SLOTS     (SLOTS),
      .END_DEPTH (END_DEPTH),
      .WORD_CNT_W(WORD_CNT_W)
  ) u_dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .alloc_valid_i (alloc_valid_i),
      .alloc_i       (alloc),
      .alloc_words_i (alloc_words_i),
      .end_valid_i   (end_valid_i),
      .end_ready_o   (end_ready),
      .end_i         (end_marker),
      .k_landed_i    (k_landed_i),
      .k_landed_stg_i(k_landed_stg_i),
      .v_landed_i    (v_landed_i),
      .v_landed_stg_i(v_landed_stg_i),
      .k_err_i       (k_err_i),
      .k_err_stg_i   (k_err_stg_i),
      .v_err_i       (v_err_i),
      .v_err_stg_i   (v_err_stg_i),
      .slot_valid_o  (slot_valid),
      .slot_ready_i  (slot_ready_i),
      .slot_o        (slot)
  );

  // Hold reset in the first cycle only
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_ni);
    else assume (rst_ni);
  end

  // Model every slot: free, or allocated to a pass with words still to land
  slot_state_e [SLOTS-1:0] state_q;
  logic [SLOTS-1:0][TAG_W-1:0] pass_q;
  logic [SLOTS-1:0][WORD_CNT_W-1:0] left_q;
  logic end_held_q;

  always_comb begin
    if (alloc_valid_i) begin
      assume (32'(alloc_stg_i) < SLOTS && state_q[alloc_stg_i] == S_FREE);
      assume (alloc_words_i != '0);
    end
    if (k_landed_i) begin
      assume (32'(k_landed_stg_i) < SLOTS && state_q[k_landed_stg_i] == S_PENDING);
      assume (left_q[k_landed_stg_i] != '0);
      assume (!(alloc_valid_i && alloc_stg_i == k_landed_stg_i));
    end
    if (v_landed_i) begin
      assume (32'(v_landed_stg_i) < SLOTS && state_q[v_landed_stg_i] == S_PENDING);
      assume (left_q[v_landed_stg_i] != '0);
      assume (!(alloc_valid_i && alloc_stg_i == v_landed_stg_i));
    end
    if (k_landed_i && v_landed_i && k_landed_stg_i == v_landed_stg_i) begin
      assume (32'(left_q[k_landed_stg_i]) >= 2);
    end
    if (k_err_i) assume (32'(k_err_stg_i) < SLOTS && state_q[k_err_stg_i] == S_PENDING);
    if (v_err_i) assume (32'(v_err_stg_i) < SLOTS && state_q[v_err_stg_i] == S_PENDING);
    if (end_held_q) assume (end_valid_i);
  end

  logic end_push;
  logic out_fire;

  assign end_push = end_valid_i && end_ready;
  assign out_fire = slot_valid && slot_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= {SLOTS{S_FREE}};
      pass_q <= '0;
      left_q <= '0;
      pushed_q <= '0;
      handed_q <= '0;
      end_held_q <= 1'b0;
    end else begin
      end_held_q <= end_valid_i && !end_ready;
      if (end_push) pushed_q <= pushed_q + 1'b1;
      if (out_fire && slot.end_mark) handed_q <= handed_q + 1'b1;
      for (int unsigned s = 0; s < SLOTS; s++) begin
        if (alloc_valid_i && 32'(alloc_stg_i) == s) begin
          state_q[s] <= S_PENDING;
          pass_q[s]  <= pushed_q;
          left_q[s]  <= alloc_words_i;
        end else begin
          left_q[s] <= left_q[s] - WORD_CNT_W'(k_landed_i && 32'(k_landed_stg_i) == s) -
              WORD_CNT_W'(v_landed_i && 32'(v_landed_stg_i) == s);
          if (out_fire && !slot.end_mark && 32'(slot.stg) == s) state_q[s] <= S_FREE;
        end
      end
    end
  end

  // A handed slot was allocated, has landed in full, belongs to the pass being handed and is
  // handed once. An end marker comes in pass order after every slot of its pass.
  always_comb begin
    if (rst_ni && out_fire) begin
      if (slot.end_mark) begin
        assert (TAG_W'(slot.job) == handed_q);
        for (int unsigned s = 0; s < SLOTS; s++) begin
          assert (!(state_q[s] == S_PENDING && pass_q[s] == handed_q));
        end
      end else begin
        assert (32'(slot.stg) < SLOTS);
        assert (state_q[slot.stg] == S_PENDING);
        assert (left_q[slot.stg] == '0);
        assert (pass_q[slot.stg] == handed_q);
      end
    end
  end

`ifdef FV_COVER
  // Reach a second pass with slots landing out of allocation order
  always_comb begin
    if (rst_ni) begin
      cover (out_fire && slot.end_mark && handed_q == TAG_W'(1));
      cover (out_fire && !slot.end_mark && handed_q == TAG_W'(1) && pushed_q == TAG_W'(3));
    end
  end
`endif

endmodule
