// Sign-sign correlation of one coefficient over the observation lanes of a slicer block.
module stg_adapt_corr
  import stg_pkg::*;
#(
    parameter variant_e VARIANT = VARIANT_LR,
    localparam int unsigned NT = ntaps(VARIANT),
    localparam int unsigned WINDOW = OBS_LANES + NT - 1,
    localparam int unsigned NC = adapt_coefs(VARIANT),
    localparam int unsigned POS_W = $clog2(NC)
) (
    input logic [POS_W-1:0] position,
    input logic [WINDOW-1:0] x_sign,
    input logic [OBS_LANES-1:0] e_sign,
    input sym_t [OBS_LANES-1:0] sym,
    input sym_t sym_previous,  // decision before the first observation lane
    output logic signed [ADAPT_CORR_W-1:0] corr
);

  localparam int unsigned COUNT_W = $clog2(OBS_LANES + 1);

  // FFE TAP
  // Tap j reads x_sign[k + NT - 1 - j] for observation lane k
  logic [OBS_LANES-1:0] regressor;
  logic [OBS_LANES-1:0] disagree;
  logic [COUNT_W-1:0] disagree_count;
  logic signed [ADAPT_CORR_W-1:0] tap_corr;

  assign regressor = OBS_LANES'(x_sign >> (POS_W'(NT - 1) - position));

  assign disagree = regressor ^ e_sign;

  always_comb begin
    disagree_count = '0;
    for (int k = 0; k < OBS_LANES; k++) begin
      disagree_count = disagree_count + COUNT_W'(disagree[k]);
    end
  end

  assign tap_corr = ADAPT_CORR_W'(OBS_LANES) - ADAPT_CORR_W'({disagree_count, 1'b0});

  // FEEDBACK TAP
  // Each lane adds a(d_{k-1}) with the sign of its error
  sym_t [OBS_LANES-1:0] previous;
  logic signed [ADAPT_CORR_W-1:0] fb_corr;

  always_comb begin
    previous[0] = sym_previous;
    for (int k = 1; k < OBS_LANES; k++) begin
      previous[k] = sym[k-1];
    end
    fb_corr = '0;
    for (int k = 0; k < OBS_LANES; k++) begin
      if (e_sign[k]) begin
        fb_corr = fb_corr - ADAPT_CORR_W'(sym_value(previous[k]));
      end else begin
        fb_corr = fb_corr + ADAPT_CORR_W'(sym_value(previous[k]));
      end
    end
  end

  // LEVELS
  // Lanes decided at the visited level vote with the sign of their error
  sym_t level;
  logic [COUNT_W-1:0] above_count;
  logic [COUNT_W-1:0] below_count;
  logic signed [ADAPT_CORR_W-1:0] level_corr;

  assign level = sym_t'(position - POS_W'(NT + 1));

  always_comb begin
    above_count = '0;
    below_count = '0;
    for (int k = 0; k < OBS_LANES; k++) begin
      if (sym[k] == level) begin
        above_count = above_count + COUNT_W'(!e_sign[k]);
        below_count = below_count + COUNT_W'(e_sign[k]);
      end
    end
  end

  assign level_corr = ADAPT_CORR_W'(above_count) - ADAPT_CORR_W'(below_count);

  // SELECT
  always_comb begin
    if (position < POS_W'(NT)) begin
      corr = tap_corr;
    end else if (position == POS_W'(NT)) begin
      corr = fb_corr;
    end else begin
      corr = level_corr;
    end
  end

endmodule
