// Set view: both DSP-side configuration sets and the tag of the working set.
interface stg_set_if;
  import stg_pkg::*;

  set_t set0;
  set_t set1;
  logic work_tag;  // tag given to new blocks at the input register

  function automatic set_t view(logic tag);
    return tag ? set1 : set0;
  endfunction

  modport ctrl(output set0, output set1, output work_tag);
  modport stage(input set0, input set1, input work_tag, import view);
endinterface
