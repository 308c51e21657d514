// FFE sample buffer, per-block window select and coefficient capture.
module stg_ffe_window
  import stg_pkg::*;
#(
    parameter int unsigned LANES = 160,
    parameter variant_e VARIANT = VARIANT_LR,
    localparam int unsigned NT = ntaps(VARIANT),
    localparam int unsigned LANE_GROUPS = (LANES + COPY_LANES - 1) / COPY_LANES,
    localparam int unsigned GROUP_WINDOW = COPY_LANES + NT - 1,
    localparam int unsigned TAP_COPIES = (LANES + TAP_COPY_LANES - 1) / TAP_COPY_LANES
) (
    input logic clk_dsp,
    input logic rst_dsp_n,
    stg_blk_if.dst in_blk,
    stg_set_if.stage sets,
    output logic [LANE_GROUPS-1:0][GROUP_WINDOW-1:0][SAMPLE_W-1:0] window,  // per lane group
    output coef_t [TAP_COPIES-1:0][NT-1:0] coef,  // per TAP_COPY_LANES lanes, j >= N cleared
    output logic out_valid,  // block at the lane outputs
    output logic out_tag
);

  localparam int unsigned WINDOW = LANES + NT - 1;
  localparam int unsigned SPAN = ffe_span(VARIANT, LANES);
  localparam int unsigned PIPE = ffe_pipe(VARIANT);
  localparam int unsigned HISTORY = LANES * SPAN + NT - 1;  // stored samples
  localparam int unsigned BUFFER = LANES + 2 * (NT - 1);
  localparam int unsigned SELECT_W = $clog2(NT);
  localparam int unsigned NTAPS_W = 5;  // ntaps field of shape_grp_t

  // SAMPLE HISTORY
  // The block that completes the window is read straight from the input, so only the
  // HISTORY samples before it are stored.
  logic [HISTORY-1:0][SAMPLE_W-1:0] history;
  logic [HISTORY+LANES-1:0][SAMPLE_W-1:0] stream;
  logic [BUFFER-1:0][SAMPLE_W-1:0] buffer;

  assign stream = {in_blk.data, history};
  assign buffer = stream[BUFFER-1:0];

  always_ff @(posedge clk_dsp) begin
    history <= stream[HISTORY+LANES-1:LANES];
  end

  // BLOCK VALID AND TAG
  // Index d of the lines is the block that arrived d cycles ago, 0 being the input.
  logic [2*SPAN:1] valid_q;
  logic [  SPAN:1] tag_q;
  logic [2*SPAN:0] valid_line;
  logic [  SPAN:0] tag_line;

  assign valid_line = {valid_q, in_blk.valid};
  assign tag_line   = {tag_q, in_blk.tag};

  always_ff @(posedge clk_dsp) begin
    if (!rst_dsp_n) begin
      valid_q <= '0;
      tag_q   <= '0;
    end else begin
      valid_q <= valid_line[2*SPAN-1:0];
      tag_q   <= tag_line[SPAN-1:0];
    end
  end

  // The window register and the lanes take PIPE edges, and the block's valid and tag follow
  logic [PIPE-1:0] out_valid_q;
  logic [PIPE-1:0] out_tag_q;

  always_ff @(posedge clk_dsp) begin
    if (!rst_dsp_n) begin
      out_valid_q <= '0;
      out_tag_q   <= '0;
    end else begin
      out_valid_q <= {out_valid_q[PIPE-2:0], &valid_line};
      out_tag_q   <= {out_tag_q[PIPE-2:0], tag_line[SPAN]};
    end
  end

  assign out_valid = out_valid_q[PIPE-1];
  assign out_tag   = out_tag_q[PIPE-1];

  // PER-BLOCK CAPTURE
  // The block that enters the window on the next edge is at line SPAN - 1 now. Its select
  // is registered once per group of lanes. Its masked taps are registered once and copied
  // on the following edge, when the block's window is registered and reaches the
  // multipliers. A tap copy serves TAP_COPY_LANES lanes, half a lane group, so that a tap
  // bit, which loads each lane's multiply by about 6.2 fF in SR, stays within the load limit
  // of its flop at the fast corner.
  logic next_tag;
  coef_t [NT-1:0] next_taps;
  coef_t [NT-1:0] next_coef;
  logic [SELECT_W-1:0] next_main;
  logic [NTAPS_W-1:0] next_ntaps;
  logic [LANE_GROUPS-1:0][SELECT_W-1:0] main_q;
  coef_t [NT-1:0] captured_coef;  // taps of the block in the window

  assign next_tag = tag_line[SPAN-1];
  assign next_taps = next_tag ? sets.set1.coef.ffe[NT-1:0] : sets.set0.coef.ffe[NT-1:0];
  assign next_main = next_tag ? sets.set1.shape.main[SELECT_W-1:0]
                              : sets.set0.shape.main[SELECT_W-1:0];
  assign next_ntaps = next_tag ? sets.set1.shape.ntaps : sets.set0.shape.ntaps;

  always_comb begin
    for (int tap = 0; tap < NT; tap++) begin
      next_coef[tap] = (tap < int'(next_ntaps)) ? next_taps[tap] : '0;
    end
  end

  always_ff @(posedge clk_dsp) begin
    captured_coef <= next_coef;
  end

  // Every copy is loaded on the same edge from the same source, so all select copies hold
  // the cursor of the block in the window and all tap copies the taps of the block in the
  // multipliers. The keep sits on the block because Yosys merges identical flops.
  (* keep *)
  always_ff @(posedge clk_dsp) begin
    for (int group = 0; group < LANE_GROUPS; group++) begin
      main_q[group] <= next_main;
    end
    for (int copy = 0; copy < TAP_COPIES; copy++) begin
      coef[copy] <= captured_coef;
    end
  end

  // WINDOW SELECT
  // Logarithmic shifter, largest step first. A main cursor past NT - 1 shifts in zeros.
  // Each stage spreads its entries evenly over the select copies.
  for (genvar step = 0; step < SELECT_W; step++) begin : g_shift
    localparam int unsigned WIDTH = WINDOW + 2 ** (SELECT_W - step) - 1;
    logic [WIDTH-1:0][SAMPLE_W-1:0] shifted;

    if (step == 0) begin : g_source
      for (genvar index = 0; index < WIDTH; index++) begin : g_index
        if (index < BUFFER) begin : g_sample
          assign shifted[index] = buffer[index];
        end else begin : g_pad
          assign shifted[index] = '0;
        end
      end
    end else begin : g_stage
      localparam int unsigned BIT = SELECT_W - step;
      localparam int unsigned DISTANCE = 2 ** BIT;

      for (genvar index = 0; index < WIDTH; index++) begin : g_index
        localparam int unsigned COPY = index * LANE_GROUPS / WIDTH;

        assign shifted[index] = main_q[COPY][BIT] ? g_shift[step-1].shifted[index+DISTANCE]
                                                  : g_shift[step-1].shifted[index];
      end
    end
  end

  // LAST STEP PER LANE GROUP
  // Entry e of group g is window sample g * COPY_LANES + e, oldest first. Every group gets
  // its own copy of the last step, selected by its own copy of the cursor, and registers
  // its entries, so a window sample drives at most COPY_LANES lanes and from a flop. The
  // mapper does not see the lane loads behind the kept lane module and mapped the last step
  // to cells far too weak for them. An entry past the window is read by no lane.
  for (genvar group = 0; group < LANE_GROUPS; group++) begin : g_group
    for (genvar entry = 0; entry < GROUP_WINDOW; entry++) begin : g_entry
      localparam int unsigned INDEX = group * COPY_LANES + entry;

      if (INDEX < WINDOW) begin : g_sample
        logic [SAMPLE_W-1:0] selected;

        assign selected = main_q[group][0] ? g_shift[SELECT_W-1].shifted[INDEX+1]
                                           : g_shift[SELECT_W-1].shifted[INDEX];

        // Kept like the select and tap copies
        (* keep *)
        always_ff @(posedge clk_dsp) begin
          window[group][entry] <= selected;
        end
      end else begin : g_pad
        assign window[group][entry] = '0;
      end
    end
  end

endmodule
