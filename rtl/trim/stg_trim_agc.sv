// Magnitude windows for the VGA gain loop and signal detect.
module stg_trim_agc
  import stg_pkg::*;
#(
    parameter int unsigned AGC_LANES = 16,
    localparam int unsigned MAGNITUDE_W = SAMPLE_W + $clog2(AGC_LANES),
    localparam int unsigned WINDOW_W = 4,
    localparam int unsigned MEAN_W = 8
) (
    input  logic                   clk_dsp,
    input  logic                   rst_dsp_n,
    input  logic [MAGNITUDE_W-1:0] magnitude,     // sum of |x_t| over lanes 0 to 15, 0 if invalid
    input  logic                   agc_en,
    input  logic                   agc_run,       // from the sequencer
    input  logic [   WINDOW_W-1:0] agc_window,    // log2 of the window length in cycles
    input  logic [     MEAN_W-1:0] agc_target,
    input  logic [     MEAN_W-1:0] agc_deadband,
    input  logic [     MEAN_W-1:0] sd_assert,
    input  logic [     MEAN_W-1:0] sd_deassert,
    output logic [      VGA_W-1:0] vga_code,
    output logic                   signal_detect
);

  localparam int unsigned COUNT_W = (1 << WINDOW_W) - 1;  // longest window is 2^15 cycles
  localparam int unsigned TOTAL_W = MAGNITUDE_W + COUNT_W;
  localparam int unsigned MEAN_SHIFT = $clog2(AGC_LANES);
  localparam int unsigned SHIFT_W = $clog2(COUNT_W + MEAN_SHIFT + 1);
  localparam logic [VGA_W-1:0] VGA_RESET = VGA_W'(32);
  localparam logic [VGA_W-1:0] VGA_MAX = {VGA_W{1'b1}};

  logic [COUNT_W-1:0] count;
  logic [  COUNT_W:0] length;
  logic               window_last;
  logic [TOTAL_W-1:0] total;
  logic [TOTAL_W-1:0] window_sum;
  logic [SHIFT_W-1:0] shift;
  logic [TOTAL_W-1:0] scaled;
  logic [ MEAN_W-1:0] mean;
  logic               above;
  logic               below;

  // WINDOW
  // A window shortened while it runs ends at once instead of waiting for the counter to wrap
  assign length = (COUNT_W + 1)'(1) << agc_window;
  assign window_last = {1'b0, count} >= length - 1'b1;
  assign total = window_sum + TOTAL_W'(magnitude);

  always_ff @(posedge clk_dsp) begin
    if (!rst_dsp_n) begin
      count      <= '0;
      window_sum <= '0;
    end else if (window_last) begin
      count      <= '0;
      window_sum <= '0;
    end else begin
      count      <= count + 1'b1;
      window_sum <= total;
    end
  end

  // WINDOW MEAN
  assign shift  = SHIFT_W'(agc_window) + SHIFT_W'(MEAN_SHIFT);
  assign scaled = total >> shift;
  assign mean   = (scaled > TOTAL_W'({MEAN_W{1'b1}})) ? {MEAN_W{1'b1}} : MEAN_W'(scaled);

  assign above  = {1'b0, mean} > {1'b0, agc_target} + {1'b0, agc_deadband};
  assign below  = {1'b0, mean} + {1'b0, agc_deadband} < {1'b0, agc_target};

  // GAIN AND SIGNAL DETECT
  always_ff @(posedge clk_dsp) begin
    if (!rst_dsp_n) begin
      vga_code <= VGA_RESET;
    end else if (window_last && agc_en && agc_run) begin
      if (above && (vga_code != '0)) begin
        vga_code <= vga_code - 1'b1;
      end else if (below && (vga_code != VGA_MAX)) begin
        vga_code <= vga_code + 1'b1;
      end
    end
  end

  // Set wins when both thresholds are met, which only happens with sd_deassert above sd_assert
  always_ff @(posedge clk_dsp) begin
    if (!rst_dsp_n) begin
      signal_detect <= 1'b0;
    end else if (window_last) begin
      if (mean >= sd_assert) begin
        signal_detect <= 1'b1;
      end else if (mean < sd_deassert) begin
        signal_detect <= 1'b0;
      end
    end
  end

endmodule
