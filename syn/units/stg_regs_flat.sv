// Register file and commit controller, joined by their clock crossing, with flat ports for unit layout.
module stg_regs_flat
  import stg_pkg::*;
#(
    parameter int unsigned LANES = 160,
    parameter variant_e VARIANT = VARIANT_LR
) (
    // APB4
    input  logic              pclk,
    input  logic              presetn,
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

    // DSP side
    input  logic                         clk_dsp,
    input  logic                         rst_dsp_n,
    output set_t                         set0,
    output set_t                         set1,
    output logic                         work_tag,
    output logic                         sw_pending,
    input  logic                         sw_grant,
    input  logic                         sw_abort,
    input  logic                         seq_req,
    input  group_mask_t                  seq_mask,
    input  gear_grp_t                    seq_gear,
    input  logic                         seq_mlse_en,
    output logic                         seq_done,
    output logic                         seq_flip,
    input  logic                         upd_valid,
    input  logic                         upd_tag,
    input  logic        [ UPD_SEL_W-1:0] upd_sel,
    input  coef_t                        upd_value,
    output logic                         flip,
    output logic        [      CMDS-1:0] cmd_pulse,
    input  status_t                      status,
    input  logic        [DSP_EVENTS-1:0] event_pulse,
    output logic                         hist_rd_req,
    output logic        [           8:0] hist_rd_addr,
    input  logic                         hist_rd_valid,
    input  logic        [          15:0] hist_rd_data
);
  stg_cdc_if cdc ();
  stg_set_if sets ();
  stg_seq_if seq ();
  stg_upd_if upd ();

  assign set0 = sets.set0;
  assign set1 = sets.set1;
  assign work_tag = sets.work_tag;
  assign sw_pending = seq.sw_pending;
  assign seq.sw_grant = sw_grant;
  assign seq.sw_abort = sw_abort;
  assign seq.seq_req = seq_req;
  assign seq.seq_mask = seq_mask;
  assign seq.seq_gear = seq_gear;
  assign seq.seq_mlse_en = seq_mlse_en;
  assign seq_done = seq.seq_done;
  assign seq_flip = seq.flip;
  assign upd.valid = upd_valid;
  assign upd.tag = upd_tag;
  assign upd.sel = upd_sel;
  assign upd.value = upd_value;

  stg_apb_regs #(
      .LANES  (LANES),
      .VARIANT(VARIANT)
  ) u_regs (
      .pclk   (pclk),
      .presetn(presetn),
      .paddr  (paddr),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .pwdata (pwdata),
      .pstrb  (pstrb),
      .pprot  (pprot),
      .prdata (prdata),
      .pready (pready),
      .pslverr(pslverr),
      .irq    (irq),
      .cdc    (cdc.apb)
  );

  stg_commit_ctrl #(
      .VARIANT(VARIANT)
  ) u_commit (
      .clk_dsp      (clk_dsp),
      .rst_dsp_n    (rst_dsp_n),
      .cdc          (cdc.dsp),
      .sets         (sets.ctrl),
      .seq          (seq.ctrl),
      .upd          (upd.ctrl),
      .flip         (flip),
      .cmd_pulse    (cmd_pulse),
      .status       (status),
      .event_pulse  (event_pulse),
      .hist_rd_req  (hist_rd_req),
      .hist_rd_addr (hist_rd_addr),
      .hist_rd_valid(hist_rd_valid),
      .hist_rd_data (hist_rd_data)
  );

endmodule
