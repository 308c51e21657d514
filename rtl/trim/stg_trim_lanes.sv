// Offset and gain trim of one group of lanes, with the group's own copy of the block valid.
module stg_trim_lanes
  import stg_pkg::*;
#(
    parameter int unsigned LANES = COPY_LANES
) (
    input  logic                           clk_dsp,
    input  logic                           rst_dsp_n,
    input  logic                           in_valid,
    input  logic [LANES-1:0][   ADC_W-1:0] in_data,
    input  logic [LANES-1:0][  GAIN_W-1:0] gain,       // registered with the samples
    input  logic [LANES-1:0][   OFS_W-1:0] offset,     // registered with the samples
    output logic [LANES-1:0][SAMPLE_W-1:0] trimmed,
    output logic [LANES-1:0][SAMPLE_W-1:0] out_data
);

  localparam int unsigned DIFF_W = OFS_W + 1;
  localparam int unsigned PRODUCT_W = DIFF_W + GAIN_W;
  localparam int unsigned TRIM_SHIFT = GAIN_FRAC + OFS_FRAC;
  localparam int unsigned QUOTIENT_W = PRODUCT_W - TRIM_SHIFT;

  typedef logic signed [ADC_W-1:0] adc_t;
  typedef logic signed [SAMPLE_W-1:0] sample_t;
  typedef logic signed [OFS_W-1:0] offset_t;

  function automatic sample_t trim_sample(adc_t sample, logic [GAIN_W-1:0] gain_in,
                                          offset_t offset_in);
    logic signed [DIFF_W-1:0] diff;
    logic signed [PRODUCT_W-1:0] product;
    logic signed [QUOTIENT_W-1:0] quotient;
    diff = (DIFF_W'(sample) <<< OFS_FRAC) - DIFF_W'(offset_in);
    product = PRODUCT_W'(diff * $signed({1'b0, gain_in}));
    quotient = QUOTIENT_W'((product + PRODUCT_W'(1 << (TRIM_SHIFT - 1))) >>> TRIM_SHIFT);
    if (quotient > QUOTIENT_W'(2 ** (SAMPLE_W - 1) - 1)) begin
      return sample_t'(2 ** (SAMPLE_W - 1) - 1);
    end else if (quotient < -QUOTIENT_W'(2 ** (SAMPLE_W - 1))) begin
      return sample_t'(-(2 ** (SAMPLE_W - 1)));
    end
    return sample_t'(quotient);
  endfunction

  // STAGE REGISTER
  adc_t [LANES-1:0] stage_sample;

  always_ff @(posedge clk_dsp) begin
    stage_sample <= in_data;
  end

  // The valid copy zeroes an invalid block in this group. The keep sits on the block
  // because Yosys merges identical flops.
  logic stage_valid_copy;

  (* keep *)
  always_ff @(posedge clk_dsp) begin
    if (!rst_dsp_n) begin
      stage_valid_copy <= 1'b0;
    end else begin
      stage_valid_copy <= in_valid;
    end
  end

  // TRIM
  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      trimmed[lane] = trim_sample(stage_sample[lane], gain[lane], offset[lane]);
    end
  end

  // OUTPUT REGISTER
  always_ff @(posedge clk_dsp) begin
    if (!rst_dsp_n) begin
      out_data <= '0;
    end else begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        out_data[lane] <= stage_valid_copy ? trimmed[lane] : '0;
      end
    end
  end

endmodule
