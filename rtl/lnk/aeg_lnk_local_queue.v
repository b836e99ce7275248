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

  localparam [AEG_LOCAL_REQ_W:0] FULL = AEG_LOCAL_REQ_DEPTH;
  localparam [AEG_LOCAL_REQ_W:0] ONE = 1;

  reg [AEG_MSG_W-1:0] entry_q[0:AEG_LOCAL_REQ_DEPTH-1];
  reg [AEG_LOCAL_REQ_W-1:0] write_ptr_q;
  reg [AEG_LOCAL_REQ_W-1:0] read_ptr_q;
  reg [AEG_LOCAL_REQ_W:0] count_q;
  reg bypass_q;
  reg filled_q;

  // head first, otherwise the offer passes straight through
  assign home_valid = filled_q || (bypass_q && offer_valid);
  assign home_msg = filled_q ? entry_q[read_ptr_q] : offer_msg;

  wire take = offer_valid && room_q;
  wire pop = filled_q && home_ready;
  wire push = take && !(bypass_q && home_ready);

  // the entry is written on every take, because the slot at the write pointer is free while
  // there is room, and only the pointer waits for the home's late ready
  always @(posedge clk) begin
    if (take) begin
      entry_q[write_ptr_q] <= offer_msg;
    end
  end

  // next count, selected late by the home's ready
  wire [AEG_LOCAL_REQ_W:0] count_taken = count_q + {{AEG_LOCAL_REQ_W{1'b0}}, take};
  wire [AEG_LOCAL_REQ_W:0] count_ready = filled_q ? count_taken - ONE : count_q;
  wire [AEG_LOCAL_REQ_W:0] count_next = home_ready ? count_ready : count_taken;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= {AEG_LOCAL_REQ_W{1'b0}};
      read_ptr_q <= {AEG_LOCAL_REQ_W{1'b0}};
      count_q <= {(AEG_LOCAL_REQ_W + 1) {1'b0}};
      room_q <= 1'b0;
      bypass_q <= 1'b0;
      filled_q <= 1'b0;
    end else begin
      write_ptr_q <= write_ptr_q + {{(AEG_LOCAL_REQ_W - 1) {1'b0}}, push};
      read_ptr_q <= read_ptr_q + {{(AEG_LOCAL_REQ_W - 1) {1'b0}}, pop};
      count_q <= count_next;
      room_q <= init_done && (count_next != FULL);
      bypass_q <= init_done && (count_next == {(AEG_LOCAL_REQ_W + 1) {1'b0}});
      filled_q <= count_next != {(AEG_LOCAL_REQ_W + 1) {1'b0}};
    end
  end

endmodule
