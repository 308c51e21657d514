interface stg_apb_if #(
    parameter int ADDR_WIDTH = 12,
    parameter int DATA_WIDTH = 32,
    parameter int READY_TIMEOUT = 16
) (
    input logic pclk
);

  timeunit 1ns; timeprecision 1ps;

  // Idle from time 0, since the first edge may come late when the test
  // holds pclk
  logic                    presetn;
  logic [  ADDR_WIDTH-1:0] paddr = '0;
  logic                    psel = 1'b0;
  logic                    penable = 1'b0;
  logic                    pwrite = 1'b0;
  logic [  DATA_WIDTH-1:0] pwdata = '0;
  logic [DATA_WIDTH/8-1:0] pstrb = '0;
  logic [             2:0] pprot = '0;
  logic [  DATA_WIDTH-1:0] prdata;
  logic                    pready;
  logic                    pslverr;

  // Output skew 0 drives in the re-NBA region of the edge, so the slave
  // sees new values one edge later without a timescale in the testbench.
  clocking cb @(posedge pclk);
    default input #1step output #0;
    output paddr, psel, penable, pwrite, pwdata, pstrb, pprot;
    input prdata, pready, pslverr;
  endclocking

  modport slave(
      input pclk,
      input presetn,
      input paddr,
      input psel,
      input penable,
      input pwrite,
      input pwdata,
      input pstrb,
      input pprot,
      output prdata,
      output pready,
      output pslverr
  );

  modport master(clocking cb, output presetn, import write, import read);

  semaphore bus = new(1);

  // Every wait is on a clock edge, so a transfer simply pauses while the
  // test stops pclk and completes after the clock returns. The ready
  // timeout also counts edges and never fires on a stopped clock.
  task automatic transfer(input logic write_access, input logic [ADDR_WIDTH-1:0] addr,
                          input logic [DATA_WIDTH-1:0] wdata, input logic [DATA_WIDTH/8-1:0] strb,
                          output logic [DATA_WIDTH-1:0] rdata, output logic slverr);
    int waited;
    bus.get(1);

    // setup phase
    @(cb);
    cb.psel <= 1'b1;
    cb.penable <= 1'b0;
    cb.pwrite <= write_access;
    cb.paddr <= addr;
    cb.pwdata <= write_access ? wdata : '0;
    cb.pstrb <= write_access ? strb : '0;
    cb.pprot <= 3'b000;

    // access phase
    @(cb);
    cb.penable <= 1'b1;
    waited = 0;
    do begin
      @(cb);
      waited++;
      if (waited > READY_TIMEOUT) begin
        $error("APB BFM: no pready within %0d cycles at address 0x%0h", READY_TIMEOUT, addr);
        break;
      end
    end while (cb.pready !== 1'b1);
    rdata = cb.prdata;
    slverr = cb.pslverr;

    cb.psel <= 1'b0;
    cb.penable <= 1'b0;
    bus.put(1);
  endtask

  task automatic write(input logic [ADDR_WIDTH-1:0] addr, input logic [DATA_WIDTH-1:0] data,
                       input logic [DATA_WIDTH/8-1:0] strb, output logic slverr);
    logic [DATA_WIDTH-1:0] unused;
    transfer(1'b1, addr, data, strb, unused, slverr);
  endtask

  task automatic read(input logic [ADDR_WIDTH-1:0] addr, output logic [DATA_WIDTH-1:0] data,
                      output logic slverr);
    transfer(1'b0, addr, '0, '0, data, slverr);
  endtask

endinterface
