module aeg_rqt_rr #(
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

  wire [N-1:0] req_hi = req & mask_q;
  wire use_hi = |req_hi;
  wire [N-1:0] req_sel = use_hi ? req_hi : req;

  assign any = |req;
  assign onehot = req_sel & (~req_sel + {{(N - 1) {1'b0}}, 1'b1});

  integer k;
  always @(*) begin
    idx = {W{1'b0}};
    for (k = 0; k < N; k = k + 1) begin
      if (onehot[k]) begin
        idx = idx | k[W-1:0];
      end
    end
  end

  // priority moves past the last grant
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask_q <= {N{1'b0}};
    end else if (advance && any) begin
      mask_q <= ~((onehot << 1) -{{(N - 1) {1'b0}}, 1'b1});
    end
  end

endmodule
