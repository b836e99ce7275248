module aeg_tb_sock #(
    parameter int SOCK = 0,
    parameter bit PERF_LLC = 0
) (
    input logic clk,
    input logic rst_n,
    input logic [3:0] socket_present,

    output wire [2:0] lnk_tx_valid,
    input logic [2:0] lnk_tx_ready,
    output wire [767:0] lnk_tx_flit,
    input logic [2:0] lnk_rx_valid,
    output wire [2:0] lnk_rx_ready,
    input logic [767:0] lnk_rx_flit,

    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [11:0] paddr,
    input logic [31:0] pwdata,
    input logic [3:0] pstrb,
    output wire pready,
    output wire [31:0] prdata,
    output wire pslverr,
    output wire irq,

    output wire busy
);

  wire [1:0] socket_id = 2'(SOCK);
  wire [2:0] pprot = 3'd0;

  wire llc_req_valid;
  wire llc_req_ready;
  wire llc_req_opc;
  wire [41:0] llc_req_addr;
  wire llc_wb_valid;
  wire llc_wb_ready;
  wire llc_wb_opc;
  wire [41:0] llc_wb_addr;
  wire [511:0] llc_wb_data;
  wire llc_rsp_valid;
  wire llc_rsp_ready;
  wire [41:0] llc_rsp_addr;
  wire [1:0] llc_rsp_state;
  wire [511:0] llc_rsp_data;
  wire llc_snp_valid;
  wire llc_snp_ready;
  wire [1:0] llc_snp_opc;
  wire [41:0] llc_snp_addr;
  wire [8:0] llc_snp_tag;
  wire llc_snp_rsp_valid;
  wire llc_snp_rsp_ready;
  wire [8:0] llc_snp_rsp_tag;
  wire [1:0] llc_snp_rsp_state;
  wire [511:0] llc_snp_rsp_data;
  wire mem_req_valid;
  wire mem_req_ready;
  wire mem_req_write;
  wire [41:0] mem_req_addr;
  wire [5:0] mem_req_tag;
  wire [511:0] mem_req_data;
  wire mem_rsp_valid;
  wire mem_rsp_ready;
  wire [5:0] mem_rsp_tag;
  wire mem_rsp_write;
  wire [511:0] mem_rsp_data;

  aeg_top u_bridge (.*);

  // both branches carry one name, so the model path is the same in both benches
  if (PERF_LLC) begin : g_llc
    aeg_perf_llc #(.SOCK(SOCK)) u_llc (.*);
  end else begin : g_llc
    aeg_tb_llc #(.SOCK(SOCK)) u_llc (.*);
  end

  aeg_tb_mem #(.SOCK(SOCK)) u_mem (.*);

  assign busy = g_llc.u_llc.reads_outstanding != 0 || g_llc.u_llc.victims_pending != 0 ||
      g_llc.u_llc.snoops_pending != 0 || u_mem.pending_count != 0 || llc_req_valid || llc_wb_valid ||
      llc_rsp_valid || llc_snp_valid || llc_snp_rsp_valid || mem_req_valid || mem_rsp_valid ||
      |lnk_tx_valid;

endmodule
