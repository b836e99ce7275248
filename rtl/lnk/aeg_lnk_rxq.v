module aeg_lnk_rxq #(
    parameter DEPTH  = 4,
    parameter ADDR_W = 2
) (
    input wire clk,
    input wire rst_n,

    // messages of one header flit
    input wire [2:0] push_valid,
    input wire [2:0] push_has_data,
    input wire [3*80-1:0] push_msg,
    output wire [3*ADDR_W-1:0] push_index,

    // data flits
    input wire fill_valid,
    input wire [ADDR_W-1:0] fill_index,
    input wire fill_half,
    input wire [255:0] fill_data,

    input wire pop,

    output wire [ADDR_W:0] count,
    output wire head_valid,
    output wire [79:0] head_msg,
    output wire [511:0] head_data
);

  // shared definitions, most unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "aeg_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam PUSHES = 3;

  reg [AEG_MSG_W-1:0] msg_q[0:DEPTH-1];
  reg [AEG_HALF_W-1:0] low_q[0:DEPTH-1];
  reg [AEG_HALF_W-1:0] high_q[0:DEPTH-1];
  reg [DEPTH-1:0] complete_q;
  reg [ADDR_W-1:0] write_ptr_q;
  reg [ADDR_W-1:0] read_ptr_q;
  reg [ADDR_W:0] count_q;

  // compacted push offsets
  reg [ADDR_W-1:0] push_addr[0:PUSHES-1];
  reg [ADDR_W:0] push_total;
  integer k;

  always @(*) begin
    push_total = {(ADDR_W + 1) {1'b0}};
    for (k = 0; k < PUSHES; k = k + 1) begin
      push_addr[k] = write_ptr_q + push_total[ADDR_W-1:0];
      push_total   = push_total + {{ADDR_W{1'b0}}, push_valid[k]};
    end
  end

  genvar g;
  generate
    for (g = 0; g < PUSHES; g = g + 1) begin : g_index
      assign push_index[g*ADDR_W+:ADDR_W] = push_addr[g];
    end
  endgenerate

  always @(posedge clk) begin
    for (k = 0; k < PUSHES; k = k + 1) begin
      if (push_valid[k]) begin
        msg_q[push_addr[k]] <= push_msg[k*AEG_MSG_W+:AEG_MSG_W];
      end
    end
    if (fill_valid && !fill_half) begin
      low_q[fill_index] <= fill_data;
    end
    if (fill_valid && fill_half) begin
      high_q[fill_index] <= fill_data;
    end
  end

  // an entry with data completes on its second data flit
  reg [DEPTH-1:0] complete_next;

  always @(*) begin
    complete_next = complete_q;
    if (fill_valid && fill_half) begin
      complete_next[fill_index] = 1'b1;
    end
    for (k = 0; k < PUSHES; k = k + 1) begin
      if (push_valid[k]) begin
        complete_next[push_addr[k]] = !push_has_data[k];
      end
    end
  end

  wire [ADDR_W:0] pop_total = {{ADDR_W{1'b0}}, pop};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= {ADDR_W{1'b0}};
      read_ptr_q  <= {ADDR_W{1'b0}};
      count_q     <= {(ADDR_W + 1) {1'b0}};
      complete_q  <= {DEPTH{1'b0}};
    end else begin
      write_ptr_q <= write_ptr_q + push_total[ADDR_W-1:0];
      read_ptr_q  <= read_ptr_q + pop_total[ADDR_W-1:0];
      count_q     <= count_q + push_total - pop_total;
      complete_q  <= complete_next;
    end
  end

  assign count = count_q;
  assign head_valid = (count_q != {(ADDR_W + 1) {1'b0}}) && complete_q[read_ptr_q];
  assign head_msg = msg_q[read_ptr_q];
  assign head_data = {high_q[read_ptr_q], low_q[read_ptr_q]};

endmodule
