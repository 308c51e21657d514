// Symbol decode: source select, precoding, Gray bits, lane order and the output register.
module stg_decode
  import stg_pkg::*;
#(
    parameter int unsigned LANES = 160,
    parameter variant_e VARIANT = VARIANT_LR
) (
    input  logic                          clk_dsp,
    input  logic                          rst_dsp_n,
           stg_dec_if.dst                 slc_dec,
           stg_blk_if.dst                 mlse_blk,
           stg_set_if.stage               sets,
           stg_blk_if.src                 bits_blk,       // decoded bits in transmit order
    output logic            [2*LANES-1:0] rx_data,
    output logic                          rx_valid,
    output logic            [  LANES-1:0] rx_reliability
);

  localparam bit HAS_MLSE = (VARIANT == VARIANT_LR);
  localparam int unsigned ALIGN_DELAY = HAS_MLSE ? LAT_MLSE - LAT_SLICER : 0;
  localparam int unsigned MLSE_FLAG = SYM_W;  // bit of an MLSE lane holding its flag
  localparam int unsigned LANE_GROUPS = (LANES + COPY_LANES - 1) / COPY_LANES;

  typedef logic [SYM_W-1:0] bits_t;

  // CONFIGURATION
  // Only the MLSE enable and the decode fields of the two sets are read here
  /* verilator lint_off UNUSEDSIGNAL */
  set_t                   select_set;
  /* verilator lint_on UNUSEDSIGNAL */

  // SLICER ALIGNMENT
  logic                   aligned_valid;
  logic                   aligned_tag;
  sym_t [      LANES-1:0] aligned_sym;
  logic [      LANES-1:0] aligned_flag;
  logic [LANE_GROUPS-1:0] source_mlse;  // MLSE enable copies of the aligned block's set
  logic [LANE_GROUPS-1:0] source_precode;  // precoding enable copies

  if (ALIGN_DELAY > 0) begin : g_align
    logic [ALIGN_DELAY-1:0]            valid_pipe;
    logic [ALIGN_DELAY-1:0]            tag_pipe;
    sym_t [ALIGN_DELAY-1:0][LANES-1:0] sym_pipe;
    logic [ALIGN_DELAY-1:0][LANES-1:0] flag_pipe;

    always_ff @(posedge clk_dsp) begin
      if (!rst_dsp_n) begin
        valid_pipe <= '0;
        tag_pipe   <= '0;
      end else begin
        valid_pipe <= {valid_pipe[ALIGN_DELAY-2:0], slc_dec.valid};
        tag_pipe   <= {tag_pipe[ALIGN_DELAY-2:0], slc_dec.tag};
      end
    end

    always_ff @(posedge clk_dsp) begin
      sym_pipe  <= {sym_pipe[ALIGN_DELAY-2:0], slc_dec.sym};
      flag_pipe <= {flag_pipe[ALIGN_DELAY-2:0], slc_dec.flag};
    end

    assign aligned_valid = valid_pipe[ALIGN_DELAY-1];
    assign aligned_tag   = tag_pipe[ALIGN_DELAY-1];
    assign aligned_sym   = sym_pipe[ALIGN_DELAY-1];
    assign aligned_flag  = flag_pipe[ALIGN_DELAY-1];

    // The copies are read one edge ahead from the set of the block that becomes aligned.
    // The keep sits on the block because Yosys merges identical flops.
    /* verilator lint_off UNUSEDSIGNAL */
    set_t ahead_set;
    /* verilator lint_on UNUSEDSIGNAL */

    assign ahead_set = sets.view(tag_pipe[ALIGN_DELAY-2]);

    (* keep *)
    always_ff @(posedge clk_dsp) begin
      source_mlse    <= {LANE_GROUPS{ahead_set.mlse.enable}};
      source_precode <= {LANE_GROUPS{ahead_set.ctrl.precode_en}};
    end
  end else begin : g_direct
    assign aligned_valid = slc_dec.valid;
    assign aligned_tag   = slc_dec.tag;
    assign aligned_sym   = slc_dec.sym;
    assign aligned_flag  = slc_dec.flag;

    // The slicer output is registered already, so SR reads the fields in the same cycle
    assign source_mlse    = '0;
    assign source_precode = {LANE_GROUPS{select_set.ctrl.precode_en}};
  end

  // SOURCE SELECT
  logic             source_valid;
  sym_t [LANES-1:0] source_sym;
  logic [LANES-1:0] source_flag;

  assign select_set = sets.view(aligned_tag);

  if (HAS_MLSE) begin : g_select
    logic use_mlse;

    assign use_mlse = select_set.mlse.enable;
    assign source_valid = use_mlse ? mlse_blk.valid : aligned_valid;

    always_comb begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        if (source_mlse[lane/COPY_LANES]) begin
          source_sym[lane]  = mlse_blk.data[lane][SYM_W-1:0];
          source_flag[lane] = mlse_blk.data[lane][MLSE_FLAG];
        end else begin
          source_sym[lane]  = aligned_sym[lane];
          source_flag[lane] = aligned_flag[lane];
        end
      end
    end

    // The MLSE tag equals the aligned slicer tag of the same block, so only the latter is read
    logic unused_mlse_tag;
    assign unused_mlse_tag = mlse_blk.tag;
  end else begin : g_slicer_only
    assign source_valid = aligned_valid;
    assign source_sym   = aligned_sym;
    assign source_flag  = '0;

    // SR has no MLSE and no reliability output, so the MLSE port and the slicer flags are unread
    logic unused_mlse;
    assign unused_mlse = ^{mlse_blk.valid, mlse_blk.tag, mlse_blk.data, aligned_flag, source_mlse};
  end

  // The errors feed the clock recovery and adaptation only
  logic unused_errors;
  assign unused_errors = ^slc_dec.err;

  // PRECODING AND GRAY DECODE
  logic              carry_valid;
  sym_t              carry_sym;
  logic              carry_flag;
  sym_t  [LANES-1:0] prior_sym;
  logic  [LANES-1:0] prior_flag;
  bits_t [LANES-1:0] decoded_bits;
  logic  [LANES-1:0] decoded_reliability;
  logic              decoded_valid;

  always_comb begin
    prior_sym[0]  = carry_valid ? carry_sym : '0;
    prior_flag[0] = carry_valid && carry_flag;
    for (int unsigned lane = 1; lane < LANES; lane++) begin
      prior_sym[lane]  = source_sym[lane-1];
      prior_flag[lane] = source_flag[lane-1];
    end
  end

  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      if (source_precode[lane/COPY_LANES]) begin
        decoded_bits[lane]        = gray_bits(source_sym[lane] + prior_sym[lane]);
        decoded_reliability[lane] = source_flag[lane] || prior_flag[lane];
      end else begin
        decoded_bits[lane]        = gray_bits(source_sym[lane]);
        decoded_reliability[lane] = source_flag[lane];
      end
    end
  end

  assign decoded_valid = source_valid && (carry_valid || !select_set.ctrl.precode_en);

  always_ff @(posedge clk_dsp) begin
    if (!rst_dsp_n) begin
      carry_valid <= 1'b0;
      carry_sym   <= '0;
      carry_flag  <= 1'b0;
    end else begin
      carry_valid <= source_valid;
      carry_sym   <= source_sym[LANES-1];
      carry_flag  <= source_flag[LANES-1];
    end
  end

  // STAGE 1 REGISTER
  logic              order_valid;
  logic              order_tag;
  bits_t [LANES-1:0] order_bits;
  logic  [LANES-1:0] order_reliability;

  always_ff @(posedge clk_dsp) begin
    if (!rst_dsp_n) begin
      order_valid <= 1'b0;
      order_tag   <= 1'b0;
    end else begin
      order_valid <= decoded_valid;
      order_tag   <= aligned_tag;
    end
  end

  always_ff @(posedge clk_dsp) begin
    order_bits        <= decoded_bits;
    order_reliability <= decoded_reliability;
  end

  // Copies of the valid and of the order fields, one per group of output lanes. The fields
  // are read from the set of the block entering the stage, which is the set that order_tag
  // names from the next edge on. The keep sits on the blocks because Yosys merges identical
  // flops.
  logic [LANE_GROUPS-1:0] order_valid_copy;
  logic [LANE_GROUPS-1:0] order_lane_rev;
  logic [LANE_GROUPS-1:0] order_bit_swap;

  (* keep *)
  always_ff @(posedge clk_dsp) begin
    if (!rst_dsp_n) begin
      order_valid_copy <= '0;
    end else begin
      order_valid_copy <= {LANE_GROUPS{decoded_valid}};
    end
  end

  (* keep *)
  always_ff @(posedge clk_dsp) begin
    order_lane_rev <= {LANE_GROUPS{select_set.ctrl.lane_rev}};
    order_bit_swap <= {LANE_GROUPS{select_set.ctrl.bit_swap}};
  end

  // TRANSMIT ORDER TAP
  assign bits_blk.valid = order_valid;
  assign bits_blk.tag   = order_tag;
  assign bits_blk.data  = order_bits;

  // LANE AND BIT ORDER
  bits_t [LANES-1:0] placed_bits;
  logic  [LANES-1:0] placed_reliability;

  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      if (order_lane_rev[lane/COPY_LANES]) begin
        placed_bits[lane]        = order_bits[LANES-1-lane];
        placed_reliability[lane] = order_reliability[LANES-1-lane];
      end else begin
        placed_bits[lane]        = order_bits[lane];
        placed_reliability[lane] = order_reliability[lane];
      end
      if (order_bit_swap[lane/COPY_LANES]) begin
        placed_bits[lane] = {placed_bits[lane][0], placed_bits[lane][1]};
      end
    end
  end

  // OUTPUT REGISTER
  // In SR the flags are tied low, so the reliability register is constant zero
  always_ff @(posedge clk_dsp) begin
    if (!rst_dsp_n) begin
      rx_valid       <= 1'b0;
      rx_data        <= '0;
      rx_reliability <= '0;
    end else begin
      rx_valid <= order_valid;
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        rx_data[SYM_W*lane+:SYM_W] <= order_valid_copy[lane/COPY_LANES] ? placed_bits[lane] : '0;
        rx_reliability[lane] <= order_valid_copy[lane/COPY_LANES] && placed_reliability[lane];
      end
    end
  end

endmodule
