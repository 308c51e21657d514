// SNR meter: windowed sums of the squared FFE outputs and slicer errors of the observation lanes.
module stg_snr
  import stg_pkg::*;
#(
    parameter int unsigned LANES = 160
) (
    input  logic                            clk_dsp,
    input  logic                            rst_dsp_n,
           stg_blk_if.dst                   ffe_blk,
           stg_dec_if.dst                   slc_dec,
           stg_set_if.stage                 sets,
    output logic            [SNR_SUM_W-1:0] signal_sum,
    output logic            [SNR_SUM_W-1:0] error_sum
);

  localparam int unsigned SQUARE_W = 2 * Y_W - 1;  // (-128)^2 = 2^14
  localparam int unsigned OBS_FIRST = obs_first(LANES);
  localparam int unsigned BLOCK_SUM_W = SQUARE_W + $clog2(OBS_LANES);
  localparam int unsigned WINDOW_W = 16;
  localparam logic [SNR_SUM_W-1:0] SUM_MAX = '1;

  typedef logic [SQUARE_W-1:0] square_t;
  typedef logic [BLOCK_SUM_W-1:0] block_sum_t;

  function automatic square_t square(logic signed [Y_W-1:0] value);
    return square_t'(value * value);
  endfunction

  function automatic block_sum_t add_squares(square_t [OBS_LANES-1:0] squares);
    block_sum_t total;
    total = '0;
    for (int unsigned lane = 0; lane < OBS_LANES; lane++) begin
      total += block_sum_t'(squares[lane]);
    end
    return total;
  endfunction

  // Only the observation lanes are measured
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_inputs;
  assign unused_inputs = ^{ffe_blk.valid, ffe_blk.tag, slc_dec.sym, slc_dec.flag};
  /* verilator lint_on UNUSEDSIGNAL */

  // SIGNAL SQUARES
  // The FFE block reaches the slicer output LAT_SLICER cycles later, so the signal sum
  // takes two stages and one delay register to meet the slicer errors of the same block.
  square_t    [OBS_LANES-1:0] signal_square_q;
  block_sum_t                 signal_block_q;
  block_sum_t                 signal_aligned_q;

  always_ff @(posedge clk_dsp) begin
    for (int unsigned lane = 0; lane < OBS_LANES; lane++) begin
      signal_square_q[lane] <= square(ffe_blk.data[OBS_FIRST+lane]);
    end
    signal_block_q   <= add_squares(signal_square_q);
    signal_aligned_q <= signal_block_q;
  end

  // ERROR SQUARES
  square_t    [OBS_LANES-1:0] error_square_q;
  block_sum_t                 signal_hold_q;
  logic                       square_valid_q;
  logic                       square_tag_q;

  always_ff @(posedge clk_dsp) begin
    for (int unsigned lane = 0; lane < OBS_LANES; lane++) begin
      error_square_q[lane] <= square(slc_dec.err[OBS_FIRST+lane]);
    end
    signal_hold_q <= signal_aligned_q;
  end

  always_ff @(posedge clk_dsp) begin
    if (!rst_dsp_n) begin
      square_valid_q <= 1'b0;
      square_tag_q   <= 1'b0;
    end else begin
      square_valid_q <= slc_dec.valid;
      square_tag_q   <= slc_dec.tag;
    end
  end

  // BLOCK SUMS
  block_sum_t signal_sum_q;
  block_sum_t error_block_q;
  logic       sum_valid_q;
  logic       sum_tag_q;

  always_ff @(posedge clk_dsp) begin
    signal_sum_q  <= signal_hold_q;
    error_block_q <= add_squares(error_square_q);
  end

  always_ff @(posedge clk_dsp) begin
    if (!rst_dsp_n) begin
      sum_valid_q <= 1'b0;
      sum_tag_q   <= 1'b0;
    end else begin
      sum_valid_q <= square_valid_q;
      sum_tag_q   <= square_tag_q;
    end
  end

  // WINDOW
  /* verilator lint_off UNUSEDSIGNAL */
  set_t                 window_set;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [ WINDOW_W-1:0] window_count_q;
  logic [ WINDOW_W-1:0] window_last;
  logic                 window_end;
  logic [SNR_SUM_W-1:0] signal_acc_q;
  logic [SNR_SUM_W-1:0] error_acc_q;
  logic [SNR_SUM_W-1:0] signal_next;
  logic [SNR_SUM_W-1:0] error_next;
  logic [  SNR_SUM_W:0] signal_wide;
  logic [  SNR_SUM_W:0] error_wide;
  logic [SNR_SUM_W-1:0] signal_sum_out_q;
  logic [SNR_SUM_W-1:0] error_sum_out_q;

  assign window_set  = sets.view(sum_tag_q);
  assign window_last = (WINDOW_W'(1) << window_set.ctrl.snr_window) - WINDOW_W'(1);
  assign window_end  = window_count_q >= window_last;

  assign signal_wide = {1'b0, signal_acc_q} + (SNR_SUM_W + 1)'(signal_sum_q);
  assign error_wide  = {1'b0, error_acc_q} + (SNR_SUM_W + 1)'(error_block_q);
  assign signal_next = signal_wide[SNR_SUM_W] ? SUM_MAX : signal_wide[SNR_SUM_W-1:0];
  assign error_next  = error_wide[SNR_SUM_W] ? SUM_MAX : error_wide[SNR_SUM_W-1:0];

  always_ff @(posedge clk_dsp) begin
    if (!rst_dsp_n) begin
      window_count_q   <= '0;
      signal_acc_q     <= '0;
      error_acc_q      <= '0;
      signal_sum_out_q <= '0;
      error_sum_out_q  <= '0;
    end else if (sum_valid_q) begin
      if (window_end) begin
        window_count_q   <= '0;
        signal_acc_q     <= '0;
        error_acc_q      <= '0;
        signal_sum_out_q <= signal_next;
        error_sum_out_q  <= error_next;
      end else begin
        window_count_q <= window_count_q + WINDOW_W'(1);
        signal_acc_q   <= signal_next;
        error_acc_q    <= error_next;
      end
    end
  end

  assign signal_sum = signal_sum_out_q;
  assign error_sum  = error_sum_out_q;

endmodule
