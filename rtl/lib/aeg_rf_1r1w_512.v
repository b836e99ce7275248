module aeg_rf_1r1w_512 #(
    parameter ROWS = 128,
    parameter ADDR_W = 7
) (
    input wire clk,
    input wire read,
    input wire [ADDR_W-1:0] raddr,
    output wire [511:0] rdata,
    input wire write,
    input wire [ADDR_W-1:0] waddr,
    input wire [1:0] whalf,
    input wire [511:0] wdata
);

  localparam MACRO_W = 64;
  localparam MACROS = 8;
  localparam HALF_MACROS = 4;

  genvar m;
  generate
    for (m = 0; m < MACROS; m = m + 1) begin : g_macro
      wire macro_write = write & whalf[m/HALF_MACROS];

      if (ROWS == 128) begin : g_deep
        fakeregfile_128x64 u_macro (
            .rclk(clk),
            .wclk(clk),
            .ren_in(read),
            .wen_in(macro_write),
            .raddr_in(raddr),
            .waddr_in(waddr),
            .wdata_in(wdata[m*MACRO_W+:MACRO_W]),
            .wmask_in({MACRO_W{1'b1}}),
            .rdata_out(rdata[m*MACRO_W+:MACRO_W])
        );
      end else begin : g_shallow
        fakeregfile_64x64 u_macro (
            .rclk(clk),
            .wclk(clk),
            .ren_in(read),
            .wen_in(macro_write),
            .raddr_in(raddr),
            .waddr_in(waddr),
            .wdata_in(wdata[m*MACRO_W+:MACRO_W]),
            .wmask_in({MACRO_W{1'b1}}),
            .rdata_out(rdata[m*MACRO_W+:MACRO_W])
        );
      end
    end
  endgenerate

endmodule
