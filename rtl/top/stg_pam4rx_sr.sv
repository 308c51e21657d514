// SR variant top with flat ports.
module stg_pam4rx_sr
  import stg_pkg::*;
#(
    parameter int unsigned LANES = 160
) (
    input logic clk_dsp,
    input logic rst_dsp_n,
    input logic pclk,
    input logic presetn,

    // APB4
    input  logic [ADDR_W-1:0] paddr,
    input  logic              psel,
    input  logic              penable,
    input  logic              pwrite,
    input  logic [      31:0] pwdata,
    input  logic [       3:0] pstrb,
    input  logic [       2:0] pprot,
    output logic [      31:0] prdata,
    output logic              pready,
    output logic              pslverr,
    output logic              irq,

    // ADC and analog front end
    input  logic [LANES*ADC_W-1:0] adc_data,
    input  logic [            4:0] adc_slice,
    input  logic                   adc_valid,
    output logic [       PI_W-1:0] pi_code,
    output logic [      VGA_W-1:0] vga_code,
    output logic [     CTLE_W-1:0] ctle_code,

    // PCS
    output logic [2*LANES-1:0] rx_data,
    output logic               rx_valid
);

  logic [LANES-1:0] unused_reliability;  // always zero in SR

  stg_pam4rx_core #(
      .LANES  (LANES),
      .VARIANT(VARIANT_SR)
  ) u_core (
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
      .rx_reliability(unused_reliability)
  );

endmodule
