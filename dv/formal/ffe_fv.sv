// FFE window select against the buffer rule: block b is registered when block b + B arrives.
module ffe_fv
  import stg_pkg::*;
#(
    parameter bit SHORT_REACH = 1'b0,
    parameter int unsigned LANES = 16
) (
    input logic                           clk_dsp,
    input logic                           rst_dsp_n,
    input logic                           in_valid,
    input logic                           in_tag,
    input logic [LANES-1:0][SAMPLE_W-1:0] in_data,
    input set_t                           set0,
    input set_t                           set1,
    input logic                           work_tag
);
  localparam variant_e VARIANT = SHORT_REACH ? VARIANT_SR : VARIANT_LR;
  localparam int unsigned NT = ntaps(VARIANT);
  localparam int unsigned SPAN = ffe_span(VARIANT, LANES);
  localparam int unsigned DEPTH = 2 * SPAN + 1;  // block b - B of the registered window
  localparam int unsigned WINDOW = LANES + NT - 1;
  localparam int unsigned LANE_GROUPS = (LANES + COPY_LANES - 1) / COPY_LANES;
  localparam int unsigned GROUP_WINDOW = COPY_LANES + NT - 1;
  localparam int unsigned TAP_COPIES = (LANES + TAP_COPY_LANES - 1) / TAP_COPY_LANES;
  localparam int unsigned SAMPLES = (2 * SPAN + 1) * LANES;
  localparam int unsigned PIPE = ffe_pipe(VARIANT);  // window register to lane outputs

  typedef coef_t [NT-1:0] taps_t;

  logic  [LANE_GROUPS-1:0][GROUP_WINDOW-1:0][SAMPLE_W-1:0] window;
  coef_t [ TAP_COPIES-1:0][          NT-1:0]               coef;
  logic                                                    out_valid;
  logic                                                    out_tag;

  stg_ffe_window_flat #(
      .LANES  (LANES),
      .VARIANT(VARIANT)
  ) u_window (
      .clk_dsp    (clk_dsp),
      .rst_dsp_n  (rst_dsp_n),
      .in_valid   (in_valid),
      .in_tag     (in_tag),
      .in_data    (in_data),
      .set0       (set0),
      .set1       (set1),
      .work_tag   (work_tag),
      .window     (window),
      .coef       (coef),
      .out_valid  (out_valid),
      .out_tag    (out_tag)
  );

  // ENVIRONMENT
  // The main cursor and the tap count stay in their ranges. Taps, cursor and count may all
  // change on every cycle, since the window must read each of them once, on its edge.
  logic init_q = 1'b1;

  function automatic logic shape_legal(shape_grp_t shape);
    return shape.ntaps != '0 && int'(shape.ntaps) <= NT && int'(shape.main) < NT;
  endfunction

  always_ff @(posedge clk_dsp) init_q <= 1'b0;

  always_comb begin
    if (init_q) assume (!rst_dsp_n);
    assume (shape_legal(set0.shape) && shape_legal(set1.shape));
  end

  // INPUT HISTORY
  // Index d holds the input of d cycles ago, index 0 the input itself
  logic       [DEPTH:1]                          valid_h;
  logic       [DEPTH:1]                          tag_h;
  logic       [DEPTH:1][LANES-1:0][SAMPLE_W-1:0] data_h;
  taps_t      [    2:1]                          taps0_h;
  taps_t      [    2:1]                          taps1_h;
  shape_grp_t [    2:1]                          shape0_h;
  shape_grp_t [    2:1]                          shape1_h;
  logic       [    7:0]                          run_q = '0;  // cycles out of reset, saturating
  logic       [DEPTH:0]                          valid_line;
  logic       [DEPTH:0]                          tag_line;
  logic       [DEPTH:0][LANES-1:0][SAMPLE_W-1:0] data_line;

  assign valid_line = {valid_h, in_valid};
  assign tag_line   = {tag_h, in_tag};
  assign data_line  = {data_h, in_data};

  always_ff @(posedge clk_dsp) begin
    valid_h  <= valid_line[DEPTH-1:0];
    tag_h    <= tag_line[DEPTH-1:0];
    data_h   <= data_line[DEPTH-1:0];
    taps0_h  <= {taps0_h[1], set0.coef.ffe[NT-1:0]};
    taps1_h  <= {taps1_h[1], set1.coef.ffe[NT-1:0]};
    shape0_h <= {shape0_h[1], set0.shape};
    shape1_h <= {shape1_h[1], set1.shape};
    if (!rst_dsp_n) run_q <= '0;
    else if (run_q != '1) run_q <= run_q + 1'b1;
  end

  // REFERENCE
  // The valid and tag are those of the block entering the window, which entered SPAN cycles
  // ago. The window register holds block b, which entered SPAN + 1 cycles ago. Its window
  // starts M samples after the oldest of the NT - 1 samples before it, and its taps and SHAPE
  // are those of its set on the edge at which block b + B - 1 entered, two edges ago.
  logic                                                         valid_ref;
  logic       [     WINDOW-1:0][    SAMPLE_W-1:0]               window_ref;
  logic       [LANE_GROUPS-1:0][GROUP_WINDOW-1:0][SAMPLE_W-1:0] group_ref;  // lane group copies
  taps_t                                                        coef_ref;
  logic       [    SAMPLES-1:0][    SAMPLE_W-1:0]               samples;
  shape_grp_t                                                   shape;
  taps_t                                                        taps;

  always_comb begin
    int position;

    valid_ref = &valid_line[2*SPAN:0];
    for (int block = 0; block <= 2 * SPAN; block++) begin
      samples[block*LANES+:LANES] = data_line[DEPTH-block];
    end
    shape = tag_line[SPAN+1] ? shape1_h[2] : shape0_h[2];
    taps  = tag_line[SPAN+1] ? taps1_h[2] : taps0_h[2];
    for (int index = 0; index < WINDOW; index++) begin
      position = SPAN * LANES - (NT - 1) + index + int'(shape.main);
      window_ref[index] = samples[position];
    end
    for (int group = 0; group < LANE_GROUPS; group++) begin
      for (int entry = 0; entry < GROUP_WINDOW; entry++) begin
        position = group * COPY_LANES + entry;
        group_ref[group][entry] = (position < WINDOW) ? window_ref[position] : '0;
      end
    end
    for (int tap = 0; tap < NT; tap++) begin
      coef_ref[tap] = (tap < int'(shape.ntaps)) ? taps[tap] : '0;
    end
  end

  // The valid and tag of the registered window reach the lane outputs PIPE edges later
  logic [PIPE-1:0] valid_out_ref;
  logic [PIPE-1:0] tag_out_ref;

  always_ff @(posedge clk_dsp) begin
    if (!rst_dsp_n) begin
      valid_out_ref <= '0;
      tag_out_ref   <= '0;
    end else begin
      valid_out_ref <= {valid_out_ref[PIPE-2:0], valid_ref};
      tag_out_ref   <= {tag_out_ref[PIPE-2:0], tag_line[SPAN]};
    end
  end

  // PROPERTIES
  // Once every block the reference reads entered after the reset. Every lane group holds its
  // own part of the window, and every TAP_COPY_LANES lanes have their own copy of the taps.
  always_comb begin
    if (rst_dsp_n && run_q > 8'(DEPTH)) begin
      a_window : assert (window == group_ref);
      a_coef : assert (coef == {TAP_COPIES{coef_ref}});
    end
    if (rst_dsp_n && run_q > 8'(DEPTH + PIPE)) begin
      a_valid : assert (out_valid == valid_out_ref[PIPE-1]);
      a_tag : assert (out_tag == tag_out_ref[PIPE-1]);
    end
  end
endmodule
