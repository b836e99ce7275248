module aeg_tb_hom_chk (
    input logic clk,
    input logic rst_n,
    input logic [1:0] socket_id,

    input logic ser_valid,
    input logic [41:0] ser_addr,
    input logic [3:0] ser_opc,
    input logic [1:0] ser_rsoc,
    input logic [6:0] ser_rid,
    input logic [3:0] ser_sset,

    input logic rsp_valid,
    input logic rsp_ready,
    input logic [79:0] rsp_msg,
    input logic [1:0] rsp_dst
);

  import aeg_ref_pkg::*;

  always @(posedge clk) begin
    if (rst_n) begin
      if (ser_valid && trace)
        $display("%0d s%0d hom_ser line=%h opc=%0d rsoc=%0d rid=%0d sset=%b", cycle, socket_id, ser_addr,
                 ser_opc, ser_rsoc, ser_rid, ser_sset);
      if (ser_valid)
        serialized(int'(socket_id), ser_addr, ser_opc[0], int'(ser_rsoc), int'(ser_rid), ser_sset);
      if (rsp_valid && rsp_ready && rsp_msg[0] && rsp_msg[4:1] == 4'd9)
        comp_data(int'(socket_id), int'(rsp_dst), rsp_msg[46:5], rsp_msg[65:62]);
    end
  end

endmodule
