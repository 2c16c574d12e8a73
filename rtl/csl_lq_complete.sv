// Cassiar-LSU load queue completion slots

module csl_lq_complete
  import csl_pkg::*;
#(
    parameter int unsigned Entries = 160
) (
    // The assertions sample the clock and reset
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic               [ SLICES-1:0]               fast_valid_i,
    input  csl_complete_slot_t [ SLICES-1:0]               fast_i,
    input  lq_id_t             [ SLICES-1:0]               fast_lq_id_i,
    input  logic               [Entries-1:0]               pending_i,
    input  csl_complete_slot_t [Entries-1:0]               info_i,
    input  logic               [Entries-1:0][LQ_IDX_W-1:0] age_i,
    input  logic               [ LQ_IDX_W:0]               flush_distance_i,
    input  logic                                           flush_valid_i,
    input  lq_id_t                                         flush_lq_id_i,
    output csl_complete_slot_t [ SLICES-1:0]               complete_o,
    output logic               [Entries-1:0]               sent_o
);

  localparam int unsigned GroupSize = Entries / SLICES;
  localparam int unsigned SlotW = $clog2(SLICES);

  logic [SLICES-1:0] group_request;
  logic [SLICES-1:0] group_flushed;
  logic [SLICES-1:0] fast_flushed;
  csl_complete_slot_t [SLICES-1:0] group_info;
  logic [SLICES-1:0][GroupSize-1:0] group_first;
  logic [SLICES-1:0] placed;
  logic [SLICES-1:0][SlotW-1:0] placed_slot;

  // Pick the lowest pending entry of each group, entry i in group i mod SLICES
  for (genvar k = 0; k < SLICES; k++) begin : g_group
    logic [GroupSize-1:0] pending;
    logic [ LQ_IDX_W-1:0] age;

    for (genvar j = 0; j < GroupSize; j++) begin : g_member
      assign pending[j] = pending_i[j*SLICES+k];
    end

    assign group_first[k] = pending & (~pending + GroupSize'(1));

    always_comb begin
      group_info[k] = '0;
      age = '0;
      for (int j = 0; j < GroupSize; j++) begin
        group_info[k] = group_info[k] |
            (info_i[j*SLICES+k] & {$bits(csl_complete_slot_t) {group_first[k][j]}});
        age = age | (age_i[j*SLICES+k] & {LQ_IDX_W{group_first[k][j]}});
      end
    end

    // Compare the pick's registered age with the flush point's distance, both from the head
    assign group_request[k] = |pending;
    assign group_flushed[k] = flush_valid_i && ({1'b0, age} >= flush_distance_i);
    assign fast_flushed[k]  = flush_valid_i && !lq_entry_older(fast_lq_id_i[k], flush_lq_id_i);
  end

  // Place the group picks on the slots that the check leaves free
  always_comb begin
    logic [SLICES-1:0] used;
    used = fast_valid_i;
    placed = '0;
    placed_slot = '0;
    for (int k = 0; k < SLICES; k++) begin
      for (int slot = 0; slot < SLICES; slot++) begin
        if (group_request[k] && !placed[k] && !used[slot]) begin
          placed[k] = 1'b1;
          placed_slot[k] = SlotW'(slot);
          used[slot] = 1'b1;
        end
      end
    end
  end

  // Place first, then drop a completion that the flush of this cycle removes.
  // The slot of a dropped completion stays empty, which keeps the flush
  // compare next to the port.
  always_comb begin
    for (int slot = 0; slot < SLICES; slot++) begin
      complete_o[slot] = '0;
      if (fast_valid_i[slot]) begin
        complete_o[slot] = fast_i[slot];
        complete_o[slot].valid = !fast_flushed[slot];
      end
      for (int k = 0; k < SLICES; k++) begin
        if (placed[k] && (placed_slot[k] == SlotW'(slot))) begin
          complete_o[slot] = group_info[k];
          complete_o[slot].valid = !group_flushed[k];
        end
      end
    end
  end

  for (genvar k = 0; k < SLICES; k++) begin : g_sent
    for (genvar j = 0; j < GroupSize; j++) begin : g_member
      assign sent_o[j*SLICES+k] = group_first[k][j] && placed[k];
    end
  end

  // Require whole groups
  if (Entries % SLICES != 0) begin : g_check_groups
    $error("lq_entries must be a multiple of the slice count");
  end

  // Assertions

`ifndef SYNTHESIS
  logic [SLICES-1:0] slot_valid;

  for (genvar k = 0; k < SLICES; k++) begin : g_slot_valid
    assign slot_valid[k] = complete_o[k].valid;
  end

  // Every placed completion fills one slot, and those that the flush removes leave it empty
  a_sent_per_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(sent_o) == $countones(placed));

  a_kept_per_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(
      placed & ~group_flushed
  ) + $countones(
      fast_valid_i & ~fast_flushed
  ) == $countones(
      slot_valid
  ));

  a_sent_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (sent_o & ~pending_i) == '0);
`endif

endmodule
