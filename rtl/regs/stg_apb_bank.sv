// One configuration bank (groups COEF, SHAPE, MLSE and GEAR) as 32 APB words.
module stg_apb_bank
  import stg_pkg::*;
#(
    parameter variant_e VARIANT = VARIANT_LR
) (
    input  logic         clk,
    input  logic         rst_n,
    input  logic  [ 4:0] word,
    input  logic         wr_en,
    input  logic  [31:0] wr_data,
    input  logic  [31:0] wr_mask,  // bit mask from the byte strobes
    output logic  [31:0] rd_data,
    output bank_t        bank
);
  localparam int unsigned TAPS = ntaps(VARIANT);
  localparam bank_t BANK_RESET = bank_default(VARIANT);

  bank_t bank_q;

  // WORD LAYOUT
  function automatic logic [31:0] pack_word(bank_t value, logic [4:0] index);
    logic [31:0] data;
    data = '0;
    for (int tap = 0; tap < TAPS; tap++) begin
      if (index == 5'(BANK_FFE + tap)) begin
        data[COEF_W-1:0] = value.coef.ffe[tap];
      end
    end
    case (index)
      5'(BANK_FEEDBACK): data[FB_W-1:0] = value.coef.feedback;
      5'(BANK_LEVELS): begin
        data[7:0]   = value.coef.level[0];
        data[15:8]  = value.coef.level[1];
        data[23:16] = value.coef.level[2];
        data[31:24] = value.coef.level[3];
      end
      5'(BANK_THRESH): begin
        data[7:0]  = value.coef.mlse_rel_thr;
        data[15:8] = value.coef.slicer_margin;
      end
      5'(BANK_SHAPE): begin
        data[4:0]  = value.shape.ntaps;
        data[12:8] = value.shape.main;
      end
      5'(BANK_MLSE): data[0] = value.mlse.enable;
      5'(BANK_GEAR0): begin
        data[4:0]   = value.gear.kp;
        data[12:8]  = value.gear.ki;
        data[23:16] = value.gear.pmax;
        data[24]    = value.gear.faid_en;
      end
      5'(BANK_GEAR1): data[7:0] = value.gear.faid_step;
      default: ;
    endcase
    return data;
  endfunction

  function automatic bank_t unpack_word(bank_t value, logic [4:0] index, logic [31:0] data);
    bank_t result;
    result = value;
    for (int tap = 0; tap < TAPS; tap++) begin
      if (index == 5'(BANK_FFE + tap)) begin
        result.coef.ffe[tap] = data[COEF_W-1:0];
      end
    end
    case (index)
      5'(BANK_FEEDBACK): result.coef.feedback = data[FB_W-1:0];
      5'(BANK_LEVELS): begin
        result.coef.level[0] = data[7:0];
        result.coef.level[1] = data[15:8];
        result.coef.level[2] = data[23:16];
        result.coef.level[3] = data[31:24];
      end
      5'(BANK_THRESH): begin
        result.coef.mlse_rel_thr  = data[7:0];
        result.coef.slicer_margin = data[15:8];
      end
      5'(BANK_SHAPE): begin
        result.shape.ntaps = data[4:0];
        result.shape.main  = data[12:8];
      end
      5'(BANK_MLSE):     result.mlse.enable = data[0];
      5'(BANK_GEAR0): begin
        result.gear.kp      = data[4:0];
        result.gear.ki      = data[12:8];
        result.gear.pmax    = data[23:16];
        result.gear.faid_en = data[24];
      end
      5'(BANK_GEAR1):    result.gear.faid_step = data[7:0];
      default:           ;
    endcase
    return result;
  endfunction

  // STORAGE
  assign rd_data = pack_word(bank_q, word);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bank_q <= BANK_RESET;
    end else if (wr_en) begin
      bank_q <= unpack_word(bank_q, word, (rd_data & ~wr_mask) | (wr_data & wr_mask));
    end
  end

  assign bank = bank_q;

endmodule
