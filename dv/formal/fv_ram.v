module aeg_ram_sp_256x768 (
    input wire clk,
    input wire enable,
    input wire write,
    input wire [7:0] addr,
    input wire [767:0] wdata,
    output wire [767:0] rdata
);

  // one watched row is kept, and any other row reads as anything. the
  // harness drives both free nets.
  wire [7:0] watch;
  wire [767:0] other;
  reg [767:0] row_q;
  reg [767:0] data_q;
  reg hit_q;

  // read data is undefined after a write, as on the macro
  always @(posedge clk) begin
    if (enable) begin
      if (write) begin
        if (addr == watch) begin
          row_q <= wdata;
        end
        hit_q <= 1'b0;
      end else begin
        hit_q  <= addr == watch;
        data_q <= row_q;
      end
    end
  end

  assign rdata = hit_q ? data_q : other;

endmodule
