module aeg_perf_llc #(
    parameter int SOCK = 0
) (
`include "aeg_tb_llc_ports.svh"
);

  import aeg_ref_pkg::*;
  import aeg_perf_pkg::*;

  localparam bit [1:0] SNP_SHARED = 2'd0;
  localparam bit [1:0] BACK_INV = 2'd2;
  localparam int TRIES = 8;

  typedef struct {
    logic [8:0] tag;
    line_t addr;
    logic [1:0] opc;
    longint due;
  } snoop_t;

  // resident lines outside the victim buffer, for a random pick in constant time
  line_t lines[$];
  int index_of[line_t];

  bit read_out[line_t];
  bit read_own[line_t];
  line_t victims[$];
  bit in_victim[line_t];
  snoop_t snoops[$];
  bit tag_busy[512];

  int reads_outstanding;
  int victims_pending;
  int snoops_pending;

  function automatic void add_line(line_t addr);
    index_of[addr] = lines.size();
    lines.push_back(addr);
  endfunction

  function automatic void drop_line(line_t addr);
    int index;
    line_t last;
    if (!index_of.exists(addr)) return;
    index = index_of[addr];
    last = lines[lines.size() - 1];
    lines[index] = last;
    index_of[last] = index;
    void'(lines.pop_back());
    index_of.delete(addr);
  endfunction

  function automatic void drop_victim(line_t addr);
    foreach (victims[i]) begin
      if (victims[i] == addr) begin
        victims.delete(i);
        break;
      end
    end
    in_victim.delete(addr);
  endfunction

  function automatic bit can_read(line_t addr);
    return !held[SOCK].exists(addr) && !read_out.exists(addr) && !in_victim.exists(addr);
  endfunction

  // one eviction per fill once full
  function automatic void evict_one();
    line_t addr;
    if (lines.size() <= capacity) return;
    if (full_at[SOCK] < 0) full_at[SOCK] = cycle;
    addr = lines[rnd() % lines.size()];
    drop_line(addr);
    victims.push_back(addr);
    in_victim[addr] = 1;
  endfunction

  // oldest due snoop of every line, skipping a line whose WbDirty is presented
  function automatic int pick_snoop(bit wb_blocked, line_t wb_line);
    bit seen[line_t];
    foreach (snoops[i]) begin
      if (seen.exists(snoops[i].addr)) continue;
      seen[snoops[i].addr] = 1;
      if (snoops[i].due > cycle) continue;
      if (wb_blocked && snoops[i].addr == wb_line) continue;
      return i;
    end
    return -1;
  endfunction

  function automatic void answer_snoop(int pick);
    snoop_t snoop;
    bit [1:0] found;
    bit [1:0] next;
    data_t data;
    snoop = snoops[pick];
    snoops.delete(pick);
    tag_busy[snoop.tag] = 0;
    found = state_of(SOCK, snoop.addr);
    data = '0;
    if (found == ST_M) data = held_data[SOCK][snoop.addr];
    next = ST_I;
    if (in_victim.exists(snoop.addr)) begin
      if (found == ST_M) victims_given++;
      drop_victim(snoop.addr);
    end else if (snoop.opc == SNP_SHARED && found != ST_I) begin
      next = ST_S;
    end else begin
      drop_line(snoop.addr);
    end
    if (found != ST_I) snooped(SOCK, snoop.addr, next);
    else snoops_llc++;
    llc_snp_rsp_valid <= 1'b1;
    llc_snp_rsp_tag <= snoop.tag;
    llc_snp_rsp_state <= found;
    llc_snp_rsp_data <= data;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      llc_req_valid <= 1'b0;
      llc_req_opc <= 1'b0;
      llc_req_addr <= '0;
      llc_wb_valid <= 1'b0;
      llc_wb_opc <= 1'b0;
      llc_wb_addr <= '0;
      llc_wb_data <= '0;
      llc_rsp_ready <= 1'b0;
      llc_snp_ready <= 1'b0;
      llc_snp_rsp_valid <= 1'b0;
      llc_snp_rsp_tag <= '0;
      llc_snp_rsp_state <= '0;
      llc_snp_rsp_data <= '0;
      lines.delete();
      index_of.delete();
      read_out.delete();
      read_own.delete();
      victims.delete();
      in_victim.delete();
      snoops.delete();
      foreach (tag_busy[i]) tag_busy[i] = 0;
    end else begin
      bit req_free;
      bit wb_free;
      bit wb_blocked;
      int pick;

      // handshakes
      req_free = !llc_req_valid || llc_req_ready;
      if (llc_req_valid && llc_req_ready) begin
        llc_req_valid <= 1'b0;
        reads_issued++;
        accepted[SOCK]++;
        log_event(EV_LLC_REQ, SOCK, -1, llc_req_addr, llc_req_opc, 4'd0);
      end

      wb_free = !llc_wb_valid || llc_wb_ready;
      if (llc_wb_valid && llc_wb_ready) begin
        llc_wb_valid <= 1'b0;
        evicted(SOCK, llc_wb_addr, llc_wb_opc);
        drop_victim(llc_wb_addr);
      end

      // a RdOwn fill is written at once, so about that share of evictions is dirty
      if (llc_rsp_valid && llc_rsp_ready) begin
        if (!read_out.exists(llc_rsp_addr)) begin
          error($sformatf("fill s%0d line=%h with no read outstanding", SOCK, llc_rsp_addr));
        end else begin
          fill(SOCK, llc_rsp_addr, llc_rsp_state, llc_rsp_data, read_own[llc_rsp_addr]);
          if (read_own[llc_rsp_addr] && llc_rsp_state == ST_E)
            store(SOCK, llc_rsp_addr, store_value(SOCK, llc_rsp_addr));
          read_out.delete(llc_rsp_addr);
          read_own.delete(llc_rsp_addr);
          add_line(llc_rsp_addr);
          evict_one();
        end
      end

      if (llc_snp_valid && llc_snp_ready) begin
        snoop_t snoop;
        if (llc_snp_opc == 2'd3) error($sformatf("s%0d llc snoop with reserved opcode 3", SOCK));
        if (tag_busy[llc_snp_tag])
          error($sformatf("s%0d llc snoop tag %h reused while outstanding", SOCK, llc_snp_tag));
        if (llc_snp_opc == BACK_INV) backinv++;
        tag_busy[llc_snp_tag] = 1;
        snoop.tag = llc_snp_tag;
        snoop.addr = llc_snp_addr;
        snoop.opc = llc_snp_opc;
        snoop.due = cycle + longint'(rnd_range(answer_delay_min, answer_delay_max));
        snoops.push_back(snoop);
      end

      if (llc_snp_rsp_valid && llc_snp_rsp_ready) llc_snp_rsp_valid <= 1'b0;

      llc_rsp_ready <= 1'b1;
      llc_snp_ready <= 1'b1;

      // snoop answers, held behind a presented WbDirty of their line
      wb_blocked = llc_wb_valid && !llc_wb_ready && llc_wb_opc;
      if (!llc_snp_rsp_valid || llc_snp_rsp_ready) begin
        pick = pick_snoop(wb_blocked, llc_wb_addr);
        if (pick >= 0) answer_snoop(pick);
      end

      // a miss, drawn again while the line is held or busy
      if (req_free && traffic_on[SOCK] && chance(offer_pct)) begin
        for (int t = 0; t < TRIES; t++) begin
          line_t addr;
          bit own;
          addr = next_line(SOCK, own);
          if (!can_read(addr)) begin
            hits[SOCK]++;
            continue;
          end
          llc_req_valid <= 1'b1;
          llc_req_opc <= own;
          llc_req_addr <= addr;
          read_out[addr] = 1;
          read_own[addr] = own;
          offered[SOCK]++;
          break;
        end
      end

      if (wb_free && victims.size() != 0) begin
        line_t addr;
        bit dirty;
        addr = victims[0];
        dirty = state_of(SOCK, addr) == ST_M;
        llc_wb_valid <= 1'b1;
        llc_wb_opc <= dirty;
        llc_wb_addr <= addr;
        llc_wb_data <= dirty ? held_data[SOCK][addr] : '0;
      end
    end
    reads_outstanding = read_out.num();
    victims_pending = victims.size();
    snoops_pending = snoops.size();
  end

endmodule
