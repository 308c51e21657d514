// Min-plus product of the eight branch-metric matrices of one half chunk.
module stg_mlse_tree
  import stg_pkg::*;
#(
    parameter int unsigned STATES = 4,
    parameter bit FIRST_HALF = 1'b1,  // edge vector is the column minimum, else the row minimum
    localparam int unsigned SYMBOLS = SUB_BLOCK / 2,
    localparam int unsigned OCTET_W = BM_W + 3
) (
    input logic clk_dsp,
    input logic [SYMBOLS-1:0][STATES-1:0][STATES-1:0][BM_W-1:0] metric,  // stage 2
    output logic [STATES-1:0][STATES-1:0][OCTET_W-1:0] octet,  // stage 4
    output logic [STATES-1:0][OCTET_W-1:0] edge_vector  // stage 4
);

  localparam int unsigned PAIR_W = BM_W + 1;
  localparam int unsigned QUAD_W = BM_W + 2;
  localparam int unsigned PAIRS = SYMBOLS / 2;
  localparam int unsigned QUADS = SYMBOLS / 4;

  typedef logic [STATES-1:0][STATES-1:0][PAIR_W-1:0] pair_t;
  typedef logic [STATES-1:0][STATES-1:0][QUAD_W-1:0] quad_t;
  typedef logic [STATES-1:0][STATES-1:0][OCTET_W-1:0] octet_t;

  pair_t [PAIRS-1:0] pair;
  quad_t [QUADS-1:0] quad;
  quad_t [QUADS-1:0] quad_3;
  octet_t product;
  logic [STATES-1:0][OCTET_W-1:0] vector;

  // PAIRS AND QUADS
  for (genvar i = 0; i < PAIRS; i++) begin : g_pair
    stg_mlse_minplus #(
        .STATES (STATES),
        .LEFT_W (BM_W),
        .RIGHT_W(BM_W),
        .OUT_W  (PAIR_W)
    ) u_product (
        .left   (metric[2*i]),
        .right  (metric[2*i+1]),
        .product(pair[i])
    );
  end

  for (genvar i = 0; i < QUADS; i++) begin : g_quad
    stg_mlse_minplus #(
        .STATES (STATES),
        .LEFT_W (PAIR_W),
        .RIGHT_W(PAIR_W),
        .OUT_W  (QUAD_W)
    ) u_product (
        .left   (pair[2*i]),
        .right  (pair[2*i+1]),
        .product(quad[i])
    );
  end

  always_ff @(posedge clk_dsp) begin
    quad_3 <= quad;
  end

  // OCTET
  stg_mlse_minplus #(
      .STATES (STATES),
      .LEFT_W (QUAD_W),
      .RIGHT_W(QUAD_W),
      .OUT_W  (OCTET_W)
  ) u_octet (
      .left   (quad_3[0]),
      .right  (quad_3[1]),
      .product(product)
  );

  // EDGE VECTOR
  // The column minimum is the forward metric after the half from equal metrics, the row
  // minimum the backward metric before it.
  for (genvar a = 0; a < STATES; a++) begin : g_edge
    logic [STATES-1:0][OCTET_W-1:0] line;

    always_comb begin
      for (int b = 0; b < STATES; b++) begin
        line[b] = FIRST_HALF ? product[b][a] : product[a][b];
      end
    end

    stg_mlse_min4 #(
        .WIDTH(OCTET_W)
    ) u_min (
        .value  (line),
        .minimum(vector[a])
    );
  end

  always_ff @(posedge clk_dsp) begin
    octet <= product;
    edge_vector <= vector;
  end

endmodule
