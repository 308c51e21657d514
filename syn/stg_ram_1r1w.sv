// ASAP7 view of the one-read one-write RAM: one fakeregfile_128x64 macro, four words per row.
module stg_ram_1r1w #(
    parameter int unsigned DEPTH = 512,
    parameter int unsigned WIDTH = 16
) (
    input  logic                     clk,
    input  logic                     wr_en,
    input  logic [$clog2(DEPTH)-1:0] wr_addr,
    input  logic [        WIDTH-1:0] wr_data,
    input  logic                     rd_en,
    input  logic [$clog2(DEPTH)-1:0] rd_addr,
    output logic [        WIDTH-1:0] rd_data
);
  localparam int unsigned MACRO_WORDS = 128;
  localparam int unsigned MACRO_BITS = 64;
  localparam int unsigned FOLD = MACRO_BITS / WIDTH;
  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned LANE_W = $clog2(FOLD);
  localparam int unsigned ROW_W = $clog2(MACRO_WORDS);
  localparam int unsigned MASK_GROUP = 4;  // mask pins per buffer
  localparam int unsigned MASK_BUFFERS = MACRO_BITS / MASK_GROUP;

  if (MACRO_BITS % WIDTH != 0 || DEPTH != MACRO_WORDS * FOLD) begin : g_size_check
    $error("stg_ram_1r1w: only 512 x 16 is mapped onto the ASAP7 macro");
  end

  // ADDRESS SPLIT
  logic [ ROW_W-1:0] wr_row;
  logic [LANE_W-1:0] wr_lane;
  logic [ ROW_W-1:0] rd_row;
  logic [LANE_W-1:0] rd_lane_q;

  assign wr_row  = wr_addr[ADDR_W-1:LANE_W];
  assign wr_lane = wr_addr[LANE_W-1:0];
  assign rd_row  = rd_addr[ADDR_W-1:LANE_W];

  // WRITE MASK
  // A lane select drives WIDTH mask pins of 5 fF each, more than a gate may drive, and
  // synthesis does not buffer a net by its load. Every group of MASK_GROUP pins therefore
  // gets a buffer cell of its own.
  logic [        FOLD-1:0] lane_select;
  logic [MASK_BUFFERS-1:0] mask_group;
  logic [  MACRO_BITS-1:0] wr_mask;
  logic [  MACRO_BITS-1:0] wr_word;

  always_comb begin
    for (int lane = 0; lane < FOLD; lane++) begin
      lane_select[lane] = wr_lane == LANE_W'(lane);
      wr_word[lane*WIDTH+:WIDTH] = wr_data;
    end
  end

  for (genvar group = 0; group < MASK_BUFFERS; group++) begin : g_mask_buffer
    BUFx2_ASAP7_75t_R u_buffer (
        .A(lane_select[group*MASK_GROUP/WIDTH]),
        .Y(mask_group[group])
    );
  end

  always_comb begin
    for (int index = 0; index < MACRO_BITS; index++) begin
      wr_mask[index] = mask_group[index/MASK_GROUP];
    end
  end

  // MACRO
  logic [MACRO_BITS-1:0] rd_word;

  fakeregfile_128x64 u_macro (
      .rclk     (clk),
      .wclk     (clk),
      .ren_in   (rd_en),
      .raddr_in (rd_row),
      .rdata_out(rd_word),
      .wen_in   (wr_en),
      .waddr_in (wr_row),
      .wdata_in (wr_word),
      .wmask_in (wr_mask)
  );

  // READ LANE SELECT
  // The lane is kept with the macro output while rd_en is low. This matches the
  // behavioural RAM only if the macro holds rdata_out while ren_in is low, which its
  // Liberty view does not state.
  always_ff @(posedge clk) begin
    if (rd_en) begin
      rd_lane_q <= rd_addr[LANE_W-1:0];
    end
  end

  assign rd_data = rd_word[rd_lane_q*WIDTH+:WIDTH];

endmodule
