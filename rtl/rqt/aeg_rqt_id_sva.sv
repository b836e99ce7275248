module aeg_rqt_id_sva #(
    parameter N = 96
) (
    input logic clk,
    // disable iff reads the asynchronous reset as a plain signal
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input logic [N-1:0] alloc_rd,
    input logic [N-1:0] alloc_wb,
    input logic [N-1:0] alloc_bv,
    input logic [N-1:0] retire
);

  // trackers in use, from the allocate and retire ports alone
  logic [N-1:0] used_q;

  wire [N-1:0] alloc = alloc_rd | alloc_wb | alloc_bv;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      used_q <= '0;
    end else begin
      used_q <= (used_q & ~retire) | alloc;
    end
  end

  // a tracker is given to one request at a time, and retired only while in use
  a_id_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) (alloc & used_q) == '0);
  a_id_alloc_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      (alloc_rd & alloc_wb) == '0 && (alloc_rd & alloc_bv) == '0 && (alloc_wb & alloc_bv) == '0);
  a_id_free_used :
  assert property (@(posedge clk) disable iff (!rst_n) (retire & ~used_q) == '0);

endmodule

`ifndef FORMAL
bind aeg_rqt aeg_rqt_id_sva #(
    .N(N)
) u_id_sva (
    .clk(clk),
    .rst_n(rst_n),
    .alloc_rd(alloc_rd),
    .alloc_wb(alloc_wb),
    .alloc_bv(alloc_bv),
    .retire(retire_vec)
);
`endif
