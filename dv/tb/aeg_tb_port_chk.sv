module aeg_tb_port_chk (
    input logic clk,
    input logic rst_n,
    input logic [1:0] socket_id,

    input logic llc_req_ready,
    input logic llc_wb_ready,
    input logic llc_snp_rsp_ready,
    input logic mem_rsp_ready,
    input logic [2:0] lnk_rx_ready,

    input logic llc_rsp_valid,
    input logic llc_rsp_ready,
    input logic [41:0] llc_rsp_addr,
    input logic [1:0] llc_rsp_state,
    input logic [511:0] llc_rsp_data,

    input logic llc_snp_valid,
    input logic llc_snp_ready,
    input logic [1:0] llc_snp_opc,
    input logic [41:0] llc_snp_addr,
    input logic [8:0] llc_snp_tag,

    input logic mem_req_valid,
    input logic mem_req_ready,
    input logic mem_req_write,
    input logic [41:0] mem_req_addr,
    input logic [5:0] mem_req_tag,
    input logic [511:0] mem_req_data,

    input logic [2:0] lnk_tx_valid,
    input logic [2:0] lnk_tx_ready,
    input logic [767:0] lnk_tx_flit
);

  import aeg_ref_pkg::*;

  int since_reset;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) since_reset <= 0;
    else if (since_reset < 1000) since_reset <= since_reset + 1;
  end

  // quiet while in reset and through the filter walk
  always @(posedge clk) begin
    if (rst_n && since_reset < 256) begin
      if (llc_req_ready || llc_wb_ready || llc_snp_rsp_ready || mem_rsp_ready || |lnk_rx_ready)
        error($sformatf("s%0d an input ready is high %0d cycles after reset", socket_id, since_reset));
      if (llc_rsp_valid || llc_snp_valid || mem_req_valid || |lnk_tx_valid)
        error($sformatf("s%0d an output valid is high %0d cycles after reset", socket_id, since_reset));
    end
  end

  // valid held with a stable payload until the transfer
  a_llc_rsp_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      llc_rsp_valid && !llc_rsp_ready |=> llc_rsp_valid && $stable(llc_rsp_addr) &&
      $stable(llc_rsp_state) && $stable(llc_rsp_data))
  else error($sformatf("s%0d llc_rsp dropped or changed before its transfer", socket_id));

  a_llc_snp_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      llc_snp_valid && !llc_snp_ready |=> llc_snp_valid && $stable(llc_snp_opc) &&
      $stable(llc_snp_addr) && $stable(llc_snp_tag))
  else error($sformatf("s%0d llc_snp dropped or changed before its transfer", socket_id));

  a_mem_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      mem_req_valid && !mem_req_ready |=> mem_req_valid && $stable(mem_req_write) &&
      $stable(mem_req_addr) && $stable(mem_req_tag) && (!mem_req_write || $stable(mem_req_data)))
  else error($sformatf("s%0d mem_req dropped or changed before its transfer", socket_id));

  for (genvar k = 0; k < 3; k++) begin : g_port
    a_lnk_tx_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        lnk_tx_valid[k] && !lnk_tx_ready[k] |=> lnk_tx_valid[k] && $stable(lnk_tx_flit[256*k+:256]))
    else error($sformatf("s%0d lnk_tx port %0d dropped or changed before its transfer", socket_id, k));
  end

endmodule
