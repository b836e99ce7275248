module aeg_tb_mem #(
    parameter int SOCK = 0
) (
    input logic clk,
    input logic rst_n,

    input logic mem_req_valid,
    output logic mem_req_ready,
    input logic mem_req_write,
    input logic [41:0] mem_req_addr,
    input logic [5:0] mem_req_tag,
    input logic [511:0] mem_req_data,

    output logic mem_rsp_valid,
    input logic mem_rsp_ready,
    output logic [5:0] mem_rsp_tag,
    output logic mem_rsp_write,
    output logic [511:0] mem_rsp_data
);

  import aeg_ref_pkg::*;

  typedef struct {
    logic [5:0] tag;
    logic write;
    data_t data;
    longint due;
  } mem_rsp_t;

  mem_rsp_t pending[$];
  bit tag_busy[64];
  int pending_count;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mem_req_ready <= 1'b0;
      mem_rsp_valid <= 1'b0;
      mem_rsp_tag <= '0;
      mem_rsp_write <= 1'b0;
      mem_rsp_data <= '0;
      pending.delete();
      foreach (tag_busy[i]) tag_busy[i] = 0;
    end else begin
      bit rsp_free;

      rsp_free = !mem_rsp_valid || mem_rsp_ready;
      if (mem_rsp_valid && mem_rsp_ready) begin
        if (trace) $display("%0d s%0d mem_rsp tag=%0d write=%0d", cycle, SOCK, mem_rsp_tag, mem_rsp_write);
        mem_rsp_valid <= 1'b0;
        tag_busy[mem_rsp_tag] = 0;
      end

      // requests, written at acceptance so a later read sees the data
      if (mem_req_valid && mem_req_ready) begin
        mem_rsp_t rsp;
        if (trace)
          $display("%0d s%0d mem_req tag=%0d write=%0d line=%h", cycle, SOCK, mem_req_tag, mem_req_write,
                   mem_req_addr);
        if (tag_busy[mem_req_tag])
          error($sformatf("s%0d memory tag %0d reused while outstanding", SOCK, mem_req_tag));
        if (home_of(mem_req_addr) != SOCK)
          error($sformatf("s%0d memory access to line=%h homed at %0d", SOCK, mem_req_addr,
                          home_of(mem_req_addr)));
        tag_busy[mem_req_tag] = 1;
        rsp.tag = mem_req_tag;
        rsp.write = mem_req_write;
        rsp.due = cycle + longint'(rnd_range(mem_lat_min, mem_lat_max));
        if (mem_req_write) begin
          memory[mem_req_addr] = mem_req_data;
          rsp.data = rnd_data();
          mem_writes++;
        end else begin
          rsp.data = mem_read(mem_req_addr);
          mem_reads++;
        end
        pending.push_back(rsp);
      end

      // responses in any order
      if (rsp_free) begin
        int eligible[$];
        // block variables are static here, so the list is emptied every cycle
        eligible.delete();
        foreach (pending[i]) if (pending[i].due <= cycle) eligible.push_back(i);
        if (eligible.size() != 0) begin
          int pick;
          pick = eligible[rnd() % eligible.size()];
          mem_rsp_valid <= 1'b1;
          mem_rsp_tag <= pending[pick].tag;
          mem_rsp_write <= pending[pick].write;
          mem_rsp_data <= pending[pick].data;
          pending.delete(pick);
        end
      end

      mem_req_ready <= chance(mem_ready_pct);
    end
    pending_count = pending.size();
  end

endmodule
