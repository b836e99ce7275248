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

endpackage
