// Adaptation update port into the working set.
interface stg_upd_if;
  import stg_pkg::*;

  logic valid;
  logic tag;  // tag of the blocks the update was computed from
  logic [UPD_SEL_W-1:0] sel;  // 0..23 FFE tap, 24 feedback, 25..28 level
  coef_t value;

  modport adapt(output valid, output tag, output sel, output value);
  modport ctrl(input valid, input tag, input sel, input value);
endinterface
