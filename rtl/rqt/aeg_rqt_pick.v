module aeg_rqt_pick #(
    parameter N = 96,
    parameter W = 7
) (
    input wire clk,
    input wire rst_n,
    input wire [N-1:0] req,
    input wire advance,
    output wire any,
    output reg [W-1:0] idx,
    output wire [N-1:0] onehot
);

  reg [N-1:0] mask_q;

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

  wire [N-1:0] req_hi = req & mask_q;
  wire use_hi = |req_hi;

  // both candidates in parallel, then the choice
  wire [N-1:0] upto_hi = upto(req_hi);
  wire [N-1:0] upto_all = upto(req);
  wire [N-1:0] first_hi = req_hi & ~(upto_hi << 1);
  wire [N-1:0] first_all = req & ~(upto_all << 1);

  assign any = |req;
  assign onehot = use_hi ? first_hi : first_all;

  integer k;
  always @(*) begin
    idx = {W{1'b0}};
    for (k = 0; k < N; k = k + 1) begin
      if (onehot[k]) begin
        idx = idx | k[W-1:0];
      end
    end
  end

  // the priority moves past the grant. the bits above the grant come from the same
  // prefix as the pick, so the mask does not wait for the one-hot result.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask_q <= {N{1'b0}};
    end else if (advance && any) begin
      mask_q <= use_hi ? (upto_hi << 1) : (upto_all << 1);
    end
  end

endmodule
