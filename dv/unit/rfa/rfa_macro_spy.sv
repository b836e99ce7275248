/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
// shadows every write of one filter macro, so the bench can read the
// array contents through the macro ports alone
module rfa_macro_spy (
    input logic clk,
    input logic ce_in,
    input logic we_in,
    input logic [7:0] addr_in,
    input logic [255:0] wd_in
);
  int id;

  initial id = rfa_model_pkg::spy_register($sformatf("%m"));

  always @(posedge clk) begin
    if (ce_in && we_in) rfa_model_pkg::spy_write(id, addr_in, wd_in);
  end
endmodule

bind fakeram7_256x256 rfa_macro_spy u_spy (
    .clk(clk),
    .ce_in(ce_in),
    .we_in(we_in),
    .addr_in(addr_in),
    .wd_in(wd_in)
);
