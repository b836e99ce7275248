module aeg_hom_arb #(
    parameter N = 4,
    parameter W = 2
) (
    input wire clk,
    input wire rst_n,
    input wire [N-1:0] req,
    input wire take,
    input wire [W-1:0] taken,
    output reg any,
    output reg [W-1:0] idx
);

  localparam [31:0] LAST_INT = N - 1;
  localparam [W-1:0] LAST = LAST_INT[W-1:0];

  reg [W-1:0] ptr_q;
  integer i;

  // lowest request at or above the pointer, else the lowest one
  always @* begin
    any = 1'b0;
    idx = {W{1'b0}};
    for (i = N - 1; i >= 0; i = i - 1) begin
      if (req[i]) begin
        any = 1'b1;
        idx = i[W-1:0];
      end
    end
    for (i = N - 1; i >= 0; i = i - 1) begin
      if (req[i] && (i[W-1:0] >= ptr_q)) begin
        idx = i[W-1:0];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ptr_q <= {W{1'b0}};
    end else if (take) begin
      if (taken == LAST) begin
        ptr_q <= {W{1'b0}};
      end else begin
        ptr_q <= taken + 1'b1;
      end
    end
  end

endmodule
