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
  covergroup error_kinds_cg @(posedge clk);
    link: coverpoint lnk_err_code iff (rst_n && lnk_err_valid) {
      bins flit = {FLIT};
      bins credit = {CREDIT};
      bins protocol = {PROTOCOL};
    }
    home: coverpoint hom_err_code iff (rst_n && hom_err_valid) {
      bins unexpected = {UNEXPECTED};
    }
    requester: coverpoint rqt_err_code iff (rst_n && rqt_err_valid) {
      bins unexpected = {UNEXPECTED};
    }
  endgroup

  error_kinds_cg error_kinds = new;

endmodule
