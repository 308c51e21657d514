// Decision-directed phase detector on a registered adder tree with its main-cursor correction.
module stg_cdr_pd
  import stg_pkg::*;
#(
    parameter int unsigned LANES = 160,
    parameter variant_e VARIANT = VARIANT_LR
) (
    input logic clk_dsp,
    input logic rst_dsp_n,
    stg_dec_if.dst in_dec,
    input logic [ERR_W-1:0] eye_thr,  // of the set of the block at the detector input
    input logic scale,  // SR applies the correction to the stage 3 block
    output logic sum_valid,
    output logic sum_tag,
    output logic signed [PD_W-1:0] pd_sum,  // stage 3 input, 0 for an invalid block
    output logic [EYE_COUNT_W-1:0] closed  // stage 3 input, observation lanes beyond eye_thr
);

  localparam int unsigned FIRST_LANE = 2;  // lanes 0 and 1 only start the sums
  localparam int unsigned OBS_FIRST = obs_first(LANES);
  localparam int unsigned TERM_W = ERR_W + 3;  // |pd_k| <= 2 * 3 * 128
  localparam int unsigned GROUP = 16;  // lanes per first-stage sum
  localparam int unsigned FAN = 4;  // first-stage sums per second-stage sum
  localparam int unsigned GROUP_COUNT = LANES / GROUP;
  localparam int unsigned SECTION_COUNT = (GROUP_COUNT + FAN - 1) / FAN;
  localparam int unsigned GROUP_W = TERM_W + $clog2(GROUP);
  localparam int unsigned SECTION_W = GROUP_W + $clog2(FAN);

  typedef logic signed [TERM_W-1:0] term_t;
  typedef logic signed [GROUP_W-1:0] group_t;
  typedef logic signed [SECTION_W-1:0] section_t;

  logic [LANES-1:FIRST_LANE] used;  // neither sample of the lane pair at the rail
  term_t [LANES-1:0] term;
  group_t [GROUP_COUNT-1:0] group_sum;
  section_t [SECTION_COUNT-1:0] section_sum;
  logic signed [PD_W-1:0] section_total;
  logic signed [PD_W-1:0] total;

  logic valid_1;
  logic tag_1;
  group_t [GROUP_COUNT-1:0] group_sum_1;
  logic valid_2;
  logic tag_2;
  section_t [SECTION_COUNT-1:0] section_sum_2;

  logic [OBS_LANES-1:0] beyond;
  logic [EYE_COUNT_W-1:0] count;
  logic [EYE_COUNT_W-1:0] closed_1;
  logic [EYE_COUNT_W-1:0] closed_2;

  // DETECTOR TERMS
  always_comb begin
    for (int k = 0; k < FIRST_LANE; k++) begin
      term[k] = '0;
    end
    for (int k = FIRST_LANE; k < LANES; k++) begin
      used[k] = !(in_dec.rail[k] || in_dec.rail[k-1]);
      term[k] = term_t'(in_dec.err[k]) * term_t'(sym_value(in_dec.sym[k-1])) -
          term_t'(in_dec.err[k-1]) * term_t'(sym_value(in_dec.sym[k]));
      if (!used[k]) begin
        term[k] = '0;
      end
    end
  end

  // CLOSED COUNT
  // |-128| is 128, so the magnitude is one bit wider than the error
  function automatic logic [ERR_W:0] magnitude_of(err_t error);
    logic signed [ERR_W:0] wide;
    wide = (ERR_W + 1)'(error);
    return wide[ERR_W] ? (ERR_W + 1)'(-wide) : (ERR_W + 1)'(wide);
  endfunction

  always_comb begin
    for (int k = 0; k < OBS_LANES; k++) begin
      beyond[k] = magnitude_of(in_dec.err[OBS_FIRST+k]) > {1'b0, eye_thr};
    end
  end

  always_comb begin
    count = '0;
    for (int k = 0; k < OBS_LANES; k++) begin
      count = count + EYE_COUNT_W'(beyond[k]);
    end
  end

  // STAGE 1
  always_comb begin
    for (int g = 0; g < GROUP_COUNT; g++) begin
      group_sum[g] = '0;
      for (int k = 0; k < GROUP; k++) begin
        group_sum[g] = group_sum[g] + group_t'(term[g*GROUP+k]);
      end
    end
  end

  always_ff @(posedge clk_dsp) begin
    if (!rst_dsp_n) begin
      valid_1 <= 1'b0;
      tag_1   <= 1'b0;
    end else begin
      valid_1 <= in_dec.valid;
      tag_1   <= in_dec.tag;
    end
  end

  always_ff @(posedge clk_dsp) begin
    group_sum_1 <= group_sum;
    closed_1 <= count;
  end

  // STAGE 2
  always_comb begin
    for (int s = 0; s < SECTION_COUNT; s++) begin
      section_sum[s] = '0;
      for (int g = s * FAN; g < (s + 1) * FAN; g++) begin
        if (g < GROUP_COUNT) begin
          section_sum[s] = section_sum[s] + section_t'(group_sum_1[g]);
        end
      end
    end
  end

  always_ff @(posedge clk_dsp) begin
    if (!rst_dsp_n) begin
      valid_2 <= 1'b0;
      tag_2   <= 1'b0;
    end else begin
      valid_2 <= valid_1;
      tag_2   <= tag_1;
    end
  end

  always_ff @(posedge clk_dsp) begin
    section_sum_2 <= section_sum;
    closed_2 <= closed_1;
  end

  // STAGE 3 SUM
  always_comb begin
    section_total = '0;
    for (int s = 0; s < SECTION_COUNT; s++) begin
      section_total = section_total + PD_W'(section_sum_2[s]);
    end
  end

  // MAIN-CURSOR CORRECTION
  localparam int unsigned CURSOR_TERM_W = ERR_W + 2;  // |g_k| <= 3 * 128
  localparam int unsigned CURSOR_GROUP_W = CURSOR_TERM_W + $clog2(GROUP);
  localparam int unsigned CURSOR_W = CURSOR_GROUP_W + $clog2(GROUP_COUNT);  // block sum of g
  localparam int unsigned PRODUCT_W = CURSOR_W + FB_W;
  localparam int unsigned CORRECTION_W = PRODUCT_W - FB_FRAC;
  localparam logic signed [PRODUCT_W-1:0] HALF = PRODUCT_W'(1) <<< (FB_FRAC - 1);

  typedef logic signed [CURSOR_TERM_W-1:0] cursor_term_t;
  typedef logic signed [CURSOR_GROUP_W-1:0] cursor_group_t;
  typedef logic signed [CORRECTION_W-1:0] correction_t;

  cursor_term_t [LANES-1:0] cursor_term;
  cursor_group_t [GROUP_COUNT-1:0] cursor_group_sum;
  cursor_group_t [GROUP_COUNT-1:0] cursor_group_sum_1;
  fb_t feedback_1;
  logic signed [CURSOR_W-1:0] cursor_sum;
  logic signed [PRODUCT_W-1:0] product;
  correction_t correction;
  correction_t correction_2;
  logic corrected;

  // Cursor terms
  always_comb begin
    for (int k = 0; k < FIRST_LANE; k++) begin
      cursor_term[k] = '0;
    end
    for (int k = FIRST_LANE; k < LANES; k++) begin
      cursor_term[k] = used[k] ?
          cursor_term_t'(in_dec.err[k-1]) * cursor_term_t'(sym_value(in_dec.sym[k-1])) : '0;
    end
  end

  // Cursor stage 1
  always_comb begin
    for (int g = 0; g < GROUP_COUNT; g++) begin
      cursor_group_sum[g] = '0;
      for (int k = 0; k < GROUP; k++) begin
        cursor_group_sum[g] = cursor_group_sum[g] + cursor_group_t'(cursor_term[g*GROUP+k]);
      end
    end
  end

  always_ff @(posedge clk_dsp) begin
    cursor_group_sum_1 <= cursor_group_sum;
    feedback_1 <= in_dec.feedback;
  end

  // Cursor stage 2
  always_comb begin
    cursor_sum = '0;
    for (int g = 0; g < GROUP_COUNT; g++) begin
      cursor_sum = cursor_sum + CURSOR_W'(cursor_group_sum_1[g]);
    end
  end

  assign product = PRODUCT_W'(feedback_1) * PRODUCT_W'(cursor_sum) + HALF;
  assign correction = correction_t'(product >>> FB_FRAC);

  always_ff @(posedge clk_dsp) begin
    correction_2 <= correction;
  end

  // SR takes the correction only with scale, which is read on the stage 3 cycle so that the
  // whole block sees one value. Negate the correction only after the rounding shift. Folding
  // the sign into the tap moves the rounding of ties.
  assign corrected = (VARIANT == VARIANT_LR) || scale;
  assign total = corrected ? section_total - PD_W'(correction_2) : section_total;

  assign sum_valid = valid_2;
  assign sum_tag = tag_2;
  assign pd_sum = valid_2 ? total : '0;
  assign closed = closed_2;

endmodule
