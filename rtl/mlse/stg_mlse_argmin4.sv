// Smallest of four path metrics and its index, the lowest index winning ties.
module stg_mlse_argmin4
  import stg_pkg::*;
  import stg_mlse_pkg::*;
#(
    parameter int unsigned WIDTH = 12
) (
    input logic [3:0][WIDTH-1:0] value,
    output logic [WIDTH-1:0] minimum,
    output sym_t index
);

  localparam bit MODULAR = WIDTH > SPREAD_W;

  logic low_pick;  // value 1 beats value 0
  logic high_pick;  // value 3 beats value 2
  logic final_pick;  // the high pair beats the low pair
  logic [WIDTH-1:0] low_pair;
  logic [WIDTH-1:0] high_pair;

  if (MODULAR) begin : g_modular
    assign low_pick   = precedes(SPREAD_W'(value[1]), SPREAD_W'(value[0]));
    assign high_pick  = precedes(SPREAD_W'(value[3]), SPREAD_W'(value[2]));
    assign final_pick = precedes(SPREAD_W'(high_pair), SPREAD_W'(low_pair));
  end else begin : g_plain
    assign low_pick   = value[1] < value[0];
    assign high_pick  = value[3] < value[2];
    assign final_pick = high_pair < low_pair;
  end

  assign low_pair = low_pick ? value[1] : value[0];
  assign high_pair = high_pick ? value[3] : value[2];

  assign minimum = final_pick ? high_pair : low_pair;
  assign index = final_pick ? {1'b1, high_pick} : {1'b0, low_pick};

endmodule
