module aeg_ram_sp_256x768 (
    input wire clk,
    input wire enable,
    input wire write,
    input wire [7:0] addr,
    input wire [767:0] wdata,
    output wire [767:0] rdata
);

  localparam MACRO_W = 256;
  localparam MACROS = 3;

  genvar m;
  generate
    for (m = 0; m < MACROS; m = m + 1) begin : g_macro
      fakeram7_256x256 u_macro (
          .clk(clk),
          .ce_in(enable),
          .we_in(write),
          .addr_in(addr),
          .wd_in(wdata[m*MACRO_W+:MACRO_W]),
          .rd_out(rdata[m*MACRO_W+:MACRO_W])
      );
    end
  endgenerate

endmodule
