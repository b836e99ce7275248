module aeg_tb_link #(
    parameter int SRC = 0,
    parameter int DST = 1
) (
    input logic clk,
    input logic rst_n,
    input logic active,
    input logic hold,

    input logic tx_valid,
    output logic tx_ready,
    input logic [255:0] tx_flit,

    output logic rx_valid,
    input logic rx_ready,
    output logic [255:0] rx_flit
);

  import aeg_ref_pkg::*;

  typedef struct {
    logic [255:0] flit;
    longint due;
  } entry_t;

  entry_t queue[$];
  longint last_due;
  int stall_left;
  int data_flits;
  int queued;

  // flits put on rx by a test, only between the flits of one message
  logic [255:0] inject_q[$];
  int rx_data_left;
  int injected;

  // request credits returned over this direction, held back while hold_credits is set
  bit hold_credits = 0;
  int held_rd;
  int held_wb;

  // data messages of the current header, in slot order, and the first half of the line
  logic [3:0] data_opc[$];
  line_t data_addr[$];
  logic [255:0] data_low;
  bit data_half;

  // snoop data leaves before its home can grant the line again, so it must be the last store
  function automatic void check_data(logic [3:0] opc, line_t addr, data_t data);
    data_t expect_data;
    if (opc != 4'd10 || !snoop_data_check) return;
    snoop_data_checked++;
    expect_data = gold(addr);
    if (data !== expect_data)
      error($sformatf("link %0d->%0d SnpData line=%h data mismatch, got %h.. expected %h..", SRC, DST, addr,
                      data[127:0], expect_data[127:0]));
  endfunction

  // count snoop messages and check header fields
  function automatic void observe(logic [255:0] flit);
    if (data_flits != 0) begin
      data_flits--;
      if (!data_half) begin
        data_low = flit;
        data_half = 1;
      end else begin
        data_half = 0;
        check_data(data_opc.pop_front(), data_addr.pop_front(), {flit, data_low});
      end
      return;
    end
    if (flit[1:0] == 2'd2) return;
    if (flit[1:0] != 2'd1) begin
      error($sformatf("link %0d->%0d flit of reserved type %0d", SRC, DST, flit[1:0]));
      return;
    end
    for (int k = 0; k < 3; k++) begin
      logic [79:0] slot;
      slot = flit[2+80*k+:80];
      if (!slot[0]) continue;
      link_message(SRC, slot);
      case (slot[4:1])
        4'd3, 4'd4: begin
          snoop_msgs++;
          snoops_to[DST]++;
        end
        4'd9, 4'd11: begin
          data_flits += 2;
          data_opc.push_back(slot[4:1]);
          data_addr.push_back(slot[46:5]);
        end
        4'd10: begin
          data_flits += 2;
          data_opc.push_back(slot[4:1]);
          data_addr.push_back(slot[46:5]);
          log_event(EV_SNP_DATA, SRC, DST, slot[46:5], slot[67:66] == 2'd3, 4'd0);
        end
        4'd0, 4'd1, 4'd2, 4'd5, 4'd6, 4'd7: ;
        default: error($sformatf("link %0d->%0d message with reserved opcode %0d", SRC, DST, slot[4:1]));
      endcase
    end
  endfunction

  // data flits still to come after this flit
  function automatic int data_after(logic [255:0] flit, int left);
    int count;
    if (left != 0) return left - 1;
    if (flit[1:0] != 2'd1) return 0;
    count = 0;
    for (int k = 0; k < 3; k++)
      if (flit[2+80*k] && flit[2+80*k+1+:4] inside {4'd9, 4'd10, 4'd11}) count += 2;
    return count;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_ready <= 1'b0;
      rx_valid <= 1'b0;
      rx_flit <= '0;
      queue.delete();
      last_due = 0;
      stall_left = 0;
      data_flits = 0;
      inject_q.delete();
      rx_data_left = 0;
      held_rd = 0;
      held_wb = 0;
      data_opc.delete();
      data_addr.delete();
      data_half = 0;
    end else if (active) begin
      if (tx_valid && tx_ready) begin
        entry_t entry;
        entry.flit = tx_flit;
        if (hold_credits && data_flits == 0 && tx_flit[1:0] == 2'd1) begin
          held_rd += int'(tx_flit[244:242]);
          held_wb += int'(tx_flit[247:245]);
          entry.flit[247:242] = '0;
        end
        entry.due = cycle + longint'(rnd_range(lnk_lat_min, lnk_lat_max));
        // latency varies, order never does
        if (entry.due < last_due) entry.due = last_due;
        last_due = entry.due;
        queue.push_back(entry);
        observe(tx_flit);
      end

      // held credits go back as credit-only header flits, at most 7 of each per flit
      if (!hold_credits && (held_rd != 0 || held_wb != 0)) begin
        logic [255:0] flit;
        flit = '0;
        flit[1:0] = 2'd1;
        flit[244:242] = 3'((held_rd > 7) ? 7 : held_rd);
        flit[247:245] = 3'((held_wb > 7) ? 7 : held_wb);
        held_rd -= int'(flit[244:242]);
        held_wb -= int'(flit[247:245]);
        inject_q.push_back(flit);
      end

      // a held link delivers nothing past the end of a message, so its flits arrive in a burst later
      if (!rx_valid || rx_ready) begin
        if (hold && rx_data_left == 0) begin
          rx_valid <= 1'b0;
        end else if (inject_q.size() != 0 && rx_data_left == 0) begin
          rx_valid <= 1'b1;
          rx_flit <= inject_q.pop_front();
          injected++;
        end else if (queue.size() != 0 && queue[0].due <= cycle) begin
          rx_valid <= 1'b1;
          rx_flit <= queue[0].flit;
          rx_data_left = data_after(queue[0].flit, rx_data_left);
          void'(queue.pop_front());
        end else begin
          rx_valid <= 1'b0;
        end
      end

      // credit stalls of the physical link
      if (stall_left > 0) begin
        stall_left--;
        tx_ready <= 1'b0;
      end else if (chance((lnk_stall_pct_to[DST] >= 0) ? lnk_stall_pct_to[DST] : lnk_stall_pct)) begin
        stall_left = rnd_range(1, (lnk_stall_max_to[DST] >= 0) ? lnk_stall_max_to[DST] : lnk_stall_max);
        tx_ready <= 1'b0;
      end else begin
        tx_ready <= 1'b1;
      end
    end
    queued = queue.size();
  end

endmodule
