// Chunk path of the block-table unit

`timescale 1ns / 1ps

module arn_bt_chunk_tb;

  import arn_pkg::*;

  localparam cfg_t CFG = CFG_SIM;
  localparam logic [ADDR_W-1:0] BT_BASE = 48'h10_0000;
  localparam int unsigned TABLE_LOG2 = 16;
  localparam int unsigned WATCHDOG = 200000;
  localparam int unsigned SINK_ENTRY = 1;
  localparam int unsigned RING_ENTRY = 3;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1.25 clk = !clk;

  // Unit under test and its ports
  glb_cfg_t glb_cfg;
  logic req_valid;
  logic req_ready;
  bt_req_t req;
  logic ctrl_done_valid;
  ctrl_done_t ctrl_done;
  logic remap_busy;
  logic lcfg_req_valid;
  logic [LAYER_W-1:0] lcfg_req_layer;
  sys_rd_req_t sys_rd_req;
  sys_rd_rsp_t sys_rd_rsp;
  sys_wr_req_t sys_wr_req;
  sys_wr_rsp_t sys_wr_rsp;
  logic alloc_req_valid;
  logic alloc_req_ready;
  alloc_req_t alloc_req;
  logic alloc_rsp_valid;
  logic alloc_rsp_ready;
  alloc_rsp_t alloc_rsp;
  logic hz_reg_valid;
  logic hz_ready;
  logic ref_ready;
  bit stall;
  hz_page_t hz_reg;
  logic app_valid;
  logic app_ready;
  bit shared_released;
  app_req_t app_req;
  logic ref_valid;
  page_ref_t ref_out;
  logic table_hold;
  logic sts_valid;
  bt_sts_t sts;
  logic err_evt_valid;
  err_evt_t err_evt;

  arn_bt #(
      .CFG(CFG)
  ) u_bt (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .glb_cfg_i        (glb_cfg),
      .req_valid_i      (req_valid),
      .req_ready_o      (req_ready),
      .req_i            (req),
      .ctrl_done_valid_o(ctrl_done_valid),
      .ctrl_done_o      (ctrl_done),
      .epoch_busy_i     (2'b00),
      .remap_busy_o     (remap_busy),
      .lcfg_req_valid_o (lcfg_req_valid),
      .lcfg_req_ready_i (1'b1),
      .lcfg_req_layer_o (lcfg_req_layer),
      .lcfg_rsp_valid_i (1'b0),
      .lcfg_rsp_i       ('0),
      .sys_rd_req_o     (sys_rd_req),
      .sys_rd_rsp_i     (sys_rd_rsp),
      .sys_wr_req_o     (sys_wr_req),
      .sys_wr_rsp_i     (sys_wr_rsp),
      .alloc_req_valid_o(alloc_req_valid),
      .alloc_req_ready_i(alloc_req_ready),
      .alloc_req_o      (alloc_req),
      .alloc_rsp_valid_i(alloc_rsp_valid),
      .alloc_rsp_ready_o(alloc_rsp_ready),
      .alloc_rsp_i      (alloc_rsp),
      .hz_reg_valid_o   (hz_reg_valid),
      .hz_reg_ready_i   (hz_ready),
      .hz_reg_o         (hz_reg),
      .app_valid_o      (app_valid),
      .app_ready_i      (app_ready),
      .app_req_o        (app_req),
      .ref_valid_o      (ref_valid),
      .ref_ready_i      (ref_ready),
      .ref_o            (ref_out),
      .table_hold_o     (table_hold),
      .sts_valid_o      (sts_valid),
      .sts_ready_i      (1'b1),
      .sts_o            (sts),
      .err_evt_valid_o  (err_evt_valid),
      .err_evt_o        (err_evt)
  );

  // Block-table memory, one entry a word
  logic [31:0] mem[logic [ADDR_W-1:0]];

  function automatic logic [31:0] mem_word(input logic [ADDR_W-1:0] addr);
    return mem.exists(addr) ? mem[addr] : 32'h0;
  endfunction

  // Each test takes a table of its own, which the translation cache has not seen
  int unsigned table_idx;

  function automatic logic [ADDR_W-1:0] entry_addr(input int unsigned entry);
    return BT_BASE + (ADDR_W'(table_idx) << TABLE_LOG2) + ADDR_W'(4 * entry);
  endfunction

  // Read port: four beats a line
  logic [ADDR_W-1:0] rd_addr_q[$];
  int unsigned rd_beat;

  always_comb begin
    sys_rd_rsp = '0;
    sys_rd_rsp.ar_ready = 1'b1;
    sys_rd_rsp.r_valid = (rd_addr_q.size() != 0);
    if (rd_addr_q.size() != 0) begin
      for (int k = 0; k < 4; k++) begin
        sys_rd_rsp.r.data[32*k+:32] = mem_word(rd_addr_q[0] + ADDR_W'(16 * rd_beat + 4 * k));
      end
      sys_rd_rsp.r.last = (rd_beat == 3);
    end
  end

  always @(posedge clk) begin
    if (sys_rd_rsp.r_valid && sys_rd_req.r_ready) begin
      if (rd_beat == 3) begin
        rd_beat <= 0;
        void'(rd_addr_q.pop_front());
      end else begin
        rd_beat <= rd_beat + 1;
      end
    end
    if (sys_rd_req.ar_valid) rd_addr_q.push_back(sys_rd_req.ar.addr);
  end

  // Write port: one beat, one response
  logic [ADDR_W-1:0] wr_addr_q[$];
  int unsigned wr_beats;
  int unsigned b_due;
  int unsigned writes_seen;

  assign sys_wr_rsp.aw_ready = 1'b1;
  assign sys_wr_rsp.w_ready  = (wr_addr_q.size() != 0);
  assign sys_wr_rsp.b_valid  = (b_due != 0);
  assign sys_wr_rsp.b_resp   = RESP_OKAY;

  always @(posedge clk) begin
    if (sys_wr_req.aw_valid) wr_addr_q.push_back(sys_wr_req.aw.addr);
    if (sys_wr_req.w_valid && sys_wr_rsp.w_ready) begin
      for (int k = 0; k < 4; k++) begin
        if (sys_wr_req.w.strb[4*k]) begin
          mem[wr_addr_q[0]+ADDR_W'(4*k)] = sys_wr_req.w.data[32*k+:32];
          writes_seen++;
        end
      end
      void'(wr_addr_q.pop_front());
    end
    b_due <= b_due + ((sys_wr_req.w_valid && sys_wr_rsp.w_ready) ? 1 : 0) -
        ((sys_wr_rsp.b_valid && sys_wr_req.b_ready) ? 1 : 0);
  end

  // Allocator: local pages count up, every release is answered as released
  int unsigned next_local;
  logic rsp_pending;
  logic [PAGE_ID_W-1:0] released[$];
  int unsigned release_cycle[logic [PAGE_ID_W-1:0]];
  int unsigned cycle;

  assign alloc_req_ready = !rsp_pending;
  assign alloc_rsp_valid = rsp_pending;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (alloc_rsp_valid && alloc_rsp_ready) rsp_pending <= 1'b0;
    if (alloc_req_valid && alloc_req_ready) begin
      rsp_pending <= 1'b1;
      alloc_rsp <= '0;
      alloc_rsp.ok <= 1'b1;
      alloc_rsp.released <= (alloc_req.op != AL_RELEASE_SHARED) || shared_released;
      if (alloc_req.op == AL_ALLOC) begin
        alloc_rsp.pages[0] <= PAGE_ID_W'(next_local);
        next_local <= next_local + 1;
      end else begin
        released.push_back(alloc_req.page);
        release_cycle[alloc_req.page] = cycle;
      end
    end
  end

  // Streams out of the unit
  app_req_t apps[$];
  page_ref_t refs[$];
  bt_sts_t stss[$];
  int unsigned reg_cycle[logic [PAGE_ID_W-1:0]];
  int unsigned late_releases;

  int unsigned reg_count[logic [PAGE_ID_W-1:0]];
  int unsigned ref_count[logic [PAGE_ID_W-1:0]];

  // Stall the ready signals at random when asked
  always @(negedge clk) begin
    app_ready <= !stall || ($urandom_range(3) != 0);
    hz_ready  <= !stall || ($urandom_range(2) != 0);
    ref_ready <= !stall || ($urandom_range(3) != 0);
  end

  always @(posedge clk) begin
    if (app_valid && app_ready) apps.push_back(app_req);
    if (ref_valid && ref_ready) begin
      refs.push_back(ref_out);
      if (!ref_out.end_mark) ref_count[ref_out.page] = ref_count[ref_out.page] + 1;
    end
    if (sts_valid) stss.push_back(sts);
    if (hz_reg_valid && hz_ready) begin
      reg_cycle[hz_reg.page] = cycle;
      reg_count[hz_reg.page] = reg_count[hz_reg.page] + 1;
    end
  end

  // Every registration is closed by one read, a copy's source by the copy
  task automatic check_registrations(input int unsigned copy_src, input bit copied);
    foreach (reg_count[page]) begin
      check(reg_count[page] == ref_count[page] + ((copied && (page == copy_src)) ? 1 : 0),
            $sformatf(
            "page %0d registered %0d times for %0d reads", page, reg_count[page], ref_count[page]));
    end
    foreach (ref_count[page]) begin
      check(reg_count.exists(page), $sformatf("page %0d read but never registered", page));
    end
  endtask

  // Expected passes and page lists
  int errors;

  task automatic check(input bit ok, input string what);
    if (!ok) begin
      errors++;
      $display("FAIL %s", what);
    end
  endtask

  // One job at a time
  task automatic run_job(input job_t job);
    int unsigned waited;
    @(negedge clk);
    req = '0;
    req.op = BT_JOB;
    req.job = job;
    req_valid = 1'b1;
    while (!req_ready) @(negedge clk);
    @(negedge clk);
    req_valid = 1'b0;
    waited = 0;
    while ((stss.size() == 0) && (waited < WATCHDOG)) begin
      @(posedge clk);
      waited++;
    end
    check(waited < WATCHDOG, "job finished before the watchdog");
    $display("  record after %0d cycles", waited);
    repeat (20) @(posedge clk);
  endtask

  function automatic job_t base_job(input int unsigned pos, input int unsigned chunk,
                                    input int unsigned heads, input bit is_local,
                                    input int unsigned sinks, input int unsigned window);
    job_t job;
    job = '0;
    job.pos = POS_W'(pos);
    job.chunk = CHUNK_LEN_W'(chunk);
    job.num_heads = HEADS_W'(heads);
    job.bt_base = BT_BASE;
    job.kv_head = KVH_W'(table_idx);
    job.snap.kind = is_local ? KIND_LOCAL : KIND_GLOBAL;
    job.snap.sinks = 7'(sinks);
    job.snap.window = 16'(window);
    return job;
  endfunction

  // Compare the page list of every pass with the union of its rows' keys
  task automatic check_passes(
      input int unsigned pos, input int unsigned chunk, input int unsigned heads,
      input bit is_local, input int unsigned sinks, input int unsigned window,
      input int unsigned global_page[int unsigned], input int unsigned sink_page[int unsigned],
      input int unsigned ring_page[int unsigned]);
    int unsigned row;
    int unsigned num;
    int unsigned rows;
    int unsigned qa;
    int unsigned qb;
    int unsigned key_lo;
    int unsigned idx;
    page_ref_t want[$];
    page_ref_t item;
    row = 0;
    num = 0;
    idx = 0;
    while (row < chunk * heads) begin
      // Rows of the pass: up to 8, one position page
      qa   = pos + row / heads;
      rows = 1;
      while ((rows < 8) && (row + rows < chunk * heads) &&
             ((pos + (row + rows) / heads) / 32 == qa / 32)) begin
        rows++;
      end
      qb = pos + (row + rows - 1) / heads;
      want.delete();
      if (!is_local) begin
        for (int unsigned lp = 0; lp <= qb / 32; lp++) begin
          item = '0;
          item.page = PAGE_ID_W'(global_page[lp]);
          item.lpage = LPAGE_W'(lp);
          item.row_hi = (lp == qb / 32) ? ROW_W'(qb % 32) : ROW_W'(31);
          want.push_back(item);
        end
      end else begin
        for (int unsigned sp = 0; 32 * sp < ((sinks < qb + 1) ? sinks : qb + 1); sp++) begin
          item = '0;
          item.page = PAGE_ID_W'(sink_page[sp]);
          item.lpage = LPAGE_W'(sp);
          item.row_hi = ROW_W'((((sinks < qb + 1) ? sinks : qb + 1) - 1 - 32 * sp > 31) ? 31 :
                               ((sinks < qb + 1) ? sinks : qb + 1) - 1 - 32 * sp);
          want.push_back(item);
        end
        key_lo = (qa + 1 > window + sinks) ? qa + 1 - window : sinks;
        if (qb >= sinks) begin
          for (int unsigned lp = key_lo / 32; lp <= qb / 32; lp++) begin
            item = '0;
            item.page = PAGE_ID_W'(ring_page[lp]);
            item.lpage = LPAGE_W'(lp);
            item.row_lo = (lp == key_lo / 32) ? ROW_W'(key_lo % 32) : '0;
            item.row_hi = (lp == qb / 32) ? ROW_W'(qb % 32) : ROW_W'(31);
            want.push_back(item);
          end
        end
      end
      foreach (want[k]) begin
        check(idx < refs.size(), $sformatf("pass %0d ref %0d present", num, k));
        if (idx < refs.size()) begin
          check(
              !refs[idx].end_mark && (refs[idx].page == want[k].page) &&
                (refs[idx].lpage == want[k].lpage) && (refs[idx].row_lo == want[k].row_lo) &&
                (refs[idx].row_hi == want[k].row_hi) && (refs[idx].pass.num == PASS_W'(num)),
              $sformatf(
              "pass %0d (q %0d..%0d) ref %0d: page %0d lpage %0d rows %0d..%0d, want page %0d lpage %0d rows %0d..%0d",
              num,
              qa,
              qb,
              k,
              refs[idx].page,
              refs[idx].lpage,
              refs[idx].row_lo,
              refs[idx].row_hi,
              want[k].page,
              want[k].lpage,
              want[k].row_lo,
              want[k].row_hi
              ));
        end
        idx++;
      end
      check(
          (idx < refs.size()) && refs[idx].end_mark && (refs[idx].pass.num == PASS_W'(num)) &&
            (refs[idx].pass.last == (row + rows == chunk * heads)) && (refs[idx].status == ST_OK),
          $sformatf("pass %0d ends with its marker", num));
      idx++;
      row += rows;
      num++;
    end
    check(idx == refs.size(), $sformatf("%0d refs, want %0d", refs.size(), idx));
    $display("  %0d passes, %0d refs checked", num, idx);
  endtask

  // Every page released after its last registration
  task automatic check_release_order();
    foreach (release_cycle[page]) begin
      if (reg_cycle.exists(page)) begin
        check(release_cycle[page] > reg_cycle[page], $sformatf(
              "page %0d released at %0d before its registration at %0d",
              page,
              release_cycle[page],
              reg_cycle[page]
              ));
      end
    end
  endtask

  task automatic clear_streams();
    apps.delete();
    refs.delete();
    stss.delete();
    released.delete();
    release_cycle.delete();
    reg_cycle.delete();
    reg_count.delete();
    ref_count.delete();
  endtask

  function automatic bit app_is(input int unsigned k, input int unsigned page,
                                input int unsigned row, input int unsigned rows,
                                input int unsigned tok, input bit last);
    return (k < apps.size()) && (apps[k].page == PAGE_ID_W'(page)) &&
        (apps[k].row == ROW_W'(row)) && (apps[k].rows == SEG_ROWS_W'(rows)) &&
        (apps[k].tok == CHUNK_LEN_W'(tok)) && (apps[k].last == last) && !apps[k].drop &&
        !apps[k].copy;
  endfunction

  initial begin
    job_t job;
    int unsigned gp[int unsigned];
    int unsigned sp[int unsigned];
    int unsigned rp[int unsigned];
    bt_header_t header;

    errors = 0;
    table_idx = 0;
    next_local = 1000;
    rsp_pending = 1'b0;
    rd_beat = 0;
    b_due = 0;
    cycle = 0;
    writes_seen = 0;
    req_valid = 1'b0;
    req = '0;
    stall = 1'b0;
    shared_released = 1'b1;
    app_ready = 1'b1;
    hz_ready = 1'b1;
    ref_ready = 1'b1;
    glb_cfg = '0;
    glb_cfg.enable = 1'b1;
    glb_cfg.bt_table_log2 = 5'(TABLE_LOG2);
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    repeat (5) @(posedge clk);

    // Global chunk from position 0 over two new pages
    $display("global chunk t=0 C=64 H=4");
    clear_streams();
    job = base_job(0, 64, 4, 1'b0, 0, 0);
    job.adm.count = 2;
    job.adm.pages[0] = 100;
    job.adm.pages[1] = 101;
    run_job(job);
    check(apps.size() == 2, $sformatf("two appends, saw %0d", apps.size()));
    check(app_is(0, 100, 0, 32, 0, 1'b0), "append of page 0");
    check(app_is(1, 101, 0, 32, 32, 1'b1), "append of page 1");
    check(mem_word(entry_addr(0)) == {1'b1, 14'd0, 17'd100}, "entry 0 maps page 100");
    check(mem_word(entry_addr(1)) == {1'b1, 14'd1, 17'd101}, "entry 1 maps page 101");
    gp[0] = 100;
    gp[1] = 101;
    check_passes(0, 64, 4, 1'b0, 0, 0, gp, sp, rp);
    check(
        (stss.size() == 1) && (stss[0].status == ST_OK) && (stss[0].pages_new == 16'd2) &&
          (stss[0].pages_read == 32'd48),
        "one record: OK, 2 new pages, 48 reads");

    // Global chunk from inside page 1 into a new page 2
    $display("global chunk t=40 C=30 H=2");
    clear_streams();
    job = base_job(40, 30, 2, 1'b0, 0, 0);
    job.adm.count = 1;
    job.adm.pages[0] = 102;
    run_job(job);
    check(apps.size() == 2, $sformatf("two appends, saw %0d", apps.size()));
    check(app_is(0, 101, 8, 24, 0, 1'b0), "append into page 1 from row 8");
    check(app_is(1, 102, 0, 6, 24, 1'b1), "append of page 2");
    gp[2] = 102;
    check_passes(40, 30, 2, 1'b0, 0, 0, gp, sp, rp);
    check((stss.size() == 1) && (stss[0].status == ST_OK) && (stss[0].pages_new == 16'd1),
          "one record: OK, 1 new page");

    // A chunk over a page that is mapped already fails before it writes
    $display("global chunk over a mapped page");
    clear_streams();
    table_idx = 1;
    for (int unsigned k = 0; k < 3; k++) mem[entry_addr(k)] = {1'b1, 14'(k), 17'(300 + k)};
    job = base_job(96, 40, 1, 1'b0, 0, 0);
    job.adm.count = 2;
    job.adm.pages[0] = 103;
    job.adm.pages[1] = 104;
    mem[entry_addr(4)] = {1'b1, 14'd4, 17'd555};
    run_job(job);
    check((stss.size() == 1) && (stss[0].status == ST_SEQ_STATE) && (stss[0].pages_new == 16'd0),
          "record says ST_SEQ_STATE with no new page");
    check(mem_word(entry_addr(3)) == '0, "entry 3 stays unmapped");
    check((released.size() == 2) && (released[0] == 103) && (released[1] == 104),
          "both admission pages go back");
    foreach (apps[k]) check(apps[k].drop, $sformatf("append %0d dropped", k));
    foreach (refs[k]) check(refs[k].end_mark, $sformatf("ref %0d is an end marker", k));

    // Local chunk from 0 with S = 4, W = 64 (R = 3), over four pages and one slide
    $display("local chunk t=0 C=100 H=1 S=4 W=64");
    clear_streams();
    table_idx = 2;
    header = '0;
    header.valid = 1'b1;
    header.ring_len = 11'd3;
    mem[entry_addr(0)] = 32'(header);
    job = base_job(0, 100, 1, 1'b1, 4, 64);
    job.adm.count = 1;
    job.adm.pages[0] = 200;
    next_local = 1000;
    run_job(job);
    check(apps.size() == 5, $sformatf("five appends, saw %0d", apps.size()));
    check(app_is(0, 200, 0, 4, 0, 1'b0), "sink append");
    check(app_is(1, 1000, 4, 28, 4, 1'b0), "ring page 0 append");
    check(app_is(2, 1001, 0, 32, 32, 1'b0), "ring page 1 append");
    check(app_is(3, 1002, 0, 32, 64, 1'b0), "ring page 2 append");
    check(app_is(4, 1003, 0, 4, 96, 1'b1), "ring page 3 append");
    check(mem_word(entry_addr(SINK_ENTRY)) == {1'b1, 14'd0, 17'd200}, "sink entry 0");
    check(mem_word(entry_addr(RING_ENTRY)) == {1'b1, 14'd3, 17'd1003}, "ring slot 0 holds page 3");
    check((released.size() == 1) && (released[0] == 1000), "the slide releases ring page 0");
    sp[0] = 200;
    rp[0] = 1000;
    rp[1] = 1001;
    rp[2] = 1002;
    rp[3] = 1003;
    check_passes(0, 100, 1, 1'b1, 4, 64, gp, sp, rp);
    check_release_order();
    check(
        (stss.size() == 1) && (stss[0].status == ST_OK) && (stss[0].pages_new == 16'd5) &&
          (stss[0].pages_freed == 16'd1),
        "one record: OK, 5 new, 1 freed");
    foreach (released[k]) $display("  released page %0d", released[k]);
    foreach (stss[k]) begin
      $display("  record: status %0d read %0d new %0d freed %0d", stss[k].status,
               stss[k].pages_read, stss[k].pages_new, stss[k].pages_freed);
    end

    // Local chunk whose second page is mapped already fails before its first append
    $display("local chunk over mapped ring pages");
    clear_streams();
    job = base_job(60, 10, 1, 1'b1, 4, 64);
    next_local = 2000;
    run_job(job);
    check((stss.size() == 1) && (stss[0].status == ST_SEQ_STATE) && (stss[0].pages_new == 16'd0),
          "record says ST_SEQ_STATE with no new page");
    check(next_local == 2000, "no ring page taken");
    check(released.size() == 0, "no page released");
    check(mem_word(entry_addr(RING_ENTRY + 2)) == {1'b1, 14'd2, 17'd1002}, "ring slot 2 unchanged");
    foreach (apps[k]) check(apps[k].drop, $sformatf("append %0d dropped", k));
    foreach (refs[k]) check(refs[k].end_mark, $sformatf("ref %0d is an end marker", k));

    // Local chunk from 0 with S = 36, so that position page 1 splits and a pass straddles S
    $display("local chunk t=0 C=70 H=3 S=36 W=64");
    clear_streams();
    table_idx = 3;
    mem[entry_addr(0)] = 32'(header);
    job = base_job(0, 70, 3, 1'b1, 36, 64);
    job.adm.count = 2;
    job.adm.pages[0] = 210;
    job.adm.pages[1] = 211;
    next_local = 3000;
    run_job(job);
    check(apps.size() == 4, $sformatf("four appends, saw %0d", apps.size()));
    check(app_is(0, 210, 0, 32, 0, 1'b0), "sink page 0 append");
    check(app_is(1, 211, 0, 4, 32, 1'b0), "sink page 1 append");
    check(app_is(2, 3000, 4, 28, 36, 1'b0), "ring page 1 append");
    check(app_is(3, 3001, 0, 6, 64, 1'b1), "ring page 2 append");
    sp.delete();
    rp.delete();
    sp[0] = 210;
    sp[1] = 211;
    rp[1] = 3000;
    rp[2] = 3001;
    check_passes(0, 70, 3, 1'b1, 36, 64, gp, sp, rp);
    check(
        (stss.size() == 1) && (stss[0].status == ST_OK) && (stss[0].pages_new == 16'd4) &&
          (stss[0].pages_freed == 16'd0),
        "one record: OK, 4 new, none freed");
    foreach (stss[k]) begin
      $display("  record: status %0d read %0d new %0d freed %0d", stss[k].status,
               stss[k].pages_read, stss[k].pages_new, stss[k].pages_freed);
    end

    // Shared global chunk that copies its first page into the spare, under backpressure
    $display("shared global chunk t=40 C=30 H=1 with a copy");
    stall = 1'b1;
    clear_streams();
    table_idx = 4;
    mem[entry_addr(0)] = {1'b1, 14'd0, 17'd400};
    mem[entry_addr(1)] = {1'b1, 14'd1, 17'd401};
    job = base_job(40, 30, 1, 1'b0, 0, 0);
    job.shared = 1'b1;
    job.adm.count = 1;
    job.adm.pages[0] = 402;
    job.adm.spare_valid = 1'b1;
    job.adm.spare = 499;
    run_job(job);
    check(
        (apps.size() == 2) && (apps[0].page == 499) && (apps[0].row == 8) && (apps[0].rows == 24) &&
          apps[0].copy && (apps[0].copy_src == 401) && (apps[0].copy_rows == 8) && !apps[0].last,
        "first append copies page 401 into the spare");
    check(app_is(1, 402, 0, 6, 24, 1'b1), "append of page 2");
    check(mem_word(entry_addr(1)) == {1'b1, 14'd1, 17'd499}, "entry 1 maps the copy");
    gp.delete();
    gp[0] = 400;
    gp[1] = 499;
    gp[2] = 402;
    check_passes(40, 30, 1, 1'b0, 0, 0, gp, sp, rp);
    check_registrations(401, 1'b1);
    check(
        (stss.size() == 1) && (stss[0].status == ST_OK) && (stss[0].pages_new == 16'd2) &&
          (stss[0].pages_freed == 16'd1),
        "one record: OK, 2 new, 1 freed");

    // The same when the source is no longer shared, so the chunk appends in place
    $display("shared global chunk t=40 C=30 H=1 in place");
    shared_released = 1'b0;
    clear_streams();
    table_idx = 5;
    mem[entry_addr(0)] = {1'b1, 14'd0, 17'd400};
    mem[entry_addr(1)] = {1'b1, 14'd1, 17'd401};
    job.kv_head = KVH_W'(table_idx);
    run_job(job);
    check((apps.size() == 2) && app_is(0, 401, 8, 24, 0, 1'b0), "first append in place");
    check(app_is(1, 402, 0, 6, 24, 1'b1), "append of page 2");
    check((released.size() == 2) && (released[0] == 401) && (released[1] == 499),
          "release request of the source, then the unused spare");
    gp[1] = 401;
    check_passes(40, 30, 1, 1'b0, 0, 0, gp, sp, rp);
    check_registrations(401, 1'b0);
    check(
        (stss.size() == 1) && (stss[0].status == ST_OK) && (stss[0].pages_new == 16'd1) &&
          (stss[0].pages_freed == 16'd0),
        "one record: OK, 1 new, none freed");
    shared_released = 1'b1;

    // Local chunk longer than the window, four slides, under backpressure
    $display("local chunk t=0 C=200 H=2 S=4 W=64");
    clear_streams();
    table_idx = 6;
    mem[entry_addr(0)] = 32'(header);
    job = base_job(0, 200, 2, 1'b1, 4, 64);
    job.adm.count = 1;
    job.adm.pages[0] = 220;
    next_local = 4000;
    run_job(job);
    check(apps.size() == 8, $sformatf("eight appends, saw %0d", apps.size()));
    check(
        (released.size() == 4) && (released[0] == 4000) && (released[1] == 4001) &&
          (released[2] == 4002) && (released[3] == 4003),
        "four slides release ring pages 0 to 3");
    sp.delete();
    rp.delete();
    sp[0] = 220;
    for (int unsigned k = 0; k < 7; k++) rp[k] = 4000 + k;
    check_passes(0, 200, 2, 1'b1, 4, 64, gp, sp, rp);
    check_release_order();
    check_registrations(0, 1'b0);
    check(
        (stss.size() == 1) && (stss[0].status == ST_OK) && (stss[0].pages_new == 16'd8) &&
          (stss[0].pages_freed == 16'd4),
        "one record: OK, 8 new, 4 freed");
    foreach (stss[k]) begin
      $display("  record: status %0d read %0d new %0d freed %0d", stss[k].status,
               stss[k].pages_read, stss[k].pages_new, stss[k].pages_freed);
    end
    stall = 1'b0;

    if (errors == 0) $display("PASS arn_bt_chunk_tb");
    else $display("FAIL arn_bt_chunk_tb: %0d errors", errors);
    $finish;
  end

  initial begin
    #(2.5 * WATCHDOG * 10);
    $display("FAIL arn_bt_chunk_tb: watchdog");
    $finish;
  end

endmodule
