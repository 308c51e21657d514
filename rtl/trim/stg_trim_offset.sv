// Per-slice offset accumulators that track the mean of the trimmed samples.
module stg_trim_offset
  import stg_pkg::*;
#(
    parameter int unsigned SUM_W = SAMPLE_W,
    localparam int unsigned SLICE_W = $clog2(SLICES),
    localparam int unsigned MU_W = 4
) (
    input  logic                          clk_dsp,
    input  logic                          rst_dsp_n,
    input  logic                          update,     // valid block with tracking on
    input  logic [   MU_W-1:0]            mu,
    input  logic [SLICE_W-1:0]            slice,      // slice of lane 0
    input  logic [ SLICES-1:0][SUM_W-1:0] lane_sum,   // entry r sums lanes r, r + 32, ...
    output logic [ SLICES-1:0][OFS_W-1:0] offset
);

  localparam int unsigned SHIFT_W = $clog2(OFS_ACC_FRAC + 1);
  localparam int unsigned DELTA_W = SUM_W + OFS_ACC_FRAC;
  localparam int unsigned NEXT_W = ((DELTA_W > OFS_ACC_W) ? DELTA_W : OFS_ACC_W) + 1;
  localparam logic signed [NEXT_W-1:0] ACC_MAX = NEXT_W'((1 << (OFS_ACC_W - 1)) - 1);
  localparam logic signed [NEXT_W-1:0] ACC_MIN = -NEXT_W'(1 << (OFS_ACC_W - 1));

  typedef logic signed [OFS_ACC_W-1:0] accumulator_t;

  logic         [ SLICES-1:0][SUM_W-1:0] slice_sum;
  logic         [SHIFT_W-1:0]            shift;
  logic signed  [ NEXT_W-1:0]            sum              [SLICES];
  accumulator_t [ SLICES-1:0]            accumulator;
  accumulator_t [ SLICES-1:0]            accumulator_next;

  // LANES BACK TO SLICES
  stg_trim_rotate #(
      .WIDTH   (SUM_W),
      .OUTPUTS (SLICES),
      .BACKWARD(1'b1)
  ) u_rotate (
      .entries(lane_sum),
      .amount (slice),
      .rotated(slice_sum)
  );

  // SATURATING UPDATE
  assign shift = SHIFT_W'(OFS_ACC_FRAC) - SHIFT_W'(mu);

  always_comb begin
    for (int unsigned entry = 0; entry < SLICES; entry++) begin
      sum[entry] = NEXT_W'(accumulator[entry]) + (NEXT_W'($signed(slice_sum[entry])) <<< shift);
      if (sum[entry] > ACC_MAX) begin
        accumulator_next[entry] = OFS_ACC_W'(ACC_MAX);
      end else if (sum[entry] < ACC_MIN) begin
        accumulator_next[entry] = OFS_ACC_W'(ACC_MIN);
      end else begin
        accumulator_next[entry] = OFS_ACC_W'(sum[entry]);
      end
    end
  end

  always_ff @(posedge clk_dsp) begin
    if (!rst_dsp_n) begin
      accumulator <= '0;
    end else if (update) begin
      accumulator <= accumulator_next;
    end
  end

  // APPLIED OFFSET
  always_comb begin
    for (int unsigned entry = 0; entry < SLICES; entry++) begin
      offset[entry] = accumulator[entry][OFS_ACC_W-1-:OFS_W];
    end
  end

endmodule
