// Decode unit against a reference that reads each source a fixed number of cycles back.
module decode_fv
  import stg_pkg::*;
#(
    parameter bit SHORT_REACH = 1'b0,
    parameter int unsigned LANES = 2
) (
    input logic                      clk_dsp,
    input logic                      rst_dsp_n,
    input logic                      slc_valid,
    input logic                      slc_tag,
    input sym_t [LANES-1:0]          slc_sym,
    input err_t [LANES-1:0]          slc_err,
    input logic [LANES-1:0]          slc_flag,
    input logic [LANES-1:0]          slc_rail,
    input fb_t                       slc_feedback,
    input logic                      mlse_valid,
    input logic                      mlse_tag,
    input logic [LANES-1:0][SYM_W:0] mlse_data,
    input set_t                      set0,
    input set_t                      set1
);
  localparam variant_e VARIANT = SHORT_REACH ? VARIANT_SR : VARIANT_LR;
  localparam bit HAS_MLSE = (VARIANT == VARIANT_LR);
  // Cycles from each decode input to rx_data: the slicer is aligned to the MLSE
  localparam int unsigned MLSE_DELAY = LAT_DECODE;
  localparam int unsigned SLICER_DELAY = (HAS_MLSE ? LAT_MLSE - LAT_SLICER : 0) + LAT_DECODE;
  localparam int unsigned DEPTH = SLICER_DELAY + 1;  // one more block for the precoding carry

  logic [2*LANES-1:0]            rx_data;
  logic                          rx_valid;
  logic [  LANES-1:0]            rx_reliability;
  logic                          bits_valid;
  logic                          bits_tag;
  logic [  LANES-1:0][SYM_W-1:0] bits_data;

  stg_decode_flat #(
      .LANES  (LANES),
      .VARIANT(VARIANT)
  ) u_decode (
      .clk_dsp       (clk_dsp),
      .rst_dsp_n     (rst_dsp_n),
      .slc_valid     (slc_valid),
      .slc_tag       (slc_tag),
      .slc_sym       (slc_sym),
      .slc_err       (slc_err),
      .slc_flag      (slc_flag),
      .slc_rail      (slc_rail),
      .slc_feedback  (slc_feedback),
      .mlse_valid    (mlse_valid),
      .mlse_tag      (mlse_tag),
      .mlse_data     (mlse_data),
      .set0          (set0),
      .set1          (set1),
      .work_tag      (1'b0),
      .bits_valid    (bits_valid),
      .bits_tag      (bits_tag),
      .bits_data     (bits_data),
      .rx_data       (rx_data),
      .rx_valid      (rx_valid),
      .rx_reliability(rx_reliability)
  );

  // ENVIRONMENT
  // The sets hold still, as the commit controller keeps a set still while blocks of its tag
  // are in flight. Tags change freely from block to block, so every pair of modes meets.
  logic init_q = 1'b1;
  set_t set0_q;
  set_t set1_q;

  always_ff @(posedge clk_dsp) begin
    init_q <= 1'b0;
    set0_q <= set0;
    set1_q <= set1;
  end

  always_comb begin
    if (init_q) assume (!rst_dsp_n);
    if (!init_q) assume (set0 == set0_q && set1 == set1_q);
  end

  // INPUT HISTORY
  // Index d holds the input of d cycles ago
  logic [DEPTH:1]                     slc_valid_h;
  logic [DEPTH:1]                     slc_tag_h;
  sym_t [DEPTH:1][LANES-1:0]          slc_sym_h;
  logic [DEPTH:1][LANES-1:0]          slc_flag_h;
  logic [DEPTH:1]                     mlse_valid_h;
  logic [DEPTH:1][LANES-1:0][SYM_W:0] mlse_data_h;
  logic [    7:0]                     run_q = '0;  // cycles out of reset, saturating

  always_ff @(posedge clk_dsp) begin
    slc_valid_h  <= {slc_valid_h[DEPTH-1:1], slc_valid};
    slc_tag_h    <= {slc_tag_h[DEPTH-1:1], slc_tag};
    slc_sym_h    <= {slc_sym_h[DEPTH-1:1], slc_sym};
    slc_flag_h   <= {slc_flag_h[DEPTH-1:1], slc_flag};
    mlse_valid_h <= {mlse_valid_h[DEPTH-1:1], mlse_valid};
    mlse_data_h  <= {mlse_data_h[DEPTH-1:1], mlse_data};
    if (!rst_dsp_n) run_q <= '0;
    else if (run_q != '1) run_q <= run_q + 1'b1;
  end

  // REFERENCE
  // Block n is the one on rx_data now, block p the one before it. Each takes its source from
  // the set of its own tag.
  function automatic set_t view(logic tag);
    return tag ? set1 : set0;
  endfunction

  typedef struct packed {
    logic valid;
    sym_t [LANES-1:0] sym;
    logic [LANES-1:0] flag;
  } source_t;

  function automatic source_t source(int unsigned age);
    source_t result;
    logic use_mlse;
    use_mlse = HAS_MLSE && view(slc_tag_h[SLICER_DELAY+age]).mlse.enable;
    result.valid = use_mlse ? mlse_valid_h[MLSE_DELAY+age] : slc_valid_h[SLICER_DELAY+age];
    for (int lane = 0; lane < LANES; lane++) begin
      result.sym[lane] = use_mlse ? mlse_data_h[MLSE_DELAY+age][lane][SYM_W-1:0] :
          slc_sym_h[SLICER_DELAY+age][lane];
      result.flag[lane] = HAS_MLSE && (use_mlse ? mlse_data_h[MLSE_DELAY+age][lane][SYM_W] :
          slc_flag_h[SLICER_DELAY+age][lane]);
    end
    return result;
  endfunction

  source_t block_n;
  source_t block_p;
  set_t set_n;
  logic valid_ref;
  logic [2*LANES-1:0] data_ref;
  logic [LANES-1:0] rel_ref;

  always_comb begin
    logic [LANES-1:0][1:0] bits;
    logic [LANES-1:0] rel;
    sym_t prior_sym;
    logic prior_flag;
    int unsigned place;

    block_n = source(0);
    block_p = source(1);
    set_n = view(slc_tag_h[SLICER_DELAY]);
    valid_ref = block_n.valid && (block_p.valid || !set_n.ctrl.precode_en);
    for (int lane = 0; lane < LANES; lane++) begin
      if (lane == 0) begin
        prior_sym  = block_p.valid ? block_p.sym[LANES-1] : '0;
        prior_flag = block_p.valid && block_p.flag[LANES-1];
      end else begin
        prior_sym  = block_n.sym[lane-1];
        prior_flag = block_n.flag[lane-1];
      end
      if (set_n.ctrl.precode_en) begin
        bits[lane] = gray_bits(block_n.sym[lane] + prior_sym);
        rel[lane]  = block_n.flag[lane] || prior_flag;
      end else begin
        bits[lane] = gray_bits(block_n.sym[lane]);
        rel[lane]  = block_n.flag[lane];
      end
    end
    data_ref = '0;
    rel_ref  = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      place = set_n.ctrl.lane_rev ? LANES - 1 - lane : lane;
      data_ref[2*place+:2] = set_n.ctrl.bit_swap ? {bits[lane][0], bits[lane][1]} : bits[lane];
      rel_ref[place] = rel[lane];
    end
    if (!valid_ref) begin
      data_ref = '0;
      rel_ref  = '0;
    end
  end

  // PROPERTIES
  // Once every block the reference reads entered after the reset, the output equals it
  always_comb begin
    if (rst_dsp_n && run_q > 8'(DEPTH)) begin
      a_valid : assert (rx_valid == valid_ref);
      a_data : assert (rx_data == data_ref);
      a_reliability : assert (rx_reliability == rel_ref);
    end
  end
endmodule
