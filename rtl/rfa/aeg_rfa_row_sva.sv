module aeg_rfa_row_sva #(
    parameter ALL = 1
) (
    input logic clk,
    // disable iff reads the asynchronous reset as a plain signal
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input logic [9:0] watch_key,
    input logic valid_p3,
    input logic [9:0] key_p3,
    input logic [767:0] row_p3,
    input logic [767:0] rse_row,
    input logic rse_row_write
);

  // one shadow row per set and bank, or for the watched key alone. a set
  // not yet written holds the zero row of the initialization walk.
  localparam KEYS = ALL ? 1024 : 1;
  localparam IDX_W = ALL ? 10 : 1;

  logic [KEYS-1:0] seen_q;
  logic [767:0] shadow_q[0:KEYS-1];

  wire [IDX_W-1:0] idx = ALL ? IDX_W'(key_p3) : '0;
  wire watched = valid_p3 && (ALL != 0 || key_p3 == watch_key);
  wire [767:0] expect_p3 = seen_q[idx] ? shadow_q[idx] : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_q <= '0;
    end else if (watched) begin
      seen_q[idx] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (watched) begin
      shadow_q[idx] <= rse_row;
    end
  end

  // every op sees the row left by the op of its set before it
  a_row_seen :
  assert property (@(posedge clk) disable iff (!rst_n) !watched || row_p3 == expect_p3);

  // an op that writes nothing leaves its row as it found it
  a_row_keep :
  assert property (@(posedge clk) disable iff (!rst_n) !watched || rse_row_write || rse_row == row_p3);

endmodule

`ifndef FORMAL
bind aeg_rfa aeg_rfa_row_sva u_row_sva (
    .clk(clk),
    .rst_n(rst_n),
    .watch_key(10'd0),
    .valid_p3(valid_p3),
    .key_p3({set_p3, bank_p3}),
    .row_p3(rfa_p3_row),
    .rse_row(rse_row),
    .rse_row_write(rse_row_write)
);
`endif
