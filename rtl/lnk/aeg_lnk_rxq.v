module aeg_lnk_rxq (
    input wire clk,
    input wire rst_n,

    // one message per cycle from the unpacking step
    input wire push_valid,
    input wire [79:0] push_msg,
    input wire push_to_rqt,
    input wire push_has_data,
    output wire msg_room,
    output wire data_room,

    // data flits, in the order of the data messages
    input wire fill_valid,
    input wire [255:0] fill_data,

    input wire pop,

    output wire head_valid,
    output wire head_to_rqt,
    output wire [79:0] head_msg,
    output reg [511:0] head_data
);

  // shared definitions, most unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "aeg_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam MSGS = 4;
  localparam MSG_ADDR_W = 2;
  localparam LINES = 3;
  localparam LINE_COUNT_W = 2;
  localparam ENTRY_W = AEG_MSG_W + 2;

  // messages
  reg [ENTRY_W-1:0] entry_q[0:MSGS-1];
  reg [MSG_ADDR_W-1:0] write_ptr_q;
  reg [MSG_ADDR_W-1:0] read_ptr_q;
  reg [MSG_ADDR_W:0] count_q;

  always @(posedge clk) begin
    if (push_valid) begin
      entry_q[write_ptr_q] <= {push_has_data, push_to_rqt, push_msg};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= {MSG_ADDR_W{1'b0}};
      read_ptr_q  <= {MSG_ADDR_W{1'b0}};
      count_q     <= {(MSG_ADDR_W + 1) {1'b0}};
    end else begin
      write_ptr_q <= write_ptr_q + {{(MSG_ADDR_W - 1) {1'b0}}, push_valid};
      read_ptr_q  <= read_ptr_q + {{(MSG_ADDR_W - 1) {1'b0}}, pop};
      count_q     <= count_q + {{MSG_ADDR_W{1'b0}}, push_valid} - {{MSG_ADDR_W{1'b0}}, pop};
    end
  end

  wire [ENTRY_W-1:0] head = entry_q[read_ptr_q];
  wire head_has_data = head[AEG_MSG_W+1];

  assign msg_room = count_q != MSGS[MSG_ADDR_W:0];
  assign head_to_rqt = head[AEG_MSG_W];
  assign head_msg = head[AEG_MSG_W-1:0];

  // lines, held once and allocated in message order, so the head data message owns the
  // oldest line. one-hot pointers because three lines are not a power of two.
  reg [AEG_HALF_W-1:0] low_q[0:LINES-1];
  reg [AEG_HALF_W-1:0] high_q[0:LINES-1];
  reg [LINES-1:0] line_done_q;
  reg [LINES-1:0] fill_hot_q;
  reg [LINES-1:0] read_hot_q;
  reg fill_half_q;
  reg [LINE_COUNT_W-1:0] lines_q;

  wire line_pop = pop && head_has_data;
  wire line_push = push_valid && push_has_data;
  wire fill_last = fill_valid && fill_half_q;
  integer e;

  always @(posedge clk) begin
    for (e = 0; e < LINES; e = e + 1) begin
      if (fill_valid && !fill_half_q && fill_hot_q[e]) begin
        low_q[e] <= fill_data;
      end
      if (fill_valid && fill_half_q && fill_hot_q[e]) begin
        high_q[e] <= fill_data;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_done_q <= {LINES{1'b0}};
      fill_hot_q <= {{(LINES - 1) {1'b0}}, 1'b1};
      read_hot_q <= {{(LINES - 1) {1'b0}}, 1'b1};
      fill_half_q <= 1'b0;
      lines_q <= {LINE_COUNT_W{1'b0}};
    end else begin
      line_done_q <= (line_done_q | (fill_hot_q & {LINES{fill_last}})) &
          ~(read_hot_q & {LINES{line_pop}});
      if (fill_valid) begin
        fill_half_q <= !fill_half_q;
      end
      if (fill_last) begin
        fill_hot_q <= {fill_hot_q[LINES-2:0], fill_hot_q[LINES-1]};
      end
      if (line_pop) begin
        read_hot_q <= {read_hot_q[LINES-2:0], read_hot_q[LINES-1]};
      end
      lines_q <= lines_q + {{(LINE_COUNT_W - 1) {1'b0}}, line_push} -
          {{(LINE_COUNT_W - 1) {1'b0}}, line_pop};
    end
  end

  assign data_room = lines_q != LINES[LINE_COUNT_W-1:0];

  always @(*) begin
    head_data = {AEG_DATA_W{1'b0}};
    for (e = 0; e < LINES; e = e + 1) begin
      head_data = head_data | ({high_q[e], low_q[e]} & {AEG_DATA_W{read_hot_q[e]}});
    end
  end

  // a data message waits at the head until its second data flit is in
  assign head_valid = (count_q != {(MSG_ADDR_W + 1) {1'b0}}) &&
      (!head_has_data || |(line_done_q & read_hot_q));

endmodule
