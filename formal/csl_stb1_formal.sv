// STB1 forwarding proof harness

module csl_stb1_formal
  import csl_pkg::*;
#(
    parameter csl_cfg_t Cfg = CslCfgFormal,
    localparam int unsigned SpaceW = 2,
    localparam int unsigned IdW = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // Store part in E2 and its translation in E3
    input logic                     alloc_valid_i,
    input logic [       SpaceW-1:0] alloc_va_i,
    input logic [GRANULE_BYTES-1:0] alloc_mask_i,
    input logic [          IdW-1:0] alloc_sq_id_i,
    input logic                     alloc_upper_i,
    input logic                     translate_ok_i,
    input logic [       SpaceW-1:0] translate_pa_i,

    // Load part in E2 and its PA in E3
    input logic              search_valid_i,
    input logic [SpaceW-1:0] search_va_i,
    input logic [SpaceW-1:0] load_pa_i,

    // Invalidation
    input logic           leave_valid_i,
    input logic [IdW-1:0] leave_sq_id_i,
    input logic           flush_valid_i,
    input logic [IdW-1:0] flush_sq_id_i,
    input logic           purge_all_i
);

  localparam int unsigned Entries = Cfg.stb1_entries;
  localparam int unsigned VaGranuleW = XLEN - 3;
  localparam int unsigned PaGranuleW = PA_W - 3;

  logic [GRANULE_BYTES-1:0][7:0] alloc_data;
  csl_fwd_t fwd;
  logic [GRANULE_BYTES-1:0][7:0] fwd_data;

  // Store the SQ id in every data byte, so a forwarded byte names its store
  always_comb begin
    for (int b = 0; b < GRANULE_BYTES; b++) begin
      alloc_data[b] = 8'(alloc_sq_id_i);
    end
  end

  csl_stb1 #(
      .Cfg(Cfg)
  ) u_stb1 (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .alloc_valid_i (alloc_valid_i),
      .alloc_va_i    (VaGranuleW'(alloc_va_i)),
      .alloc_mask_i  (alloc_mask_i),
      .alloc_data_i  (alloc_data),
      .alloc_sq_id_i (sq_id_t'(alloc_sq_id_i)),
      .alloc_upper_i (alloc_upper_i),
      .translate_ok_i(translate_ok_i),
      .translate_pa_i(PaGranuleW'(translate_pa_i)),
      .search_valid_i(search_valid_i),
      .search_va_i   (VaGranuleW'(search_va_i)),
      .load_pa_i     (PaGranuleW'(load_pa_i)),
      .fwd_o         (fwd),
      .fwd_data_o    (fwd_data),
      .leave_valid_i (leave_valid_i),
      .leave_sq_id_i (sq_id_t'(leave_sq_id_i)),
      .flush_valid_i (flush_valid_i),
      .flush_sq_id_i (sq_id_t'(flush_sq_id_i)),
      .purge_all_i   (purge_all_i)
  );

  // Follow the latest allocation of each store part, by SQ id and VA granule, and the search
  // in flight
  localparam int unsigned Ids = 1 << IdW;
  localparam int unsigned Spaces = 1 << SpaceW;

  logic [Ids-1:0][Spaces-1:0][GRANULE_BYTES-1:0] part_mask_q;
  logic [Ids-1:0][Spaces-1:0][SpaceW-1:0] part_pa_q;
  logic [Ids-1:0][Spaces-1:0] part_translated_q;
  logic last_alloc_q;
  logic [IdW-1:0] last_id_q;
  logic [SpaceW-1:0] last_va_q;
  logic [SpaceW-1:0] search_va_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      part_translated_q <= '0;
      last_alloc_q <= 1'b0;
      last_id_q <= '0;
      last_va_q <= '0;
    end else begin
      last_alloc_q <= alloc_valid_i;
      last_id_q <= alloc_sq_id_i;
      last_va_q <= alloc_va_i;
      if (last_alloc_q) begin
        part_translated_q[last_id_q][last_va_q] <= translate_ok_i;
      end
      if (alloc_valid_i) begin
        part_translated_q[alloc_sq_id_i][alloc_va_i] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    search_va_q <= search_va_i;
    if (alloc_valid_i) begin
      part_mask_q[alloc_sq_id_i][alloc_va_i] <= alloc_mask_i;
    end
    if (last_alloc_q && !(alloc_valid_i && (alloc_sq_id_i == last_id_q) &&
                          (alloc_va_i == last_va_q))) begin
      part_pa_q[last_id_q][last_va_q] <= translate_pa_i;
    end
  end

  // Track the store parts that STB1 may still hold: from their allocation until their
  // translation fails or a flush, a purge or their write-out removes them. A part that the bank
  // marked as an upper part outlives the first write-out of its SQ id, whether or not its lower
  // part is held.
  logic [Ids-1:0][Spaces-1:0] part_held_q;
  logic [Ids-1:0][Spaces-1:0] part_upper_q;
  logic [Ids-1:0][Spaces-1:0] part_left_q;

  function automatic logic removed(int id);
    return purge_all_i || (flush_valid_i && !sq_entry_older(sq_id_t'(id), sq_id_t'(flush_sq_id_i)));
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      part_held_q  <= '0;
      part_upper_q <= '0;
      part_left_q  <= '0;
    end else begin
      for (int id = 0; id < Ids; id++) begin
        for (int va = 0; va < Spaces; va++) begin
          if (leave_valid_i && (leave_sq_id_i == IdW'(id))) begin
            if (part_upper_q[id][va] && !part_left_q[id][va]) begin
              part_left_q[id][va] <= 1'b1;
            end else begin
              part_held_q[id][va] <= 1'b0;
            end
          end
          if (removed(
                  id
              ) || (last_alloc_q && !translate_ok_i && (last_id_q == IdW'(id)) &&
                    (last_va_q == SpaceW'(va)))) begin
            part_held_q[id][va] <= 1'b0;
          end
        end
      end
      if (alloc_valid_i && !removed(
              int'(alloc_sq_id_i)
          ) && !(leave_valid_i && (leave_sq_id_i == alloc_sq_id_i))) begin
        part_held_q[alloc_sq_id_i][alloc_va_i] <= 1'b1;
      end
      if (alloc_valid_i) begin
        part_upper_q[alloc_sq_id_i][alloc_va_i] <= alloc_upper_i;
        part_left_q[alloc_sq_id_i][alloc_va_i]  <= 1'b0;
      end
    end
  end

  // Entry views for the helper invariants
  logic [Entries-1:0] entry_valid;
  logic [Entries-1:0][GRANULE_BYTES-1:0][7:0] entry_data;
  sq_id_t [Entries-1:0] entry_sq_id;
  logic [GRANULE_BYTES-1:0] found;
  sq_id_t [GRANULE_BYTES-1:0] found_sq_id;
  logic [GRANULE_BYTES-1:0][7:0] found_data;

  logic [Entries-1:0] entry_translated;
  logic [Entries-1:0][VaGranuleW-1:0] entry_va;
  logic [Entries-1:0][PaGranuleW-1:0] entry_pa;
  logic [Entries-1:0][GRANULE_BYTES-1:0] entry_mask;
  logic [Entries-1:0] entry_known;
  logic [Entries-1:0] entry_unique;
  logic [GRANULE_BYTES-1:0][$clog2(Entries)-1:0] found_idx;
  logic [GRANULE_BYTES-1:0] found_known;
  logic last_valid;
  logic [$clog2(Entries)-1:0] last_idx;

  for (genvar i = 0; i < Entries; i++) begin : g_entry
    assign entry_valid[i] = u_stb1.valid_q[i];
    assign entry_translated[i] = u_stb1.translated_q[i];
    assign entry_data[i] = u_stb1.data_q[i];
    assign entry_sq_id[i] = u_stb1.sq_id_q[i];
    assign entry_va[i] = u_stb1.va_q[i];
    assign entry_pa[i] = u_stb1.pa_q[i];
    assign entry_mask[i] = u_stb1.mask_q[i];
  end
  assign found = u_stb1.found_q;
  assign found_sq_id = u_stb1.found_sq_id_q;
  assign found_data = u_stb1.found_data_q;
  assign found_idx = u_stb1.found_idx_q;
  assign last_valid = u_stb1.last_valid_q;
  assign last_idx = u_stb1.last_idx_q;

  // Match an entry against the record of its store part
  function automatic logic entry_matches(int i, logic held);
    logic [IdW-1:0] id;
    logic [SpaceW-1:0] va;
    id = entry_sq_id[i][IdW-1:0];
    va = entry_va[i][SpaceW-1:0];
    return (entry_sq_id[i][SQ_ID_W-1:IdW] == '0) && (entry_va[i][VaGranuleW-1:SpaceW] == '0) &&
        (held || part_held_q[id][va]) && (part_mask_q[id][va] == entry_mask[i]) &&
        (!entry_translated[i] || (part_translated_q[id][va] &&
        (entry_pa[i] == PaGranuleW'(part_pa_q[id][va]))));
  endfunction

  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      entry_known[i]  = entry_matches(i, 1'b0);
      entry_unique[i] = 1'b1;
      for (int j = 0; j < Entries; j++) begin
        if ((j != i) && entry_valid[j] && (entry_sq_id[j] == entry_sq_id[i]) &&
            (entry_va[j] == entry_va[i])) begin
          entry_unique[i] = 1'b0;
        end
      end
    end
    for (int b = 0; b < GRANULE_BYTES; b++) begin
      found_known[b] = (entry_sq_id[found_idx[b]] == found_sq_id[b]) &&
          (entry_va[found_idx[b]] == VaGranuleW'(search_va_q)) && entry_mask[found_idx[b]][b] &&
          entry_matches(int'(found_idx[b]), 1'b1);
    end
  end

  // Environment
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  assume property (@(posedge clk_i) started_q || !rst_ni);
  assume property (@(posedge clk_i) !started_q || rst_ni);

  // One E2 slot a cycle
  assume property (@(posedge clk_i) !(alloc_valid_i && search_valid_i));

  // Mark no upper part at the start of a line, because its lower part lies in another bank
  assume property (@(posedge clk_i) !alloc_upper_i || (alloc_va_i != '0));

  // Properties
`ifdef FORMAL
  for (genvar b = 0; b < GRANULE_BYTES; b++) begin : g_byte
    // Forward a byte only with the SQ id of the store that wrote it
    p_stb1_pairs :
    assert property (@(posedge clk_i) !rst_ni || !fwd.stb1[b] || (fwd_data[b] == 8'(fwd.sq_id[b])));

    // Forward a byte only from a translated store that covers it at the load's PA
    p_stb1_covers :
    assert property (@(posedge clk_i) !rst_ni || !fwd.stb1[b] ||
        ((fwd.sq_id[b][SQ_ID_W-1:IdW] == '0) &&
        part_translated_q[fwd.sq_id[b][IdW-1:0]][search_va_q] &&
        part_mask_q[fwd.sq_id[b][IdW-1:0]][search_va_q][b] &&
        (part_pa_q[fwd.sq_id[b][IdW-1:0]][search_va_q] == load_pa_i)));

    // Helpers for the induction: entries and the search register keep the pairing
    h_found_pairs :
    assert property (@(posedge clk_i) !rst_ni || !found[b] ||
        (found_data[b] == 8'(found_sq_id[b])));
    h_found_known :
    assert property (@(posedge clk_i) !rst_ni || !found[b] || found_known[b]);
    for (genvar i = 0; i < Entries; i++) begin : g_entry_pairs
      h_entry_pairs :
      assert property (@(posedge clk_i) !rst_ni || !entry_valid[i] ||
          (entry_data[i][b] == 8'(entry_sq_id[i])));
    end
  end
  for (genvar i = 0; i < Entries; i++) begin : g_entry_known
    h_entry_known :
    assert property (@(posedge clk_i) !rst_ni || !entry_valid[i] || (entry_known[i] &&
        entry_unique[i]));
  end
  h_last :
  assert property (@(posedge clk_i) !rst_ni || !last_valid || (last_alloc_q && entry_valid[last_idx] &&
      (entry_sq_id[last_idx] == sq_id_t'(last_id_q)) &&
      (entry_va[last_idx] == VaGranuleW'(last_va_q)) && !entry_translated[last_idx]));
`else
  for (genvar b = 0; b < GRANULE_BYTES; b++) begin : g_byte
    p_stb1_pairs :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      fwd.stb1[b] |-> fwd_data[b] == 8'(fwd.sq_id[b]));

    p_stb1_covers :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      fwd.stb1[b] |-> (fwd.sq_id[b][SQ_ID_W-1:IdW] == '0) &&
        part_translated_q[fwd.sq_id[b][IdW-1:0]][search_va_q] &&
        part_mask_q[fwd.sq_id[b][IdW-1:0]][search_va_q][b] &&
        (part_pa_q[fwd.sq_id[b][IdW-1:0]][search_va_q] == load_pa_i));
  end
`endif

endmodule
