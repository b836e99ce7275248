package aeg_perf_pkg;

  import aeg_ref_pkg::*;

  localparam int WL_NONE = 0;
  localparam int WL_UNIFORM = 1;
  localparam int WL_PACKET = 2;

  localparam int CORES = 8;
  localparam int RING_LINES = 4096;
  localparam int FLOW_REGIONS = 256;
  localparam int COUNTER_REGIONS = 16;
  localparam int UNIFORM_REGIONS = 4096;
  localparam int HOME_SHIFT = 14;

  localparam region_t UNIFORM_BASE = 36'h0_0100_0000;
  localparam region_t RING_BASE = 36'h0_0200_0000;
  localparam region_t FLOW_BASE = 36'h0_0300_0000;
  localparam region_t COUNTER_BASE = 36'h0_0300_4000;

  // llc model settings
  int workload = WL_NONE;
  int capacity = 16_384;
  int offer_pct = 100;
  int own_pct = 30;
  int shared_pct = 10;
  int flow_pct = 50;
  int flow_rd_own_pct = 20;
  int answer_delay_min = 1;
  int answer_delay_max = 4;
  bit traffic_on[MAX_SOCKS] = '{default: 0};

  // ring position of every core
  int ring_pos[MAX_SOCKS][CORES];

  // counts of the llc models
  longint offered[MAX_SOCKS];
  longint accepted[MAX_SOCKS];
  longint hits[MAX_SOCKS];
  longint full_at[MAX_SOCKS];
  longint ring_reads[MAX_SOCKS];

  function automatic void reset_counts();
    for (int s = 0; s < MAX_SOCKS; s++) begin
      offered[s] = 0;
      accepted[s] = 0;
      hits[s] = 0;
      full_at[s] = -1;
      ring_reads[s] = 0;
      for (int c = 0; c < CORES; c++) ring_pos[s][c] = (c * 977) % RING_LINES;
    end
  endfunction

  // ring line pos of core c of socket s, in the 16 KB granules homed at s (HOME.SHIFT 14)
  function automatic line_t ring_line(int s, int c, int pos);
    region_t region;
    int index;
    index = pos / 64;
    region = RING_BASE + region_t'(((c * 16 + index / 4) * 4 + s) * 4 + index % 4);
    return {region, 6'(pos % 64)};
  endfunction

  // next line for socket s to read, and its opcode
  function automatic line_t next_line(int s, output bit own);
    region_t region;
    case (workload)
      WL_UNIFORM: begin
        region = UNIFORM_BASE + region_t'(rnd() % UNIFORM_REGIONS);
        own = chance(own_pct);
        return {region, 6'(rnd() % 64)};
      end
      default: begin
        if (chance(shared_pct)) begin
          if (chance(flow_pct)) begin
            region = FLOW_BASE + region_t'(rnd() % FLOW_REGIONS);
            own = chance(flow_rd_own_pct);
          end else begin
            region = COUNTER_BASE + region_t'(rnd() % COUNTER_REGIONS);
            own = 1;
          end
          return {region, 6'(rnd() % 64)};
        end else begin
          int c;
          int pos;
          c = int'(rnd() % CORES);
          pos = ring_pos[s][c];
          ring_pos[s][c] = (pos + 1) % RING_LINES;
          ring_reads[s]++;
          own = chance(own_pct);
          return ring_line(s, c, pos);
        end
      end
    endcase
  endfunction

  // pipeline stall cycles of every bridge by epoch, counted by the bound monitor
  localparam int STALL_SEGMENTS = 8;
  localparam int STALL_SAME_SET = 0;
  localparam int STALL_FULL = 1;
  localparam int STALL_URGENT = 2;
  localparam int STALL_CANCEL = 3;
  localparam int STALL_OTHER = 4;
  localparam int STALL_CAUSES = 5;

  bit stall_on = 0;
  longint stall_cycles[MAX_SOCKS][STALL_SEGMENTS][STALL_CAUSES];
  longint stall_busy[MAX_SOCKS][STALL_SEGMENTS];

  function automatic void stall_clear();
    for (int s = 0; s < MAX_SOCKS; s++) begin
      for (int g = 0; g < STALL_SEGMENTS; g++) begin
        stall_busy[s][g] = 0;
        for (int c = 0; c < STALL_CAUSES; c++) stall_cycles[s][g][c] = 0;
      end
    end
  endfunction

  // stall cycles per bridge as set/full/urgent/cancel/other, bridges apart by commas
  function automatic string stall_figure(int socks, int segment);
    string text;
    text = "";
    for (int s = 0; s < socks; s++) begin
      text = {text, (s == 0) ? "" : ",", $sformatf("%0d/%0d/%0d/%0d/%0d", stall_cycles[s][segment][STALL_SAME_SET],
                                                  stall_cycles[s][segment][STALL_FULL],
                                                  stall_cycles[s][segment][STALL_URGENT],
                                                  stall_cycles[s][segment][STALL_CANCEL],
                                                  stall_cycles[s][segment][STALL_OTHER])};
    end
    return text;
  endfunction

  // what holds llc_req_ready low, summed over the cycles of a stop
  localparam int STOP_RD_LINE = 0;
  localparam int STOP_RD_OFFER = 1;
  localparam int STOP_RD_PIPE = 2;
  localparam int STOP_RD_PARK = 3;
  localparam int STOP_RD_WAKE = 4;
  localparam int STOP_RD_SEND = 5;
  localparam int STOP_RD_HOME = 6;
  localparam int STOP_RD_FILL = 7;
  localparam int STOP_RD_MERGE = 8;
  localparam int STOP_WB = 9;
  localparam int STOP_SNP_BUSY = 10;
  localparam int STOP_HOME_LIVE = 11;
  localparam int STOP_HOME_LINE = 12;
  localparam int STOP_HOME_SNOOP = 13;
  localparam int STOP_HOME_UNSENT = 14;
  localparam int STOP_HOME_MEM = 15;
  localparam int STOP_REQ_OP_FULL = 16;
  localparam int STOP_MRG_WAIT = 17;
  localparam int STOP_RPL_WAIT = 18;
  localparam int STOP_SNP_WAIT = 19;
  localparam int STOP_SWP_TAKEN = 20;
  localparam int STOP_SWP_WAIT = 21;
  localparam int STOP_APPLY = 22;
  localparam int STOP_DRAIN = 23;
  localparam int STOP_REQ_OFF = 24;
  localparam int STOP_ITEMS = 25;
  localparam string STOP_NAMES[STOP_ITEMS] = '{
      "rd_line", "rd_offer", "rd_pipe", "rd_park", "rd_wake", "rd_send", "rd_home", "rd_fill", "rd_merge",
      "wb_bv", "snoop_trackers", "home_reads", "home_line_wait", "home_snoop", "home_snoop_unsent",
      "home_memory", "req_op_full", "merge_wait", "reentry_wait", "snoop_wait", "sweep_taken", "sweep_wait",
      "apply", "drain", "req_off"};

  int stop_cycles_run[MAX_SOCKS];
  longint stop_sum_run[MAX_SOCKS][STOP_ITEMS];

  // tracker items as the mean count per stop cycle, the others as cycles
  function automatic string stop_split(int cycles, longint sums[STOP_ITEMS]);
    string text;
    text = "";
    for (int i = 0; i < STOP_ITEMS; i++) begin
      if (i <= STOP_HOME_MEM) text = {text, $sformatf("%s%s=%.1f", (i == 0) ? "" : " ", STOP_NAMES[i],
                                               (cycles == 0) ? 0.0 : real'(sums[i]) / real'(cycles))};
      else text = {text, $sformatf(" %s=%0d", STOP_NAMES[i], sums[i])};
    end
    return text;
  endfunction

endpackage
