// one-hot encode and lowest-bit pick over the N and ID_W of the includer

`include "aeg_prefix.vh"

function [ID_W-1:0] encode;
  input [N-1:0] onehot;
  integer k;
  begin
    encode = {ID_W{1'b0}};
    for (k = 0; k < N; k = k + 1) begin
      if (onehot[k]) begin
        encode = encode | k[ID_W-1:0];
      end
    end
  end
endfunction

// lowest set bit
function [N-1:0] lowest;
  input [N-1:0] vec;
  begin
    lowest = vec & ~below(vec);
  end
endfunction
