// Cassiar-LSU load queue completion slots

module csl_lq_complete
  import csl_pkg::*;
#(
    parameter int unsigned Entries = 160
) (
    // The assertions sample the clock and reset
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                             clk_i,
    input  logic                             rst_ni,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic               [ SLICES-1:0] fast_armed_i,
    input  logic               [ SLICES-1:0] fast_valid_i,
    input  csl_complete_slot_t [ SLICES-1:0] fast_i,
    input  logic               [Entries-1:0] pending_i,
    input  csl_complete_slot_t [Entries-1:0] info_i,
    output csl_complete_slot_t [ SLICES-1:0] complete_o,
    output logic               [Entries-1:0] sent_o
);

  localparam int unsigned GroupSize = Entries / SLICES;
  localparam int unsigned SlotW = $clog2(SLICES);

  logic [SLICES-1:0] group_request;
  csl_complete_slot_t [SLICES-1:0] group_info;
  logic [SLICES-1:0][GroupSize-1:0] group_first;
  logic [SLICES-1:0] placed;
  logic [SLICES-1:0][SlotW-1:0] placed_slot;

  // Pick the lowest pending entry of each group, entry i in group i mod SLICES
  for (genvar k = 0; k < SLICES; k++) begin : g_group
    logic [GroupSize-1:0] pending;

    for (genvar j = 0; j < GroupSize; j++) begin : g_member
      assign pending[j] = pending_i[j*SLICES+k];
    end

    assign group_first[k] = pending & (~pending + GroupSize'(1));

    always_comb begin
      group_info[k] = '0;
      for (int j = 0; j < GroupSize; j++) begin
        group_info[k] = group_info[k] |
            (info_i[j*SLICES+k] & {$bits(csl_complete_slot_t) {group_first[k][j]}});
      end
    end

    assign group_request[k] = |pending;
  end

  // Place the group picks on the slots that no armed check holds. A slot
  // held for a check that does not pass stays empty, which keeps the check
  // result off the placement.
  always_comb begin
    logic [SLICES-1:0] used;
    used = fast_armed_i;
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

  // Fill the slots. The flush of this cycle is not looked at, because a
  // completion that it removes is void at the port, and the entry is gone in
  // the next cycle.
  always_comb begin
    for (int slot = 0; slot < SLICES; slot++) begin
      complete_o[slot] = '0;
      if (fast_armed_i[slot]) begin
        complete_o[slot] = fast_i[slot];
        complete_o[slot].valid = fast_valid_i[slot];
      end
      for (int k = 0; k < SLICES; k++) begin
        if (placed[k] && (placed_slot[k] == SlotW'(slot))) begin
          complete_o[slot] = group_info[k];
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

  // Every placed completion and every passing check fills one slot of its own
  a_sent_per_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(sent_o) == $countones(placed));

  a_kept_per_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(
      placed
  ) + $countones(
      fast_valid_i
  ) == $countones(
      slot_valid
  ));

  a_fast_armed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (fast_valid_i & ~fast_armed_i) == '0);

  a_sent_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (sent_o & ~pending_i) == '0);
`endif

endmodule
