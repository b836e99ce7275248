module fakeregfile_64x64 (
    input wire rclk,
    input wire wclk,
    input wire ren_in,
    input wire wen_in,
    input wire [5:0] raddr_in,
    input wire [5:0] waddr_in,
    input wire [63:0] wdata_in,
    input wire [63:0] wmask_in,
    output reg [63:0] rdata_out
);

  // contents are free, since no proof here reads them
  (* anyseq *) reg [63:0] any;

  always @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= any;
    end
  end

endmodule

module fakeregfile_128x64 (
    input wire rclk,
    input wire wclk,
    input wire ren_in,
    input wire wen_in,
    input wire [6:0] raddr_in,
    input wire [6:0] waddr_in,
    input wire [63:0] wdata_in,
    input wire [63:0] wmask_in,
    output reg [63:0] rdata_out
);

  (* anyseq *) reg [63:0] any;

  always @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= any;
    end
  end

endmodule
