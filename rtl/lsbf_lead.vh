// Leading-one search, included inside the solver's modules

// Position of the highest set bit, 0 for a zero value
function [6:0] lead128;
  input [127:0] value;
  integer k;
  begin
    lead128 = 7'd0;
    for (k = 0; k < 128; k = k + 1) if (value[k]) lead128 = k[6:0];
  end
endfunction
