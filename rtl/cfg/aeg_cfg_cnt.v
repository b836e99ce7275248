module aeg_cfg_cnt (
    input wire clk,
    input wire rst_n,

    // filter results
    input wire rfa_res_valid,
    input wire [3:0] rfa_res_type,
    input wire rfa_res_hit,
    input wire rfa_res_retry,
    input wire rfa_res_park_slot,
    input wire rfa_res_vic_valid,
    input wire rfa_res_line_pres,

    // llc port
    input wire llc_snp_valid,
    input wire llc_snp_ready,
    input wire [1:0] llc_snp_opc,
    input wire llc_snp_rsp_valid,
    input wire llc_snp_rsp_ready,
    input wire llc_wb_valid,
    input wire llc_wb_ready,
    input wire llc_wb_opc,

    // message channels
    input wire [3:0] hom_snp_valid,
    input wire [3:0] lnk_snp_ready,
    input wire rqt_req_valid,
    input wire lnk_req_ready,
    // only the opcode, snoop set and flag of a request are counted
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [79:0] rqt_req_msg,
    /* verilator lint_on UNUSEDSIGNAL */

    // own events
    input wire cnt_epoch_flip,
    input wire cnt_sweep_start,

    // counter read, index of the 32-bit word in the region
    input wire [3:0] cnt_index,
    output wire cnt_index_ok,
    output reg [31:0] cnt_rdata,

    // no llc snoop or back-invalidation owed
    output wire cnt_llc_idle
);

  `include "aeg_defs.vh"

  // counter order, as in the register map
  localparam EV_LOOKUP = 0;
  localparam EV_HIT = 1;
  localparam EV_MISS = 2;
  localparam EV_ALLOC = 3;
  localparam EV_VICTIM = 4;
  localparam EV_BACKINV = 5;
  localparam EV_WRITEBACK = 6;
  localparam EV_HOME_SNOOP = 7;
  localparam EV_UNSNOOPED = 8;
  localparam EV_REPLAY = 9;
  localparam EV_SNOOP_NO_LLC = 10;
  localparam EV_EPOCH = 11;
  localparam EV_SWEEP = 12;
  localparam EV_N = 13;
  localparam CNT_W = 32;

  // outstanding llc work, at most 48 snoops and 256 back-invalidations
  localparam OWED_W = 10;
  localparam [OWED_W-1:0] OWED_ONE = {{(OWED_W - 1) {1'b0}}, 1'b1};

  // event decode
  wire res_read = (rfa_res_type == AEG_OP_RD_SHARED) || (rfa_res_type == AEG_OP_RD_OWN);
  wire res_snoop = (rfa_res_type == AEG_OP_SNP_SHARED) || (rfa_res_type == AEG_OP_SNP_INV);
  wire res_lookup = rfa_res_valid && (res_read || res_snoop);
  wire res_to_llc = rfa_res_valid && res_snoop && rfa_res_line_pres;

  wire llc_snp_fire = llc_snp_valid && llc_snp_ready;
  wire llc_rsp_fire = llc_snp_rsp_valid && llc_snp_rsp_ready;
  wire binv_fire = llc_snp_fire && (llc_snp_opc == AEG_LLC_BACK_INV);

  wire [AEG_OPC_W-1:0] req_opc = rqt_req_msg[AEG_MSG_OPC_LSB+:AEG_OPC_W];
  wire [AEG_SOCKS-1:0] req_sset = rqt_req_msg[AEG_MSG_SET_LSB+:AEG_SOCKS];
  wire req_read = (req_opc == AEG_MSG_RD_SHARED) || (req_opc == AEG_MSG_RD_OWN);
  wire req_fire = rqt_req_valid && lnk_req_ready && req_read;

  reg [EV_N-1:0] event_now;

  always @(*) begin
    event_now = {EV_N{1'b0}};
    event_now[EV_LOOKUP] = res_lookup;
    event_now[EV_HIT] = res_lookup && rfa_res_hit;
    event_now[EV_MISS] = res_lookup && !rfa_res_hit;
    event_now[EV_ALLOC] = rfa_res_valid && res_read && !rfa_res_hit && !rfa_res_retry &&
        !rfa_res_park_slot;
    event_now[EV_VICTIM] = rfa_res_vic_valid;
    event_now[EV_BACKINV] = binv_fire;
    event_now[EV_WRITEBACK] = llc_wb_valid && llc_wb_ready && (llc_wb_opc == AEG_LLC_WB_DIRTY);
    event_now[EV_HOME_SNOOP] = |(hom_snp_valid & lnk_snp_ready);
    event_now[EV_UNSNOOPED] = req_fire && (req_sset == {AEG_SOCKS{1'b0}});
    event_now[EV_REPLAY] = req_fire && rqt_req_msg[AEG_MSG_FLG];
    event_now[EV_SNOOP_NO_LLC] = rfa_res_valid && res_snoop && !rfa_res_line_pres;
    event_now[EV_EPOCH] = cnt_epoch_flip;
    event_now[EV_SWEEP] = cnt_sweep_start;
  end

  // the home sends snoops on one channel per socket, up to four in a cycle
  localparam SNOOPS_W = 3;
  wire [AEG_SOCKS-1:0] home_snoop_fire = hom_snp_valid & lnk_snp_ready;
  wire [SNOOPS_W-1:0] home_snoops = {2'd0, home_snoop_fire[0]} + {2'd0, home_snoop_fire[1]} +
      {2'd0, home_snoop_fire[2]} + {2'd0, home_snoop_fire[3]};

  // event pulses, registered ahead of the counters
  reg [EV_N-1:0] event_q;
  reg [SNOOPS_W-1:0] home_snoops_q;
  reg to_llc_q;
  reg rsp_taken_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_q <= {EV_N{1'b0}};
      home_snoops_q <= {SNOOPS_W{1'b0}};
      to_llc_q <= 1'b0;
      rsp_taken_q <= 1'b0;
    end else begin
      event_q <= event_now;
      home_snoops_q <= home_snoops;
      to_llc_q <= res_to_llc;
      rsp_taken_q <= llc_rsp_fire;
    end
  end

  // counters
  reg [CNT_W-1:0] count_q[0:EV_N-1];
  integer e;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (e = 0; e < EV_N; e = e + 1) begin
        count_q[e] <= {CNT_W{1'b0}};
      end
    end else begin
      for (e = 0; e < EV_N; e = e + 1) begin
        if (event_q[e] && (e != EV_HOME_SNOOP)) begin
          count_q[e] <= count_q[e] + {{(CNT_W - 1) {1'b0}}, 1'b1};
        end
      end
      count_q[EV_HOME_SNOOP] <= count_q[EV_HOME_SNOOP] + {{(CNT_W - SNOOPS_W) {1'b0}}, home_snoops_q};
    end
  end

  assign cnt_index_ok = cnt_index < EV_N;

  integer r;

  always @(*) begin
    cnt_rdata = {CNT_W{1'b0}};
    for (r = 0; r < EV_N; r = r + 1) begin
      if (cnt_index == r[3:0]) begin
        cnt_rdata = count_q[r];
      end
    end
  end

  // llc snoops decided at lookup and not yet answered, and back-invalidations sent and not yet
  // answered. a snoop is counted from its result, not from llc_snp, because a SnpInv clears the
  // presence bit at lookup while its llc snoop can still wait for the port.
  reg [OWED_W-1:0] owed_q;
  wire [OWED_W-1:0] owed_add = ({OWED_W{to_llc_q}} & OWED_ONE) +
      ({OWED_W{event_q[EV_BACKINV]}} & OWED_ONE);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_q <= {OWED_W{1'b0}};
    end else begin
      owed_q <= owed_q + owed_add - ({OWED_W{rsp_taken_q}} & OWED_ONE);
    end
  end

  // a snoop result on the bus now is not in the count yet
  assign cnt_llc_idle = (owed_q == {OWED_W{1'b0}}) && !to_llc_q && !event_q[EV_BACKINV] &&
      !res_to_llc;

endmodule
