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

  localparam ROWS = 1 << ADDR_W;
  localparam [ADDR_W-1:0] LAST = DEPTH - 1;
  localparam [ADDR_W-1:0] ONE = 1;
  localparam [ADDR_W:0] CNT_ONE = 1;

  reg [ID_W-1:0] entry_q[0:DEPTH-1];
  reg [ADDR_W-1:0] write_ptr_q;
  reg [ADDR_W-1:0] read_ptr_q;
  reg [ADDR_W:0] count_q;
  reg [ID_W-1:0] head_q;

  wire [ADDR_W-1:0] write_next = (write_ptr_q == LAST) ? {ADDR_W{1'b0}} : write_ptr_q + ONE;
  wire [ADDR_W-1:0] read_next = (read_ptr_q == LAST) ? {ADDR_W{1'b0}} : read_ptr_q + ONE;

  // entries padded to a power of two, so no pointer passes the end
  wire [ROWS*ID_W-1:0] entry_rows;
  genvar i;
  generate
    for (i = 0; i < ROWS; i = i + 1) begin : g_row
      if (i < DEPTH) begin : g_used
        assign entry_rows[i*ID_W+:ID_W] = entry_q[i];
      end else begin : g_pad
        assign entry_rows[i*ID_W+:ID_W] = {ID_W{1'b0}};
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (push) begin
      entry_q[write_ptr_q] <= push_id;
    end
  end

  // registered head: the entry behind it on a pop, or the pushed id when empty.
  // every next value is built for both pop outcomes and chosen last, because
  // the pop follows a ready that arrives late in the cycle.
  wire empty = (count_q == {(ADDR_W + 1) {1'b0}});
  wire [ID_W-1:0] head_pop = (count_q > CNT_ONE) ? entry_rows[read_next*ID_W+:ID_W] : push_id;
  wire [ID_W-1:0] head_keep = empty ? push_id : head_q;
  wire [ADDR_W:0] count_pop = push ? count_q : count_q - CNT_ONE;
  wire [ADDR_W:0] count_keep = push ? count_q + CNT_ONE : count_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= {ADDR_W{1'b0}};
      read_ptr_q  <= {ADDR_W{1'b0}};
      count_q     <= {(ADDR_W + 1) {1'b0}};
      head_q      <= {ID_W{1'b0}};
    end else begin
      if (push) begin
        write_ptr_q <= write_next;
      end
      read_ptr_q <= pop ? read_next : read_ptr_q;
      count_q <= pop ? count_pop : count_keep;
      head_q <= pop ? head_pop : head_keep;
    end
  end

  assign head_valid = (count_q != {(ADDR_W + 1) {1'b0}});
  assign head_id = head_q;
  assign count = count_q;

endmodule
