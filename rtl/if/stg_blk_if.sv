// Block stream: one block of LANES values per DSP cycle with its valid and set tag.
interface stg_blk_if #(
    parameter int unsigned LANES = 160,
    parameter int unsigned WIDTH = 8
);
  logic valid;
  logic tag;
  logic [LANES-1:0][WIDTH-1:0] data;  // data[0] is the earliest symbol

  modport src(output valid, output tag, output data);
  modport dst(input valid, input tag, input data);
endinterface
