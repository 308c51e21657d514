// Smallest of four path metrics.
module stg_mlse_min4 #(
    parameter int unsigned WIDTH = 12
) (
    input logic [3:0][WIDTH-1:0] value,
    output logic [WIDTH-1:0] minimum
);

  logic [WIDTH-1:0] low_pair;
  logic [WIDTH-1:0] high_pair;

  assign low_pair  = (value[1] < value[0]) ? value[1] : value[0];
  assign high_pair = (value[3] < value[2]) ? value[3] : value[2];
  assign minimum   = (high_pair < low_pair) ? high_pair : low_pair;

endmodule
