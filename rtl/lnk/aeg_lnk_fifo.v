module aeg_lnk_fifo #(
    parameter WIDTH  = 80,
    parameter DEPTH  = 4,
    parameter ADDR_W = 2,
    parameter PUSHES = 3
) (
    input wire clk,
    input wire rst_n,

    input wire [PUSHES-1:0] push_valid,
    input wire [PUSHES*WIDTH-1:0] push_data,
    input wire [1:0] pop_count,

    output wire [ADDR_W:0] count,
    output wire [3*WIDTH-1:0] head_data
);

  localparam [ADDR_W-1:0] ONE = 1;

  reg [WIDTH-1:0] entry_q[0:DEPTH-1];
  reg [ADDR_W-1:0] write_ptr_q;
  reg [ADDR_W-1:0] read_ptr_q;
  reg [ADDR_W:0] count_q;

  localparam [ADDR_W:0] POP_ONE = 1;
  localparam [ADDR_W:0] POP_TWO = 2;

  wire [ADDR_W:0] pop_total = (pop_count[1] ? POP_TWO : {(ADDR_W + 1) {1'b0}}) |
      (pop_count[0] ? POP_ONE : {(ADDR_W + 1) {1'b0}});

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

  always @(posedge clk) begin
    for (k = 0; k < PUSHES; k = k + 1) begin
      if (push_valid[k]) begin
        entry_q[push_addr[k]] <= push_data[k*WIDTH+:WIDTH];
      end
    end
  end

  // the pop comes late from the home's ready, so it only selects among
  // counts and pointers worked out beforehand
  wire [ADDR_W:0] count_pushed = count_q + push_total;
  reg [ADDR_W:0] count_next;
  reg [ADDR_W-1:0] read_ptr_next;

  always @(*) begin
    case (pop_count)
      2'd0: begin
        count_next = count_pushed;
        read_ptr_next = read_ptr_q;
      end
      2'd1: begin
        count_next = count_pushed - POP_ONE;
        read_ptr_next = read_ptr_q + ONE;
      end
      default: begin
        count_next = count_pushed - pop_total;
        read_ptr_next = read_ptr_q + pop_total[ADDR_W-1:0];
      end
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= {ADDR_W{1'b0}};
      read_ptr_q  <= {ADDR_W{1'b0}};
      count_q     <= {(ADDR_W + 1) {1'b0}};
    end else begin
      write_ptr_q <= write_ptr_q + push_total[ADDR_W-1:0];
      read_ptr_q  <= read_ptr_next;
      count_q     <= count_next;
    end
  end

  // first three entries from the head
  wire [ADDR_W-1:0] peek1_addr = read_ptr_q + ONE;
  wire [ADDR_W-1:0] peek2_addr = peek1_addr + ONE;

  assign head_data[0+:WIDTH] = entry_q[read_ptr_q];
  assign head_data[WIDTH+:WIDTH] = entry_q[peek1_addr];
  assign head_data[2*WIDTH+:WIDTH] = entry_q[peek2_addr];

  assign count = count_q;

endmodule
