// APB4 requester with read, write and configuration-file tasks
module dvr_apb_driver
  import dvr_tb_pkg::*;
#(
    parameter int ADDR_W   = 12,
    parameter int MAX_WAIT = 64
) (
    input  logic              clk,
    input  logic              rst_n,
    output logic              psel,
    output logic              penable,
    output logic              pwrite,
    output logic [ADDR_W-1:0] paddr,
    output logic [      31:0] pwdata,
    output logic [       3:0] pstrb,
    output logic [       2:0] pprot,
    input  logic [      31:0] prdata,
    input  logic              pready,
    input  logic              pslverr
);

  semaphore bus = new(1);

  longint accesses = 0;
  longint error_responses = 0;
  int last_wait_states = 0;
  bit last_in_reset = 0;
  time last_done_time = 0;
  bit verbose = 0;

  initial begin
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
  end

  // Call on a falling edge, where the setup phase is driven at once. The
  // response is taken on the rising edge and the task returns on the falling
  // edge after it, so accesses run back to back. An access waits through a
  // reset of the receiver, and cycles in reset do not count as wait states.
  task automatic access (input bit write, input logic [ADDR_W-1:0] address,
                         input logic [31:0] wdata, input logic [3:0] strobe,
                         input logic [2:0] protection, output logic [31:0] rdata, output bit error);
    int waits;

    bus.get(1);

    // Setup phase
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = address;
    pwdata = write ? wdata : 32'h0;
    pstrb = write ? strobe : 4'h0;
    pprot = protection;
    @(negedge clk);

    // Access phase
    penable = 1'b1;
    waits = 0;
    last_in_reset = 0;
    forever begin
      @(posedge clk);
      if (!rst_n) last_in_reset = 1;
      if (pready) begin
        rdata = prdata;
        error = pslverr;
        if ($isunknown(pslverr) || (!write && !pslverr && $isunknown(prdata)))
          test_fail($sformatf("APB response at %h has unknown bits", address));
        break;
      end
      if (rst_n) waits++;
      if (waits > MAX_WAIT)
        test_fail($sformatf(
                  "APB %s at %h got no PREADY within %0d cycles",
                  write ? "write" : "read",
                  address,
                  MAX_WAIT
                  ));
      @(negedge clk);
    end
    last_done_time = $time;
    @(negedge clk);
    last_wait_states = waits;

    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    pstrb = 4'h0;

    accesses++;
    if (error) error_responses++;
    if (verbose)
      $display(
          "apb: %s %h data %h strobe %b prot %b error %0b waits %0d",
          write ? "write" : "read",
          address,
          write ? wdata : rdata,
          strobe,
          protection,
          error,
          waits
      );
    bus.put(1);
  endtask

  task automatic write(input logic [ADDR_W-1:0] address, input logic [31:0] data,
                       input logic [3:0] strobe = 4'hF, input logic [2:0] protection = 3'b000);
    logic [31:0] unused;
    bit error;
    access (1, address, data, strobe, protection, unused, error);
    if (error) test_fail($sformatf("APB write %h to %h answered PSLVERR", data, address));
  endtask

  task automatic read(input logic [ADDR_W-1:0] address, output logic [31:0] data,
                      input logic [2:0] protection = 3'b000);
    bit error;
    access (0, address, 32'h0, 4'h0, protection, data, error);
    if (error) test_fail($sformatf("APB read of %h answered PSLVERR", address));
  endtask

  task automatic read_check(input logic [ADDR_W-1:0] address, input logic [31:0] expected,
                            input logic [31:0] mask = 32'hFFFF_FFFF);
    logic [31:0] data;
    read(address, data);
    if ((data & mask) !== (expected & mask))
      test_fail($sformatf(
                "APB read of %h gave %h, expected %h under mask %h", address, data, expected, mask
                ));
  endtask

  task automatic write_expect_error(input logic [ADDR_W-1:0] address, input logic [31:0] data,
                                    input logic [3:0] strobe = 4'hF,
                                    input logic [2:0] protection = 3'b000);
    logic [31:0] unused;
    bit error;
    access (1, address, data, strobe, protection, unused, error);
    if (!error) test_fail($sformatf("APB write to %h was accepted, PSLVERR expected", address));
  endtask

  task automatic read_expect_error(input logic [ADDR_W-1:0] address,
                                   input logic [2:0] protection = 3'b000);
    logic [31:0] unused;
    bit error;
    access (0, address, 32'h0, 4'h0, protection, unused, error);
    if (!error) test_fail($sformatf("APB read of %h was accepted, PSLVERR expected", address));
  endtask

  // Applies the writes of a config.txt in order
  task automatic apply_config(input string path);
    int fd;
    int line_number;
    string line;
    fd = $fopen(path, "r");
    if (fd == 0) test_fail({"cannot open ", path});
    line_number = 0;
    while (!$feof(
        fd
    )) begin
      string command;
      logic [31:0] address;
      logic [31:0] data;
      line = "";
      if ($fgets(line, fd) == 0) break;
      line_number++;
      if ($sscanf(line, "%s", command) != 1 || command[0] == "#") continue;
      if (command != "write" || $sscanf(line, "write %h %h", address, data) != 2)
        test_fail($sformatf("%s line %0d is not 'write <address> <data>'", path, line_number));
      if (address >= 2 ** ADDR_W)
        test_fail($sformatf("%s line %0d: address %h out of range", path, line_number, address));
      write(address[ADDR_W-1:0], data);
    end
    $fclose(fd);
  endtask

endmodule
