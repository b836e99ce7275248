module aeg_cfg_cov (
    input wire clk,
    input wire rst_n,
    input wire lnk_err_valid,
    input wire [3:0] lnk_err_code,
    input wire hom_err_valid,
    input wire [3:0] hom_err_code,
    input wire rqt_err_valid,
    input wire [3:0] rqt_err_code
);

  localparam [3:0] FLIT = 4'd0;
  localparam [3:0] CREDIT = 4'd1;
  localparam [3:0] UNEXPECTED = 4'd2;
  localparam [3:0] PROTOCOL = 4'd3;

  // error reports by source and kind
  link_flit_error: cover property (@(posedge clk) disable iff (!rst_n)
      lnk_err_valid && (lnk_err_code == FLIT));
  link_credit_error: cover property (@(posedge clk) disable iff (!rst_n)
      lnk_err_valid && (lnk_err_code == CREDIT));
  link_protocol_error: cover property (@(posedge clk) disable iff (!rst_n)
      lnk_err_valid && (lnk_err_code == PROTOCOL));
  home_unexpected_error: cover property (@(posedge clk) disable iff (!rst_n)
      hom_err_valid && (hom_err_code == UNEXPECTED));
  requester_unexpected_error: cover property (@(posedge clk) disable iff (!rst_n)
      rqt_err_valid && (rqt_err_code == UNEXPECTED));

endmodule
