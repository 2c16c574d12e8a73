// Cassiar-LSU load queue ordering search

module csl_lq_order
  import csl_pkg::*;
#(
    parameter int unsigned Entries = 160
) (
    input  logic                                                    clk_i,
    input  logic                                                    rst_ni,
    input  logic              [ SLICES-1:0]                         store_valid_i,
    input  csl_store_search_t [ SLICES-1:0]                         store_i,
    input  logic              [Entries-1:0]                         wrap_i,
    input  logic              [Entries-1:0][1:0]                    performed_i,
    input  logic              [Entries-1:0][1:0][         PA_W-1:3] granule_i,
    input  logic              [Entries-1:0][1:0][GRANULE_BYTES-1:0] mask_i,
    input  logic              [ SLICES-1:0]                         load_valid_i,
    input  csl_check_req_t    [ SLICES-1:0]                         load_i,
    input  logic                                                    flush_valid_i,
    input  lq_id_t                                                  flush_lq_id_i,
    output logic              [Entries-1:0]                         violation_o,
    output logic                                                    any_o,
    output logic              [ SLICES-1:0]                         found_o,
    output lq_id_t            [ SLICES-1:0]                         found_lq_id_o,
    output sq_id_t            [ SLICES-1:0]                         found_sq_id_o
);

  localparam int unsigned GroupSize = 16;
  localparam int unsigned OffsetW = $clog2(GroupSize);
  localparam int unsigned Groups = (Entries + GroupSize - 1) / GroupSize;

  typedef logic [OffsetW-1:0] offset_t;

  logic [SLICES-1:0][SLICES-1:0] load_match;
  logic [SLICES-1:0][Entries-1:0] store_hit;
  logic [Entries-1:0] removed;

  // Search performed parts of younger entries
  for (genvar i = 0; i < Entries; i++) begin : g_entry
    lq_id_t id;
    logic [SLICES-1:0] store_match;
    logic [SLICES-1:0] load_hit;

    assign id = {wrap_i[i], LQ_IDX_W'(i)};

    for (genvar s = 0; s < SLICES; s++) begin : g_store
      logic [1:0] part_match;

      for (genvar p = 0; p < 2; p++) begin : g_part
        assign part_match[p] = performed_i[i][p] && (granule_i[i][p] == store_i[s].granule) &&
            |(mask_i[i][p] & store_i[s].mask);
      end

      assign store_match[s] = store_valid_i[s] && !lq_entry_older(
          id, store_i[s].lq_id
      ) && |part_match;
    end

    // Add parts that perform in this cycle
    for (genvar l = 0; l < SLICES; l++) begin : g_load
      assign load_hit[l] = |load_match[l] && (load_i[l].lq_id[LQ_IDX_W-1:0] == LQ_IDX_W'(i));
    end

    assign violation_o[i] = |store_match || |load_hit;

    for (genvar s = 0; s < SLICES; s++) begin : g_store_hit
      logic [SLICES-1:0] load_pair;

      for (genvar l = 0; l < SLICES; l++) begin : g_load
        assign load_pair[l] = load_match[l][s] && (load_i[l].lq_id[LQ_IDX_W-1:0] == LQ_IDX_W'(i));
      end

      assign store_hit[s][i] = store_match[s] || |load_pair;
    end
  end

  // Compare stores with parts performing now
  for (genvar l = 0; l < SLICES; l++) begin : g_load_match
    for (genvar s = 0; s < SLICES; s++) begin : g_store
      assign load_match[l][s] = load_valid_i[l] && store_valid_i[s] && !lq_entry_older(
          load_i[l].lq_id, store_i[s].lq_id
      ) && (load_i[l].granule == store_i[s].granule) && |(load_i[l].mask & store_i[s].mask);
    end
  end

  assign any_o = |violation_o;

  // Mark the entries that the flush of this cycle removes. The index of an
  // entry is a constant, so each mark is a compare of the flush index with a
  // constant and the wrap bits, which is shorter than the LQ's distance from
  // the head and keeps the pick below within the cycle.
  for (genvar i = 0; i < Entries; i++) begin : g_removed
    logic at_or_above;

    assign at_or_above = LQ_IDX_W'(i) >= flush_lq_id_i[LQ_IDX_W-1:0];
    assign removed[i] = flush_valid_i &&
        ((wrap_i[i] == flush_lq_id_i[LQ_ID_W-1]) ? at_or_above : !at_or_above);
  end

  // Name one load found by each store, the lowest index winning. The pick is
  // split at groups of 16 entries, so the report leaves one cycle after the
  // search.
  for (genvar s = 0; s < SLICES; s++) begin : g_found
    logic [Groups-1:0] group_valid_q;
    offset_t [Groups-1:0] group_offset_q;
    logic [Groups-1:0] group_wrap_q;
    sq_id_t sq_id_q;
    logic [Groups-1:0] group_first;

    // Pick the lowest live hit of each group
    for (genvar g = 0; g < Groups; g++) begin : g_group
      logic [GroupSize-1:0] hit;
      logic [GroupSize-1:0] wrap;
      logic [GroupSize-1:0] first;
      offset_t offset;

      for (genvar k = 0; k < GroupSize; k++) begin : g_member
        if (g * GroupSize + k < Entries) begin : g_live
          assign hit[k]  = store_hit[s][g*GroupSize+k] && !removed[g*GroupSize+k];
          assign wrap[k] = wrap_i[g*GroupSize+k];
        end else begin : g_pad
          assign hit[k]  = 1'b0;
          assign wrap[k] = 1'b0;
        end
      end

      assign first = hit & (~hit + GroupSize'(1));

      always_comb begin
        offset = '0;
        for (int k = 0; k < GroupSize; k++) begin
          offset = offset | (first[k] ? OffsetW'(k) : '0);
        end
      end

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          group_valid_q[g] <= 1'b0;
        end else begin
          group_valid_q[g] <= |hit;
        end
      end

      always_ff @(posedge clk_i) begin
        group_offset_q[g] <= offset;
        group_wrap_q[g]   <= |(first & wrap);
      end
    end

    always_ff @(posedge clk_i) begin
      sq_id_q <= store_i[s].sq_id;
    end

    // Pick the lowest group in the next cycle
    assign group_first = group_valid_q & (~group_valid_q + Groups'(1));

    always_comb begin
      found_lq_id_o[s] = '0;
      for (int g = 0; g < Groups; g++) begin
        found_lq_id_o[s] = found_lq_id_o[s] | (group_first[g] ? {
          group_wrap_q[g], LQ_IDX_W'(g * GroupSize) | LQ_IDX_W'(group_offset_q[g])
        } : '0);
      end
    end

    assign found_o[s] = |group_valid_q;
    assign found_sq_id_o[s] = sq_id_q;
  end

  // Assertions

`ifndef SYNTHESIS
  a_needs_store :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (store_valid_i != '0) || (violation_o == '0));

  for (genvar s = 0; s < SLICES; s++) begin : g_found_check
    a_found_needs_store :
    assert property (@(posedge clk_i) disable iff (!rst_ni) found_o[s] |-> $past(store_valid_i[s]));
  end
`endif

endmodule
