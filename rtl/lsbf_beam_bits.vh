// Beam mask helpers, included inside modules that define N_BEAM and BW

// Read one beam's bit
function pick;
  input [N_BEAM-1:0] bits;
  input [BW-1:0] beam;
  integer k;
  begin
    pick = 1'b0;
    for (k = 0; k < N_BEAM; k = k + 1) begin
      if (beam == k[BW-1:0]) begin
        pick = bits[k];
      end
    end
  end
endfunction

// Find the lowest set bit
function [BW-1:0] beam_first;
  input [N_BEAM-1:0] bits;
  integer k;
  begin
    beam_first = {BW{1'b0}};
    for (k = N_BEAM - 1; k >= 0; k = k - 1) begin
      if (bits[k]) begin
        beam_first = k[BW-1:0];
      end
    end
  end
endfunction

// Set one beam's bit
function [N_BEAM-1:0] one_hot;
  input [BW-1:0] beam;
  integer k;
  begin
    one_hot = {N_BEAM{1'b0}};
    for (k = 0; k < N_BEAM; k = k + 1) begin
      one_hot[k] = beam == k[BW-1:0];
    end
  end
endfunction
