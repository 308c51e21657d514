// One output lane of the FFE: NT products, a carry-save tree and the rounding adder.
module stg_ffe_lane
  import stg_pkg::*;
#(
    parameter variant_e VARIANT = VARIANT_LR,
    localparam int unsigned NT = ntaps(VARIANT)
) (
    input logic clk_dsp,
    input logic [NT-1:0][SAMPLE_W-1:0] samples,  // samples[j] meets tap j
    input coef_t [NT-1:0] coef,
    output y_t y
);

  localparam int unsigned PIPE = ffe_pipe(VARIANT);
  localparam int unsigned PROD_W = SAMPLE_W + COEF_W;
  localparam int unsigned ACC_W = PROD_W + $clog2(NT);
  localparam int unsigned SUM_W = ACC_W - FFE_SHIFT;
  localparam int unsigned OPERANDS = NT + 1;  // products and one constant row
  localparam int unsigned COMPRESS_STAGES = PIPE - 2;  // window register and output stage apart
  localparam logic signed [SUM_W-1:0] Y_MAX = SUM_W'(2 ** (Y_W - 1) - 1);
  localparam logic signed [SUM_W-1:0] Y_MIN = -SUM_W'(2 ** (Y_W - 1));

  // Rows left after a number of 3:2 levels
  function automatic int unsigned tree_rows(int unsigned levels);
    int unsigned rows;
    rows = OPERANDS;
    for (int unsigned level = 0; level < levels; level++) begin
      rows = 2 * (rows / 3) + rows % 3;
    end
    return rows;
  endfunction

  function automatic int unsigned tree_levels();
    for (int unsigned level = 0; level < OPERANDS; level++) begin
      if (tree_rows(level) <= 2) begin
        return level;
      end
    end
    return OPERANDS;
  endfunction

  localparam int unsigned LEVELS = tree_levels();

  // Level after which a compress stage ends
  function automatic bit stage_end(int unsigned level);
    for (int unsigned stage = 1; stage <= COMPRESS_STAGES; stage++) begin
      if (level == (LEVELS * stage + COMPRESS_STAGES - 1) / COMPRESS_STAGES) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Each product is added as the unsigned value p + 2^(PROD_W-1), which is its sign bit
  // inverted. The constant row takes the offsets back out and adds the rounding half, so
  // the upper bits of every product row are zero and the tree stays narrow.
  localparam logic [ACC_W-1:0] ROUND = ACC_W'(1 << (FFE_SHIFT - 1));
  localparam logic [ACC_W-1:0] OFFSET = ACC_W'(NT) << (PROD_W - 1);
  localparam logic [ACC_W-1:0] CONSTANT_ROW = ROUND - OFFSET;

  // MULTIPLY
  // The samples and taps come from registers of the window unit, so the products are the
  // first logic of the first compress stage.
  logic signed [NT-1:0][PROD_W-1:0] product;

  always_comb begin
    for (int tap = 0; tap < NT; tap++) begin
      product[tap] = $signed(samples[tap]) * coef[tap];
    end
  end

  // COMPRESS
  for (genvar level = 0; level <= LEVELS; level++) begin : g_level
    localparam int unsigned ROWS = tree_rows(level);
    logic [ROWS-1:0][ACC_W-1:0] rows;
    logic [ROWS-1:0][ACC_W-1:0] held;

    if (level == 0) begin : g_operands
      for (genvar tap = 0; tap < NT; tap++) begin : g_tap
        assign rows[tap] = ACC_W'({~product[tap][PROD_W-1], product[tap][PROD_W-2:0]});
      end
      assign rows[NT] = CONSTANT_ROW;
    end else begin : g_reduce
      localparam int unsigned INPUTS = tree_rows(level - 1);
      localparam int unsigned TRIPLES = INPUTS / 3;
      localparam int unsigned SPARE = INPUTS % 3;

      for (genvar group = 0; group < TRIPLES; group++) begin : g_group
        logic [ACC_W-1:0] a;
        logic [ACC_W-1:0] b;
        logic [ACC_W-1:0] c;

        assign a = g_level[level-1].held[3*group];
        assign b = g_level[level-1].held[3*group+1];
        assign c = g_level[level-1].held[3*group+2];
        assign rows[2*group] = a ^ b ^ c;
        assign rows[2*group+1] = ((a & b) | (a & c) | (b & c)) << 1;
      end

      for (genvar spare = 0; spare < SPARE; spare++) begin : g_spare
        assign rows[2*TRIPLES+spare] = g_level[level-1].held[3*TRIPLES+spare];
      end
    end

    if (stage_end(level)) begin : g_register
      always_ff @(posedge clk_dsp) begin
        held <= rows;
      end
    end else begin : g_wire
      assign held = rows;
    end
  end

  // ADD, ROUND AND SATURATE
  logic [ACC_W-1:0] total;
  logic signed [SUM_W-1:0] scaled;

  assign total  = g_level[LEVELS].held[0] + g_level[LEVELS].held[1];
  assign scaled = SUM_W'($signed(total) >>> FFE_SHIFT);

  always_ff @(posedge clk_dsp) begin
    if (scaled > Y_MAX) begin
      y <= y_t'(Y_MAX);
    end else if (scaled < Y_MIN) begin
      y <= y_t'(Y_MIN);
    end else begin
      y <= y_t'(scaled);
    end
  end

endmodule
