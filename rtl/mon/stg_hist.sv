// Two-dimensional histogram of the FFE output in one 1R1W RAM with read-modify-write updates.
module stg_hist
  import stg_pkg::*;
(
    input  logic                    clk_dsp,
    input  logic                    rst_dsp_n,
    input  logic                    sample_valid,  // FFE block valid
    input  y_t                      y0,
    input  y_t                      y1,
    input  logic [             4:0] slice,         // ADC slice of lane 0
    input  logic                    mode,
    input  logic                    run,
    input  logic                    stop,
    input  logic                    rd_req,
    input  logic [  HIST_BIN_W-1:0] rd_addr,
    output logic                    rd_valid,
    output logic [HIST_COUNT_W-1:0] rd_data,
    output logic                    full_event
);

  localparam logic [HIST_COUNT_W-1:0] COUNT_MAX = '1;

  typedef logic [HIST_BIN_W-1:0] bin_t;
  typedef logic [HIST_COUNT_W-1:0] count_t;

  typedef enum logic [1:0] {
    HIST_IDLE,
    HIST_CLEAR,
    HIST_COUNT
  } hist_state_e;

  // RUN, STOP AND CLEAR
  hist_state_e state_q;
  bin_t        clear_bin_q;
  logic        count_after_q;  // a stop during the clear leaves the histogram idle

  always_ff @(posedge clk_dsp) begin
    if (!rst_dsp_n) begin
      state_q       <= HIST_IDLE;
      clear_bin_q   <= '0;
      count_after_q <= 1'b0;
    end else if (run) begin
      state_q       <= HIST_CLEAR;
      clear_bin_q   <= '0;
      count_after_q <= 1'b1;
    end else begin
      unique case (state_q)
        HIST_CLEAR: begin
          clear_bin_q <= clear_bin_q + bin_t'(1);
          if (stop) begin
            count_after_q <= 1'b0;
          end
          if (clear_bin_q == bin_t'(HIST_BINS - 1)) begin
            state_q <= (count_after_q && !stop) ? HIST_COUNT : HIST_IDLE;
          end
        end
        HIST_COUNT: begin
          if (stop) begin
            state_q <= HIST_IDLE;
          end
        end
        default: state_q <= HIST_IDLE;
      endcase
    end
  end

  // SAMPLE
  logic [3:0] slice_pair;
  logic [3:0] row;
  logic [4:0] column;
  logic       sample_valid_q;
  bin_t       sample_bin_q;

  assign slice_pair = 4'((slice + 5'd1) >> 1);  // lane 1 sits on the next slice

  // Adding 128 to a signed sample inverts its sign bit
  assign column = {~y1[Y_W-1], y1[Y_W-2-:4]};
  assign row    = mode ? slice_pair : {~y0[Y_W-1], y0[Y_W-2-:3]};

  always_ff @(posedge clk_dsp) begin
    if (!rst_dsp_n) begin
      sample_valid_q <= 1'b0;
      sample_bin_q   <= '0;
    end else begin
      sample_valid_q <= sample_valid && (state_q == HIST_COUNT) && !stop && !run;
      sample_bin_q   <= {row, column};
    end
  end

  // ISSUE
  // The deferred hit holds the sample that gave its RAM read to a readout
  logic   held_valid_q;
  bin_t   held_bin_q;
  count_t held_count_q;
  logic   read_pending_q;
  bin_t   read_bin_q;
  logic   update_valid_q;
  bin_t   update_bin_q;
  count_t update_step_q;
  logic   update_forward_q;

  logic   merge;
  logic   op_valid;
  bin_t   op_bin;
  count_t op_step;
  logic   op_from_held;
  logic   op_needs_read;
  logic   serve_read;
  logic   defer_op;
  logic   issue_op;

  assign merge = sample_valid_q && held_valid_q && (sample_bin_q == held_bin_q);

  always_comb begin
    op_valid     = 1'b0;
    op_bin       = sample_bin_q;
    op_step      = count_t'(1);
    op_from_held = 1'b0;
    if (merge) begin
      op_valid     = 1'b1;
      op_bin       = held_bin_q;
      op_step      = (held_count_q == COUNT_MAX) ? COUNT_MAX : held_count_q + count_t'(1);
      op_from_held = 1'b1;
    end else if (sample_valid_q) begin
      op_valid = 1'b1;
    end else if (held_valid_q) begin
      op_valid     = 1'b1;
      op_bin       = held_bin_q;
      op_step      = held_count_q;
      op_from_held = 1'b1;
    end
  end

  // An operation on the bin being written this cycle takes the new count by forwarding
  assign op_needs_read = op_valid && !(update_valid_q && (update_bin_q == op_bin));

  always_comb begin
    serve_read = 1'b0;
    defer_op   = 1'b0;
    if (read_pending_q) begin
      if (!op_needs_read || (op_bin == read_bin_q)) begin
        serve_read = 1'b1;
      end else if (op_from_held || !held_valid_q) begin
        serve_read = 1'b1;
        defer_op   = 1'b1;
      end
    end
  end

  // A run drops everything in flight because the clear rewrites every bin
  assign issue_op = op_valid && !defer_op && !run;

  always_ff @(posedge clk_dsp) begin
    if (!rst_dsp_n) begin
      held_valid_q   <= 1'b0;
      held_bin_q     <= '0;
      held_count_q   <= '0;
      read_pending_q <= 1'b0;
      read_bin_q     <= '0;
    end else begin
      if (run) begin
        held_valid_q <= 1'b0;
      end else if (defer_op) begin
        held_valid_q <= 1'b1;
        held_bin_q   <= op_bin;
        held_count_q <= op_step;
      end else if (op_from_held && op_valid) begin
        held_valid_q <= 1'b0;
      end
      if (rd_req) begin
        read_pending_q <= 1'b1;
        read_bin_q     <= rd_addr;
      end else if (serve_read) begin
        read_pending_q <= 1'b0;
      end
    end
  end

  // RAM
  logic   ram_rd_en;
  bin_t   ram_rd_addr;
  count_t ram_rd_data;
  logic   ram_wr_en;
  bin_t   ram_wr_addr;
  count_t ram_wr_data;

  assign ram_rd_en   = serve_read || (issue_op && op_needs_read);
  assign ram_rd_addr = serve_read ? read_bin_q : op_bin;

  stg_ram_1r1w #(
      .DEPTH(HIST_BINS),
      .WIDTH(HIST_COUNT_W)
  ) u_ram (
      .clk    (clk_dsp),
      .wr_en  (ram_wr_en),
      .wr_addr(ram_wr_addr),
      .wr_data(ram_wr_data),
      .rd_en  (ram_rd_en),
      .rd_addr(ram_rd_addr),
      .rd_data(ram_rd_data)
  );

  // UPDATE
  count_t                  last_count_q;
  count_t                  base;
  logic   [HIST_COUNT_W:0] sum;
  count_t                  new_count;

  always_ff @(posedge clk_dsp) begin
    if (!rst_dsp_n) begin
      update_valid_q   <= 1'b0;
      update_bin_q     <= '0;
      update_step_q    <= '0;
      update_forward_q <= 1'b0;
      rd_valid         <= 1'b0;
    end else begin
      update_valid_q   <= issue_op;
      update_bin_q     <= op_bin;
      update_step_q    <= op_step;
      update_forward_q <= !op_needs_read;
      rd_valid         <= serve_read;
    end
  end

  always_ff @(posedge clk_dsp) begin
    last_count_q <= new_count;
  end

  assign base        = update_forward_q ? last_count_q : ram_rd_data;
  assign sum         = {1'b0, base} + {1'b0, update_step_q};
  assign new_count   = sum[HIST_COUNT_W] ? COUNT_MAX : sum[HIST_COUNT_W-1:0];

  assign ram_wr_en   = update_valid_q || (state_q == HIST_CLEAR);
  assign ram_wr_addr = update_valid_q ? update_bin_q : clear_bin_q;
  assign ram_wr_data = update_valid_q ? new_count : '0;

  // The readout carries the RAM output only in the cycle after its read, so nothing
  // depends on whether the macro holds its output while rd_en is low
  assign rd_data     = rd_valid ? ram_rd_data : '0;
  assign full_event  = update_valid_q && (new_count == COUNT_MAX);

endmodule
