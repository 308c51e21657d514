// Gate-level reset test: the synthesized 16-lane netlist starts from X and must leave reset with known control outputs.
`timescale 1ns / 1ps
module stg_gate_reset_tb;
  localparam integer LANES = 16;
  localparam integer ADC_W = 7;
  localparam integer RESET_CYCLES = 16;  // DSP cycles with both resets low
  localparam integer RUN_CYCLES = 256;  // DSP cycles checked after the release

  // CLOCKS
  reg clk_dsp = 1'b0;
  reg pclk = 1'b0;

  always #1.506 clk_dsp = !clk_dsp;
  always #2.5 pclk = !pclk;

  // DEVICE UNDER TEST
  reg rst_dsp_n = 1'b0;
  reg presetn = 1'b0;
  wire [31:0] prdata;
  wire pready;
  wire pslverr;
  wire irq;
  wire [6:0] pi_code;
  wire [5:0] vga_code;
  wire [3:0] ctle_code;
  wire [2*LANES-1:0] rx_data;
  wire rx_valid;

`ifdef GATE_LR
  wire [LANES-1:0] rx_reliability;

  stg_pam4rx_lr u_dut (
      .clk_dsp       (clk_dsp),
      .rst_dsp_n     (rst_dsp_n),
      .pclk          (pclk),
      .presetn       (presetn),
      .paddr         (12'd0),
      .psel          (1'b0),
      .penable       (1'b0),
      .pwrite        (1'b0),
      .pwdata        (32'd0),
      .pstrb         (4'd0),
      .pprot         (3'd0),
      .prdata        (prdata),
      .pready        (pready),
      .pslverr       (pslverr),
      .irq           (irq),
      .adc_data      ({(LANES * ADC_W) {1'b0}}),
      .adc_slice     (5'd0),
      .adc_valid     (1'b0),
      .pi_code       (pi_code),
      .vga_code      (vga_code),
      .ctle_code     (ctle_code),
      .rx_data       (rx_data),
      .rx_valid      (rx_valid),
      .rx_reliability(rx_reliability)
  );
`else
  stg_pam4rx_sr u_dut (
      .clk_dsp  (clk_dsp),
      .rst_dsp_n(rst_dsp_n),
      .pclk     (pclk),
      .presetn  (presetn),
      .paddr    (12'd0),
      .psel     (1'b0),
      .penable  (1'b0),
      .pwrite   (1'b0),
      .pwdata   (32'd0),
      .pstrb    (4'd0),
      .pprot    (3'd0),
      .prdata   (prdata),
      .pready   (pready),
      .pslverr  (pslverr),
      .irq      (irq),
      .adc_data ({(LANES * ADC_W) {1'b0}}),
      .adc_slice(5'd0),
      .adc_valid(1'b0),
      .pi_code  (pi_code),
      .vga_code (vga_code),
      .ctle_code(ctle_code),
      .rx_data  (rx_data),
      .rx_valid (rx_valid)
  );
`endif

  // CHECKS
  // Every control output is sampled half a cycle from its own clock's edge. With adc_valid
  // low no block is valid, so rx_valid must also be low.
  integer failures = 0;
  integer checks = 0;

  task check_dsp;
    begin
      checks = checks + 1;
      if ((^{rx_valid, pi_code, vga_code, ctle_code}) === 1'bx || rx_valid !== 1'b0) begin
        failures = failures + 1;
        if (failures <= 10)
          $display(
              "t=%0t rx_valid %b pi_code %b vga_code %b ctle_code %b",
              $time,
              rx_valid,
              pi_code,
              vga_code,
              ctle_code
          );
      end
    end
  endtask

  task check_apb;
    begin
      checks = checks + 1;
      if ((^{irq, pready, pslverr}) === 1'bx) begin
        failures = failures + 1;
        if (failures <= 10)
          $display("t=%0t irq %b pready %b pslverr %b", $time, irq, pready, pslverr);
      end
    end
  endtask

  reg released = 1'b0;
  always @(negedge clk_dsp) if (released) check_dsp;
  always @(negedge pclk) if (released) check_apb;

  // SEQUENCE
  // The flops of the cell models power up unknown, which the outputs must show before the
  // first clock edge, or the test would not start from X.
  reg started_unknown = 1'b0;

  initial begin
    #0.1 started_unknown = (^{rx_valid, pi_code, vga_code, ctle_code}) === 1'bx;
    repeat (RESET_CYCLES) @(posedge clk_dsp);
    @(negedge clk_dsp);
    rst_dsp_n = 1'b1;
    @(negedge pclk);
    presetn  = 1'b1;
    released = 1'b1;
    repeat (RUN_CYCLES) @(posedge clk_dsp);
    if (!started_unknown) $display("FAIL: the DSP outputs were known before the first edge");
    else if (failures == 0 && checks > RUN_CYCLES)
      $display("PASS: %0d checks, every control output known after reset", checks);
    else $display("FAIL: %0d of %0d checks with an unknown control output", failures, checks);
    $finish;
  end

endmodule
