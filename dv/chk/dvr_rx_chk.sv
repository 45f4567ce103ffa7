// Port rules of dvr_rx
module dvr_rx_chk
  import dvr_pkg::*;
#(
    parameter int NUM_CHAINS = 4,
    parameter int GAIN_MIN   = 0,
    parameter int GAIN_MAX   = 2 ** GAIN_W - 1,
    parameter int RESET_GAIN = int'(GAIN_RESET)
) (
    input logic                                clk,
    input logic                                rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // every port is taken, the samples carry no rule here
    input logic [NUM_CHAINS-1:0]               adc_valid,
    input logic [NUM_CHAINS-1:0][SAMPLE_W-1:0] adc_i,
    input logic [NUM_CHAINS-1:0][SAMPLE_W-1:0] adc_q,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [    GAIN_W-1:0]               rf_gain,
    input logic                                psel,
    input logic                                penable,
    input logic                                pwrite,
    input logic [          11:0]               paddr,
    input logic [          31:0]               pwdata,
    input logic [           3:0]               pstrb,
    input logic [           2:0]               pprot,
    input logic [          31:0]               prdata,
    input logic                                pready,
    input logic                                pslverr,
    input logic                                m_axis_tvalid,
    input logic                                m_axis_tready,
    input logic [          31:0]               m_axis_tdata,
    input logic [           3:0]               m_axis_tkeep,
    input logic                                m_axis_tuser,
    input logic                                m_axis_tlast,
    input logic                                irq,
    input logic                                dc_relearn,
    input logic                                rewind,
    input logic                                on_air,
    input logic                                tail_active,
    input logic                                air_quiet
);

  task automatic fail(string what);
    $display("TEST FAILED: dvr_rx_chk %m: %s", what);
    $fatal(1, what);
  endtask

  // Outputs are only judged once a reset has been applied
  /* verilator lint_off PROCASSINIT */  // starts clear at time 0 on purpose
  bit reset_seen = 0;
  /* verilator lint_on PROCASSINIT */
  always @(posedge clk) if (!rst_n) reset_seen <= 1;

  wire stream_wait = m_axis_tvalid && !m_axis_tready;
  wire apb_access = psel && penable;
  wire apb_done = psel && penable && pready;

  // Reset values
  reset_stream_idle :
  assert property (@(posedge clk) !rst_n |=> !m_axis_tvalid)
  else fail("m_axis_tvalid high after a reset cycle");

  reset_irq_low :
  assert property (@(posedge clk) !rst_n |=> !irq)
  else fail("irq high after a reset cycle");

  reset_gain :
  assert property (@(posedge clk) !rst_n |=> rf_gain == GAIN_W'(RESET_GAIN))
  else fail($sformatf("rf_gain %0d after a reset cycle", rf_gain));

  // A rewind owes the DC estimates a relearn, which must come by the second
  // cycle with neither a packet on air nor a tail, or earlier on quiet air,
  // and a relearn for a gain change under the packet does not pay it.
  // Otherwise they relearn only on a change of the gain, which rests at its
  // reset value through a reset.
  logic owed;
  logic idle_before;
  wire  idle = !(on_air || tail_active);

  always_ff @(posedge clk) begin
    idle_before <= idle;
    if (!rst_n) owed <= 1'b0;
    else if (rewind) owed <= 1'b1;
    else if (dc_relearn && (air_quiet || idle && idle_before)) owed <= 1'b0;
  end

  relearn_on_change :
  assert property (@(posedge clk)
      reset_seen && rst_n && dc_relearn |-> rf_gain != $past(rf_gain) || owed)
  else fail($sformatf("dc_relearn with rf_gain %0d unchanged and no rewind before it", rf_gain));

  relearn_after_packet :
  assert property (@(posedge clk) reset_seen && rst_n && owed && !rewind && idle && idle_before
      |-> dc_relearn)
  else fail("a rewound packet and its tail ended without a relearn");

  // Known outputs
  known_controls :
  assert property (@(posedge clk) reset_seen && rst_n |-> !$isunknown(
      {m_axis_tvalid, irq, rf_gain}
  ))
  else fail("unknown m_axis_tvalid, irq or rf_gain");

  known_stream :
  assert property (@(posedge clk) reset_seen && rst_n && m_axis_tvalid |-> !$isunknown(
      {m_axis_tdata, m_axis_tkeep, m_axis_tuser, m_axis_tlast}
  ))
  else fail("unknown stream beat");

  known_apb_response :
  assert property (@(posedge clk) reset_seen && rst_n && apb_access |-> !$isunknown(pready))
  else fail("unknown pready");

  known_apb_result :
  assert property (@(posedge clk) reset_seen && rst_n && apb_done |-> !$isunknown(
      pslverr
  ) && (pwrite || pslverr || !$isunknown(
      prdata
  )))
  else fail("unknown pslverr or read data");

  // Gain range
  gain_in_range :
  assert property (@(posedge clk) reset_seen && rst_n |-> int'(rf_gain) >= GAIN_MIN && int'(rf_gain) <= GAIN_MAX)
  else fail($sformatf("rf_gain %0d outside %0d..%0d", rf_gain, GAIN_MIN, GAIN_MAX));

  // AXI4-Stream manager
  stream_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) stream_wait |=> m_axis_tvalid)
  else fail("m_axis_tvalid dropped without a transfer");

  stream_beat_stable :
  assert property (@(posedge clk) disable iff (!rst_n) stream_wait |=> $stable(
      {m_axis_tdata, m_axis_tkeep, m_axis_tuser, m_axis_tlast}
  ))
  else fail("stream beat changed while tready was low");

  stream_record_keep :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid && m_axis_tuser |-> m_axis_tkeep == 4'hF)
  else fail("record word without tkeep 0xF");

  stream_payload_keep :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid && !m_axis_tuser |->
                   m_axis_tkeep inside {4'b0001, 4'b0011, 4'b0111, 4'b1111})
  else fail($sformatf("payload tkeep %b", m_axis_tkeep));

  stream_last_on_record :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid && m_axis_tlast |-> m_axis_tuser)
  else fail("tlast on a payload beat");

  // APB4 requester, to catch testbench faults
  apb_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> psel && penable)
  else fail("APB setup phase not followed by an access phase");

  apb_enable_with_select :
  assert property (@(posedge clk) disable iff (!rst_n) penable |-> psel)
  else fail("penable without psel");

  apb_request_stable :
  assert property (@(posedge clk) disable iff (!rst_n) apb_access && !pready |=>
                   psel && penable && $stable(
      {pwrite, paddr, pwdata, pstrb, pprot}
  ))
  else fail("APB request changed during wait states");

  apb_read_strobe :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !pwrite |-> pstrb == 4'h0)
  else fail("pstrb set on a read");

  apb_enable_drops :
  assert property (@(posedge clk) disable iff (!rst_n) apb_done |=> !penable)
  else fail("penable held after a completed transfer");

  // APB4 completer: no wait states, no transfer in reset, error and read
  // data only in the access phase
  apb_ready_is_reset :
  assert property (@(posedge clk) pready == rst_n)
  else fail($sformatf("pready %b with rst_n %b", pready, rst_n));

  apb_error_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) !apb_access |-> !pslverr)
  else fail("pslverr outside an access phase");

  apb_data_in_read :
  assert property (@(posedge clk) disable iff (!rst_n) !(apb_access && !pwrite) |-> prdata == 0)
  else fail("prdata not 0 outside a read access phase");

  apb_failed_read_zero :
  assert property (@(posedge clk) disable iff (!rst_n) apb_done && !pwrite && pslverr |-> prdata == 0)
  else fail("failed read returned data");

endmodule

bind dvr_rx dvr_rx_chk #(
    .NUM_CHAINS(NUM_CHAINS)
) rx_chk (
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
    .irq          (irq),
    .dc_relearn   (dc_relearn),
    .rewind       (det_valid || lost_det),
    .on_air       (stat.on_air),
    .tail_active  (tail_active),
    .air_quiet    (air_quiet)
);
