// PRBS checker on the decoded bits of every block in transmit order.
module stg_prbs
  import stg_pkg::*;
#(
    parameter int unsigned LANES = 160
) (
    input  logic                             clk_dsp,
    input  logic                             rst_dsp_n,
    input  logic                             bits_valid,
    input  logic [     LANES-1:0][SYM_W-1:0] bits,        // decoded bits, lane 0 first
    input  logic                             enable,
    input  logic [           1:0]            poly,
    input  logic                             clear,
    output logic [PRBS_ERR_W-1:0]            errors,
    output logic [PRBS_ERR_W-1:0]            bits_hi,
    output logic                             sync,
    output logic                             error_event
);

  localparam int unsigned BITS = 2 * LANES;
  localparam int unsigned COUNT_W = $clog2(BITS + 1);
  localparam int unsigned GROUP = 16;
  localparam int unsigned COUNT_GROUPS = BITS / GROUP;
  localparam int unsigned GROUP_COUNT_W = $clog2(GROUP + 1);
  localparam logic [PRBS_ERR_W-1:0] ERRORS_MAX = '1;
  localparam logic [PRBS_BITS_W-1:0] BITS_MAX = '1;

  // Generator polynomials x^LENGTH + x^TAP + 1
  localparam int unsigned PRBS7_LENGTH = 7;
  localparam int unsigned PRBS7_TAP = 6;
  localparam int unsigned PRBS15_LENGTH = 15;
  localparam int unsigned PRBS15_TAP = 14;
  localparam int unsigned PRBS31_LENGTH = 31;
  localparam int unsigned PRBS31_TAP = 28;

  typedef logic [PRBS_STATE_W-1:0] state_t;
  typedef logic [BITS-1:0][PRBS_STATE_W-1:0] mask_table_t;

  // State bit k holds the stream bit k + 1 places before the block. The mask of bit i of
  // the block marks the state bits whose sum gives it. All masks come from one pass of the
  // generator through the block, because stepping it again from bit 0 for every bit makes
  // elaboration grow with the square of the lane count.
  function automatic mask_table_t continuation_masks(int unsigned length, int unsigned tap);
    state_t history[PRBS_STATE_W];
    state_t fresh;
    mask_table_t masks;
    for (int unsigned k = 0; k < PRBS_STATE_W; k++) begin
      history[k] = state_t'(1) << k;
    end
    for (int unsigned index = 0; index < BITS; index++) begin
      fresh = history[length-1] ^ history[tap-1];
      for (int unsigned k = PRBS_STATE_W - 1; k > 0; k--) begin
        history[k] = history[k-1];
      end
      history[0]   = fresh;
      masks[index] = fresh;
    end
    return masks;
  endfunction

  localparam mask_table_t MASK_TABLE_7 = continuation_masks(PRBS7_LENGTH, PRBS7_TAP);
  localparam mask_table_t MASK_TABLE_15 = continuation_masks(PRBS15_LENGTH, PRBS15_TAP);
  localparam mask_table_t MASK_TABLE_31 = continuation_masks(PRBS31_LENGTH, PRBS31_TAP);

  function automatic logic [COUNT_W-1:0] count_ones(logic [BITS-1:0] value);
    logic [COUNT_GROUPS-1:0][GROUP_COUNT_W-1:0] partial;
    logic [COUNT_W-1:0] total;
    for (int unsigned group = 0; group < COUNT_GROUPS; group++) begin
      partial[group] = '0;
      for (int unsigned bit_index = 0; bit_index < GROUP; bit_index++) begin
        partial[group] += GROUP_COUNT_W'(value[group*GROUP+bit_index]);
      end
    end
    total = '0;
    for (int unsigned group = 0; group < COUNT_GROUPS; group++) begin
      total += COUNT_W'(partial[group]);
    end
    return total;
  endfunction

  // STAGE 1 COMPARE
  logic              sync_q;
  state_t            generator_q;
  state_t            previous_q;
  logic              previous_valid_q;
  state_t            reference;
  logic   [BITS-1:0] received;
  logic   [BITS-1:0] expected;
  logic   [BITS-1:0] mismatch;
  state_t            expected_tail;
  state_t            received_tail;
  logic              acquire;
  logic              checked;
  logic              loss;

  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      received[2*lane]   = bits[lane][1];
      received[2*lane+1] = bits[lane][0];
    end
  end

  assign reference = sync_q ? generator_q : previous_q;

  for (genvar i = 0; i < BITS; i++) begin : g_expected
    localparam state_t MASK_7 = MASK_TABLE_7[i];
    localparam state_t MASK_15 = MASK_TABLE_15[i];
    localparam state_t MASK_31 = MASK_TABLE_31[i];

    always_comb begin
      case (poly)
        PRBS_POLY_7: expected[i] = ^(reference & MASK_7);
        PRBS_POLY_15: expected[i] = ^(reference & MASK_15);
        default: expected[i] = ^(reference & MASK_31);
      endcase
    end
  end

  always_comb begin
    for (int unsigned k = 0; k < PRBS_STATE_W; k++) begin
      expected_tail[k] = expected[BITS-1-k];
      received_tail[k] = received[BITS-1-k];
    end
  end

  assign mismatch = expected ^ received;
  assign checked  = enable && bits_valid && sync_q;
  assign acquire  = enable && bits_valid && !sync_q && previous_valid_q && !(|mismatch);

  // The generator runs on in sync over invalid blocks, because the line does not stop
  always_ff @(posedge clk_dsp) begin
    if (!rst_dsp_n) begin
      sync_q           <= 1'b0;
      generator_q      <= '0;
      previous_q       <= '0;
      previous_valid_q <= 1'b0;
    end else begin
      generator_q      <= expected_tail;
      previous_q       <= received_tail;
      previous_valid_q <= bits_valid;
      if (!enable || loss) begin
        sync_q <= 1'b0;
      end else if (acquire) begin
        sync_q <= 1'b1;
      end
    end
  end

  logic [BITS-1:0] mismatch_q;
  logic            checked_q;

  always_ff @(posedge clk_dsp) begin
    if (!rst_dsp_n) begin
      checked_q <= 1'b0;
    end else begin
      checked_q <= checked;
    end
  end

  always_ff @(posedge clk_dsp) begin
    mismatch_q <= mismatch;
  end

  // STAGE 2 ERROR COUNT
  logic [COUNT_W-1:0] block_errors_q;
  logic               counted_q;

  always_ff @(posedge clk_dsp) begin
    if (!rst_dsp_n) begin
      counted_q      <= 1'b0;
      block_errors_q <= '0;
    end else begin
      counted_q      <= checked_q;
      block_errors_q <= checked_q ? count_ones(mismatch_q) : '0;
    end
  end

  // Sync falls two blocks after the block that lost it
  assign loss = counted_q && (block_errors_q >= COUNT_W'(PRBS_LOSS_ERRORS));

  // STAGE 3 COUNTERS
  logic [PRBS_ERR_W-1:0] errors_q;
  logic [PRBS_BITS_W-1:0] bits_q;
  logic [PRBS_ERR_W:0] errors_sum;
  logic [PRBS_BITS_W:0] bits_sum;

  assign errors_sum = {1'b0, errors_q} + (PRBS_ERR_W + 1)'(block_errors_q);
  assign bits_sum   = {1'b0, bits_q} + (PRBS_BITS_W + 1)'(BITS);

  always_ff @(posedge clk_dsp) begin
    if (!rst_dsp_n) begin
      errors_q <= '0;
      bits_q   <= '0;
    end else if (clear) begin
      errors_q <= '0;
      bits_q   <= '0;
    end else if (counted_q) begin
      errors_q <= errors_sum[PRBS_ERR_W] ? ERRORS_MAX : errors_sum[PRBS_ERR_W-1:0];
      bits_q   <= bits_sum[PRBS_BITS_W] ? BITS_MAX : bits_sum[PRBS_BITS_W-1:0];
    end
  end

  assign errors      = errors_q;
  assign bits_hi     = bits_q[PRBS_BITS_W-1-:PRBS_ERR_W];
  assign sync        = sync_q;
  assign error_event = counted_q && (block_errors_q != '0);

endmodule
