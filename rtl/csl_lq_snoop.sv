// Cassiar-LSU load queue probe search

module csl_lq_snoop
  import csl_pkg::*;
  import csl_lq_pkg::*;
#(
    parameter csl_cfg_t Cfg = CslCfgDefault
) (
    input logic clk_i,
    input logic rst_ni,

    // Probe, signalled by its bank two cycles after the probe's slot
    input logic  probe_valid_i,
    input line_t probe_line_i,

    // Ordering mode and the oldest open FENCE, AMO or acquire
    input logic   tso_i,
    input logic   hold_valid_i,
    input lq_id_t hold_lq_id_i,

    // Allocation
    input logic                               dispatch_fire_i,
    input csl_dispatch_t                      dispatch_i,
    input logic          [DISPATCH_WIDTH-1:0] slot_alloc_i,
    input lq_id_t        [DISPATCH_WIDTH-1:0] slot_id_i,

    // Slice results of cycle 4, with the one-hot entry of each
    input lq_result_t [SLICES-1:0]                     result_i,
    input logic       [SLICES-1:0][Cfg.lq_entries-1:0] result_select_i,
    // Only the translation outcome of the E3 record is used
    /* verilator lint_off UNUSEDSIGNAL */
    input csl_e3_t    [SLICES-1:0]                     e3_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Entry views
    input logic     [Cfg.lq_entries-1:0]               from_head_i,
    input logic     [Cfg.lq_entries-1:0]               valid_i,
    input lq_id_t   [Cfg.lq_entries-1:0]               id_i,
    input logic     [Cfg.lq_entries-1:0]               halted_i,
    input logic     [Cfg.lq_entries-1:0]               faulted_i,
    input logic     [Cfg.lq_entries-1:0][LQ_PARTS-1:0] done_i,
    input logic     [Cfg.lq_entries-1:0][LQ_PARTS-1:0] performed_i,
    input granule_t [Cfg.lq_entries-1:0][LQ_PARTS-1:0] granule_i,
    input logic     [Cfg.lq_entries-1:0]               flushed_i,
    input logic     [Cfg.lq_entries-1:0]               retire_i,

    // Squash causes
    output logic [Cfg.lq_entries-1:0] squash_o
);

  localparam int unsigned Entries = Cfg.lq_entries;

  typedef logic [Entries-1:0] entry_vector_t;

  // Set bit i when any bit below i is set
  function automatic entry_vector_t set_below(entry_vector_t bits);
    entry_vector_t below;
    below = bits << 1;
    for (int unsigned span = 1; span < Entries; span = span * 2) begin
      below = below | (below << span);
    end
    return below;
  endfunction

  // Per-entry records
  entry_vector_t tso_q;
  entry_vector_t load_q;
  logic [Entries-1:0][LQ_PARTS-1:0] known_q;

  // First step
  entry_vector_t open_any;
  entry_vector_t open_line;
  entry_vector_t older_any;
  entry_vector_t older_line;

  // First step, registered
  logic search_q;
  entry_vector_t hit_q;
  entry_vector_t strict_q;
  entry_vector_t hold_q;
  entry_vector_t older_any_q;
  entry_vector_t older_line_q;

  logic [SLICES-1:0] translated;

  for (genvar b = 0; b < SLICES; b++) begin : g_slice
    assign translated[b] = e3_i[b].tlb.hit && !e3_i[b].tlb.fault && !e3_i[b].uop.agu_fault;
  end

  for (genvar i = 0; i < Entries; i++) begin : g_entry
    logic alloc;
    logic alloc_load;
    logic [LQ_PARTS-1:0] known_d;
    logic [LQ_PARTS-1:0] on_line;
    logic [LQ_PARTS-1:0] open_part;
    logic hit;

    // Record the mode and kind at allocation
    always_comb begin
      alloc = 1'b0;
      alloc_load = 1'b0;
      for (int k = 0; k < DISPATCH_WIDTH; k++) begin
        if (dispatch_fire_i && slot_alloc_i[k] &&
            (slot_id_i[k][LQ_IDX_W-1:0] == LQ_IDX_W'(i))) begin
          alloc = 1'b1;
          alloc_load = dispatch_i.slot[k].op inside {MEM_LOAD, MEM_LR};
        end
      end
    end

    // Know the line of a part once a translated result is written for it
    always_comb begin
      known_d = known_q[i];
      for (int b = 0; b < SLICES; b++) begin
        if (result_i[b].valid && !result_i[b].is_return && result_select_i[b][i] &&
            (result_i[b].wrap == id_i[i][LQ_ID_W-1]) && valid_i[i] && !halted_i[i]) begin
          known_d[result_i[b].part] = translated[b];
        end
      end
      if (alloc) begin
        known_d = '0;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        tso_q[i]   <= 1'b0;
        load_q[i]  <= 1'b0;
        known_q[i] <= '0;
      end else begin
        if (alloc) begin
          tso_q[i]  <= tso_i;
          load_q[i] <= alloc_load;
        end
        known_q[i] <= known_d;
      end
    end

    // Compare with the probed line
    for (genvar p = 0; p < LQ_PARTS; p++) begin : g_part
      assign on_line[p]   = granule_i[i][p][PA_W-1:LINE_OFFSET_W] == probe_line_i;
      assign open_part[p] = valid_i[i] && load_q[i] && (halted_i[i] || !done_i[i][p]);
    end

    assign hit = |(performed_i[i] & on_line);
    assign open_any[i] = |open_part;
    assign open_line[i] = |(open_part & (~known_q[i] | on_line |{LQ_PARTS{faulted_i[i]}}));

    // Load the search registers in every cycle to keep the late search valid
    // off their enables. Only the cycle under search_q reads them.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        hit_q[i] <= 1'b0;
        strict_q[i] <= 1'b0;
        hold_q[i] <= 1'b0;
      end else begin
        hit_q[i] <= hit && !flushed_i[i] && !retire_i[i];
        strict_q[i] <= tso_q[i] || tso_i;
        hold_q[i] <= hold_valid_i && !lq_entry_older(id_i[i], hold_lq_id_i);
      end
    end
  end

  // Find the entries with an older open load, oldest first from the head. The
  // prefix runs before the register, from the head of the same cycle as the
  // open vectors, so the second step only gates it into the squash.
  assign older_any = from_head_i & set_below(
      open_any & from_head_i
  ) | ~from_head_i & (set_below(
      open_any
  ) | {Entries{|(open_any & from_head_i)}});
  assign older_line = from_head_i & set_below(
      open_line & from_head_i
  ) | ~from_head_i & (set_below(
      open_line
  ) | {Entries{|(open_line & from_head_i)}});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      search_q <= 1'b0;
      older_any_q <= '0;
      older_line_q <= '0;
    end else begin
      search_q <= probe_valid_i;
      older_any_q <= older_any;
      older_line_q <= older_line;
    end
  end

  // Squash performed loads of the line behind an open load or an open barrier.
  // A load that retires in the squash cycle is left out by the redispatch
  // pick, because the core has taken its commit decision before the request
  // can reach the port.
  assign squash_o = {Entries{search_q}} & valid_i & hit_q &
      (hold_q | (strict_q & older_any_q) | (~strict_q & older_line_q));

  // Assertions

`ifndef SYNTHESIS
  entry_vector_t open_any_q;
  entry_vector_t open_line_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_any_q  <= '0;
      open_line_q <= '0;
    end else begin
      open_any_q  <= open_any;
      open_line_q <= open_line;
    end
  end

  a_squash_reason :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (squash_o & ~hold_q) != '0 |-> (open_line_q | open_any_q) != '0);

  a_line_within_any :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (open_line_q & ~open_any_q) == '0);

  // Count a faulted load on every line, also one that faulted after translation
  entry_vector_t faulted_q;

  always_ff @(posedge clk_i) begin
    faulted_q <= valid_i & load_q & faulted_i;
  end

  a_fault_every_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni) search_q |-> (faulted_q & ~open_line_q) == '0);

  // Recompute each squash from the identifiers rather than the head
  always @(posedge clk_i) begin
    if (rst_ni && search_q) begin
      for (int i = 0; i < Entries; i++) begin
        logic expected;
        expected = 1'b0;
        for (int j = 0; j < Entries; j++) begin
          if (lq_older(id_i[j], id_i[i]) && (strict_q[i] ? open_any_q[j] : open_line_q[j])) begin
            expected = 1'b1;
          end
        end
        expected = valid_i[i] && hit_q[i] && (hold_q[i] || expected);
        a_squash_matches :
        assert (squash_o[i] == expected)
        else $error("probe squash of LQ entry %0d is %0b, expected %0b", i, squash_o[i], expected);
      end
    end
  end
`endif

endmodule
