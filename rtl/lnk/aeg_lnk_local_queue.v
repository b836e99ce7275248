module aeg_lnk_local_queue (
    input wire clk,
    input wire rst_n,
    input wire init_done,

    // requester side
    input wire offer_valid,
    input wire [79:0] offer_msg,
    output reg room_q,

    // home side
    output wire home_valid,
    input wire home_ready,
    output wire [79:0] home_msg
);

  /* verilator lint_off UNUSEDPARAM */
  `include "aeg_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam DEPTH = AEG_LOCAL_REQ_DEPTH;
  localparam COUNT_W = AEG_LOCAL_REQ_W + 1;
  localparam [COUNT_W-1:0] FULL = DEPTH;
  localparam [COUNT_W-1:0] EMPTY = 0;
  localparam [COUNT_W-1:0] ONE = 1;
  localparam [DEPTH-1:0] FIRST = 1;

  // one-hot pointers, so a step is a rotation and the home's ready only selects
  reg [AEG_MSG_W-1:0] entry_q[0:DEPTH-1];
  reg [DEPTH-1:0] write_hot_q;
  reg [DEPTH-1:0] read_hot_q;
  reg [COUNT_W-1:0] count_q;
  reg bypass_q;
  reg filled_q;

  reg [AEG_MSG_W-1:0] head_msg;
  integer e;

  always @(*) begin
    head_msg = {AEG_MSG_W{1'b0}};
    for (e = 0; e < DEPTH; e = e + 1) begin
      head_msg = head_msg | (entry_q[e] & {AEG_MSG_W{read_hot_q[e]}});
    end
  end

  // head first, otherwise the offer passes straight through
  assign home_valid = filled_q || (bypass_q && offer_valid);
  assign home_msg = filled_q ? head_msg : offer_msg;

  wire take = offer_valid && room_q;
  wire pop = filled_q && home_ready;
  wire push = take && !(bypass_q && home_ready);

  // the entry is written on every take, because the slot at the write pointer is free while
  // there is room, and only the pointer waits for the home's late ready
  always @(posedge clk) begin
    for (e = 0; e < DEPTH; e = e + 1) begin
      if (take && write_hot_q[e]) begin
        entry_q[e] <= offer_msg;
      end
    end
  end

  wire [DEPTH-1:0] write_hot_step = {write_hot_q[DEPTH-2:0], write_hot_q[DEPTH-1]};
  wire [DEPTH-1:0] read_hot_step = {read_hot_q[DEPTH-2:0], read_hot_q[DEPTH-1]};

  // counts without and with the home's take, so its late ready only selects
  wire [COUNT_W-1:0] count_taken = count_q + {{(COUNT_W - 1) {1'b0}}, take};
  wire [COUNT_W-1:0] count_ready = filled_q ? count_taken - ONE : count_q;
  wire [COUNT_W-1:0] count_next = home_ready ? count_ready : count_taken;
  wire filled_taken = count_taken != EMPTY;
  wire filled_ready = count_ready != EMPTY;
  wire filled_next = home_ready ? filled_ready : filled_taken;

  // room counts the queue as if the home took nothing this cycle, so it never waits for the
  // home's ready. the spare entry keeps room high wherever an exact count over one entry fewer
  // would have it.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_hot_q <= FIRST;
      read_hot_q <= FIRST;
      count_q <= EMPTY;
      room_q <= 1'b0;
      bypass_q <= 1'b0;
      filled_q <= 1'b0;
    end else begin
      write_hot_q <= push ? write_hot_step : write_hot_q;
      read_hot_q <= pop ? read_hot_step : read_hot_q;
      count_q <= count_next;
      room_q <= init_done && (count_taken != FULL);
      bypass_q <= init_done && !filled_next;
      filled_q <= filled_next;
    end
  end

endmodule
