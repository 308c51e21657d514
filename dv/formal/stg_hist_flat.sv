// Histogram behind flat ports for equivalence runs. The read data is passed on only with its
// valid, because the command unit takes it only then.
module stg_hist_flat
  import stg_pkg::*;
(
    input  logic                    clk_dsp,
    input  logic                    rst_dsp_n,
    input  logic                    sample_valid,
    input  y_t                      y0,
    input  y_t                      y1,
    input  logic [             4:0] slice,
    input  logic                    mode,
    input  logic                    run,
    input  logic                    stop,
    input  logic                    rd_req,
    input  logic [  HIST_BIN_W-1:0] rd_addr,
    output logic                    rd_valid,
    output logic [HIST_COUNT_W-1:0] rd_data,
    output logic                    full_event
);

  logic [HIST_COUNT_W-1:0] read_data;

  stg_hist u_dut (
      .clk_dsp     (clk_dsp),
      .rst_dsp_n   (rst_dsp_n),
      .sample_valid(sample_valid),
      .y0          (y0),
      .y1          (y1),
      .slice       (slice),
      .mode        (mode),
      .run         (run),
      .stop        (stop),
      .rd_req      (rd_req),
      .rd_addr     (rd_addr),
      .rd_valid    (rd_valid),
      .rd_data     (read_data),
      .full_event  (full_event)
  );

  assign rd_data = rd_valid ? read_data : '0;

endmodule
