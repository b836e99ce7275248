module aeg_lnk_merge #(
    parameter SOURCES = 4
) (
    input wire clk,
    input wire rst_n,

    input wire [SOURCES-1:0] in_valid,
    output reg [SOURCES-1:0] in_grant,
    input wire [SOURCES*80-1:0] in_msg,
    input wire [SOURCES*2-1:0] in_src,
    input wire [SOURCES*512-1:0] in_data,

    output reg out_valid,
    input wire out_ready,
    output reg [79:0] out_msg,
    output reg [1:0] out_src,
    output reg [511:0] out_data
);

  // shared definitions, most unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "aeg_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam INDEX_W = 3;
  localparam PADDED = 8;

  reg [INDEX_W-1:0] last_q;
  reg [INDEX_W-1:0] pick;
  reg [INDEX_W:0] candidate;
  reg found;
  integer i;

  wire [PADDED-1:0] valid = {{(PADDED - SOURCES) {1'b0}}, in_valid};

  wire load = !out_valid || out_ready;

  // round robin after the last grant
  always @(*) begin
    in_grant = {SOURCES{1'b0}};
    pick = last_q;
    found = 1'b0;
    candidate = {(INDEX_W + 1) {1'b0}};
    for (i = 1; i <= SOURCES; i = i + 1) begin
      candidate = {1'b0, last_q} + i[INDEX_W:0];
      if (candidate >= SOURCES[INDEX_W:0]) begin
        candidate = candidate - SOURCES[INDEX_W:0];
      end
      if (!found && valid[candidate[INDEX_W-1:0]]) begin
        found = 1'b1;
        pick  = candidate[INDEX_W-1:0];
      end
    end
    for (i = 0; i < SOURCES; i = i + 1) begin
      in_grant[i] = load && found && (pick == i[INDEX_W-1:0]);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      last_q <= {INDEX_W{1'b0}};
    end else if (load) begin
      out_valid <= found;
      if (found) begin
        last_q <= pick;
      end
    end
  end

  always @(posedge clk) begin
    if (load && found) begin
      out_msg  <= in_msg[pick*AEG_MSG_W+:AEG_MSG_W];
      out_src  <= in_src[pick*AEG_SOCK_W+:AEG_SOCK_W];
      out_data <= in_data[pick*AEG_DATA_W+:AEG_DATA_W];
    end
  end

endmodule
