module fv_lnk_merge #(
    parameter SOURCES = 5
) (
    input logic clk,
    input logic pick,
    input logic [SOURCES-1:0] in_valid,
    input logic [SOURCES*2-1:0] in_low,
    input logic [SOURCES*2-1:0] in_src,
    input logic out_ready
);

  logic rst_n = 1'b0;

  always_ff @(posedge clk) rst_n <= 1'b1;

  // two bits of message and data tell the tracked message from the others,
  // because the merge moves every bit alike
  logic [SOURCES*80-1:0] in_msg;
  logic [SOURCES*512-1:0] in_data;

  always_comb begin
    in_msg  = '0;
    in_data = '0;
    for (int i = 0; i < SOURCES; i++) begin
      in_msg[i*80+:2] = in_low[i*2+:2];
      in_data[i*512+510+:2] = in_low[i*2+:2];
    end
  end

  logic [SOURCES-1:0] in_grant;
  logic out_valid;
  logic [79:0] out_msg;
  logic [1:0] out_src;
  logic [511:0] out_data;

  aeg_lnk_merge #(
      .SOURCES(SOURCES)
  ) u_merge (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(in_valid),
      .in_grant(in_grant),
      .in_msg(in_msg),
      .in_src(in_src),
      .in_data(in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_msg(out_msg),
      .out_src(out_src),
      .out_data(out_data)
  );

  aeg_lnk_merge_sva #(
      .SOURCES(SOURCES)
  ) u_sva (
      .clk(clk),
      .rst_n(rst_n),
      .pick(pick),
      .in_valid(in_valid),
      .in_grant(in_grant),
      .in_msg(in_msg),
      .in_src(in_src),
      .in_data(in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_msg(out_msg),
      .out_src(out_src),
      .out_data(out_data)
  );

endmodule
