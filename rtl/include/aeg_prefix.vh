// prefix or over the N of the includer

// or of every bit at or below, log depth
function [N-1:0] upto;
  input [N-1:0] vec;
  integer d;
  reg [N-1:0] acc;
  begin
    acc = vec;
    for (d = 1; d < N; d = d + d) begin
      acc = acc | (acc << d);
    end
    upto = acc;
  end
endfunction

// or of every lower bit
function [N-1:0] below;
  input [N-1:0] vec;
  begin
    below = upto(vec) << 1;
  end
endfunction
