// Block control, threshold line, branch references and sample registers at the MLSE input.
module stg_mlse_front
  import stg_pkg::*;
#(
    parameter int unsigned LANES = 160,
    parameter int unsigned STATES = 4,
    parameter int unsigned DECIDE_STAGE = 9,  // stage of out_threshold
    parameter int unsigned REF_COPY_CHUNKS = 4,  // chunks served by one copy of the references
    localparam int unsigned CHUNKS = LANES / SUB_BLOCK + 2,
    localparam int unsigned REF_COPIES = (CHUNKS + REF_COPY_CHUNKS - 1) / REF_COPY_CHUNKS
) (
    input logic clk_dsp,
    input logic rst_dsp_n,
    input logic in_valid,  // block b + 1
    input logic in_tag,
    input y_t [LANES-1:0] in_data,
    input level_t [STATES-1:0] set0_level,
    input level_t [STATES-1:0] set1_level,
    input fb_t set0_feedback,
    input fb_t set1_feedback,
    input logic [7:0] set0_relative_threshold,  // mlse_rel_thr
    input logic [7:0] set1_relative_threshold,
    output logic out_valid,  // stage LAT_MLSE
    output logic out_tag,
    output logic [7:0] out_threshold,
    output ref_t [REF_COPIES-1:0][STATES-1:0][STATES-1:0] refs_1,
    output y_t [LANES-1:0] sample_1,
    output y_t [SUB_BLOCK-1:0] tail_1  // end of block b - 1
);

  localparam int unsigned PRODUCT_W = LEVEL_W + FB_W;
  localparam logic signed [PRODUCT_W-1:0] ROUND = PRODUCT_W'(1) <<< (FB_FRAC - 1);

  typedef logic signed [PRODUCT_W-1:0] product_t;

  level_t [STATES-1:0] level;
  fb_t feedback;
  logic [7:0] relative_threshold;
  product_t [STATES-1:0] echo;  // rounded h * L[s] before the shift
  ref_t [STATES-1:0][STATES-1:0] refs;

  // Block control: valid[n] and tag[n] belong to the block in stage n
  logic previous_valid_1;  // FFE block b - 1
  logic [LAT_MLSE:1] valid;  // from stage 2 on, blocks b - 1 to b + 1 were all valid
  logic [LAT_MLSE:1] tag;
  logic [DECIDE_STAGE:1][7:0] threshold;

  // SET OF THE INCOMING BLOCK
  assign level = in_tag ? set1_level : set0_level;
  assign feedback = in_tag ? set1_feedback : set0_feedback;
  assign relative_threshold = in_tag ? set1_relative_threshold : set0_relative_threshold;

  // BLOCK CONTROL
  // Block b is in stage 1 while block b + 1 is at the input, so the window valid is formed on
  // the way into stage 2.
  always_ff @(posedge clk_dsp) begin
    if (!rst_dsp_n) begin
      previous_valid_1 <= 1'b0;
      valid <= '0;
      tag <= '0;
    end else begin
      previous_valid_1 <= valid[1];
      valid[1] <= in_valid;
      valid[2] <= previous_valid_1 && valid[1] && in_valid;
      tag[1] <= in_tag;
      for (int n = 3; n <= LAT_MLSE; n++) begin
        valid[n] <= valid[n-1];
      end
      for (int n = 2; n <= LAT_MLSE; n++) begin
        tag[n] <= tag[n-1];
      end
    end
  end

  assign out_valid = valid[LAT_MLSE];
  assign out_tag   = tag[LAT_MLSE];

  always_ff @(posedge clk_dsp) begin
    threshold[1] <= relative_threshold;
    for (int n = 2; n <= DECIDE_STAGE; n++) begin
      threshold[n] <= threshold[n-1];
    end
  end

  assign out_threshold = threshold[DECIDE_STAGE];

  // REFERENCES
  always_comb begin
    for (int s = 0; s < STATES; s++) begin
      echo[s] = PRODUCT_W'(feedback) * PRODUCT_W'(level[s]) + ROUND;
      for (int t = 0; t < STATES; t++) begin
        refs[s][t] = REF_W'(level[t]) + REF_W'(echo[s] >>> FB_FRAC);
      end
    end
  end

  // Every group of chunks reads its own copy to bound the load on a register bit. The keep on
  // the block stops Yosys from merging the copies with each other or with the slicer's equal
  // references.
  (* keep *)
  always_ff @(posedge clk_dsp) begin
    for (int copy = 0; copy < REF_COPIES; copy++) begin
      refs_1[copy] <= refs;
    end
  end

  // SAMPLES
  always_ff @(posedge clk_dsp) begin
    sample_1 <= in_data;
    tail_1   <= sample_1[LANES-1-:SUB_BLOCK];
  end

endmodule
