module aeg_snp_idq #(
    parameter DEPTH  = 48,
    parameter ADDR_W = 6,
    parameter ID_W   = 6
) (
    input wire clk,
    input wire rst_n,

    input wire push,
    input wire [ID_W-1:0] push_id,
    input wire pop,

    output wire head_valid,
    output wire [ID_W-1:0] head_id,
    output wire [ADDR_W:0] count
);

  localparam [ADDR_W-1:0] LAST = DEPTH - 1;
  localparam [ADDR_W-1:0] ONE = 1;

  reg [ID_W-1:0] entry_q[0:DEPTH-1];
  reg [ADDR_W-1:0] write_ptr_q;
  reg [ADDR_W-1:0] read_ptr_q;
  reg [ADDR_W:0] count_q;

  wire [ADDR_W-1:0] write_next = (write_ptr_q == LAST) ? {ADDR_W{1'b0}} : write_ptr_q + ONE;
  wire [ADDR_W-1:0] read_next = (read_ptr_q == LAST) ? {ADDR_W{1'b0}} : read_ptr_q + ONE;

  always @(posedge clk) begin
    if (push) begin
      entry_q[write_ptr_q] <= push_id;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= {ADDR_W{1'b0}};
      read_ptr_q  <= {ADDR_W{1'b0}};
      count_q     <= {(ADDR_W + 1) {1'b0}};
    end else begin
      if (push) begin
        write_ptr_q <= write_next;
      end
      if (pop) begin
        read_ptr_q <= read_next;
      end
      if (push && !pop) begin
        count_q <= count_q + {{ADDR_W{1'b0}}, 1'b1};
      end else if (pop && !push) begin
        count_q <= count_q - {{ADDR_W{1'b0}}, 1'b1};
      end
    end
  end

  assign head_valid = (count_q != {(ADDR_W + 1) {1'b0}});
  assign head_id = entry_q[read_ptr_q];
  assign count = count_q;

endmodule
