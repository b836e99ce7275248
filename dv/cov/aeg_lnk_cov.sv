module aeg_lnk_cov (
    input wire clk,
    input wire rst_n,
    input wire up,
    input wire [4:0] credit_rd,
    input wire [4:0] credit_wb,
    input wire [4:0] credit_snp,
    input wire [2:0] count_rd,
    input wire [2:0] count_wb,
    input wire [2:0] count_snp
);

  // a message of the class waits while its credit is spent
  read_zero_credit: cover property (@(posedge clk) disable iff (!rst_n)
      up && (credit_rd == 5'd0) && (count_rd != 3'd0));
  writeback_zero_credit: cover property (@(posedge clk) disable iff (!rst_n)
      up && (credit_wb == 5'd0) && (count_wb != 3'd0));
  snoop_zero_credit: cover property (@(posedge clk) disable iff (!rst_n)
      up && (credit_snp == 5'd0) && (count_snp != 3'd0));

endmodule
