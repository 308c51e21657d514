// Cover points of the PRBS checker: every polynomial locking and losing lock.
module stg_prbs_cov (
    input logic       clk_dsp,
    input logic       rst_dsp_n,
    input logic       enable,
    input logic [1:0] poly,
    input logic       sync,
    input logic       acquire,
    input logic       loss,
    input logic       clear
);
  default clocking @(posedge clk_dsp);
  endclocking

  default disable iff (!rst_dsp_n);

  logic poly_7;
  logic poly_15;
  logic poly_31;

  assign poly_7  = poly == 2'd0;
  assign poly_15 = poly == 2'd1;
  assign poly_31 = poly[1];

  // LOCK AND LOSS
  c_prbs7_lock :
  cover property (acquire && poly_7);
  c_prbs7_loss :
  cover property (loss && enable && poly_7);
  c_prbs15_lock :
  cover property (acquire && poly_15);
  c_prbs15_loss :
  cover property (loss && enable && poly_15);
  c_prbs31_lock :
  cover property (acquire && poly_31);
  c_prbs31_loss :
  cover property (loss && enable && poly_31);

  // DISABLE AND CLEAR
  c_prbs_disable_in_sync :
  cover property (sync && !enable);
  c_prbs_clear_in_sync :
  cover property (sync && clear);

endmodule

bind stg_prbs stg_prbs_cov u_cov (
    .clk_dsp(clk_dsp),
    .rst_dsp_n(rst_dsp_n),
    .enable(enable),
    .poly(poly),
    .sync(sync_q),
    .acquire(acquire),
    .loss(loss),
    .clear(clear)
);
