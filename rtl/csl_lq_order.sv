// Cassiar-LSU load queue ordering search

module csl_lq_order
  import csl_pkg::*;
#(
    parameter int unsigned Entries = 160
) (
    // The assertions sample the clock and reset
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                                                    clk_i,
    input  logic                                                    rst_ni,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic              [ SLICES-1:0]                         store_valid_i,
    input  csl_store_search_t [ SLICES-1:0]                         store_i,
    input  logic              [Entries-1:0]                         wrap_i,
    input  logic              [Entries-1:0][1:0]                    performed_i,
    input  logic              [Entries-1:0][1:0][         PA_W-1:3] granule_i,
    input  logic              [Entries-1:0][1:0][GRANULE_BYTES-1:0] mask_i,
    input  logic              [ SLICES-1:0]                         load_valid_i,
    input  csl_check_req_t    [ SLICES-1:0]                         load_i,
    output logic              [Entries-1:0]                         violation_o,
    output logic                                                    any_o,
    output logic              [ SLICES-1:0]                         found_o,
    output lq_id_t            [ SLICES-1:0]                         found_lq_id_o
);

  logic [SLICES-1:0][ SLICES-1:0] load_match;
  logic [SLICES-1:0][Entries-1:0] store_hit;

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

  // Name one load found by each store, the lowest index winning
  for (genvar s = 0; s < SLICES; s++) begin : g_found
    always_comb begin
      found_lq_id_o[s] = '0;
      for (int i = Entries - 1; i >= 0; i--) begin
        if (store_hit[s][i]) begin
          found_lq_id_o[s] = {wrap_i[i], LQ_IDX_W'(i)};
        end
      end
    end

    assign found_o[s] = |store_hit[s];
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

  // Assertions

`ifndef SYNTHESIS
  a_needs_store :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (store_valid_i != '0) || (violation_o == '0));
`endif

endmodule
