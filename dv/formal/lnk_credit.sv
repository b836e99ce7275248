module fv_lnk_credit (
    input logic clk,
    input logic rfa_init_done,
    input logic [1:0] socket_id,
    input logic peer_member,
    input logic rd_push,
    input logic wb_push,
    input logic snp_push,
    input logic [2:0] rsp_offer,
    input logic [2:0] dat_offer,
    input logic init_valid,
    input logic ret_valid,
    input logic [2:0] ret_rd,
    input logic [2:0] ret_wb,
    input logic [2:0] ret_snp,
    input logic rd_freed,
    input logic wb_freed,
    input logic snp_freed,
    input logic tx_ready
);

  `include "aeg_defs.vh"

  logic rst_n = 1'b0;

  always_ff @(posedge clk) rst_n <= 1'b1;

  logic rd_ready;
  logic wb_ready;
  logic snp_ready;
  logic [2:0] rsp_grant;
  logic [2:0] dat_grant;
  logic tx_valid;
  logic [255:0] tx_flit;
  logic port_up;
  logic err_valid;
  logic [3:0] err_code;

  // message contents never reach the credit logic, so they are held at zero
  aeg_lnk_tx u_tx (
      .clk(clk),
      .rst_n(rst_n),
      .rfa_init_done(rfa_init_done),
      .socket_id(socket_id),
      .peer_member(peer_member),
      .rd_push(rd_push),
      .wb_push(wb_push),
      .req_msg(80'd0),
      .rd_ready(rd_ready),
      .wb_ready(wb_ready),
      .snp_push(snp_push),
      .snp_msg(80'd0),
      .snp_ready(snp_ready),
      .rsp_offer(rsp_offer),
      .rsp_grant(rsp_grant),
      .rsp_msg(240'd0),
      .dat_offer(dat_offer),
      .dat_grant(dat_grant),
      .dat_msg(240'd0),
      .dat_data(1536'd0),
      .init_valid(init_valid),
      .init_rd(AEG_CRD_RD[4:0]),
      .init_wb(AEG_CRD_WB[4:0]),
      .init_snp(AEG_CRD_SNP[4:0]),
      .ret_valid(ret_valid),
      .ret_rd(ret_rd),
      .ret_wb(ret_wb),
      .ret_snp(ret_snp),
      .rd_freed(rd_freed),
      .wb_freed(wb_freed),
      .snp_freed(snp_freed),
      .tx_valid(tx_valid),
      .tx_ready(tx_ready),
      .tx_flit(tx_flit),
      .port_up(port_up),
      .err_valid(err_valid),
      .err_code(err_code)
  );

  aeg_lnk_tx_sva u_sva (
      .clk(clk),
      .rst_n(rst_n),
      .credit_flat({u_tx.credit_q[2], u_tx.credit_q[1], u_tx.credit_q[0]}),
      .grant_flat({u_tx.grant_q[2], u_tx.grant_q[1], u_tx.grant_q[0]}),
      .take_flat({u_tx.take_q[2], u_tx.take_q[1], u_tx.take_q[0]})
  );

  // requests and snoops are pushed only into a queue with room
  always @* begin
    if (rst_n) begin
      assume (!rd_push || rd_ready);
      assume (!wb_push || wb_ready);
      assume (!snp_push || snp_ready);
    end
  end

endmodule
