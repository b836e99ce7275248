module aeg_rqt_dep #(
    parameter N = 96,
    parameter W = 7
) (
    input wire clk,
    input wire rst_n,

    // new rows
    input wire [2:0] row_write,
    input wire [3*W-1:0] row_id,
    input wire [3*N-1:0] row_deps,

    // retirements clear columns
    input wire [N-1:0] retire,

    output wire [N-1:0] dep_any
);

  localparam SRC_WB = 0;
  localparam SRC_BV = 1;
  localparam SRC_RD = 2;

  genvar i;
  generate
    for (i = 0; i < N; i = i + 1) begin : g_row
      reg [N-1:0] row_q;

      wire wr_wb = row_write[SRC_WB] && (row_id[SRC_WB*W+:W] == i);
      wire wr_bv = row_write[SRC_BV] && (row_id[SRC_BV*W+:W] == i);
      wire wr_rd = row_write[SRC_RD] && (row_id[SRC_RD*W+:W] == i);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          row_q <= {N{1'b0}};
        end else if (wr_wb) begin
          row_q <= row_deps[SRC_WB*N+:N];
        end else if (wr_bv) begin
          row_q <= row_deps[SRC_BV*N+:N];
        end else if (wr_rd) begin
          row_q <= row_deps[SRC_RD*N+:N];
        end else begin
          row_q <= row_q & ~retire;
        end
      end

      assign dep_any[i] = |row_q;
    end
  endgenerate

endmodule
