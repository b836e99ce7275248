module fv_lnk_fifo #(
    parameter DEPTH  = 4,
    parameter ADDR_W = 2,
    parameter POPS   = 3
) (
    input logic clk,
    input logic pick,
    input logic push_valid,
    input logic [1:0] push_data,
    input logic [1:0] pop_count
);

  logic rst_n = 1'b0;

  always_ff @(posedge clk) rst_n <= 1'b1;

  logic [ADDR_W:0] count;
  logic [5:0] head_data;

  aeg_lnk_fifo #(
      .WIDTH (2),
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W),
      .PUSHES(1)
  ) u_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(push_valid),
      .push_data(push_data),
      .pop_count(pop_count),
      .count(count),
      .head_data(head_data)
  );

  aeg_lnk_fifo_sva #(
      .WIDTH (2),
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W),
      .PUSHES(1)
  ) u_sva (
      .clk(clk),
      .rst_n(rst_n),
      .pick(pick),
      .push_valid(push_valid),
      .push_data(push_data),
      .pop_count(pop_count),
      .count(count),
      .head_data(head_data)
  );

  // the transmit side takes up to three messages, a receive queue one, and
  // never more than are held; a push needs room after the pops
  wire [ADDR_W:0] pushed = {{ADDR_W{1'b0}}, push_valid};
  wire [ADDR_W:0] popped = {{(ADDR_W - 1) {1'b0}}, pop_count};

  always @* begin
    if (rst_n) begin
      assume (pop_count <= POPS);
      assume (popped <= count);
      assume (count + pushed - popped <= DEPTH);
    end
  end

endmodule
