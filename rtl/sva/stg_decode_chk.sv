// Assertions for the symbol decode and the output register.
module stg_decode_chk
  import stg_pkg::*;
#(
    parameter int unsigned LANES = 160,
    parameter variant_e VARIANT = VARIANT_LR
) (
    input logic                        clk_dsp,
    input logic                        rst_dsp_n,
    input logic                        slc_valid,
    input logic                        slc_tag,
    input sym_t [  LANES-1:0]          slc_sym,
    input logic [  LANES-1:0]          slc_flag,
    input logic                        mlse_valid,
    input logic                        mlse_tag,
    input logic [  LANES-1:0][SYM_W:0] mlse_data,
    input set_t                        set0,
    input set_t                        set1,
    input logic [2*LANES-1:0]          rx_data,
    input logic                        rx_valid,
    input logic [  LANES-1:0]          rx_reliability
);

  localparam bit HAS_MLSE = (VARIANT == VARIANT_LR);
  localparam int unsigned ALIGN_DELAY = HAS_MLSE ? LAT_MLSE - LAT_SLICER : 0;
  localparam int unsigned SETTLE = ALIGN_DELAY + LAT_DECODE + 2;  // covers the carry and reset flush

  function automatic logic [1:0] gray_of(int level);
    case (level)
      0: return 2'b00;
      1: return 2'b01;
      2: return 2'b11;
      default: return 2'b10;
    endcase
  endfunction

  // CYCLES SINCE RESET
  int unsigned settled;

  always_ff @(posedge clk_dsp) begin
    if (!rst_dsp_n) begin
      settled <= '0;
    end else if (settled != SETTLE) begin
      settled <= settled + 1;
    end
  end

  // SLICER ALIGNED TO THE MLSE
  logic             aligned_valid;
  logic             aligned_tag;
  sym_t [LANES-1:0] aligned_sym;
  logic [LANES-1:0] aligned_flag;

  if (ALIGN_DELAY > 0) begin : g_align
    logic [ALIGN_DELAY-1:0]            valid_delay;
    logic [ALIGN_DELAY-1:0]            tag_delay;
    sym_t [ALIGN_DELAY-1:0][LANES-1:0] sym_delay;
    logic [ALIGN_DELAY-1:0][LANES-1:0] flag_delay;

    always_ff @(posedge clk_dsp) begin
      valid_delay <= {valid_delay[ALIGN_DELAY-2:0], slc_valid && rst_dsp_n};
      tag_delay   <= {tag_delay[ALIGN_DELAY-2:0], slc_tag};
      sym_delay   <= {sym_delay[ALIGN_DELAY-2:0], slc_sym};
      flag_delay  <= {flag_delay[ALIGN_DELAY-2:0], slc_flag};
    end

    assign aligned_valid = valid_delay[ALIGN_DELAY-1];
    assign aligned_tag   = tag_delay[ALIGN_DELAY-1];
    assign aligned_sym   = sym_delay[ALIGN_DELAY-1];
    assign aligned_flag  = flag_delay[ALIGN_DELAY-1];

    a_mlse_tag :
    assert property (@(posedge clk_dsp) disable iff (!rst_dsp_n)
      settled >= ALIGN_DELAY && aligned_valid && mlse_valid |-> mlse_tag == aligned_tag);
  end else begin : g_direct
    assign aligned_valid = slc_valid;
    assign aligned_tag   = slc_tag;
    assign aligned_sym   = slc_sym;
    assign aligned_flag  = slc_flag;

    a_no_reliability :
    assert property (@(posedge clk_dsp) disable iff (!rst_dsp_n) rx_reliability == '0);

    logic unused_mlse;
    assign unused_mlse = ^{mlse_valid, mlse_tag, mlse_data};
  end

  // EXPECTED OUTPUT FROM THE SELECTED SOURCE
  // Only the MLSE enable and the decode fields of the sets are checked here
  /* verilator lint_off UNUSEDSIGNAL */
  set_t               block_set;
  /* verilator lint_on UNUSEDSIGNAL */

  logic               use_mlse;
  logic               source_valid;
  int                 source_level         [LANES];
  logic               source_flag          [LANES];
  logic               previous_valid;
  int                 previous_level;
  logic               previous_flag;
  logic               expected_valid;
  logic [2*LANES-1:0] expected_data;
  logic [  LANES-1:0] expected_reliability;

  assign block_set = aligned_tag ? set1 : set0;
  assign use_mlse = HAS_MLSE && block_set.mlse.enable;
  assign source_valid = use_mlse ? mlse_valid : aligned_valid;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      source_level[lane] = use_mlse ? int'(mlse_data[lane][1:0]) : int'(aligned_sym[lane]);
      source_flag[lane]  = HAS_MLSE && (use_mlse ? mlse_data[lane][SYM_W] : aligned_flag[lane]);
    end
  end

  always_ff @(posedge clk_dsp) begin
    if (!rst_dsp_n) begin
      previous_valid <= 1'b0;
      previous_level <= 0;
      previous_flag  <= 1'b0;
    end else begin
      previous_valid <= source_valid;
      previous_level <= source_level[LANES-1];
      previous_flag  <= source_flag[LANES-1];
    end
  end

  assign expected_valid = source_valid && (previous_valid || !block_set.ctrl.precode_en);

  function automatic logic [1:0] expected_bits(int level, int prior, logic precode, logic swap);
    logic [1:0] bits;
    bits = gray_of(precode ? (level + prior) % 4 : level);
    return swap ? {bits[0], bits[1]} : bits;
  endfunction

  always_comb begin
    int   prior_level;
    logic prior_flag;
    int   position;
    expected_data = '0;
    expected_reliability = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      prior_level = (lane == 0) ? (previous_valid ? previous_level : 0) : source_level[lane-1];
      prior_flag = (lane == 0) ? (previous_valid && previous_flag) : source_flag[lane-1];
      position = block_set.ctrl.lane_rev ? LANES - 1 - lane : lane;
      if (expected_valid) begin
        expected_data[2*position+:2] = expected_bits(
            source_level[lane], prior_level, block_set.ctrl.precode_en, block_set.ctrl.bit_swap);
        expected_reliability[position] =
            source_flag[lane] || (block_set.ctrl.precode_en && prior_flag);
      end
    end
  end

  // OUTPUT
  logic               stage_valid;
  logic [2*LANES-1:0] stage_data;
  logic [  LANES-1:0] stage_reliability;
  logic               out_valid;
  logic [2*LANES-1:0] out_data;
  logic [  LANES-1:0] out_reliability;

  always_ff @(posedge clk_dsp) begin
    stage_valid       <= expected_valid;
    stage_data        <= expected_data;
    stage_reliability <= expected_reliability;
    out_valid         <= stage_valid;
    out_data          <= stage_data;
    out_reliability   <= stage_reliability;
  end

  a_invalid_zero :
  assert property (@(posedge clk_dsp) disable iff (!rst_dsp_n)
    !rx_valid |-> rx_data == '0 && rx_reliability == '0);

  a_reset :
  assert property (@(posedge clk_dsp) !rst_dsp_n |=> !rx_valid && rx_data == '0);

  a_valid :
  assert property (@(posedge clk_dsp) disable iff (!rst_dsp_n)
    settled >= SETTLE |-> rx_valid == out_valid);

  a_data :
  assert property (@(posedge clk_dsp) disable iff (!rst_dsp_n)
    settled >= SETTLE |-> rx_data == out_data);

  a_reliability :
  assert property (@(posedge clk_dsp) disable iff (!rst_dsp_n)
    settled >= SETTLE |-> rx_reliability == out_reliability);

endmodule

bind stg_decode stg_decode_chk #(
    .LANES  (LANES),
    .VARIANT(VARIANT)
) u_decode_chk (
    .clk_dsp       (clk_dsp),
    .rst_dsp_n     (rst_dsp_n),
    .slc_valid     (slc_dec.valid),
    .slc_tag       (slc_dec.tag),
    .slc_sym       (slc_dec.sym),
    .slc_flag      (slc_dec.flag),
    .mlse_valid    (mlse_blk.valid),
    .mlse_tag      (mlse_blk.tag),
    .mlse_data     (mlse_blk.data),
    .set0          (sets.set0),
    .set1          (sets.set1),
    .rx_data       (rx_data),
    .rx_valid      (rx_valid),
    .rx_reliability(rx_reliability)
);
