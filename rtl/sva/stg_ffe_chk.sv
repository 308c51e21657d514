// Assertions for the FFE: valid rule, tag latency and per-block window select.
module stg_ffe_chk
  import stg_pkg::*;
#(
    parameter int unsigned LANES = 160,
    parameter variant_e VARIANT = VARIANT_LR,
    localparam int unsigned NT = ntaps(VARIANT),
    localparam int unsigned SELECT_W = $clog2(NT),
    localparam int unsigned NTAPS_W = 5,
    localparam int unsigned LANE_GROUPS = (LANES + COPY_LANES - 1) / COPY_LANES,
    localparam int unsigned TAP_COPIES = (LANES + TAP_COPY_LANES - 1) / TAP_COPY_LANES
) (
    input logic clk_dsp,
    input logic rst_dsp_n,
    input logic in_valid,
    input logic in_tag,
    input logic [LANES-1:0][SAMPLE_W-1:0] in_data,
    input coef_t [NT-1:0] set0_taps,
    input coef_t [NT-1:0] set1_taps,
    input logic [NTAPS_W-1:0] set0_ntaps,
    input logic [NTAPS_W-1:0] set1_ntaps,
    input logic [SELECT_W-1:0] set0_main,
    input logic [SELECT_W-1:0] set1_main,
    input shape_grp_t set0_shape,
    input shape_grp_t set1_shape,
    input logic out_valid,
    input logic out_tag,
    input y_t [LANES-1:0] out_data,
    input logic [LANE_GROUPS-1:0][SELECT_W-1:0] main,  // select copies of the window register
    input coef_t [NT-1:0] captured,  // taps of the block entering the window next
    input coef_t [TAP_COPIES-1:0][NT-1:0] coef  // tap copies of the multiply stage
);

  localparam int unsigned SPAN = ffe_span(VARIANT, LANES);
  localparam int unsigned LATENCY = lat_ffe(VARIANT, LANES);
  localparam int unsigned DEPTH = LATENCY + SPAN;
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned READ = LATENCY - SPAN + 1;  // edge at which block b + B - 1 entered

  typedef coef_t [NT-1:0] taps_t;

  function automatic taps_t masked_taps(taps_t taps, logic [NTAPS_W-1:0] count);
    taps_t masked;
    for (int tap = 0; tap < NT; tap++) begin
      masked[tap] = (tap < int'(count)) ? taps[tap] : '0;
    end
    return masked;
  endfunction

  function automatic logic shape_legal(shape_grp_t shape);
    return shape.ntaps != '0 && int'(shape.ntaps) <= NT && int'(shape.main) < NT;
  endfunction

  // INPUT HISTORY
  // Entry d holds the input sampled d edges ago.
  logic [DEPTH:1] valid_hist;
  logic [DEPTH:1] tag_hist;
  logic [DEPTH:1][SELECT_W-1:0] main_hist;
  logic [DEPTH:1][LANES-1:0][SAMPLE_W-1:0] data_hist;
  taps_t [READ:1] read_taps_hist;  // taps read for the block entering the window
  logic [DEPTH:1] legal_hist;  // main cursor and tap count of the block's set in range
  logic [COUNT_W-1:0] clean_edges;  // edges since reset, saturating at DEPTH
  taps_t taps0;
  taps_t taps1;
  taps_t [2:1] taps0_hist;
  taps_t [2:1] taps1_hist;
  logic [DEPTH:0] tag_line;  // entry 0 is the input
  taps_t copied_taps;  // set of the block in the multiply stage, read on its edge
  taps_t captured_q;  // captured taps one edge ago

  assign taps0 = masked_taps(set0_taps, set0_ntaps);
  assign taps1 = masked_taps(set1_taps, set1_ntaps);
  assign tag_line = {tag_hist, in_tag};
  assign copied_taps = read_taps_hist[2];

  always_ff @(posedge clk_dsp) begin
    valid_hist <= {valid_hist[DEPTH-1:1], in_valid & rst_dsp_n};
    tag_hist <= {tag_hist[DEPTH-1:1], in_tag};
    main_hist <= {main_hist[DEPTH-1:1], in_tag ? set1_main : set0_main};
    data_hist <= {data_hist[DEPTH-1:1], in_data};
    legal_hist <= {legal_hist[DEPTH-1:1], shape_legal(in_tag ? set1_shape : set0_shape)};
    read_taps_hist <= {read_taps_hist[READ-1:1], tag_line[SPAN-1] ? taps1 : taps0};
    taps0_hist <= {taps0_hist[1], taps0};
    taps1_hist <= {taps1_hist[1], taps1};
    captured_q <= captured;
    if (!rst_dsp_n) begin
      clean_edges <= '0;
    end else if (clean_edges < COUNT_W'(DEPTH)) begin
      clean_edges <= clean_edges + 1'b1;
    end
  end

  // WINDOW OF THE OUTPUT BLOCK
  logic  window_valid;
  logic  span_clean;
  logic  entry_clean;
  logic  sets_stable;
  taps_t mult_taps;

  assign window_valid = &valid_hist[LATENCY+SPAN:LATENCY-SPAN];
  assign span_clean = clean_edges == COUNT_W'(DEPTH);
  assign entry_clean = clean_edges > COUNT_W'(SPAN);
  assign sets_stable = taps0_hist == {2{taps0}} && taps1_hist == {2{taps1}};
  assign mult_taps = tag_hist[SPAN+1] ? taps1 : taps0;

  // VALID RULE
  assert property (@(posedge clk_dsp) disable iff (!rst_dsp_n) out_valid |-> window_valid)
  else $error("FFE block valid without its whole window valid");

  assert property (@(posedge clk_dsp) disable iff (!rst_dsp_n)
      span_clean |-> out_valid == window_valid)
  else $error("FFE block valid differs from the valid rule");

  assert property (@(posedge clk_dsp) disable iff (!rst_dsp_n) !$isunknown({out_valid, out_tag}))
  else $error("FFE valid or tag unknown");

  // TAG LATENCY
  assert property (@(posedge clk_dsp) disable iff (!rst_dsp_n)
      span_clean |-> out_tag == tag_hist[LATENCY])
  else $error("FFE tag not carried with the fixed latency");

  // WINDOW SELECT AND TAPS
  // SHAPE of a set never changes while blocks tagged with it are in flight, so the select
  // of the window must be the main cursor the block's set had when the block came in.
  // Every lane group has its own copy of the select, and every TAP_COPY_LANES lanes have
  // their own copy of the taps. Each select copy must hold the set named by the tag of the
  // block in the window. The taps are captured once, one edge before their block enters
  // the window, and every tap copy must hold the captured taps one edge later.
  assert property (@(posedge clk_dsp) disable iff (!rst_dsp_n)
      entry_clean |-> captured == read_taps_hist[1])
  else $error("FFE captured taps not read from the block's set on its edge");

  for (genvar group = 0; group < LANE_GROUPS; group++) begin : g_select_copy
    assert property (@(posedge clk_dsp) disable iff (!rst_dsp_n)
        entry_clean |-> main[group] == main_hist[SPAN])
    else $error("FFE window select of lane group %0d changed during the block's pass", group);
  end

  for (genvar copy = 0; copy < TAP_COPIES; copy++) begin : g_tap_copy
    assert property (@(posedge clk_dsp) disable iff (!rst_dsp_n)
        entry_clean |-> coef[copy] == captured_q)
    else $error("FFE tap copy %0d differs from the captured taps of the edge before", copy);

    assert property (@(posedge clk_dsp) disable iff (!rst_dsp_n)
        entry_clean |-> coef[copy] == copied_taps)
    else $error("FFE tap copy %0d not read from the block's set on its edge", copy);

    // The taps are read two edges before the multiply, so they are only compared with the
    // current set when neither set moved on those edges.
    assert property (@(posedge clk_dsp) disable iff (!rst_dsp_n)
        entry_clean && sets_stable |-> coef[copy] == mult_taps)
    else $error("FFE tap copy %0d not taken from the set named by the block's tag", copy);
  end

  // DATA LATENCY
  // Lane k of output block b is the tap formula over blocks b - B .. b + B, with the taps of
  // b's set read on the edge at which block b + B - 1 entered. This holds for every main
  // cursor and tap count in range, so the latency does not depend on them.
  localparam int unsigned SAMPLES = (2 * SPAN + 1) * LANES;

  logic [SAMPLES-1:0][SAMPLE_W-1:0] window_samples;
  y_t [LANES-1:0] expected_data;

  always_comb begin
    int acc;
    int rounded;
    int position;
    for (int block = 0; block <= 2 * SPAN; block++) begin
      window_samples[block*LANES+:LANES] = data_hist[DEPTH-block];
    end
    for (int lane = 0; lane < LANES; lane++) begin
      acc = 0;
      for (int tap = 0; tap < NT; tap++) begin
        position = SPAN * LANES + lane + int'(main_hist[LATENCY]) - tap;
        acc += int'(read_taps_hist[READ][tap]) * int'(signed'(window_samples[position]));
      end
      rounded = (acc + (1 << (FFE_SHIFT - 1))) >>> FFE_SHIFT;
      if (rounded > 127) rounded = 127;
      if (rounded < -128) rounded = -128;
      expected_data[lane] = y_t'(rounded);
    end
  end

  a_data_latency :
  assert property (@(posedge clk_dsp) disable iff (!rst_dsp_n)
      span_clean && out_valid && legal_hist[LATENCY] |-> out_data == expected_data)
  else $error("FFE output block differs from the tap formula of the block LATENCY cycles ago");

endmodule

bind stg_ffe stg_ffe_chk #(
    .LANES  (LANES),
    .VARIANT(VARIANT)
) u_ffe_chk (
    .clk_dsp(clk_dsp),
    .rst_dsp_n(rst_dsp_n),
    .in_valid(in_blk.valid),
    .in_tag(in_blk.tag),
    .in_data(in_blk.data),
    .set0_taps(sets.set0.coef.ffe[NT-1:0]),
    .set1_taps(sets.set1.coef.ffe[NT-1:0]),
    .set0_ntaps(sets.set0.shape.ntaps),
    .set1_ntaps(sets.set1.shape.ntaps),
    .set0_main(sets.set0.shape.main[$clog2(NT)-1:0]),
    .set1_main(sets.set1.shape.main[$clog2(NT)-1:0]),
    .set0_shape(sets.set0.shape),
    .set1_shape(sets.set1.shape),
    .out_valid(out_blk.valid),
    .out_tag(out_blk.tag),
    .out_data(out_blk.data),
    .main(u_window.main_q),
    .captured(u_window.captured_coef),
    .coef(coef)
);
