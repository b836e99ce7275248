module aeg_hom_id_sva #(
    parameter RD_N = 48,
    parameter WB_N = 16,
    parameter BLT_N = 64
) (
    input logic clk,
    // disable iff reads the asynchronous reset as a plain signal
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input logic rd_take,
    input logic [5:0] rd_new,
    input logic [RD_N-1:0] rd_done,
    input logic wb_take,
    input logic [3:0] wb_new,
    input logic [WB_N-1:0] wb_done,
    input logic [5:0] blt_new,
    input logic [BLT_N-1:0] blt_release
);

  // ids in use, from the allocate and free ports alone
  logic [RD_N-1:0] rd_used_q;
  logic [WB_N-1:0] wb_used_q;
  logic [BLT_N-1:0] blt_used_q;

  wire [RD_N-1:0] rd_alloc = rd_take ? RD_N'(1) << rd_new : '0;
  wire [WB_N-1:0] wb_alloc = wb_take ? WB_N'(1) << wb_new : '0;
  wire [BLT_N-1:0] blt_alloc = rd_take ? BLT_N'(1) << blt_new : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_used_q  <= '0;
      wb_used_q  <= '0;
      blt_used_q <= '0;
    end else begin
      rd_used_q  <= (rd_used_q & ~rd_done) | rd_alloc;
      wb_used_q  <= (wb_used_q & ~wb_done) | wb_alloc;
      blt_used_q <= (blt_used_q & ~blt_release) | blt_alloc;
    end
  end

  // a read tracker, writeback tracker or blocked-line entry is given only
  // while free, and freed only while in use
  a_hid_rd_alloc :
  assert property (@(posedge clk) disable iff (!rst_n)
      !rd_take || (rd_new < RD_N && !rd_used_q[rd_new]));
  a_hid_rd_free :
  assert property (@(posedge clk) disable iff (!rst_n) (rd_done & ~rd_used_q) == '0);
  a_hid_wb_alloc :
  assert property (@(posedge clk) disable iff (!rst_n) !wb_take || !wb_used_q[wb_new]);
  a_hid_wb_free :
  assert property (@(posedge clk) disable iff (!rst_n) (wb_done & ~wb_used_q) == '0);
  a_hid_blt_alloc :
  assert property (@(posedge clk) disable iff (!rst_n) !rd_take || !blt_used_q[blt_new]);
  a_hid_blt_free :
  assert property (@(posedge clk) disable iff (!rst_n) (blt_release & ~blt_used_q) == '0);

endmodule

`ifndef FORMAL
bind aeg_hom aeg_hom_id_sva #(
    .RD_N(RD_N),
    .WB_N(WB_N),
    .BLT_N(BLT_N)
) u_id_sva (
    .clk(clk),
    .rst_n(rst_n),
    .rd_take(rd_take),
    .rd_new(rd_new),
    .rd_done(rd_done),
    .wb_take(wb_take),
    .wb_new(wb_new),
    .wb_done(wb_done),
    .blt_new(blt_new),
    .blt_release(u_blt.blt_release)
);
`endif
