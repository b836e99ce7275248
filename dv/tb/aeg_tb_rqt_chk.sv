module aeg_tb_rqt_chk (
    input logic clk,
    input logic rst_n,
    input logic [1:0] socket_id,

    input logic req_valid,
    input logic req_ready,
    input logic [79:0] req_msg,

    input logic rsp_valid,
    input logic rsp_ready,
    input logic [79:0] rsp_msg
);

  import aeg_ref_pkg::*;

  always @(posedge clk) begin
    if (rst_n) begin
      if (req_valid && req_ready && req_msg[4:1] <= 4'd1)
        request_sent(int'(socket_id), req_msg[46:5], req_msg[1], req_msg[68]);
      if (req_valid && req_ready && req_msg[4:1] == 4'd2) prec_wb_req(int'(socket_id), req_msg[46:5]);
      if (rsp_valid && rsp_ready && rsp_msg[4:1] == 4'd6) comp_ack(int'(socket_id), rsp_msg[46:5]);
      if (rsp_valid && rsp_ready && rsp_msg[4:1] == 4'd11)
        wb_data_sent(int'(socket_id), rsp_msg[46:5], rsp_msg[68]);
    end
  end

endmodule
