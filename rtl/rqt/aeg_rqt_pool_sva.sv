module aeg_rqt_pool_sva #(
    parameter N = 96,
    parameter CNT_W = 8
) (
    input logic clk,
    // disable iff reads the asynchronous reset as a plain signal
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input logic [N-1:0] trk_vld,
    input logic [N-1:0] alloc_rd,
    input logic [N-1:0] alloc_wb,
    input logic [N-1:0] alloc_bv,
    input logic [CNT_W-1:0] cnt_rd_q,
    input logic [CNT_W-1:0] cnt_wb_q,
    input logic [CNT_W-1:0] cnt_bv_q
);

  function automatic logic [CNT_W-1:0] ones(input logic [N-1:0] vec);
    ones = '0;
    for (int i = 0; i < N; i++) begin
      ones = ones + CNT_W'(vec[i]);
    end
  endfunction

  // a tracker is taken only while free, by one source, and each source takes one
  a_pool_one :
  assert property (@(posedge clk) disable iff (!rst_n)
      (alloc_rd & (alloc_rd - 1'b1)) == '0 && (alloc_wb & (alloc_wb - 1'b1)) == '0 &&
      (alloc_bv & (alloc_bv - 1'b1)) == '0);
  a_pool_distinct :
  assert property (@(posedge clk) disable iff (!rst_n)
      (alloc_rd & alloc_wb) == '0 && (alloc_rd & alloc_bv) == '0 && (alloc_wb & alloc_bv) == '0);
  a_pool_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((alloc_rd | alloc_wb | alloc_bv) & trk_vld) == '0);

  // every allocation and every retirement counted once
  a_pool_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      cnt_rd_q + cnt_wb_q + cnt_bv_q == ones(trk_vld));

endmodule

`ifndef FORMAL
bind aeg_rqt_pool aeg_rqt_pool_sva #(
    .N(N),
    .CNT_W(CNT_W)
) u_sva (
    .clk(clk),
    .rst_n(rst_n),
    .trk_vld(trk_vld),
    .alloc_rd(alloc_rd),
    .alloc_wb(alloc_wb),
    .alloc_bv(alloc_bv),
    .cnt_rd_q(cnt_rd_q),
    .cnt_wb_q(cnt_wb_q),
    .cnt_bv_q(cnt_bv_q)
);
`endif
