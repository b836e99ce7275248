module aeg_biv_cov (
    input wire clk,
    input wire rst_n,
    input wire [3:0] free_mask,
    input wire slot_freed
);

  slots_all_busy: cover property (@(posedge clk) disable iff (!rst_n)
      free_mask == 4'd0);
  slot_freed_while_full: cover property (@(posedge clk) disable iff (!rst_n)
      slot_freed && ($countones(free_mask) == 1));

endmodule
