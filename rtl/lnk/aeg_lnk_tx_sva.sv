module aeg_lnk_tx_sva (
    input logic clk,
    // disable iff reads the asynchronous reset as a plain signal
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input logic [14:0] credit_flat,
    input logic [14:0] grant_flat,
    input logic [5:0] take_flat
);

  // read, writeback and snoop credits of the port
  genvar c;
  generate
    for (c = 0; c < 3; c++) begin : g_class
      wire [4:0] credit = credit_flat[c*5+:5];
      wire [4:0] grant = grant_flat[c*5+:5];
      wire [4:0] taken = {3'd0, take_flat[c*2+:2]};

      a_credit_max :
      assert property (@(posedge clk) disable iff (!rst_n) credit <= grant);
      a_credit_positive :
      assert property (@(posedge clk) disable iff (!rst_n) credit >= taken);
    end
  endgenerate

endmodule

`ifndef FORMAL
bind aeg_lnk_tx aeg_lnk_tx_sva u_sva (
    .clk(clk),
    .rst_n(rst_n),
    .credit_flat({credit_q[2], credit_q[1], credit_q[0]}),
    .grant_flat({grant_q[2], grant_q[1], grant_q[0]}),
    .take_flat({take_q[2], take_q[1], take_q[0]})
);
`endif
