// Decision bundle of the slicer: decisions, errors, margin and rail flags, and the tap used.
interface stg_dec_if #(
    parameter int unsigned LANES = 160
);
  import stg_pkg::*;

  logic valid;
  logic tag;
  sym_t [LANES-1:0] sym;  // level index 0..3
  err_t [LANES-1:0] err;  // y - r(previous, current), saturated
  logic [LANES-1:0] flag;  // distance to the nearest threshold below slicer_margin
  logic [LANES-1:0] rail;  // FFE output at -128 or 127
  // The tap has no reader in SR, where the detector has no main-cursor correction
  /* verilator lint_off UNUSEDSIGNAL */
  fb_t feedback;  // feedback tap the slicer used for the block
  /* verilator lint_on UNUSEDSIGNAL */

  modport src(
      output valid,
      output tag,
      output sym,
      output err,
      output flag,
      output rail,
      output feedback
  );
  modport dst(input valid, input tag, input sym, input err, input flag, input rail, input feedback);
endinterface
