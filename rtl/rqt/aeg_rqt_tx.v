module aeg_rqt_tx #(
    parameter N = 96,
    parameter ROWS = 128,
    parameter ID_W = 7,
    parameter LINE_W = 42,
    parameter SOCKS = 4,
    parameter MSG_W = 80,
    parameter DATA_W = 512
) (
    input wire clk,
    input wire rst_n,
    input wire [1:0] socket_id,

    // tracker fields
    input wire [N*LINE_W-1:0] trk_addr,
    input wire [N*2-1:0] trk_home,
    input wire [N-1:0] trk_wb,
    input wire [N-1:0] trk_own,
    input wire [N*SOCKS-1:0] trk_sset,
    input wire [N-1:0] trk_replay,
    input wire [N*6-1:0] trk_hid,
    input wire [N*2-1:0] trk_gst,
    input wire [N-1:0] trk_given,

    // requests, with a direct path for a lookup that just finished
    input wire [N-1:0] send_cand,
    input wire [2*SOCKS-1:0] req_room,
    input wire res_send,
    input wire [ID_W-1:0] res_id,
    input wire res_own,
    input wire [LINE_W-1:0] res_addr,
    input wire [SOCKS-1:0] res_sset,
    output wire req_valid,
    input wire req_ready,
    output wire [MSG_W-1:0] req_msg,
    output wire [1:0] req_dst,
    output wire [N-1:0] send_load,
    output wire res_offered,
    output wire send_fire,
    output wire [ID_W-1:0] send_fire_id,

    // completion acks and writeback data
    input wire [N-1:0] rsp_cand,
    input wire [N-1:0] rsp_is_wbd,
    input wire rsp_port_ok,
    output wire rsp_read,
    output wire [ID_W-1:0] rsp_row,
    input wire [DATA_W-1:0] wb_rdata,
    output wire rsp_valid,
    input wire rsp_ready,
    output wire [MSG_W-1:0] rsp_msg,
    output wire [1:0] rsp_dst,
    output wire [DATA_W-1:0] rsp_data,
    output wire [N-1:0] rsp_load,
    output wire rsp_fire,
    output wire [ID_W-1:0] rsp_fire_id,

    // fills
    input wire [N-1:0] fill_cand,
    output wire fill_read,
    output wire [ID_W-1:0] fill_row,
    input wire [DATA_W-1:0] fill_rdata,
    output wire fill_valid,
    input wire fill_ready,
    output wire [LINE_W-1:0] fill_addr,
    output wire [1:0] fill_state,
    output wire [DATA_W-1:0] fill_data,
    output wire [N-1:0] fill_load,
    output wire fill_fire,
    output wire [ID_W-1:0] fill_fire_id
);

  `include "aeg_defs.vh"
  `include "aeg_onehot.vh"

  function [MSG_W-1:0] msg_record;
    input [AEG_OPC_W-1:0] opc;
    input [LINE_W-1:0] addr;
    input [ID_W-1:0] rid;
    input [AEG_HOM_W-1:0] hid;
    input [1:0] soc;
    input [SOCKS-1:0] set;
    input flg;
    begin
      msg_record = {MSG_W{1'b0}};
      msg_record[AEG_MSG_VLD] = 1'b1;
      msg_record[AEG_MSG_OPC_LSB+:AEG_OPC_W] = opc;
      msg_record[AEG_MSG_ADDR_LSB+:LINE_W] = addr;
      msg_record[AEG_MSG_RID_LSB+:ID_W] = rid;
      msg_record[AEG_MSG_HID_LSB+:AEG_HOM_W] = hid;
      msg_record[AEG_MSG_SOC_LSB+:2] = soc;
      msg_record[AEG_MSG_SET_LSB+:SOCKS] = set;
      msg_record[AEG_MSG_FLG] = flg;
    end
  endfunction

  // home of a lookup result, padded to a power of two so no id passes the end
  wire [ROWS*2-1:0] home_rows = {{((ROWS - N) * 2) {1'b0}}, trk_home};

  // per-tracker records for the one-hot picks
  localparam SEND_W = 2 + LINE_W + SOCKS + 3;
  localparam RSP_W = 2 + LINE_W + AEG_HOM_W + 2;
  localparam FILL_W = LINE_W + 2;
  localparam REC_W = RSP_W;
  localparam SLOTS = 2 * SOCKS;
  localparam SLOT_W = 3;

  wire [N*REC_W-1:0] send_rec;
  wire [N*REC_W-1:0] rsp_rec;
  wire [N*REC_W-1:0] fill_rec;

  genvar i;
  generate
    for (i = 0; i < N; i = i + 1) begin : g_rec
      assign send_rec[i*REC_W+:REC_W] = {
        {(REC_W - SEND_W) {1'b0}},
        trk_home[i*2+:2],
        trk_addr[i*LINE_W+:LINE_W],
        trk_sset[i*SOCKS+:SOCKS],
        trk_wb[i],
        trk_own[i],
        trk_replay[i]
      };
      assign rsp_rec[i*REC_W+:REC_W] = {
        trk_home[i*2+:2],
        trk_addr[i*LINE_W+:LINE_W],
        trk_hid[i*AEG_HOM_W+:AEG_HOM_W],
        rsp_is_wbd[i],
        trk_given[i]
      };
      assign fill_rec[i*REC_W+:REC_W] = {
        {(REC_W - FILL_W) {1'b0}}, trk_addr[i*LINE_W+:LINE_W], trk_gst[i*2+:2]
      };
    end
  endgenerate

  function [REC_W-1:0] select;
    input [N*REC_W-1:0] rec;
    input [N-1:0] onehot;
    integer k;
    begin
      select = {REC_W{1'b0}};
      for (k = 0; k < N; k = k + 1) begin
        select = select | (rec[k*REC_W+:REC_W] & {REC_W{onehot[k]}});
      end
    end
  endfunction

  localparam [SOCKS-1:0] NO_SOCKS = {SOCKS{1'b0}};
  localparam [AEG_HOM_W-1:0] NO_HID = {AEG_HOM_W{1'b0}};
  localparam [ID_W-1:0] NO_RID = {ID_W{1'b0}};

  // candidates are registered, less the one taken in the same cycle and a held grant
  wire [N-1:0] fill_taken;
  reg [N-1:0] send_ready_q;
  reg [N-1:0] rsp_ready_q;
  reg [N-1:0] fill_ready_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      send_ready_q <= {N{1'b0}};
      rsp_ready_q  <= {N{1'b0}};
      fill_ready_q <= {N{1'b0}};
    end else begin
      send_ready_q <= send_cand & ~send_load;
      rsp_ready_q  <= rsp_cand & ~rsp_load;
      fill_ready_q <= fill_cand & ~fill_taken;
    end
  end

  // request heads, one per home and class, slot {writeback, home}
  reg [SLOTS-1:0] head_valid_q;
  reg [MSG_W-1:0] head_msg_q[0:SLOTS-1];
  reg [ID_W-1:0] head_id_q[0:SLOTS-1];

  // a request offered and not taken is held here until it is taken
  reg lock_valid_q;
  reg [MSG_W-1:0] lock_msg_q;
  reg [1:0] lock_dst_q;
  reg [ID_W-1:0] lock_id_q;

  // the pick is registered and its record selected in the next cycle, when it is written
  // into its head. the fields of a tracker that waits to send do not change meanwhile.
  reg stage_valid_q;
  reg [SLOT_W-1:0] stage_slot_q;
  reg [N-1:0] stage_pick_q;
  reg [ID_W-1:0] stage_id_q;

  wire [SLOTS-1:0] stage_oh = stage_valid_q ? ({{(SLOTS - 1) {1'b0}}, 1'b1} << stage_slot_q) :
      {SLOTS{1'b0}};

  // a tracker bids only while the head of its home and class is free. the heads that
  // stay busy into the next cycle are registered for each tracker, and only the slot
  // of the staged pick is compared in the cycle of the bid.
  reg [N-1:0] slot_open_q;
  wire [N-1:0] slot_free;
  generate
    for (i = 0; i < N; i = i + 1) begin : g_slot
      wire [SLOT_W-1:0] slot = {trk_wb[i], trk_home[i*2+:2]};
      assign slot_free[i] = slot_open_q[i] && !(stage_valid_q && (slot == stage_slot_q));
    end
  endgenerate

  wire send_any;
  wire [ID_W-1:0] send_pick;
  wire [N-1:0] send_pick_oh;

  aeg_rr_pick #(
      .N(N),
      .W(ID_W),
      .ADVANCE_PREFIX(1)
  ) u_send_rr (
      .clk(clk),
      .rst_n(rst_n),
      .req(send_ready_q & slot_free),
      .advance(send_any),
      .any(send_any),
      .idx(send_pick),
      .onehot(send_pick_oh)
  );

  // head slot of the pick
  reg [SLOT_W-1:0] pick_slot;
  integer k;
  always @(*) begin
    pick_slot = {SLOT_W{1'b0}};
    for (k = 0; k < N; k = k + 1) begin
      pick_slot = pick_slot | ({trk_wb[k], trk_home[k*2+:2]} & {SLOT_W{send_pick_oh[k]}});
    end
  end

  assign send_load = send_any ? send_pick_oh : {N{1'b0}};

  // record of the staged pick
  /* verilator lint_off UNUSEDSIGNAL */
  // records share one width, and the home is known from the slot
  wire [REC_W-1:0] send_sel = select(send_rec, stage_pick_q);
  /* verilator lint_on UNUSEDSIGNAL */
  wire [LINE_W-1:0] stage_addr = send_sel[SOCKS+3+:LINE_W];
  wire [SOCKS-1:0] stage_sset = send_sel[3+:SOCKS];
  wire stage_wb = send_sel[2];
  wire stage_own = send_sel[1];
  wire stage_replay = send_sel[0];
  wire [AEG_OPC_W-1:0] stage_opc = stage_wb ? AEG_MSG_WB_REQ :
      (stage_own ? AEG_MSG_RD_OWN : AEG_MSG_RD_SHARED);
  wire [SOCKS-1:0] stage_set = stage_wb ? NO_SOCKS : stage_sset;
  wire stage_flg = !stage_wb && stage_replay;

  // heads whose home has room, taken round-robin
  wire [SLOTS-1:0] head_ok = head_valid_q & req_room;
  wire head_any;
  wire [SLOT_W-1:0] head_pick;
  wire [SLOTS-1:0] head_pick_oh;
  wire sel_head = !lock_valid_q && head_any;

  aeg_rr_pick #(
      .N(SLOTS),
      .W(SLOT_W),
      .ADVANCE_PREFIX(1)
  ) u_head_rr (
      .clk(clk),
      .rst_n(rst_n),
      .req(head_ok),
      .advance(sel_head),
      .any(head_any),
      .idx(head_pick),
      .onehot(head_pick_oh)
  );

  // heads busy in the next cycle, apart from the slot staged in this one
  wire [SLOTS-1:0] head_taken = sel_head ? head_pick_oh : {SLOTS{1'b0}};
  wire [SLOTS-1:0] head_busy_next = (head_valid_q & ~head_taken) | stage_oh;
  wire [N-1:0] slot_open_next;
  generate
    for (i = 0; i < N; i = i + 1) begin : g_open
      assign slot_open_next[i] = !head_busy_next[{trk_wb[i], trk_home[i*2+:2]}];
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_open_q <= {N{1'b1}};
    end else begin
      slot_open_q <= slot_open_next;
    end
  end

  // a lookup result goes out at once when nothing waits before it
  wire [MSG_W-1:0] res_msg = msg_record(
      res_own ? AEG_MSG_RD_OWN : AEG_MSG_RD_SHARED,
      res_addr,
      res_id,
      NO_HID,
      socket_id,
      res_sset,
      1'b0
  );
  wire [1:0] res_dst = home_rows[res_id*2+:2];
  wire res_room = req_room[{1'b0, res_dst}];
  wire sel_direct = !lock_valid_q && !head_any && res_send && res_room;

  // valid is the or of the three selects, written flat to keep the local room bit close
  // to the home on the path of a local miss
  assign req_valid = lock_valid_q || head_any || (res_send && res_room);
  assign req_msg   = lock_valid_q ? lock_msg_q : (sel_head ? head_msg_q[head_pick] : res_msg);
  assign req_dst   = lock_valid_q ? lock_dst_q : (sel_head ? head_pick[1:0] : res_dst);
  wire [ID_W-1:0] req_id = lock_valid_q ? lock_id_q : (sel_head ? head_id_q[head_pick] : res_id);

  // the home's ready comes late, so trackers learn of a sent request a cycle later
  reg fire_q;
  reg [ID_W-1:0] fire_id_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fire_q <= 1'b0;
      fire_id_q <= {ID_W{1'b0}};
    end else begin
      fire_q <= req_valid && req_ready;
      fire_id_q <= req_id;
    end
  end

  assign send_fire = fire_q;
  assign send_fire_id = fire_id_q;
  assign res_offered = sel_direct;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid_q <= {SLOTS{1'b0}};
      lock_valid_q <= 1'b0;
      lock_msg_q <= {MSG_W{1'b0}};
      lock_dst_q <= 2'd0;
      lock_id_q <= {ID_W{1'b0}};
    end else begin
      if (sel_head) begin
        head_valid_q[head_pick] <= 1'b0;
      end
      if (stage_valid_q) begin
        head_valid_q[stage_slot_q] <= 1'b1;
      end
      lock_valid_q <= req_valid && !req_ready;
      if (req_valid) begin
        lock_msg_q <= req_msg;
        lock_dst_q <= req_dst;
        lock_id_q  <= req_id;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid_q <= 1'b0;
      stage_slot_q  <= {SLOT_W{1'b0}};
      stage_pick_q  <= {N{1'b0}};
      stage_id_q    <= {ID_W{1'b0}};
    end else begin
      stage_valid_q <= send_any;
      stage_slot_q  <= pick_slot;
      stage_pick_q  <= send_pick_oh;
      stage_id_q    <= send_pick;
    end
  end

  always @(posedge clk) begin
    if (stage_valid_q) begin
      head_msg_q[stage_slot_q] <= msg_record(
          stage_opc, stage_addr, stage_id_q, NO_HID, socket_id, stage_set, stage_flg
      );
      head_id_q[stage_slot_q] <= stage_id_q;
    end
  end

  // completion acks and writeback data, a pick register, an output register and a
  // skid register. the pick is registered with its message and buffer row, and it reads
  // the buffer when it moves on, so the read address comes from a register. the link's
  // ready is late, so the pick register moves only into an empty skid register.
  reg pick_valid_q;
  reg [MSG_W-1:0] pick_msg_q;
  reg [1:0] pick_dst_q;
  reg [ID_W-1:0] pick_id_q;
  reg pick_read_q;
  reg rsp_valid_q;
  reg [MSG_W-1:0] rsp_msg_q;
  reg [1:0] rsp_dst_q;
  reg [ID_W-1:0] rsp_id_q;
  reg rsp_from_buf_q;
  reg [DATA_W-1:0] rsp_data_q;
  reg skid_valid_q;
  reg [MSG_W-1:0] skid_msg_q;
  reg [1:0] skid_dst_q;
  reg [ID_W-1:0] skid_id_q;
  reg skid_from_buf_q;
  reg [DATA_W-1:0] skid_data_q;

  wire out_free = !rsp_valid_q || rsp_ready;
  wire rsp_take = pick_valid_q && !skid_valid_q;

  wire rsp_any;
  wire [ID_W-1:0] rsp_pick;
  wire [N-1:0] rsp_pick_oh;
  wire rsp_pick_load = rsp_any && (!pick_valid_q || rsp_take);

  // writeback data waits for the read port, other responses never do
  wire [N-1:0] rsp_reader = rsp_is_wbd & ~trk_given;
  wire [N-1:0] rsp_req = rsp_ready_q & ~(rsp_reader &{N{!rsp_port_ok}});

  aeg_rr_pick #(
      .N(N),
      .W(ID_W),
      .ADVANCE_PREFIX(1)
  ) u_rsp_rr (
      .clk(clk),
      .rst_n(rst_n),
      .req(rsp_req),
      .advance(rsp_pick_load),
      .any(rsp_any),
      .idx(rsp_pick),
      .onehot(rsp_pick_oh)
  );

  wire [REC_W-1:0] rsp_sel = select(rsp_rec, rsp_pick_oh);
  wire [1:0] rsp_pick_home = rsp_sel[LINE_W+AEG_HOM_W+2+:2];
  wire [LINE_W-1:0] rsp_pick_addr = rsp_sel[AEG_HOM_W+2+:LINE_W];
  wire [AEG_HOM_W-1:0] rsp_pick_hid = rsp_sel[2+:AEG_HOM_W];
  wire rsp_pick_wbd = rsp_sel[1];
  wire rsp_pick_given = rsp_sel[0];
  wire [MSG_W-1:0] rsp_pick_msg = msg_record(
      rsp_pick_wbd ? AEG_MSG_WB_DATA : AEG_MSG_COMP_ACK,
      rsp_pick_addr,
      NO_RID,
      rsp_pick_hid,
      2'd0,
      NO_SOCKS,
      rsp_pick_wbd && rsp_pick_given
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_valid_q <= 1'b0;
      pick_msg_q <= {MSG_W{1'b0}};
      pick_dst_q <= 2'd0;
      pick_id_q <= {ID_W{1'b0}};
      pick_read_q <= 1'b0;
    end else if (!pick_valid_q || rsp_take) begin
      pick_valid_q <= rsp_any;
      if (rsp_any) begin
        pick_msg_q  <= rsp_pick_msg;
        pick_dst_q  <= rsp_pick_home;
        pick_id_q   <= rsp_pick;
        pick_read_q <= rsp_pick_wbd && !rsp_pick_given;
      end
    end
  end

  assign rsp_read = rsp_take && pick_read_q;
  assign rsp_row  = pick_id_q;

  // where the output register is loaded from
  wire from_skid = skid_valid_q && out_free;
  wire from_pick = !skid_valid_q && rsp_take && out_free;
  wire to_skid = !skid_valid_q && rsp_take && !out_free;

  // buffer data shows on the read port for one cycle after the read
  wire [DATA_W-1:0] skid_data = skid_from_buf_q ? wb_rdata : skid_data_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_valid_q <= 1'b0;
      rsp_msg_q <= {MSG_W{1'b0}};
      rsp_dst_q <= 2'd0;
      rsp_id_q <= {ID_W{1'b0}};
      rsp_from_buf_q <= 1'b0;
      skid_valid_q <= 1'b0;
      skid_msg_q <= {MSG_W{1'b0}};
      skid_dst_q <= 2'd0;
      skid_id_q <= {ID_W{1'b0}};
      skid_from_buf_q <= 1'b0;
    end else begin
      if (from_skid) begin
        rsp_valid_q <= 1'b1;
        rsp_msg_q <= skid_msg_q;
        rsp_dst_q <= skid_dst_q;
        rsp_id_q <= skid_id_q;
        rsp_from_buf_q <= 1'b0;
      end else if (out_free) begin
        rsp_valid_q <= from_pick;
        rsp_from_buf_q <= rsp_read;
        if (from_pick) begin
          rsp_msg_q <= pick_msg_q;
          rsp_dst_q <= pick_dst_q;
          rsp_id_q  <= pick_id_q;
        end
      end else begin
        rsp_from_buf_q <= 1'b0;
      end

      if (from_skid) begin
        skid_valid_q <= 1'b0;
      end else if (to_skid) begin
        skid_valid_q <= 1'b1;
        skid_msg_q <= pick_msg_q;
        skid_dst_q <= pick_dst_q;
        skid_id_q <= pick_id_q;
      end
      skid_from_buf_q <= to_skid && rsp_read;
    end
  end

  // the data registers are steered by the register states and the ready only, never by
  // the pick. an entry loaded from the pick starts as zero, and a buffer read overwrites
  // it on the next cycle.
  always @(posedge clk) begin
    if (!out_free) begin
      if (rsp_from_buf_q) begin
        rsp_data_q <= wb_rdata;
      end
    end else if (skid_valid_q) begin
      rsp_data_q <= skid_data;
    end else begin
      rsp_data_q <= {DATA_W{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (skid_from_buf_q) begin
      skid_data_q <= wb_rdata;
    end else if (!skid_valid_q) begin
      skid_data_q <= {DATA_W{1'b0}};
    end
  end

  assign rsp_valid = rsp_valid_q;
  assign rsp_msg = rsp_msg_q;
  assign rsp_dst = rsp_dst_q;
  assign rsp_data = rsp_from_buf_q ? wb_rdata : rsp_data_q;
  assign rsp_load = rsp_pick_load ? rsp_pick_oh : {N{1'b0}};
  // the link's ready comes late, so trackers learn of a sent response a cycle later
  reg rsp_fire_q;
  reg [ID_W-1:0] rsp_fire_id_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_fire_q <= 1'b0;
      rsp_fire_id_q <= {ID_W{1'b0}};
    end else begin
      rsp_fire_q <= rsp_valid_q && rsp_ready;
      rsp_fire_id_q <= rsp_id_q;
    end
  end

  assign rsp_fire = rsp_fire_q;
  assign rsp_fire_id = rsp_fire_id_q;

  // fills, a grant register and a pick register ahead of the output register. the
  // pick is registered as a grant, and the tracker's record is selected in the next
  // cycle, when the grant moves on and the tracker learns of it. the fill buffer is
  // read with the registered row when the pick register moves on, and its line shows
  // in the first cycle of the output. the llc's ready is late, so a grant that finds
  // the pick register held moves into a skid register, and the grant waits only for
  // an empty skid register.
  reg fgrant_valid_q;
  reg [N-1:0] fgrant_q;
  reg fpick_valid_q;
  reg [LINE_W-1:0] fpick_addr_q;
  reg [1:0] fpick_state_q;
  reg [ID_W-1:0] fpick_id_q;
  reg fskid_valid_q;
  reg [LINE_W-1:0] fskid_addr_q;
  reg [1:0] fskid_state_q;
  reg [ID_W-1:0] fskid_id_q;
  reg fill_valid_q;
  reg [LINE_W-1:0] fill_addr_q;
  reg [1:0] fill_state_q;
  reg [ID_W-1:0] fill_id_q;
  reg fill_from_buf_q;
  reg [DATA_W-1:0] fill_data_q;

  wire fill_free = !fill_valid_q || fill_ready;
  wire fill_take = fpick_valid_q && fill_free;
  wire fill_any;
  /* verilator lint_off UNUSEDSIGNAL */
  // the grant number is encoded from the grant register
  wire [ID_W-1:0] fill_pick;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [N-1:0] fill_pick_oh;
  wire fgrant_move = fgrant_valid_q && !fskid_valid_q;
  wire fill_pick_load = fill_any && !(fgrant_valid_q && fskid_valid_q);
  wire fpick_open = !fpick_valid_q || fill_take;

  aeg_rr_pick #(
      .N(N),
      .W(ID_W),
      .ADVANCE_LATE(1)
  ) u_fill_rr (
      .clk(clk),
      .rst_n(rst_n),
      .req(fill_ready_q),
      .advance(fill_pick_load),
      .any(fill_any),
      .idx(fill_pick),
      .onehot(fill_pick_oh)
  );

  /* verilator lint_off UNUSEDSIGNAL */
  // records share one width
  wire [REC_W-1:0] fill_sel = select(fill_rec, fgrant_q);
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ID_W-1:0] fgrant_id = encode(fgrant_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fgrant_valid_q <= 1'b0;
      fgrant_q <= {N{1'b0}};
    end else if (fill_pick_load) begin
      fgrant_valid_q <= 1'b1;
      fgrant_q <= fill_pick_oh;
    end else if (fgrant_move) begin
      fgrant_valid_q <= 1'b0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fpick_valid_q <= 1'b0;
      fpick_addr_q <= {LINE_W{1'b0}};
      fpick_state_q <= 2'd0;
      fpick_id_q <= {ID_W{1'b0}};
      fskid_valid_q <= 1'b0;
      fskid_addr_q <= {LINE_W{1'b0}};
      fskid_state_q <= 2'd0;
      fskid_id_q <= {ID_W{1'b0}};
    end else begin
      if (fpick_open) begin
        fpick_valid_q <= fskid_valid_q || fgrant_move;
        if (fskid_valid_q) begin
          fpick_addr_q  <= fskid_addr_q;
          fpick_state_q <= fskid_state_q;
          fpick_id_q    <= fskid_id_q;
        end else if (fgrant_move) begin
          fpick_addr_q  <= fill_sel[2+:LINE_W];
          fpick_state_q <= fill_sel[1:0];
          fpick_id_q    <= fgrant_id;
        end
      end

      if (fpick_open) begin
        fskid_valid_q <= 1'b0;
      end else if (fgrant_move) begin
        fskid_valid_q <= 1'b1;
        fskid_addr_q  <= fill_sel[2+:LINE_W];
        fskid_state_q <= fill_sel[1:0];
        fskid_id_q    <= fgrant_id;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_valid_q <= 1'b0;
      fill_addr_q <= {LINE_W{1'b0}};
      fill_state_q <= 2'd0;
      fill_id_q <= {ID_W{1'b0}};
      fill_from_buf_q <= 1'b0;
    end else if (fill_free) begin
      fill_valid_q <= fpick_valid_q;
      fill_from_buf_q <= fpick_valid_q;
      if (fpick_valid_q) begin
        fill_addr_q  <= fpick_addr_q;
        fill_state_q <= fpick_state_q;
        fill_id_q    <= fpick_id_q;
      end
    end else begin
      fill_from_buf_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (fill_valid_q && fill_from_buf_q) begin
      fill_data_q <= fill_rdata;
    end
  end

  assign fill_read = fill_take;
  assign fill_row = fpick_id_q;
  assign fill_valid = fill_valid_q;
  assign fill_addr = fill_addr_q;
  assign fill_state = fill_state_q;
  assign fill_data = fill_from_buf_q ? fill_rdata : fill_data_q;
  assign fill_load = fgrant_move ? fgrant_q : {N{1'b0}};
  assign fill_taken = (fill_pick_load ? fill_pick_oh : {N{1'b0}}) |
      (fgrant_valid_q ? fgrant_q : {N{1'b0}});
  // trackers learn of an accepted fill a cycle later, as for responses
  reg fill_fire_q;
  reg [ID_W-1:0] fill_fire_id_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_fire_q <= 1'b0;
      fill_fire_id_q <= {ID_W{1'b0}};
    end else begin
      fill_fire_q <= fill_valid_q && fill_ready;
      fill_fire_id_q <= fill_id_q;
    end
  end

  assign fill_fire = fill_fire_q;
  assign fill_fire_id = fill_fire_id_q;

endmodule
