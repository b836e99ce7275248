module aeg_rfa_repl (
    input wire [3:0] op_type,
    input wire hit,
    input wire slot_hit,
    input wire block,
    input wire learn_wait,
    input wire [7:0] way_mask,
    input wire [7:0] pin_mask,
    input wire [7:0] way_valid,
    input wire [7:0] way_pres,
    input wire [63:0] way_ahead,
    input wire [3:0] free_slots,

    // way allocated by a read, or ways evicted by a sweep
    output reg [7:0] alloc,
    output reg retry,
    output reg retry_pinned,
    output reg park,
    output reg vic_valid,
    output reg [7:0] vic_way,
    output wire [1:0] vic_slot,
    output reg swp_pinned
);

  `include "aeg_defs.vh"

  wire is_read = (op_type == AEG_OP_RD_SHARED) || (op_type == AEG_OP_RD_OWN);
  wire is_swp_way = (op_type == AEG_OP_SWP_WAY);
  wire is_swp_flush = (op_type == AEG_OP_SWP_FLUSH);

  // lowest free slot
  wire [AEG_BIV_N-1:0] slot_pick = free_slots & (~free_slots + {{(AEG_BIV_N - 1) {1'b0}}, 1'b1});
  wire slot_free = |free_slots;
  reg [AEG_BIV_W-1:0] slot_index;
  integer s;

  always @(*) begin
    slot_index = {AEG_BIV_W{1'b0}};
    for (s = 0; s < AEG_BIV_N; s = s + 1) begin
      if (slot_pick[s]) begin
        slot_index = slot_index | s[AEG_BIV_W-1:0];
      end
    end
  end

  assign vic_slot = slot_index;

  // read victim, the candidate ranked ahead of every other
  wire [AEG_WAYS-1:0] candidates = way_mask & ~pin_mask;
  reg [AEG_WAYS-1:0] read_victim;
  integer w;

  always @(*) begin
    for (w = 0; w < AEG_WAYS; w = w + 1) begin
      read_victim[w] = candidates[w] && !(|(candidates & way_ahead[w*AEG_WAYS+:AEG_WAYS]));
    end
  end

  wire read_vic_pres = |(read_victim & way_pres);

  // sweep targets
  wire [AEG_WAYS-1:0] swp_target = is_swp_flush ? way_valid : (is_swp_way ? (way_valid & ~way_mask) : {AEG_WAYS{1'b0}});
  wire [AEG_WAYS-1:0] swp_free = swp_target & ~pin_mask;
  wire [AEG_WAYS-1:0] swp_drop = swp_free & ~way_pres;
  wire [AEG_WAYS-1:0] swp_pres = swp_free & way_pres;
  wire [AEG_WAYS-1:0] swp_move = swp_pres & (~swp_pres + {{(AEG_WAYS - 1) {1'b0}}, 1'b1});

  always @(*) begin
    alloc = {AEG_WAYS{1'b0}};
    retry = 1'b0;
    retry_pinned = 1'b0;
    park = 1'b0;
    vic_valid = 1'b0;
    vic_way = {AEG_WAYS{1'b0}};
    swp_pinned = 1'b0;
    if (is_read) begin
      if (block) begin
        retry = 1'b1;
      end else if (slot_hit) begin
        park = 1'b1;
      end else if (hit && learn_wait) begin
        retry = 1'b1;
      end else if (!hit) begin
        if (!(|candidates) || (read_vic_pres && !slot_free)) begin
          retry = 1'b1;
          retry_pinned = !(|candidates);
        end else begin
          alloc = read_victim;
          vic_valid = read_vic_pres;
          vic_way = read_victim;
        end
      end
    end else if (is_swp_way || is_swp_flush) begin
      alloc = swp_drop | (slot_free ? swp_move : {AEG_WAYS{1'b0}});
      vic_valid = slot_free && (|swp_move);
      vic_way = slot_free ? swp_move : {AEG_WAYS{1'b0}};
      swp_pinned = |(swp_target & ~alloc);
    end
  end

endmodule
