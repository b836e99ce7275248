module aeg_rqt_trk #(
    parameter LINE_W = 42,
    parameter SOCKS  = 4,
    parameter WAY_W  = 3,
    parameter HID_W  = 6
) (
    input wire clk,
    input wire rst_n,

    // allocation
    input wire alloc_rd,
    input wire alloc_wb,
    input wire alloc_bv,
    input wire req_own,
    input wire [LINE_W-1:0] req_addr,
    input wire wb_dirty,
    input wire [LINE_W-1:0] wb_addr,
    input wire [LINE_W-1:0] rsv_addr,
    input wire [1:0] req_home,
    input wire [1:0] wb_home,
    input wire [1:0] rsv_home,
    input wire cfg_epoch,
    input wire retire,

    // lookup
    input wire dep_any,
    input wire offer,
    input wire offer_go,
    input wire new_rd_offer,
    input wire new_wb_offer,
    input wire req_fire,
    input wire cancel,
    input wire rpl_load,
    input wire rpl_fire,
    input wire res,
    input wire res_read,
    input wire res_wait,
    input wire res_park_slot,
    input wire res_wake_now,
    input wire [WAY_W-1:0] res_way,
    input wire [SOCKS-1:0] res_sset,
    input wire res_learn,
    input wire [SOCKS-1:0] res_rshr,
    input wire res_epoch,
    input wire res_merge,
    input wire res_offered,

    // park
    input wire tick,
    input wire slot_freed,
    input wire wake_hit,

    // requests and completions
    input wire send_load,
    input wire send_fire,
    input wire cd_keep,
    input wire cd_drop,
    input wire wb_go,
    input wire [HID_W-1:0] in_hid,
    input wire [SOCKS-1:0] in_set,
    input wire [1:0] in_st,
    input wire fill_load,
    input wire fill_fire,
    input wire rsp_load,
    input wire rsp_fire,
    input wire mrg_load,
    input wire [SOCKS-1:0] bcast,

    // snoops
    input wire mark_set,
    input wire obs_set,
    input wire [SOCKS-1:0] snp_soc,

    // writeback data
    input wire fin_dirty,
    input wire give,
    input wire dok_set,

    output reg vld_q,
    output wire in_line,
    output wire in_offer,
    output wire in_pipe,
    output wire in_wake,
    output wire in_send,
    output wire in_unsent,
    output wire in_comp,
    output wire in_fill,
    output wire in_ack,
    output wire in_mrg,
    output wire in_mrgw,
    output wire in_done,
    output wire in_wbd,
    output wire in_wbdw,
    output wire in_bivw,
    output reg [1:0] kind_q,
    output reg own_q,
    output reg [LINE_W-1:0] addr_q,
    output reg [1:0] home_q,
    output reg fresh_q,
    output reg looked_q,
    output reg filled_q,
    output reg learn_q,
    output reg [WAY_W-1:0] way_q,
    output reg [SOCKS-1:0] sset_q,
    output reg [SOCKS-1:0] mpres_q,
    output wire [SOCKS-1:0] obs_next,
    output reg fix_q,
    output wire fixpend_next,
    output reg [HID_W-1:0] hid_q,
    output reg [1:0] gst_q,
    output reg replay_q,
    output reg given_q,
    output reg dirty_q,
    output reg dok_q,
    output reg mark_q,
    output reg epoch_q
);

  localparam [1:0] KIND_RD = 2'd0;
  localparam [1:0] KIND_WB = 2'd1;
  localparam [1:0] KIND_BV = 2'd2;

  localparam [4:0] ST_LINE = 5'd0;
  localparam [4:0] ST_OFFER = 5'd1;
  localparam [4:0] ST_PIPE = 5'd2;
  localparam [4:0] ST_PARK = 5'd3;
  localparam [4:0] ST_WAKE = 5'd4;
  localparam [4:0] ST_RPLW = 5'd5;
  localparam [4:0] ST_SEND = 5'd6;
  localparam [4:0] ST_SENDW = 5'd7;
  localparam [4:0] ST_COMP = 5'd8;
  localparam [4:0] ST_FILL = 5'd9;
  localparam [4:0] ST_FILLW = 5'd10;
  localparam [4:0] ST_ACK = 5'd11;
  localparam [4:0] ST_ACKW = 5'd12;
  localparam [4:0] ST_MRG = 5'd13;
  localparam [4:0] ST_MRGW = 5'd14;
  localparam [4:0] ST_DONE = 5'd15;
  localparam [4:0] ST_WBD = 5'd16;
  localparam [4:0] ST_WBDW = 5'd17;
  localparam [4:0] ST_BIVW = 5'd18;

  localparam [SOCKS-1:0] NO_SOCKS = {SOCKS{1'b0}};

  reg [4:0] st_q;
  reg [SOCKS-1:0] rshr_q;
  reg [SOCKS-1:0] obs_q;
  reg [SOCKS-1:0] late_q;
  reg replay_next_q;
  reg park_slot_q;
  reg age_q;

  wire alloc = alloc_rd || alloc_wb || alloc_bv;
  wire [SOCKS-1:0] snp_add = obs_set ? snp_soc : NO_SOCKS;
  assign obs_next = obs_q | snp_add;

  // the entry needs a merge when the completion teaches it something
  wire [SOCKS-1:0] gained = mpres_q & ~rshr_q;
  wire [SOCKS-1:0] lost = rshr_q & ~mpres_q & ~obs_q;
  wire need_merge = learn_q || |(sset_q & (gained | lost));

  // snoops that passed the merge record may have lost their sharer bit
  wire [SOCKS-1:0] late_socks = late_q & sset_q & ~mpres_q;

  wire line_offer = (st_q == ST_LINE) && offer && offer_go;
  wire bid_taken = line_offer || ((st_q == ST_WAKE) && rpl_load) ||
      ((st_q == ST_SEND) && send_load) || ((st_q == ST_FILL) && fill_load) ||
      (((st_q == ST_ACK) || (st_q == ST_WBD)) && rsp_load) || ((st_q == ST_MRG) && mrg_load);

  wire wake = slot_freed || (tick && age_q) || (!park_slot_q && wake_hit);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vld_q <= 1'b0;
      st_q <= ST_LINE;
      kind_q <= KIND_RD;
      own_q <= 1'b0;
      fresh_q <= 1'b0;
      looked_q <= 1'b0;
      filled_q <= 1'b0;
      fix_q <= 1'b0;
      replay_q <= 1'b0;
      given_q <= 1'b0;
      dirty_q <= 1'b0;
      dok_q <= 1'b0;
      mark_q <= 1'b0;
      epoch_q <= 1'b0;
      learn_q <= 1'b0;
      obs_q <= NO_SOCKS;
      late_q <= NO_SOCKS;
      replay_next_q <= 1'b0;
      park_slot_q <= 1'b0;
      age_q <= 1'b0;
      way_q <= {WAY_W{1'b0}};
      sset_q <= NO_SOCKS;
      mpres_q <= NO_SOCKS;
      rshr_q <= NO_SOCKS;
      hid_q <= {HID_W{1'b0}};
      gst_q <= 2'd0;
    end else begin
      fresh_q <= 1'b0;
      obs_q   <= obs_next;
      if (retire) begin
        vld_q <= 1'b0;
        st_q  <= ST_LINE;
      end
      if (mark_set) begin
        mark_q <= 1'b1;
      end
      if (give) begin
        given_q <= 1'b1;
      end
      if (dok_set) begin
        dok_q <= 1'b1;
      end
      if (res) begin
        epoch_q <= res_epoch;
      end

      case (st_q)
        ST_LINE: begin
          if ((kind_q == KIND_BV) && !fresh_q && !dep_any && vld_q) begin
            st_q <= ST_SEND;
          end
        end
        ST_OFFER: begin
          if (req_fire) begin
            st_q <= ST_PIPE;
          end
        end
        ST_PIPE: begin
          if (cancel) begin
            st_q <= ST_LINE;
          end else if (res && res_read && res_wait) begin
            st_q <= res_wake_now ? ST_WAKE : ST_PARK;
            park_slot_q <= res_park_slot;
            age_q <= 1'b0;
          end else if (res && res_read) begin
            looked_q <= 1'b1;
            way_q <= res_way;
            sset_q <= res_sset;
            learn_q <= res_learn;
            rshr_q <= res_rshr;
            st_q <= res_offered ? ST_SENDW : ST_SEND;
          end else if (res && own_q) begin
            st_q <= ST_SEND;
          end
        end
        ST_PARK: begin
          if (wake) begin
            st_q <= ST_WAKE;
          end else if (tick) begin
            age_q <= 1'b1;
          end
        end
        ST_RPLW: begin
          if (rpl_fire) begin
            st_q <= ST_PIPE;
          end
        end
        ST_SENDW: begin
          if (send_fire) begin
            st_q <= ST_COMP;
          end
        end
        ST_COMP: begin
          if (cd_keep) begin
            hid_q <= in_hid;
            gst_q <= in_st;
            mpres_q <= in_set;
            st_q <= ST_FILL;
          end else if (cd_drop) begin
            hid_q <= in_hid;
            mark_q <= 1'b0;
            replay_next_q <= 1'b1;
            st_q <= ST_ACK;
          end else if (wb_go) begin
            hid_q <= in_hid;
            st_q  <= ST_WBD;
          end
        end
        ST_FILLW: begin
          if (fill_fire) begin
            filled_q <= 1'b1;
            st_q <= ST_ACK;
          end
        end
        ST_ACKW: begin
          if (rsp_fire && replay_next_q) begin
            replay_next_q <= 1'b0;
            replay_q <= 1'b1;
            sset_q <= bcast;
            st_q <= ST_SEND;
          end else if (rsp_fire) begin
            st_q <= need_merge ? ST_MRG : ST_DONE;
          end
        end
        ST_MRG: begin
          if (mrg_load) begin
            late_q <= NO_SOCKS;
          end
        end
        ST_MRGW: begin
          late_q <= late_q | snp_add;
          if (res && res_merge && !fix_q && (late_socks != NO_SOCKS)) begin
            fix_q  <= 1'b1;
            sset_q <= late_socks;
            st_q   <= ST_MRG;
          end else if (res && res_merge) begin
            st_q <= ST_DONE;
          end
        end
        ST_BIVW: begin
          if (fin_dirty) begin
            dirty_q <= 1'b1;
            st_q <= ST_LINE;
          end
        end
        default: begin
        end
      endcase

      // picks arrive late, so a taken bid is the last choice of the next state. each
      // wait state follows its bid state, so the bid steps the state by one.
      if (bid_taken) begin
        st_q <= st_q + 5'd1;
      end

      // a new tracker is written last, so the late acceptance is the final choice of
      // every register it sets. a free tracker waits in ST_LINE, where nothing above
      // changes the registers that allocation leaves alone.
      if (alloc) begin
        vld_q <= 1'b1;
        st_q <= alloc_bv ? ST_BIVW : ((alloc_rd ? new_rd_offer : new_wb_offer) ? ST_OFFER : ST_LINE);
        kind_q <= alloc_rd ? KIND_RD : (alloc_wb ? KIND_WB : KIND_BV);
        own_q <= alloc_rd ? req_own : (alloc_wb && wb_dirty);
        fresh_q <= 1'b1;
        looked_q <= 1'b0;
        filled_q <= 1'b0;
        fix_q <= 1'b0;
        replay_q <= 1'b0;
        given_q <= 1'b0;
        dirty_q <= alloc_wb && wb_dirty;
        dok_q <= dok_set;
        mark_q <= 1'b0;
        epoch_q <= cfg_epoch;
        learn_q <= 1'b0;
        obs_q <= NO_SOCKS;
        late_q <= NO_SOCKS;
        replay_next_q <= 1'b0;
        park_slot_q <= 1'b0;
        age_q <= 1'b0;
      end
    end
  end

  // correction pending in the next cycle
  wire fix_now = fix_q && vld_q && ((st_q == ST_MRG) || (st_q == ST_MRGW));
  wire mrg_done = vld_q && (st_q == ST_MRGW) && res && res_merge;
  assign fixpend_next = !alloc && (mrg_done ? (!fix_q && (late_socks != NO_SOCKS)) : fix_now);

  assign in_line = vld_q && (st_q == ST_LINE);
  assign in_offer = vld_q && (st_q == ST_OFFER);
  assign in_pipe = vld_q && (st_q == ST_PIPE);
  assign in_wake = vld_q && (st_q == ST_WAKE);
  assign in_send = vld_q && (st_q == ST_SEND);
  assign in_unsent = vld_q && ((st_q == ST_SEND) || (st_q == ST_SENDW) || (st_q == ST_COMP));
  assign in_comp = vld_q && (st_q == ST_COMP);
  assign in_fill = vld_q && (st_q == ST_FILL);
  assign in_ack = vld_q && (st_q == ST_ACK);
  assign in_mrg = vld_q && (st_q == ST_MRG);
  assign in_mrgw = vld_q && (st_q == ST_MRGW);
  assign in_done = vld_q && (st_q == ST_DONE);
  assign in_wbd = vld_q && (st_q == ST_WBD);
  assign in_wbdw = vld_q && (st_q == ST_WBDW);
  assign in_bivw = vld_q && (st_q == ST_BIVW);

  always @(posedge clk) begin
    if (alloc) begin
      addr_q <= alloc_rd ? req_addr : (alloc_wb ? wb_addr : rsv_addr);
      home_q <= alloc_rd ? req_home : (alloc_wb ? wb_home : rsv_home);
    end
  end

endmodule
