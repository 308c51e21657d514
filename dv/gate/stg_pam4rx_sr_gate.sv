// SR variant top over its synthesized netlist, with the core signals the top-level testbench observes.
module stg_pam4rx_sr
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
    output logic                   rx_valid
);
  localparam int unsigned NETLIST_LANES = 16;
  localparam int unsigned NETLIST_CMDS = 5;

  if (LANES != NETLIST_LANES) begin : g_lanes_check
    $error("stg_pam4rx_sr: the netlist has 16 lanes");
  end

  if (CMDS != NETLIST_CMDS) begin : g_cmds_check
    $error("stg_pam4rx_sr: the wrapper names 5 command pulses of the netlist");
  end

  stg_pam4rx_sr_netlist u_netlist (
      .clk_dsp  (clk_dsp),
      .rst_dsp_n(rst_dsp_n),
      .pclk     (pclk),
      .presetn  (presetn),
      .paddr    (paddr),
      .psel     (psel),
      .penable  (penable),
      .pwrite   (pwrite),
      .pwdata   (pwdata),
      .pstrb    (pstrb),
      .pprot    (pprot),
      .prdata   (prdata),
      .pready   (pready),
      .pslverr  (pslverr),
      .irq      (irq),
      .adc_data (adc_data),
      .adc_slice(adc_slice),
      .adc_valid(adc_valid),
      .pi_code  (pi_code),
      .vga_code (vga_code),
      .ctle_code(ctle_code),
      .rx_data  (rx_data),
      .rx_valid (rx_valid)
  );

  // CORE OBSERVATION POINTS
  // Synthesis keeps the first three wires under their flattened names, and the testbench's
  // references to the core land in this block.
  if (1) begin : u_core
    logic                  flip;
    logic                  in_tag;
    logic       [CMDS-1:0] cmd_pulse;
    seq_state_e            seq_state;

    assign flip = u_netlist.\u_core.flip ;
    assign in_tag = u_netlist.\u_core.in_tag ;

    // The flow splits a kept vector into one wire per bit
    assign cmd_pulse = {
      u_netlist.\u_core.cmd_pulse[4] ,
      u_netlist.\u_core.cmd_pulse[3] ,
      u_netlist.\u_core.cmd_pulse[2] ,
      u_netlist.\u_core.cmd_pulse[1] ,
      u_netlist.\u_core.cmd_pulse[0]
    };

    // No test run on the netlist reads the working set or sequencer state, so both are tied off.
    if (1) begin : sets
      logic work_tag;
      set_t set0;
      set_t set1;

      assign work_tag = 1'b0;
      assign set0     = '0;
      assign set1     = '0;
    end

    assign seq_state = SEQ_IDLE;
  end

endmodule
