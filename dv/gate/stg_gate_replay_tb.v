// Gate-level replay: the recorded inputs of an RTL top-level test drive the LR netlist, whose outputs must equal the reference model's on every recorded cycle.
`timescale 1ps / 1ps
module stg_gate_replay_tb;
  localparam integer LANES = 16;
  localparam integer ADC_W = 7;
  localparam integer DSP_HALF = 1506;  // ps
  localparam integer MIN_MLSE_BLOCKS = 1000;  // valid output blocks with the MLSE on

  // CLOCKS
  // pclk comes from the recording, so that its phase and any stop are those of the RTL run
  reg clk_dsp = 1'b0;
  reg pclk = 1'b0;

  always #DSP_HALF clk_dsp = !clk_dsp;

  // DEVICE UNDER TEST
  reg rst_dsp_n = 1'b0;
  reg presetn = 1'b0;
  reg [11:0] paddr = 12'd0;
  reg psel = 1'b0;
  reg penable = 1'b0;
  reg pwrite = 1'b0;
  reg [31:0] pwdata = 32'd0;
  reg [3:0] pstrb = 4'd0;
  reg [2:0] pprot = 3'd0;
  reg [LANES*ADC_W-1:0] adc_data = {(LANES * ADC_W) {1'b0}};
  reg [4:0] adc_slice = 5'd0;
  reg adc_valid = 1'b0;
  wire [31:0] prdata;
  wire pready;
  wire pslverr;
  wire irq;
  wire [6:0] pi_code;
  wire [5:0] vga_code;
  wire [3:0] ctle_code;
  wire [2*LANES-1:0] rx_data;
  wire rx_valid;
  wire [LANES-1:0] rx_reliability;
  wire in_tag;

  stg_pam4rx_lr u_dut (
      .clk_dsp       (clk_dsp),
      .rst_dsp_n     (rst_dsp_n),
      .pclk          (pclk),
      .presetn       (presetn),
      .paddr         (paddr),
      .psel          (psel),
      .penable       (penable),
      .pwrite        (pwrite),
      .pwdata        (pwdata),
      .pstrb         (pstrb),
      .pprot         (pprot),
      .prdata        (prdata),
      .pready        (pready),
      .pslverr       (pslverr),
      .irq           (irq),
      .adc_data      (adc_data),
      .adc_slice     (adc_slice),
      .adc_valid     (adc_valid),
      .pi_code       (pi_code),
      .vga_code      (vga_code),
      .ctle_code     (ctle_code),
      .rx_data       (rx_data),
      .rx_valid      (rx_valid),
      .rx_reliability(rx_reliability)
  );

  // Kept by name through synthesis
  assign in_tag = u_dut.\u_core.in_tag ;

  // INPUT STREAM
  // The clock is set at once and the data with non-blocking assignments, so that a flop
  // clocked at the same time takes the old data, as it did behind the clocking block.
  reg [1023:0] prefix;
  integer inputs;
  integer input_fields;
  reg [63:0] at;
  reg next_pclk;
  reg next_rst_dsp_n;
  reg next_presetn;
  reg [11:0] next_paddr;
  reg next_psel;
  reg next_penable;
  reg next_pwrite;
  reg [31:0] next_pwdata;
  reg [3:0] next_pstrb;
  reg [2:0] next_pprot;
  reg [LANES*ADC_W-1:0] next_adc_data;
  reg [4:0] next_adc_slice;
  reg next_adc_valid;
  reg inputs_done = 1'b0;

  initial begin
    if (!$value$plusargs("replay=%s", prefix)) begin
      $display("FAIL: no +replay=<prefix>");
      $finish;
    end
    inputs = $fopen({prefix, ".in"}, "r");
    if (inputs == 0) begin
      $display("FAIL: cannot open %0s.in", prefix);
      $finish;
    end
    input_fields = 14;
    while (input_fields == 14) begin
      input_fields = $fscanf(
          inputs,
          "%d %h %h %h %h %h %h %h %h %h %h %h %h %h\n",
          at,
          next_pclk,
          next_rst_dsp_n,
          next_presetn,
          next_paddr,
          next_psel,
          next_penable,
          next_pwrite,
          next_pwdata,
          next_pstrb,
          next_pprot,
          next_adc_data,
          next_adc_slice,
          next_adc_valid
      );
      if (input_fields == 14) begin
        if (at > $time) #(at - $time);
        pclk = next_pclk;
        rst_dsp_n <= next_rst_dsp_n;
        presetn <= next_presetn;
        paddr <= next_paddr;
        psel <= next_psel;
        penable <= next_penable;
        pwrite <= next_pwrite;
        pwdata <= next_pwdata;
        pstrb <= next_pstrb;
        pprot <= next_pprot;
        adc_data <= next_adc_data;
        adc_slice <= next_adc_slice;
        adc_valid <= next_adc_valid;
      end
    end
    inputs_done = 1'b1;
  end

  // OUTPUT CHECK
  // The recording holds one line per DSP cycle, read at the falling edge as the RTL testbench
  // did. The model's values are compared on every cycle it checked, and the APB outputs
  // against the RTL.
  integer expected;
  integer fields;
  integer cycle = 0;
  integer checked = 0;
  integer mismatches = 0;
  integer valid_blocks = 0;
  integer mlse_blocks = 0;
  reg [63:0] line_cycle;
  reg exp_checked;
  reg exp_rx_valid;
  reg [2*LANES-1:0] exp_rx_data;
  reg [LANES-1:0] exp_rx_reliability;
  reg [6:0] exp_pi_code;
  reg [5:0] exp_vga_code;
  reg [3:0] exp_ctle_code;
  reg exp_in_tag;
  reg rtl_mlse;
  reg rtl_irq;
  reg rtl_pready;
  reg rtl_pslverr;
  reg [31:0] rtl_prdata;

  task report_mismatch(input [8*16-1:0] name, input [63:0] seen, input [63:0] wanted);
    begin
      mismatches = mismatches + 1;
      if (mismatches <= 10)
        $display("[%0d] %0s: netlist %h, expected %h", cycle, name, seen, wanted);
    end
  endtask

  task finish;
    begin
      $display(
          "replay: %0d cycles, %0d checked against the model, %0d valid blocks, %0d with the MLSE on, %0d mismatches",
          cycle, checked, valid_blocks, mlse_blocks, mismatches);
      if (mismatches == 0 && mlse_blocks >= MIN_MLSE_BLOCKS && inputs_done) $display("PASS");
      else $display("FAIL");
      $finish;
    end
  endtask

  initial begin
    #1;
    expected = $fopen({prefix, ".exp"}, "r");
    if (expected == 0) begin
      $display("FAIL: cannot open %0s.exp", prefix);
      $finish;
    end
  end

  always @(negedge clk_dsp) begin
    cycle = cycle + 1;
    if (cycle % 500 == 0) $display("replay: cycle %0d, %0d mismatches so far", cycle, mismatches);
    fields = $fscanf(
        expected,
        "%d %h %h %h %h %h %h %h %h %h %h %h %h %h\n",
        line_cycle,
        exp_checked,
        exp_rx_valid,
        exp_rx_data,
        exp_rx_reliability,
        exp_pi_code,
        exp_vga_code,
        exp_ctle_code,
        exp_in_tag,
        rtl_mlse,
        rtl_irq,
        rtl_pready,
        rtl_pslverr,
        rtl_prdata
    );
    if (fields != 14) finish;
    if (line_cycle != cycle) begin
      $display("FAIL: recording is at cycle %0d, replay at %0d", line_cycle, cycle);
      $finish;
    end

    if (exp_checked) begin
      checked = checked + 1;
      if (rx_valid !== exp_rx_valid) report_mismatch("rx_valid", rx_valid, exp_rx_valid);
      if (rx_data !== exp_rx_data) report_mismatch("rx_data", rx_data, exp_rx_data);
      if (rx_reliability !== exp_rx_reliability)
        report_mismatch("rx_reliability", rx_reliability, exp_rx_reliability);
      if (pi_code !== exp_pi_code) report_mismatch("pi_code", pi_code, exp_pi_code);
      if (vga_code !== exp_vga_code) report_mismatch("vga_code", vga_code, exp_vga_code);
      if (ctle_code !== exp_ctle_code) report_mismatch("ctle_code", ctle_code, exp_ctle_code);
      if (in_tag !== exp_in_tag) report_mismatch("in_tag", in_tag, exp_in_tag);
      if (exp_rx_valid) valid_blocks = valid_blocks + 1;
      if (exp_rx_valid && rtl_mlse) mlse_blocks = mlse_blocks + 1;
    end

    if (irq !== rtl_irq) report_mismatch("irq", irq, rtl_irq);
    if (pready !== rtl_pready) report_mismatch("pready", pready, rtl_pready);
    if (pslverr !== rtl_pslverr) report_mismatch("pslverr", pslverr, rtl_pslverr);
    if (psel && penable && rtl_pready && prdata !== rtl_prdata)
      report_mismatch("prdata", prdata, rtl_prdata);
  end

endmodule
