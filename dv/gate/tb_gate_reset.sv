// Reset of the synthesized netlist from an unknown state, in Icarus
`timescale 1ns / 1ps
module tb_gate_reset;

  parameter int NUM_CHAINS = 2;

  localparam int SAMPLE_W = 12;
  localparam int GAIN_W = 7;
  localparam int CYCLES_PER_SAMPLE = 3;
  localparam int RESET_CYCLES = 8;
  localparam int IDLE_CYCLES = 200;
  localparam logic [GAIN_W-1:0] SEARCH_GAIN = 7'd64;
  localparam logic [11:0] REG_STATUS = 12'h008;
  localparam logic [31:0] STATUS_RESET = 32'h0000_4000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic [NUM_CHAINS-1:0] adc_valid = '0;
  logic [NUM_CHAINS*SAMPLE_W-1:0] adc_i = '0;
  logic [NUM_CHAINS*SAMPLE_W-1:0] adc_q = '0;
  logic [GAIN_W-1:0] rf_gain;

  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [11:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [3:0] pstrb = '0;
  logic [2:0] pprot = '0;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;

  logic m_axis_tvalid;
  logic m_axis_tready = 1'b1;
  logic [31:0] m_axis_tdata;
  logic [3:0] m_axis_tkeep;
  logic m_axis_tuser;
  logic m_axis_tlast;

  logic irq;

  int errors = 0;
  int checked = 0;

  always #8.333 clk = ~clk;

  dvr_rx dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .adc_valid    (adc_valid),
      .adc_i        (adc_i),
      .adc_q        (adc_q),
      .rf_gain      (rf_gain),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .paddr        (paddr),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .pprot        (pprot),
      .prdata       (prdata),
      .pready       (pready),
      .pslverr      (pslverr),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tkeep (m_axis_tkeep),
      .m_axis_tuser (m_axis_tuser),
      .m_axis_tlast (m_axis_tlast),
      .irq          (irq)
  );

  // Sample strobes with random samples, which the disabled receiver ignores
  initial begin
    forever begin
      repeat (CYCLES_PER_SAMPLE - 1) @(negedge clk);
      adc_valid <= '0;
      @(negedge clk);
      adc_valid <= '1;
      for (int chain = 0; chain < NUM_CHAINS; chain++) begin
        adc_i[chain*SAMPLE_W+:SAMPLE_W] <= SAMPLE_W'($urandom);
        adc_q[chain*SAMPLE_W+:SAMPLE_W] <= SAMPLE_W'($urandom);
      end
    end
  end

  function automatic void fail(string message);
    errors++;
    if (errors <= 20) $display("ERROR at %0t: %s", $time, message);
  endfunction

  // Every control output known, with the values the interface gives for reset
  // and for an idle receiver
  task automatic check_outputs(string phase);
    checked++;
    if ($isunknown(m_axis_tvalid)) fail({phase, ": m_axis_tvalid unknown"});
    else if (m_axis_tvalid !== 1'b0) fail({phase, ": m_axis_tvalid high"});
    if ($isunknown(pready)) fail({phase, ": pready unknown"});
    else if (pready !== rst_n) fail({phase, ": pready differs from rst_n"});
    if ($isunknown(pslverr)) fail({phase, ": pslverr unknown"});
    if ($isunknown(irq)) fail({phase, ": irq unknown"});
    else if (irq !== 1'b0) fail({phase, ": irq high"});
    if ($isunknown(rf_gain)) fail({phase, ": rf_gain unknown"});
    else if (rf_gain !== SEARCH_GAIN) fail($sformatf("%s: rf_gain %0d", phase, rf_gain));
  endtask

  initial begin
    // Registered outputs are unknown until the first edge, or the netlist did
    // not start from X
    #1;
    if (!$isunknown({m_axis_tvalid, irq, rf_gain})) fail("outputs known before the first edge");
    $display("before the first edge: m_axis_tvalid %b, irq %b, rf_gain %b", m_axis_tvalid, irq,
             rf_gain);

    // Outputs are checked after the first edge with rst_n low
    @(posedge clk);
    for (int cycle = 0; cycle < RESET_CYCLES; cycle++) begin
      @(negedge clk);
      check_outputs("reset");
    end
    rst_n = 1'b1;
    for (int cycle = 0; cycle < IDLE_CYCLES; cycle++) begin
      @(negedge clk);
      check_outputs("idle");
    end

    // One read of STATUS, which must finish without wait states
    psel  = 1'b1;
    paddr = REG_STATUS;
    @(negedge clk);
    check_outputs("APB setup");
    penable = 1'b1;
    #1;
    if (pready !== 1'b1) fail("STATUS read: pready not high in the access phase");
    if (pslverr !== 1'b0) fail("STATUS read: pslverr not low");
    if (prdata !== STATUS_RESET) fail($sformatf("STATUS read: prdata %h", prdata));
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    for (int cycle = 0; cycle < IDLE_CYCLES; cycle++) begin
      @(negedge clk);
      check_outputs("after the read");
    end

    $display("%0d cycles checked, %0d errors", checked, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
