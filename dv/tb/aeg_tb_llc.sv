module aeg_tb_llc #(
    parameter int SOCK = 0
) (
`include "aeg_tb_llc_ports.svh"
);

  import aeg_ref_pkg::*;

  localparam bit [1:0] SNP_SHARED = 2'd0;
  localparam bit [1:0] BACK_INV = 2'd2;

  typedef struct {
    logic [8:0] tag;
    line_t addr;
    logic [1:0] opc;
    longint due;
    bit done;
    bit [1:0] found;
    data_t data;
  } snoop_t;

  bit read_out[line_t];
  bit read_own[line_t];
  line_t victims[$];
  bit in_victim[line_t];
  snoop_t snoops[$];
  bit tag_busy[512];
  bit binv_dirty[line_t];
  bit binv_burst[region_t];

  int reads_outstanding;
  int victims_pending;
  int snoops_pending;

  function automatic int resident();
    return held[SOCK].num() - victims.size();
  endfunction

  function automatic bit pick_resident(output line_t addr, input bit writable);
    line_t lines[$];
    foreach (held[SOCK][a]) begin
      if (in_victim.exists(a) || read_out.exists(a)) continue;
      if (writable && held[SOCK][a] != ST_E && held[SOCK][a] != ST_M) continue;
      lines.push_back(a);
    end
    if (lines.size() == 0) return 0;
    addr = lines[rnd() % lines.size()];
    return 1;
  endfunction

  function automatic bit pick_shared(output line_t addr);
    line_t lines[$];
    foreach (held[SOCK][a])
      if (held[SOCK][a] == ST_S && !in_victim.exists(a) && !read_out.exists(a)) lines.push_back(a);
    if (lines.size() == 0) return 0;
    addr = lines[rnd() % lines.size()];
    return 1;
  endfunction

  function automatic void make_victim(line_t addr);
    victims.push_back(addr);
    in_victim[addr] = 1;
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

  function automatic void present_read(line_t addr, bit own);
    llc_req_valid <= 1'b1;
    llc_req_opc <= own;
    llc_req_addr <= addr;
    read_out[addr] = 1;
    read_own[addr] = own;
  endfunction

  function automatic line_t pool_line();
    if (pool_hot.size() != 0 && chance(hot_pct)) return pool_hot[rnd() % pool_hot.size()];
    if (pool_conflict.size() != 0 && chance(conflict_pct))
      return pool_conflict[rnd() % pool_conflict.size()];
    if (pool_own[SOCK].size() != 0 && (pool_all.size() == 0 || chance(own_pool_pct)))
      return pool_own[SOCK][rnd() % pool_own[SOCK].size()];
    return pool_all[rnd() % pool_all.size()];
  endfunction

  // reads of one filter set accepted in consecutive cycles, reads of a set whose active ways
  // other reads may all pin, and reads of a region under BackInv
  longint last_req_cycle = -10;
  line_t last_req_addr;

  function automatic void count_read(line_t addr);
    bit regions[region_t];
    if (cycle - last_req_cycle <= 1 && last_req_addr[15:6] == addr[15:6] &&
        region_of(last_req_addr) != region_of(addr))
      cnt_set_back_to_back++;
    last_req_cycle = cycle;
    last_req_addr = addr;
    foreach (read_out[a])
      if (a != addr && a[15:6] == addr[15:6] && region_of(a) != region_of(addr)) regions[region_of(a)] = 1;
    if (regions.num() >= active_ways) cnt_read_full_set++;
    foreach (snoops[i])
      if (snoops[i].opc == BACK_INV && region_of(snoops[i].addr) == region_of(addr)) begin
        cnt_read_binv_region++;
        break;
      end
  endfunction

  // directed commands, in order
  function automatic void run_command(bit req_free);
    cmd_t cmd;
    line_t addr;
    if (cmd_q[SOCK].size() == 0) return;
    cmd = cmd_q[SOCK][0];
    addr = cmd.addr;
    case (cmd.kind)
      CMD_RD_SHARED, CMD_RD_OWN: begin
        if (held[SOCK].exists(addr) && !in_victim.exists(addr)) begin
          error($sformatf("test reads s%0d line=%h that it holds", SOCK, addr));
          void'(cmd_q[SOCK].pop_front());
          return;
        end
        if (!req_free || !can_read(addr)) return;
        present_read(addr, cmd.kind == CMD_RD_OWN);
      end
      CMD_STORE: begin
        if (in_victim.exists(addr) || (state_of(SOCK, addr) != ST_E && state_of(SOCK, addr) != ST_M))
          error($sformatf("test stores s%0d line=%h not held writable", SOCK, addr));
        else store(SOCK, addr, store_value(SOCK, addr));
      end
      CMD_EVICT: begin
        if (in_victim.exists(addr) || !held[SOCK].exists(addr))
          error($sformatf("test evicts s%0d line=%h not held", SOCK, addr));
        else make_victim(addr);
      end
      default: ;
    endcase
    void'(cmd_q[SOCK].pop_front());
  endfunction

  // random traffic
  function automatic void run_random(bit req_free);
    line_t addr;
    if (!random_on[SOCK]) return;
    if (chance(store_pct) && pick_resident(addr, 1)) store(SOCK, addr, store_value(SOCK, addr));
    if (victims.size() < llc_victims && chance(evict_pct) && pick_resident(addr, 0))
      make_victim(addr);
    if (!req_free || random_left[SOCK] <= 0 || !chance(req_pct)) return;
    if (resident() + read_out.num() >= llc_capacity) begin
      if (victims.size() < llc_victims && pick_resident(addr, 0)) make_victim(addr);
      return;
    end

    // RdOwn of a line held in S
    if (upgrade_pct != 0 && chance(upgrade_pct) && pick_shared(addr)) begin
      present_read(addr, 1);
      upgrades++;
      random_left[SOCK]--;
      return;
    end
    addr = pool_line();

    // another line of a region that a BackInv is taking away
    if (binv_chase_pct != 0 && chance(binv_chase_pct))
      foreach (snoops[i])
        if (snoops[i].opc == BACK_INV) begin
          line_t other;
          other = {region_of(snoops[i].addr), 6'(rnd())};
          if (can_read(other)) addr = other;
          break;
        end
    if (!can_read(addr)) return;
    present_read(addr, chance(rd_own_pct));
    random_left[SOCK]--;
  endfunction

  // answer the oldest snoop of a line once its delay has passed
  function automatic void answer_snoop(bit wb_blocked, line_t wb_line);
    int eligible[$];
    int seen[line_t];
    snoop_t snoop;
    int pick;
    bit [1:0] found;
    bit [1:0] next;
    data_t data;
    foreach (snoops[i]) begin
      // the self-test answers a snoop ahead of the BackInv of its line
      if (seen.exists(snoops[i].addr) && !(inject == 3 && seen[snoops[i].addr] == 2)) continue;
      if (!seen.exists(snoops[i].addr)) seen[snoops[i].addr] = (snoops[i].opc == BACK_INV) ? 2 : 1;
      if (snoops[i].due > cycle) continue;
      if (snoops[i].opc == BACK_INV && cycle < binv_not_before) continue;
      if (wb_blocked && snoops[i].addr == wb_line) begin
        cov_snoop_held++;
        continue;
      end
      eligible.push_back(i);
    end
    if (eligible.size() == 0) return;
    pick = eligible[rnd() % eligible.size()];
    snoop = snoops[pick];
    if (pick != 0) cov_rsp_reordered++;
    snoops.delete(pick);
    tag_busy[snoop.tag] = 0;
    found = state_of(SOCK, snoop.addr);
    if (read_out.exists(snoop.addr) && found != ST_I) cov_upgrade_snooped++;

    // the self-test carries out the older BackInv first and returns its response later
    if (inject == 3 && snoop.opc != BACK_INV) begin
      foreach (snoops[i]) begin
        if (i >= pick || snoops[i].addr != snoop.addr || snoops[i].opc != BACK_INV || snoops[i].done)
          continue;
        snoops[i].done = 1;
        snoops[i].found = found;
        snoops[i].data = (found == ST_M) ? held_data[SOCK][snoop.addr] : rnd_data();
        if (found != ST_I) snooped(SOCK, snoop.addr, ST_I);
        found = ST_I;
      end
    end
    if (snoop.done) begin
      llc_snp_rsp_valid <= 1'b1;
      llc_snp_rsp_tag <= snoop.tag;
      llc_snp_rsp_state <= snoop.found;
      llc_snp_rsp_data <= snoop.data;
      return;
    end

    // a snoop answered I behind a dirty BackInv of its line
    if (snoop.opc == BACK_INV) begin
      binv_dirty.delete(snoop.addr);
      if (found == ST_M) foreach (snoops[i]) if (snoops[i].addr == snoop.addr) binv_dirty[snoop.addr] = 1;
    end else if (binv_dirty.exists(snoop.addr)) begin
      if (found == ST_I) cov_snoop_after_dirty_binv++;
      binv_dirty.delete(snoop.addr);
    end
    if (snoop.opc == BACK_INV) begin
      bit more;
      more = 0;
      foreach (snoops[i])
        if (snoops[i].opc == BACK_INV && region_of(snoops[i].addr) == region_of(snoop.addr)) more = 1;
      if (!more) binv_burst.delete(region_of(snoop.addr));
    end
    data = rnd_data();
    next = ST_I;
    if (found == ST_M) data = held_data[SOCK][snoop.addr];
    if (in_victim.exists(snoop.addr)) begin
      if (found == ST_M) victims_given++;
      drop_victim(snoop.addr);
    end else if (snoop.opc == SNP_SHARED && found != ST_I && chance(snp_keep_pct)) begin
      next = ST_S;
    end
    if (found != ST_I) snooped(SOCK, snoop.addr, next);
    else snoops_llc++;
    prec_llc_answer(SOCK, snoop.tag, found, next);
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
      read_out.delete();
      read_own.delete();
      victims.delete();
      in_victim.delete();
      snoops.delete();
      binv_dirty.delete();
      binv_burst.delete();
      foreach (tag_busy[i]) tag_busy[i] = 0;
    end else begin
      bit req_free;
      bit wb_free;
      bit rsp_free;
      bit wb_blocked;

      // handshakes
      req_free = !llc_req_valid || llc_req_ready;
      if (llc_req_valid && llc_req_ready) begin
        if (trace) $display("%0d s%0d llc_req own=%0d line=%h", cycle, SOCK, llc_req_opc, llc_req_addr);
        count_read(llc_req_addr);
        prec_read(SOCK, llc_req_addr, llc_req_opc);
        llc_req_valid <= 1'b0;
        reads_issued++;
        log_event(EV_LLC_REQ, SOCK, -1, llc_req_addr, llc_req_opc, 4'd0);
      end

      wb_free = !llc_wb_valid || llc_wb_ready;
      if (llc_wb_valid && llc_wb_ready) begin
        if (trace) $display("%0d s%0d llc_wb dirty=%0d line=%h", cycle, SOCK, llc_wb_opc, llc_wb_addr);
        llc_wb_valid <= 1'b0;
        evicted(SOCK, llc_wb_addr, llc_wb_opc);
        drop_victim(llc_wb_addr);
      end

      if (llc_rsp_valid && llc_rsp_ready) begin
        if (trace) $display("%0d s%0d llc_rsp state=%0d line=%h", cycle, SOCK, llc_rsp_state, llc_rsp_addr);
        if (!read_out.exists(llc_rsp_addr)) begin
          error($sformatf("fill s%0d line=%h with no read outstanding", SOCK, llc_rsp_addr));
        end else begin
          fill(SOCK, llc_rsp_addr, llc_rsp_state, llc_rsp_data, read_own[llc_rsp_addr]);
          read_out.delete(llc_rsp_addr);
          read_own.delete(llc_rsp_addr);
        end
      end

      if (llc_snp_valid && llc_snp_ready) begin
        snoop_t snoop;
        if (trace)
          $display("%0d s%0d llc_snp opc=%0d tag=%h line=%h", cycle, SOCK, llc_snp_opc, llc_snp_tag,
                   llc_snp_addr);
        if (llc_snp_opc == 2'd3) error($sformatf("s%0d llc snoop with reserved opcode 3", SOCK));
        if (tag_busy[llc_snp_tag])
          error($sformatf("s%0d llc snoop tag %h reused while outstanding", SOCK, llc_snp_tag));
        if (llc_rsp_valid && !llc_rsp_ready && llc_rsp_addr == llc_snp_addr)
          error($sformatf("s%0d snoop to line=%h while its fill is delivered", SOCK, llc_snp_addr));
        if (llc_snp_opc == BACK_INV) begin
          region_t region;
          int dirty;
          backinv++;
          region = region_of(llc_snp_addr);
          // count the dirty lines of a region when its first BackInv arrives
          if (!binv_burst.exists(region)) begin
            binv_burst[region] = 1;
            dirty = 0;
            foreach (held[SOCK][a]) if (region_of(a) == region && held[SOCK][a] == ST_M) dirty++;
            if (dirty > 4) cov_binv_dirty_over4++;
          end
        end else begin
          foreach (snoops[i])
            if (snoops[i].addr == llc_snp_addr && snoops[i].opc == BACK_INV) begin
              cov_snoop_behind_binv++;
              break;
            end
        end
        tag_busy[llc_snp_tag] = 1;
        prec_llc_snoop(SOCK, llc_snp_opc, llc_snp_addr, llc_snp_tag);
        snoop.tag = llc_snp_tag;
        snoop.addr = llc_snp_addr;
        snoop.opc = llc_snp_opc;
        snoop.done = 0;
        snoop.found = ST_I;
        snoop.data = '0;
        snoop.due = cycle + longint'(rnd_range(0, snp_delay_max));
        if (llc_snp_opc == BACK_INV) snoop.due += longint'(rnd_range(binv_delay_min, binv_delay_max));
        snoops.push_back(snoop);
      end

      rsp_free = !llc_snp_rsp_valid || llc_snp_rsp_ready;
      if (llc_snp_rsp_valid && llc_snp_rsp_ready) begin
        if (trace)
          $display("%0d s%0d llc_snp_rsp tag=%h state=%0d", cycle, SOCK, llc_snp_rsp_tag, llc_snp_rsp_state);
        llc_snp_rsp_valid <= 1'b0;
        prec_llc_accepted(SOCK, llc_snp_rsp_tag);
      end

      // a presented eviction holds back snoop answers for its line
      wb_blocked = llc_wb_valid && !llc_wb_ready;
      if (wb_blocked) cnt_wb_refused++;
      if (llc_snp_valid && !llc_snp_ready) cnt_snoop_waits++;

      // channel readiness
      llc_rsp_ready <= chance(rsp_ready_pct);
      llc_snp_ready <= chance(snp_ready_pct);

      if (rsp_free) answer_snoop(wb_blocked, llc_wb_addr);

      run_command(req_free);
      run_random(req_free && !(cmd_q[SOCK].size() != 0));

      if (wb_free && victims.size() != 0 && chance(wb_present_pct)) begin
        line_t addr;
        bit dirty;
        addr = victims[rnd() % victims.size()];
        dirty = state_of(SOCK, addr) == ST_M;
        llc_wb_valid <= 1'b1;
        llc_wb_opc <= dirty;
        llc_wb_addr <= addr;
        llc_wb_data <= dirty ? held_data[SOCK][addr] : rnd_data();
      end
    end
    reads_outstanding = read_out.num();
    victims_pending = victims.size();
    snoops_pending = snoops.size();
  end

endmodule
