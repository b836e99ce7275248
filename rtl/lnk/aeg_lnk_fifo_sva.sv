module aeg_lnk_fifo_sva #(
    parameter WIDTH  = 80,
    parameter DEPTH  = 4,
    parameter ADDR_W = 2,
    parameter PUSHES = 3
) (
    input logic clk,
    // disable iff reads the asynchronous reset as a plain signal
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input logic pick,
    input logic [PUSHES-1:0] push_valid,
    input logic [PUSHES*WIDTH-1:0] push_data,
    input logic [1:0] pop_count,
    input logic [ADDR_W:0] count,
    input logic [3*WIDTH-1:0] head_data
);

  localparam CNT_W = ADDR_W + 1;
  localparam [CNT_W-1:0] ONE = 1;
  localparam [CNT_W-1:0] PEEK = 3;

  logic [CNT_W-1:0] push_total;
  logic [CNT_W-1:0] pop_total;
  logic [WIDTH-1:0] first_data;

  always_comb begin
    push_total = '0;
    first_data = '0;
    for (int k = PUSHES - 1; k >= 0; k--) begin
      if (push_valid[k]) begin
        push_total = push_total + ONE;
        first_data = push_data[k*WIDTH+:WIDTH];
      end
    end
    pop_total = CNT_W'(pop_count);
  end

  // count kept from the pushes and pops
  logic [CNT_W-1:0] model_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_q <= '0;
    end else begin
      model_q <= model_q + push_total - pop_total;
    end
  end

  // one tracked message, the first push of a cycle in which pick is high,
  // followed by its distance from the head
  logic busy_q;
  logic [CNT_W-1:0] ahead_q;
  logic [WIDTH-1:0] data_q;
  wire leave = busy_q && (pop_total > ahead_q);
  wire start = pick && (!busy_q || leave) && (push_total != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
      ahead_q <= '0;
    end else if (start) begin
      busy_q <= 1'b1;
      ahead_q <= count - pop_total;
    end else if (leave) begin
      busy_q <= 1'b0;
    end else if (busy_q) begin
      ahead_q <= ahead_q - pop_total;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      data_q <= first_data;
    end
  end

  logic [WIDTH-1:0] seen;

  always_comb begin
    seen = head_data[0+:WIDTH];
    for (int k = 1; k < 3; k++) begin
      if (ahead_q == CNT_W'(k)) begin
        seen = head_data[k*WIDTH+:WIDTH];
      end
    end
  end

  // queue rules of the users
  a_fifo_pop_filled :
  assert property (@(posedge clk) disable iff (!rst_n) pop_total <= count);
  a_fifo_push_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      count + push_total - pop_total <= CNT_W'(DEPTH));

  // no message lost, duplicated or reordered
  a_fifo_count :
  assert property (@(posedge clk) disable iff (!rst_n) count == model_q);
  a_fifo_depth :
  assert property (@(posedge clk) disable iff (!rst_n) count <= CNT_W'(DEPTH));
  a_fifo_track_held :
  assert property (@(posedge clk) disable iff (!rst_n) !busy_q || ahead_q < count);
  a_fifo_track_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      !busy_q || ahead_q >= PEEK || seen == data_q);

endmodule

`ifndef FORMAL
bind aeg_lnk_fifo aeg_lnk_fifo_sva #(
    .WIDTH (WIDTH),
    .DEPTH (DEPTH),
    .ADDR_W(ADDR_W),
    .PUSHES(PUSHES)
) u_sva (
    .clk(clk),
    .rst_n(rst_n),
    .pick(1'b1),
    .push_valid(push_valid),
    .push_data(push_data),
    .pop_count(pop_count),
    .count(count),
    .head_data(head_data)
);
`endif
