// Empty LR top for the SR gate-level bench, whose testbench names both variants but instantiates only SR.
module stg_pam4rx_lr
  import stg_pkg::*;
#(
    parameter int unsigned LANES = 160
) (
    input  logic                   clk_dsp,
    input  logic                   rst_dsp_n,
    input  logic                   pclk,
    input  logic                   presetn,
    input  logic [     ADDR_W-1:0] paddr,
    input  logic                   psel,
    input  logic                   penable,
    input  logic                   pwrite,
    input  logic [           31:0] pwdata,
    input  logic [            3:0] pstrb,
    input  logic [            2:0] pprot,
    output logic [           31:0] prdata,
    output logic                   pready,
    output logic                   pslverr,
    output logic                   irq,
    input  logic [LANES*ADC_W-1:0] adc_data,
    input  logic [            4:0] adc_slice,
    input  logic                   adc_valid,
    output logic [       PI_W-1:0] pi_code,
    output logic [      VGA_W-1:0] vga_code,
    output logic [     CTLE_W-1:0] ctle_code,
    output logic [    2*LANES-1:0] rx_data,
    output logic                   rx_valid,
    output logic [      LANES-1:0] rx_reliability
);
  $error("stg_pam4rx_lr: the gate-level bench has no LR netlist");

  // The testbench's references into the LR core are resolved even in its unused branch
  if (1) begin : u_core
    logic                  flip;
    logic                  in_tag;
    logic       [CMDS-1:0] cmd_pulse;
    seq_state_e            seq_state;

    assign flip      = 1'bx;
    assign in_tag    = 1'bx;
    assign cmd_pulse = 'x;

    if (1) begin : sets
      logic work_tag;
      set_t set0;
      set_t set1;

      assign work_tag = 1'bx;
      assign set0     = 'x;
      assign set1     = 'x;
    end

    assign seq_state = seq_state_e'('x);
  end

endmodule
