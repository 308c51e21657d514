// Logarithmic rotation of a per-slice table onto the lane positions of a block.
module stg_trim_rotate
  import stg_pkg::*;
#(
    parameter int unsigned WIDTH = GAIN_W,
    parameter int unsigned OUTPUTS = SLICES,
    parameter bit BACKWARD = 1'b0,  // rotated[k] = entries[k - amount] instead of entries[k + amount]
    localparam int unsigned SLICE_W = $clog2(SLICES)
) (
    input  logic [ SLICES-1:0][WIDTH-1:0] entries,
    input  logic [SLICE_W-1:0]            amount,
    output logic [OUTPUTS-1:0][WIDTH-1:0] rotated
);

  function automatic int unsigned source_entry(int unsigned entry, int unsigned step);
    int unsigned distance;
    distance = BACKWARD ? SLICES - (1 << step) : (1 << step);
    return (entry + distance) % SLICES;
  endfunction

  // ROTATION STEPS
  // One 2:1 mux level per amount bit, so the depth is five muxes for 32 slices
  logic [SLICES-1:0][WIDTH-1:0] level[SLICE_W+1];

  always_comb begin
    level[0] = entries;
    for (int unsigned step = 0; step < SLICE_W; step++) begin
      for (int unsigned entry = 0; entry < SLICES; entry++) begin
        level[step+1][entry] = amount[step] ? level[step][source_entry(entry, step)] :
            level[step][entry];
      end
    end
  end

  assign rotated = level[SLICE_W][OUTPUTS-1:0];

endmodule
