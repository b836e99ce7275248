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
  localparam PTR_W = AEG_LOCAL_REQ_W;
  localparam [PTR_W:0] FULL = DEPTH;
  localparam [PTR_W:0] EMPTY = 0;
  localparam [PTR_W:0] ONE = 1;
  localparam [PTR_W-1:0] LAST = DEPTH - 1;
  localparam [PTR_W-1:0] STEP = 1;

  reg [AEG_MSG_W-1:0] entry_q[0:DEPTH-1];
  reg [PTR_W-1:0] write_ptr_q;
  reg [PTR_W-1:0] read_ptr_q;
  reg [PTR_W:0] count_q;
  reg bypass_q;
  reg filled_q;

  // entries padded to a power of two, so no read passes the end
  localparam ROWS = 1 << PTR_W;
  wire [ROWS*AEG_MSG_W-1:0] entry_rows;

  genvar r;
  generate
    for (r = 0; r < ROWS; r = r + 1) begin : g_row
      if (r < DEPTH) begin : g_used
        assign entry_rows[r*AEG_MSG_W+:AEG_MSG_W] = entry_q[r];
      end else begin : g_pad
        assign entry_rows[r*AEG_MSG_W+:AEG_MSG_W] = {AEG_MSG_W{1'b0}};
      end
    end
  endgenerate

  // head first, otherwise the offer passes straight through
  assign home_valid = filled_q || (bypass_q && offer_valid);
  assign home_msg = filled_q ? entry_rows[read_ptr_q*AEG_MSG_W+:AEG_MSG_W] : offer_msg;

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

  wire [PTR_W-1:0] write_ptr_step = (write_ptr_q == LAST) ? {PTR_W{1'b0}} : write_ptr_q + STEP;
  wire [PTR_W-1:0] read_ptr_step = (read_ptr_q == LAST) ? {PTR_W{1'b0}} : read_ptr_q + STEP;

  // counts without and with the home's take, so its late ready only selects
  wire [PTR_W:0] count_taken = count_q + {{PTR_W{1'b0}}, take};
  wire [PTR_W:0] count_ready = filled_q ? count_taken - ONE : count_q;
  wire [PTR_W:0] count_next = home_ready ? count_ready : count_taken;
  wire filled_taken = count_taken != EMPTY;
  wire filled_ready = count_ready != EMPTY;
  wire filled_next = home_ready ? filled_ready : filled_taken;

  // room counts the queue as if the home took nothing this cycle, so it never waits for the
  // home's ready. the spare entry keeps room high wherever an exact count over one entry fewer
  // would have it.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= {PTR_W{1'b0}};
      read_ptr_q <= {PTR_W{1'b0}};
      count_q <= EMPTY;
      room_q <= 1'b0;
      bypass_q <= 1'b0;
      filled_q <= 1'b0;
    end else begin
      if (push) begin
        write_ptr_q <= write_ptr_step;
      end
      if (pop) begin
        read_ptr_q <= read_ptr_step;
      end
      count_q <= count_next;
      room_q <= init_done && (count_taken != FULL);
      bypass_q <= init_done && !filled_next;
      filled_q <= filled_next;
    end
  end

endmodule
