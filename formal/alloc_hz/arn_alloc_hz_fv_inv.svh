  // Strengthening invariants of the page proofs, included in the harness

  localparam int unsigned ENTRY_W = PAGE_ID_W + 1;
  localparam int unsigned LANE_W = 9;
  localparam int unsigned COUNT_WORDS = 2 * POOL / 4;
  localparam int unsigned ROOM_W = RES_W + 3;

  typedef logic [ENTRY_W-1:0] entry_t;

  // Note the initialization once it starts
  logic inited_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) inited_q <= 1'b0;
    else if (u_alloc.init_start) inited_q <= 1'b1;
  end

  // Size and base of each pool
  logic [1:0][PAGE_ID_W-1:0] size;
  logic [1:0][PAGE_ID_W-1:0] base;

  assign size[POOL_GLOBAL] = global_size_i;
  assign size[POOL_LOCAL] = local_size_i;
  assign base[POOL_GLOBAL] = '0;
  assign base[POOL_LOCAL] = global_size_i;

  function automatic logic in_pool(logic [PAGE_ID_W-1:0] page, logic pool);
    if (pool == POOL_GLOBAL) return page < global_size_i;
    return (page >= global_size_i) && (32'(page) < 32'(space));
  endfunction

  // Gather the stack state of both pools
  logic [1:0] stack_busy;
  logic [1:0][3:0] cache_count;
  logic [1:0][2:0] mem_words;
  logic [1:0] arriving;
  entry_t [1:0][7:0] cache;
  logic [1:0][WORDS-1:0][2*ENTRY_W-1:0] ram;
  logic [1:0][2*ENTRY_W-1:0] ram_rdata;
  logic [1:0][3:0] total;

  for (genvar s = 0; s < 2; s++) begin : g_stack_state
    assign stack_busy[s] = u_alloc.g_stack[s].u_stack.init_busy_q;
    assign cache_count[s] = u_alloc.g_stack[s].u_stack.cache_count_q;
    assign mem_words[s] = u_alloc.g_stack[s].u_stack.mem_words_q;
    assign arriving[s] = u_alloc.g_stack[s].u_stack.arriving_q;
    assign cache[s] = u_alloc.g_stack[s].u_stack.cache_q;
    assign ram_rdata[s] = u_alloc.g_stack[s].u_stack.ram_rdata;
    assign total[s] = 4'(u_alloc.g_stack[s].u_stack.total_o);
    for (genvar w = 0; w < WORDS; w++) begin : g_word
      assign ram[s][w] = u_alloc.g_stack[s].u_stack.u_ram.g_flops.mem_q[w];
    end
  end

  // Gather the freed pages on their way back
  hz_free_t [3:0] free_fifo;
  logic [3:0] free_fifo_valid;
  hz_free_t [1:0] out_fifo;
  logic [1:0] out_fifo_valid;

  for (genvar k = 0; k < 4; k++) begin : g_free_fifo
    assign free_fifo[k] = u_alloc.u_free_fifo.mem_q[k];
    assign free_fifo_valid[k] =
        32'(2'(k - 32'(u_alloc.u_free_fifo.rd_ptr_q))) < 32'(u_alloc.u_free_fifo.count_q);
  end

  for (genvar k = 0; k < 2; k++) begin : g_out_fifo
    assign out_fifo[k] = u_hz.u_out_fifo.mem_q[k];
    assign out_fifo_valid[k] =
        32'(1'(k - 32'(u_hz.u_out_fifo.rd_ptr_q))) < 32'(u_hz.u_out_fifo.count_q);
  end

  // Gather the count words as the next update sees them
  logic [COUNT_WORDS-1:0][4*LANE_W-1:0] count_mem;
  logic [COUNT_WORDS-1:0][4*LANE_W-1:0] count_word;

  for (genvar w = 0; w < COUNT_WORDS; w++) begin : g_count_word
    assign count_mem[w] = u_alloc.u_count.u_count_ram.g_flops.mem_q[w];
    assign count_word[w] = (u_alloc.u_count.wb_valid_q && 32'(u_alloc.u_count.wb_word_q) == w) ?
        u_alloc.u_count.wb_data_q : count_mem[w];
  end

  // Gather the count operations in the request stages
  localparam int unsigned STAGES = 7;
  logic [STAGES-1:0] stage_valid;
  alloc_req_t [STAGES-1:0] stage_req;

  for (genvar c = 0; c < 2; c++) begin : g_stage
    assign stage_valid[2*c] = u_alloc.g_skid[c].u_skid.main_valid_q;
    assign stage_req[2*c] = u_alloc.g_skid[c].u_skid.main_q;
    assign stage_valid[2*c+1] = u_alloc.g_skid[c].u_skid.skid_valid_q;
    assign stage_req[2*c+1] = u_alloc.g_skid[c].u_skid.skid_q;
  end

  always_comb begin
    stage_valid[4] = count_done;
    stage_req[4] = '0;
    stage_req[4].op = done_op;
    stage_req[4].page = done_page;
    stage_valid[5] = u_alloc.pick_valid_q;
    stage_req[5] = u_alloc.pick_q;
    stage_valid[6] = u_alloc.spare_valid_q;
    stage_req[6] = u_alloc.spare_q;
  end

  // Check the pipeline of count operations against the client model
  always_comb begin
    if (rst_ni) begin
      if (u_alloc.s2_count_q) assert (u_alloc.s2_valid_q);
      if (u_alloc.s2_valid_q) assert (u_alloc.s2_count_q == is_count_op(u_alloc.s2_op_q));
      for (int unsigned t = 0; t < STAGES; t++) begin
        if (stage_valid[t]) begin
          assert (stage_req[t].op != AL_MOVE);
          if (is_count_op(stage_req[t].op)) begin
            assert (32'(stage_req[t].page) < PAGES);
            assert (refs_q[stage_req[t].page] != '0 && busy_q[stage_req[t].page]);
            if (stage_req[t].op == AL_INCREF) assert (32'(refs_q[stage_req[t].page]) < REF_MAX);
          end
        end
      end
      if (cmd_held_q) assert (cmd_req_q.op != AL_MOVE);
      if (bt_held_q) assert (bt_req_q.op != AL_MOVE);
      if (cmd_held_q && is_count_op(cmd_req_q.op)) begin
        assert (32'(cmd_req_q.page) < PAGES);
        assert (refs_q[cmd_req_q.page] != '0 && !busy_q[cmd_req_q.page]);
        if (cmd_req_q.op == AL_INCREF) assert (32'(refs_q[cmd_req_q.page]) < REF_MAX);
      end
      if (bt_held_q && is_count_op(bt_req_q.op)) begin
        assert (32'(bt_req_q.page) < PAGES);
        assert (refs_q[bt_req_q.page] != '0 && !busy_q[bt_req_q.page]);
        if (bt_req_q.op == AL_INCREF) assert (32'(refs_q[bt_req_q.page]) < REF_MAX);
        if (cmd_held_q && is_count_op(cmd_req_q.op)) assert (cmd_req_q.page != bt_req_q.page);
      end
      if (reg_held_q) begin
        assert (32'(reg_q.page) < PAGES);
        assert (refs_q[reg_q.page] != '0 && !busy_q[reg_q.page]);
        assert (32'(pending_q[reg_q.page]) < PEND_MAX);
        if (cmd_held_q && is_count_op(cmd_req_q.op)) assert (cmd_req_q.page != reg_q.page);
        if (bt_held_q && is_count_op(bt_req_q.op)) assert (bt_req_q.page != reg_q.page);
      end
      if (u_hz.held_hit_q) begin
        assert (reg_held_q);
        if (u_hz.valid_q[u_hz.held_idx_q]) assert (u_hz.page_q[u_hz.held_idx_q] == reg_q.page);
      end
    end
  end

  // Before the initialization nothing moves
  always_comb begin
    if (rst_ni && !inited_q) begin
      assert (u_alloc.init_req_q == init_sent_q);
      assert (!u_alloc.init_run_q && !u_alloc.ready_q && !u_alloc.clear_busy_q);
      assert (stack_busy == '0);
    end
    if (rst_ni && inited_q) begin
      assert (init_sent_q && !u_alloc.init_req_q);
      assert (32'(u_alloc.space_q) == 32'(space));
      assert (32'(u_alloc.init_global_q) == 32'(global_size_i));
      assert (u_alloc.ready_q != u_alloc.init_run_q);
      if (u_alloc.ready_q) assert (!u_alloc.clear_busy_q && stack_busy == '0);
      if (u_alloc.clear_busy_q) assert (32'(u_alloc.clear_word_q) < COUNT_WORDS);
    end
    if (rst_ni && !u_alloc.ready_q) begin
      assert (!pool_sts.ready);
      assert (stage_valid == '0 && !u_alloc.s2_valid_q && !u_alloc.s2_count_q);
      assert (!cmd_held_q && !bt_held_q && !reg_held_q);
      assert (refs_q == '0 && pending_q == '0 && busy_q == '0);
      assert (u_hz.valid_q == '0);
      assert (u_alloc.u_free_fifo.count_q == '0 && u_hz.u_out_fifo.count_q == '0);
      assert (!u_alloc.u_count.wb_valid_q);
      for (int unsigned s = 0; s < 2; s++) begin
        if (inited_q) assert (32'(u_alloc.u_pool.free_q[s]) == 32'(size[s]));
        if (stack_busy[s] || !inited_q) begin
          assert (cache_count[s] == '0 && mem_words[s] == '0 && !arriving[s]);
        end
      end
    end
  end

  // Follow the stack initialization
  for (genvar s = 0; s < 2; s++) begin : g_init_check
    logic [PAGE_ID_W-1:0] top_id;

    assign top_id = base[s] + size[s] - 1'b1;

    always_comb begin
      if (rst_ni && stack_busy[s]) begin
        assert (u_alloc.g_stack[s].u_stack.init_pool_q == 1'(s));
        assert (u_alloc.g_stack[s].u_stack.init_base_q == base[s]);
        assert (32'(u_alloc.g_stack[s].u_stack.init_words_q) == 32'(size[s] >> 1));
        assert (u_alloc.g_stack[s].u_stack.init_odd_q == size[s][0]);
        assert (u_alloc.g_stack[s].u_stack.init_word_q <= u_alloc.g_stack[s].u_stack.init_words_q);
        assert (u_alloc.g_stack[s].u_stack.init_id_q ==
            top_id - PAGE_ID_W'({u_alloc.g_stack[s].u_stack.init_word_q, 1'b0}));
        for (int unsigned w = 0; w < WORDS; w++) begin
          if (w < 32'(u_alloc.g_stack[s].u_stack.init_word_q)) begin
            assert (ram[s][w] == {1'(s), top_id - PAGE_ID_W'(2 * w + 1), 1'(s),
                                  top_id - PAGE_ID_W'(2 * w)});
          end
        end
      end
    end
  end

  // Check the stack registers and every stacked entry
  for (genvar s = 0; s < 2; s++) begin : g_stack_check
    always_comb begin
      if (rst_ni && !stack_busy[s]) begin
        assert (u_alloc.g_stack[s].u_stack.has_word_q == (mem_words[s] != '0));
        assert (u_alloc.g_stack[s].u_stack.few_words_q == (mem_words[s] <= 3'd1));
        assert (u_alloc.g_stack[s].u_stack.at_least_q ==
            {cache_count[s] >= 4'd3, cache_count[s] >= 4'd2, cache_count[s] >= 4'd1, 1'b1});
        assert (u_alloc.g_stack[s].u_stack.short_q ==
            {total[s] < 4'd3, total[s] < 4'd2, total[s] < 4'd1, 1'b0});
      end
      if (rst_ni && inited_q && !stack_busy[s]) begin
        assert (cache_count[s] <= 4'd8);
        assert (mem_words[s] <= 3'(WORDS));
        if (arriving[s]) assert (cache_count[s] <= 4'd5);
        assert (32'(u_alloc.u_pool.free_q[s]) == 32'(total[s]));
        for (int unsigned i = 0; i < 8; i++) begin
          if (i < 32'(cache_count[s])) begin
            assert (cache[s][i][PAGE_ID_W] == 1'(s));
            assert (in_pool(cache[s][i][PAGE_ID_W-1:0], 1'(s)));
          end
        end
        for (int unsigned w = 0; w < WORDS; w++) begin
          if (w < 32'(mem_words[s])) begin
            assert (ram[s][w][PAGE_ID_W] == 1'(s) && ram[s][w][ENTRY_W+PAGE_ID_W] == 1'(s));
            assert (in_pool(ram[s][w][PAGE_ID_W-1:0], 1'(s)));
            assert (in_pool(ram[s][w][ENTRY_W+:PAGE_ID_W], 1'(s)));
          end
        end
        if (arriving[s]) begin
          assert (ram_rdata[s][PAGE_ID_W] == 1'(s) && ram_rdata[s][ENTRY_W+PAGE_ID_W] == 1'(s));
          assert (in_pool(ram_rdata[s][PAGE_ID_W-1:0], 1'(s)));
          assert (in_pool(ram_rdata[s][ENTRY_W+:PAGE_ID_W], 1'(s)));
        end
      end
    end
  end

  // Check the pages on their way back, the mover and the fixes, which no move can start
  always_comb begin
    if (rst_ni) begin
      assert (u_alloc.u_move.owed_q == '0 && u_alloc.u_move.pend_q == '0 &&
          !u_alloc.u_move.flight_q);
      if (u_alloc.spare_valid_q) assert (u_alloc.pick_valid_q);
      assert (u_alloc.u_pool.unheld_q ==
          u_alloc.u_pool.free_q[POOL_GLOBAL] - u_alloc.u_pool.held_q);
      if (!u_alloc.u_pool.room_stale_q) begin
        assert (u_alloc.u_pool.reserve_room_q ==
            ROOM_W'(u_alloc.u_pool.limit_q) -
            ROOM_W'(u_alloc.u_pool.committed_q));
        assert (u_alloc.u_pool.local_room_q ==
            ROOM_W'(POOL) -
            ROOM_W'(u_alloc.u_pool.local_size_q));
        assert (u_alloc.u_pool.global_room_q ==
            ROOM_W'(POOL) -
            ROOM_W'(u_alloc.u_pool.global_size_q));
        assert (u_alloc.u_pool.local_spare_q ==
            ROOM_W'(u_alloc.u_pool.local_size_q) -
            ROOM_W'(u_alloc.u_pool.committed_q) -
            ROOM_W'(ENTRIES));
      end
      if (init_sent_q) begin
        assert (32'(u_alloc.global_size_cfg_q) == 32'(global_size_i));
        assert (32'(u_alloc.local_size_cfg_q) == 32'(local_size_i));
      end

      assert (u_alloc.fix_valid_q == '0 && !u_alloc.s2_fix_q);
      assert (u_alloc.u_free_fifo.count_q <= 3'd4);
      assert (u_alloc.u_free_fifo.wr_ptr_q ==
          2'(u_alloc.u_free_fifo.rd_ptr_q + 2'(u_alloc.u_free_fifo.count_q)));
      assert (u_hz.u_out_fifo.wr_ptr_q ==
          1'(u_hz.u_out_fifo.rd_ptr_q + 1'(u_hz.u_out_fifo.count_q)));
      if (u_alloc.s2_count_q) assert (u_alloc.u_free_fifo.count_q <= 3'd3);
      assert (u_hz.u_out_fifo.count_q <= 2'd2);
      for (int unsigned k = 0; k < 4; k++) begin
        if (free_fifo_valid[k]) begin
          assert (in_pool(free_fifo[k].page, free_fifo[k].pool));
        end
      end
      for (int unsigned k = 0; k < 2; k++) begin
        if (out_fifo_valid[k]) begin
          assert (in_pool(out_fifo[k].page, out_fifo[k].pool));
        end
      end
      for (int unsigned i = 0; i < ENTRIES; i++) begin
        if (u_hz.valid_q[i]) begin
          assert (32'(u_hz.page_q[i]) < PAGES);
          assert (u_hz.pending_q[i] != '0 || u_hz.deferred_q[i]);
          assert (32'(u_hz.pending_q[i]) <= PEND_MAX);
          assert (u_hz.pending_q[i] == 8'(pending_q[u_hz.page_q[i]]));
          if (u_hz.deferred_q[i]) assert (in_pool(u_hz.page_q[i], u_hz.pool_q[i]));
          for (int unsigned j = i + 1; j < ENTRIES; j++) begin
            if (u_hz.valid_q[j]) assert (u_hz.page_q[i] != u_hz.page_q[j]);
          end
        end
      end
    end
  end

  // Read the count update against the stored words
  always_comb begin
    if (rst_ni && u_alloc.s2_count_q) begin
      assert (32'(u_alloc.s2_word_q) == 32'(u_alloc.s2_page_q >> 2));
      if (u_alloc.s2_from_wb_q) begin
        assert (u_alloc.u_count.wb_valid_q && u_alloc.u_count.wb_word_q == u_alloc.s2_word_q);
      end else begin
        assert (!(u_alloc.u_count.wb_valid_q && u_alloc.u_count.wb_word_q == u_alloc.s2_word_q));
        assert (u_alloc.u_count.cnt_rdata == count_mem[u_alloc.s2_word_q]);
      end
    end
    if (rst_ni && u_alloc.u_count.wb_valid_q && !u_alloc.u_count.wb_dirty_q) begin
      assert (u_alloc.u_count.wb_data_q == count_mem[u_alloc.u_count.wb_word_q]);
    end
  end

  // Page conservation and exact counts, page by page
  logic [PAGES-1:0] stacked;

  for (genvar p = 0; p < PAGES; p++) begin : g_page
    logic [OCC_W-1:0] on_stack;
    logic [OCC_W-1:0] on_way;
    logic in_init;
    logic in_space;
    logic counted;
    logic [LANE_W-1:0] lane;
    int unsigned tracked;

    always_comb begin
      on_stack = '0;
      on_way = '0;
      for (int unsigned s = 0; s < 2; s++) begin
        for (int unsigned i = 0; i < 8; i++) begin
          if (i < 32'(cache_count[s]) && 32'(cache[s][i][PAGE_ID_W-1:0]) == p) on_stack++;
        end
        for (int unsigned w = 0; w < WORDS; w++) begin
          if (w < 32'(mem_words[s])) begin
            if (32'(ram[s][w][PAGE_ID_W-1:0]) == p) on_stack++;
            if (32'(ram[s][w][ENTRY_W+:PAGE_ID_W]) == p) on_stack++;
          end
        end
        if (arriving[s]) begin
          if (32'(ram_rdata[s][PAGE_ID_W-1:0]) == p) on_stack++;
          if (32'(ram_rdata[s][ENTRY_W+:PAGE_ID_W]) == p) on_stack++;
        end
      end
      for (int unsigned k = 0; k < 4; k++) begin
        if (free_fifo_valid[k] && 32'(free_fifo[k].page) == p) on_way++;
      end
      for (int unsigned k = 0; k < 2; k++) begin
        if (out_fifo_valid[k] && 32'(out_fifo[k].page) == p) on_way++;
      end
      tracked = 0;
      for (int unsigned i = 0; i < ENTRIES; i++) begin
        if (u_hz.valid_q[i] && u_hz.deferred_q[i] && 32'(u_hz.page_q[i]) == p) on_way++;
        if (u_hz.valid_q[i] && 32'(u_hz.page_q[i]) == p) tracked += 32'(u_hz.pending_q[i]);
      end
    end

    assign stacked[p] = (on_stack != '0);
    assign in_space = p < 32'(space);
    assign in_init = in_space && stack_busy[(p >= 32'(global_size_i)) ? POOL_LOCAL : POOL_GLOBAL];
    assign counted = !u_alloc.clear_busy_q || (p / 4 < 32'(u_alloc.clear_word_q));
    assign lane = count_word[p/4][(p%4)*LANE_W+:LANE_W];

    always_comb begin
      if (rst_ni && inited_q) begin
        // Every page is free or held, exactly once
        assert (32'(on_stack) + 32'(on_way) + 32'(refs_q[p] != '0) + 32'(in_init) ==
            32'(in_space));
        // A page with reads in flight has its tracker entry and is neither stacked nor on its
        // way to a stack
        if (pending_q[p] != '0) begin
          assert (on_stack == '0);
          for (int unsigned k = 0; k < 2; k++) begin
            assert (!(out_fifo_valid[k] && 32'(out_fifo[k].page) == p));
          end
        end
        // The stored count is the number of references less one
        if (counted) begin
          assert (lane[LANE_W-1] == (p >= 32'(global_size_i)));
          assert (32'(lane[LANE_W-2:0]) == ((refs_q[p] != '0) ? 32'(refs_q[p]) - 1 : 0));
        end
      end
      if (rst_ni) begin
        assert (32'(pending_q[p]) == tracked);
        assert (32'(busy_q[p]) == (
            32'(stage_valid[0] && is_count_op(stage_req[0].op) && 32'(stage_req[0].page) == p) +
            32'(stage_valid[1] && is_count_op(stage_req[1].op) && 32'(stage_req[1].page) == p) +
            32'(stage_valid[2] && is_count_op(stage_req[2].op) && 32'(stage_req[2].page) == p) +
            32'(stage_valid[3] && is_count_op(stage_req[3].op) && 32'(stage_req[3].page) == p) +
            32'(stage_valid[4] && is_count_op(stage_req[4].op) && 32'(stage_req[4].page) == p) +
            32'(stage_valid[5] && is_count_op(stage_req[5].op) && 32'(stage_req[5].page) == p) +
            32'(stage_valid[6] && is_count_op(stage_req[6].op) && 32'(stage_req[6].page) == p)));
      end
    end
  end

  // Count the pages of each pool that are off its stack
  for (genvar s = 0; s < 2; s++) begin : g_pool_count
    logic [OCC_W-1:0] off_stack;

    always_comb begin
      off_stack = '0;
      for (int unsigned p = 0; p < PAGES; p++) begin
        if (in_pool(PAGE_ID_W'(p), 1'(s)) && !stacked[p]) off_stack++;
      end
      if (rst_ni && inited_q && !stack_busy[s]) begin
        assert (32'(u_alloc.u_pool.free_q[s]) + 32'(off_stack) == 32'(size[s]));
      end
    end
  end
