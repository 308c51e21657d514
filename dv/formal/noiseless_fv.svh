// Noiseless sets of the slicer and MLSE proofs, included in the module body.

// Levels -96, -32, 32 and 96 and a feedback tap (alpha) of 0
localparam level_t [3:0] LEVELS = {8'sd96, 8'sd32, -8'sd32, -8'sd96};

function automatic set_t noiseless(set_t set);
  set_t result = set;
  result.coef.level = LEVELS;
  result.coef.feedback = '0;
  return result;
endfunction
