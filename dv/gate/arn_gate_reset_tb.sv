// Reset from an unknown start

`timescale 1ns / 1ps

module arn_gate_reset_tb;

  localparam real ClockHalfNs = 1.25;
  localparam int unsigned ResetCycles = 10;
  localparam int unsigned WindowCycles = 1000;
  // Rising edges after the release before the idle rules apply. The engine
  // leaves reset on the second, and the RREADY registers of the KV ports
  // follow one edge later.
  localparam int unsigned ReleaseEdges = 3;
  localparam int unsigned ReadLimit = 100;
  localparam int unsigned Controls = 25;
  localparam logic [15:0] RegId = 16'h0000;
  localparam logic [15:0] RegStatus = 16'h000C;
  localparam logic [31:0] IdValue = 32'h4152_4E42;
  localparam logic [31:0] StatusIdle = 32'h0000_0008;

  // Idle values of the control outputs, in the order of names: a care bit and
  // a value for each. The AXI4-Lite READYs and every BREADY, and RREADY of the
  // sys port, must only be known.
  localparam logic [Controls-1:0] IdleCare = 25'b000_11_1111_1_11100_11101_11101;
  localparam logic [Controls-1:0] IdleValue = 25'b000_00_0000_0_00000_00001_00001;

  typedef enum logic [1:0] {
    PhaseReset,
    PhaseLeaving,
    PhaseIdle,
    PhaseRead
  } phase_e;

  logic clk = 1'b0;
  logic reset_n;
  logic [15:0] read_address = '0;
  logic read_valid = 1'b0;
  phase_e phase = PhaseReset;
  int unsigned faults = 0;
  int unsigned samples = 0;
  int unsigned cycle = 0;
  logic [Controls-1:0] control;
  string names[Controls] = '{
      "s_axil_awready",
      "s_axil_wready",
      "s_axil_arready",
      "s_axil_bvalid",
      "s_axil_rvalid",
      "irq_ring[3]",
      "irq_ring[2]",
      "irq_ring[1]",
      "irq_ring[0]",
      "irq_error",
      "m_axi_sys_awvalid",
      "m_axi_sys_wvalid",
      "m_axi_sys_arvalid",
      "m_axi_sys_bready",
      "m_axi_sys_rready",
      "m_axi_kv0_awvalid",
      "m_axi_kv0_wvalid",
      "m_axi_kv0_arvalid",
      "m_axi_kv0_bready",
      "m_axi_kv0_rready",
      "m_axi_kv1_awvalid",
      "m_axi_kv1_wvalid",
      "m_axi_kv1_arvalid",
      "m_axi_kv1_bready",
      "m_axi_kv1_rready"
  };

  // Control outputs of the engine, most significant first as in names
  assign control = {
    arn_tb_top.s_axil_awready,
    arn_tb_top.s_axil_wready,
    arn_tb_top.s_axil_arready,
    arn_tb_top.s_axil_bvalid,
    arn_tb_top.s_axil_rvalid,
    arn_tb_top.irq_ring,
    arn_tb_top.irq_error,
    arn_tb_top.m_axi_sys_awvalid,
    arn_tb_top.m_axi_sys_wvalid,
    arn_tb_top.m_axi_sys_arvalid,
    arn_tb_top.m_axi_sys_bready,
    arn_tb_top.m_axi_sys_rready,
    arn_tb_top.m_axi_kv0_awvalid,
    arn_tb_top.m_axi_kv0_wvalid,
    arn_tb_top.m_axi_kv0_arvalid,
    arn_tb_top.m_axi_kv0_bready,
    arn_tb_top.m_axi_kv0_rready,
    arn_tb_top.m_axi_kv1_awvalid,
    arn_tb_top.m_axi_kv1_wvalid,
    arn_tb_top.m_axi_kv1_arvalid,
    arn_tb_top.m_axi_kv1_bready,
    arn_tb_top.m_axi_kv1_rready
  };

  always #(ClockHalfNs) clk = ~clk;

  // Check every control output at the falling edge
  always @(negedge clk) sample_controls();

  task automatic sample_controls();
    samples++;
    for (int index = 0; index < Controls; index++) begin
      check_bit(names[index], control[Controls-1-index], IdleCare[Controls-1-index],
                IdleValue[Controls-1-index]);
    end
  endtask

  // Report one output that is unknown or breaks the rule of the phase
  task automatic check_bit(string name, logic value, logic care, logic idle);
    logic want;
    logic judged;
    judged = 1'b0;
    want   = 1'b0;
    if (phase == PhaseReset) begin
      judged = 1'b1;
    end else if (phase == PhaseIdle && care) begin
      judged = 1'b1;
      want   = idle;
    end
    if ($isunknown(value)) begin
      fault($sformatf("%s is %b", name, value));
    end else if (judged && value != want) begin
      fault($sformatf("%s is %b, expected %b", name, value, want));
    end
  endtask

  task automatic fault(string message);
    faults++;
    if (faults <= 20) $error("%s cycle %0d: %s", phase.name(), cycle, message);
  endtask

  // Wait for a rising edge, then a quarter period, where inputs change
  task automatic step();
    @(posedge clk);
    #(ClockHalfNs / 2);
    cycle++;
  endtask

  // One AXI4-Lite read with the data checked known; starts and ends a quarter
  // period after a rising edge
  task automatic read_register(input logic [15:0] address, output logic [31:0] data);
    int unsigned waited;
    logic accepted;
    waited = 0;
    read_address = address;
    read_valid = 1'b1;
    do begin
      @(negedge clk);
      accepted = arn_tb_top.s_axil_arready === 1'b1;
      step();
      waited++;
      if (waited > ReadLimit) $fatal(1, "read of 0x%h: ARREADY not high", address);
    end while (!accepted);
    read_valid = 1'b0;
    forever begin
      @(negedge clk);
      if (arn_tb_top.s_axil_rvalid === 1'b1) break;
      step();
      waited++;
      if (waited > 2 * ReadLimit) $fatal(1, "read of 0x%h: RVALID not high", address);
    end
    data = arn_tb_top.s_axil_rdata;
    if ($isunknown({arn_tb_top.s_axil_rdata, arn_tb_top.s_axil_rresp})) begin
      fault($sformatf(
            "read of 0x%h: RDATA %h RRESP %b",
            address,
            arn_tb_top.s_axil_rdata,
            arn_tb_top.s_axil_rresp
            ));
    end else if (arn_tb_top.s_axil_rresp != 2'b00) begin
      fault($sformatf("read of 0x%h answered %b", address, arn_tb_top.s_axil_rresp));
    end
    step();
    $display("read of 0x%h: 0x%h after %0d cycles", address, data, waited + 1);
  endtask

  // Drive every input to its idle value, and rst_ni from reset_n, which starts unknown
  initial begin
    force arn_tb_top.clk_i = clk;
    force arn_tb_top.rst_ni = reset_n;
    force arn_tb_top.s_axil_awaddr = '0;
    force arn_tb_top.s_axil_awprot = '0;
    force arn_tb_top.s_axil_awvalid = 1'b0;
    force arn_tb_top.s_axil_wdata = '0;
    force arn_tb_top.s_axil_wstrb = '0;
    force arn_tb_top.s_axil_wvalid = 1'b0;
    force arn_tb_top.s_axil_bready = 1'b1;
    force arn_tb_top.s_axil_araddr = read_address;
    force arn_tb_top.s_axil_arprot = '0;
    force arn_tb_top.s_axil_arvalid = read_valid;
    force arn_tb_top.s_axil_rready = 1'b1;
    force arn_tb_top.m_axi_sys_awready = 1'b1;
    force arn_tb_top.m_axi_sys_wready = 1'b1;
    force arn_tb_top.m_axi_sys_bid = '0;
    force arn_tb_top.m_axi_sys_bresp = '0;
    force arn_tb_top.m_axi_sys_bvalid = 1'b0;
    force arn_tb_top.m_axi_sys_arready = 1'b1;
    force arn_tb_top.m_axi_sys_rid = '0;
    force arn_tb_top.m_axi_sys_rdata = '0;
    force arn_tb_top.m_axi_sys_rresp = '0;
    force arn_tb_top.m_axi_sys_rlast = 1'b0;
    force arn_tb_top.m_axi_sys_rvalid = 1'b0;
    force arn_tb_top.m_axi_kv0_awready = 1'b1;
    force arn_tb_top.m_axi_kv0_wready = 1'b1;
    force arn_tb_top.m_axi_kv0_bid = '0;
    force arn_tb_top.m_axi_kv0_bresp = '0;
    force arn_tb_top.m_axi_kv0_bvalid = 1'b0;
    force arn_tb_top.m_axi_kv0_arready = 1'b1;
    force arn_tb_top.m_axi_kv0_rid = '0;
    force arn_tb_top.m_axi_kv0_rdata = '0;
    force arn_tb_top.m_axi_kv0_rresp = '0;
    force arn_tb_top.m_axi_kv0_rlast = 1'b0;
    force arn_tb_top.m_axi_kv0_rvalid = 1'b0;
    force arn_tb_top.m_axi_kv1_awready = 1'b1;
    force arn_tb_top.m_axi_kv1_wready = 1'b1;
    force arn_tb_top.m_axi_kv1_bid = '0;
    force arn_tb_top.m_axi_kv1_bresp = '0;
    force arn_tb_top.m_axi_kv1_bvalid = 1'b0;
    force arn_tb_top.m_axi_kv1_arready = 1'b1;
    force arn_tb_top.m_axi_kv1_rid = '0;
    force arn_tb_top.m_axi_kv1_rdata = '0;
    force arn_tb_top.m_axi_kv1_rresp = '0;
    force arn_tb_top.m_axi_kv1_rlast = 1'b0;
    force arn_tb_top.m_axi_kv1_rvalid = 1'b0;
  end

  // Reset from the unknown start, the idle window and two register reads
  initial begin
    logic [31:0] ident;
    logic [31:0] status;
    #(ClockHalfNs / 2);
    if (arn_tb_top.rst_ni !== 1'bx)
      $fatal(1, "rst_ni is %b before the test drives it", arn_tb_top.rst_ni);
    $display("%0d of %0d control outputs unknown before reset", $countbits(control, 1'bx, 1'bz),
             Controls);
    reset_n = 1'b0;

    // Check the outputs once before the first rising edge, where only the
    // asynchronous reset can have cleared them
    #(ClockHalfNs / 4);
    sample_controls();

    // Hold reset, then release it a quarter period after a rising edge
    repeat (ResetCycles) step();
    $display("reset held %0d cycles, %0d faults", ResetCycles, faults);
    reset_n = 1'b1;
    phase   = PhaseLeaving;
    cycle   = 0;
    repeat (ReleaseEdges) step();
    phase = PhaseIdle;
    while (cycle < WindowCycles) begin
      step();
      if (cycle % 250 == 0) $display("idle window: %0d cycles, %0d faults", cycle, faults);
    end

    // Read the identification and status registers
    phase = PhaseRead;
    read_register(RegId, ident);
    read_register(RegStatus, status);
    if (ident !== IdValue) fault($sformatf("ID reads 0x%h, expected 0x%h", ident, IdValue));
    if (status !== StatusIdle)
      fault($sformatf("STATUS reads 0x%h, expected 0x%h", status, StatusIdle));

    $display("%0d samples of %0d control outputs, %0d faults", samples, Controls, faults);
    if (faults == 0) $display("PASS arn_gate_reset_tb");
    else $error("FAIL arn_gate_reset_tb: %0d faults", faults);
    $finish;
  end

endmodule
