// Cassiar-LSU load queue pointers

module csl_lq_alloc
  import csl_pkg::*;
#(
    parameter int unsigned Entries = 160
) (
    input logic clk_i,
    // The assertions also sample the reset
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Dispatch
    input  logic                               dispatch_valid_i,
    input  csl_dispatch_t                      dispatch_i,
    output logic                               dispatch_ready_o,
    output logic                               dispatch_fire_o,
    output logic          [DISPATCH_WIDTH-1:0] slot_alloc_o,
    output lq_id_t        [DISPATCH_WIDTH-1:0] slot_id_o,

    // Retire and flush
    input  logic   [             2:0] commit_loads_i,
    input  logic                      flush_valid_i,
    input  lq_id_t                    flush_lq_id_i,
    output logic   [     Entries-1:0] from_head_o,
    output logic   [     Entries-1:0] head_onehot_o,
    output lq_id_t [COMMIT_LOADS-1:0] retire_id_o,
    output logic   [     Entries-1:0] retiring_o,
    output logic   [     Entries-1:0] flushed_o,

    // Entry occupancy, seen by the assertions only
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [Entries-1:0] valid_i
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned CountW = LQ_IDX_W + 1;
  localparam int unsigned AheadW = $clog2(DISPATCH_WIDTH);
  localparam int unsigned Sums = 2 * DISPATCH_WIDTH;
  localparam int unsigned CountValues = 2 ** $bits(commit_loads_i);

  typedef logic [LQ_IDX_W-1:0] lq_idx_t;
  typedef logic [CountW-1:0] count_t;
  typedef logic [Entries-1:0] entry_mask_t;

  function automatic lq_id_t lq_add(lq_id_t id, logic [2:0] amount);
    count_t sum;
    sum = {1'b0, id[LQ_IDX_W-1:0]} + CountW'(amount);
    if (sum >= CountW'(Entries)) begin
      return {~id[LQ_ID_W-1], LQ_IDX_W'(sum - CountW'(Entries))};
    end
    return {id[LQ_ID_W-1], sum[LQ_IDX_W-1:0]};
  endfunction

  function automatic count_t lq_distance(lq_id_t from, lq_id_t to);
    if (from[LQ_ID_W-1] == to[LQ_ID_W-1]) begin
      return CountW'(to[LQ_IDX_W-1:0]) - CountW'(from[LQ_IDX_W-1:0]);
    end
    return CountW'(to[LQ_IDX_W-1:0]) + CountW'(Entries) - CountW'(from[LQ_IDX_W-1:0]);
  endfunction

  lq_id_t head_q;
  lq_id_t head_d;
  lq_id_t [DISPATCH_WIDTH-1:0] tail_q;
  lq_id_t [DISPATCH_WIDTH-1:0] tail_d;
  lq_id_t [Sums-1:0] tail_sum;
  entry_mask_t from_head_q;
  entry_mask_t from_head_d;
  entry_mask_t [COMMIT_LOADS:0] from_head_after;
  entry_mask_t [CountValues-1:0] from_head_by_count;
  lq_idx_t [Entries-1:0] age_q;
  lq_idx_t [Entries-1:0] age_d;
  logic [DISPATCH_WIDTH-1:0][AheadW-1:0] ahead;
  logic [2:0] alloc_count;
  count_t used;
  count_t used_next;
  count_t flush_distance;
  logic ready_q;

  // Count the LQ operations ahead of each slot
  always_comb begin
    alloc_count = '0;
    for (int k = 0; k < DISPATCH_WIDTH; k++) begin
      slot_alloc_o[k] = dispatch_i.slot[k].valid &&
          (dispatch_i.slot[k].op inside {MEM_LOAD, MEM_LR, MEM_AMO});
      ahead[k] = AheadW'(alloc_count);
      alloc_count = alloc_count + 3'(slot_alloc_o[k]);
    end
  end

  // Pick each slot's id from the held tail+0 to tail+3
  for (genvar k = 0; k < DISPATCH_WIDTH; k++) begin : g_slot
    assign slot_id_o[k] = tail_q[ahead[k]];
  end

  assign dispatch_fire_o  = dispatch_valid_i && dispatch_ready_o;
  assign dispatch_ready_o = ready_q;

  // Mark the entries that retire in this cycle
  for (genvar j = 0; j < COMMIT_LOADS; j++) begin : g_retire_id
    assign retire_id_o[j] = lq_add(head_q, 3'(j));
  end

  always_comb begin
    retiring_o = '0;
    for (int j = 0; j < COMMIT_LOADS; j++) begin
      if (3'(j) < commit_loads_i) begin
        retiring_o[retire_id_o[j][LQ_IDX_W-1:0]] = 1'b1;
      end
    end
  end

  // Advance the head and the tail window
  for (genvar m = 0; m < Sums; m++) begin : g_sum
    if (m < DISPATCH_WIDTH) begin : g_held
      assign tail_sum[m] = tail_q[m];
    end else begin : g_next
      assign tail_sum[m] = lq_add(tail_q[DISPATCH_WIDTH-1], 3'(m - DISPATCH_WIDTH + 1));
    end
  end

  always_comb begin
    head_d = lq_add(head_q, commit_loads_i);
    for (int j = 0; j < DISPATCH_WIDTH; j++) begin
      if (flush_valid_i) begin
        tail_d[j] = lq_add(flush_lq_id_i, 3'(j));
      end else if (dispatch_fire_o) begin
        tail_d[j] = tail_sum[alloc_count+3'(j)];
      end else begin
        tail_d[j] = tail_q[j];
      end
    end
  end

  // Count the entries from the current head to the next tail. Entries that
  // retire in this cycle show as free one cycle later, which keeps the retire
  // count off the ready register.
  assign used = lq_distance(head_q, tail_q[0]);
  assign flush_distance = lq_distance(head_q, flush_lq_id_i);
  assign used_next = flush_valid_i ? flush_distance :
      used + (dispatch_fire_o ? CountW'(alloc_count) : '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q  <= '0;
      ready_q <= 1'b0;
      for (int j = 0; j < DISPATCH_WIDTH; j++) begin
        tail_q[j] <= lq_id_t'(j);
      end
    end else begin
      head_q  <= head_d;
      tail_q  <= tail_d;
      ready_q <= used_next <= CountW'(Entries - DISPATCH_WIDTH);
    end
  end

  // Keep the entries at and above the head index as a mask. The mask after
  // k retirements is the held mask moved up by k entries, or filled above
  // entry k when the head wraps, so the retire count only chooses one.
  assign from_head_after[0] = from_head_q;

  for (genvar k = 1; k <= COMMIT_LOADS; k++) begin : g_after
    logic wrap;

    assign wrap = !from_head_q[Entries-1-k];

    for (genvar i = 0; i < Entries; i++) begin : g_entry
      if (i < k) begin : g_low
        assign from_head_after[k][i] = wrap && from_head_q[i+Entries-k];
      end else begin : g_high
        assign from_head_after[k][i] = wrap || from_head_q[i-k];
      end
    end
  end

  // Select by the bits of the count, as a mux tree, to keep the load on
  // commit_i.loads low, because the redispatch take also waits for it.
  for (genvar c = 0; c < CountValues; c++) begin : g_count
    localparam int unsigned Steps = (c < COMMIT_LOADS) ? c : COMMIT_LOADS;
    assign from_head_by_count[c] = from_head_after[Steps];
  end

  assign from_head_d = from_head_by_count[commit_loads_i];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      from_head_q <= '1;
    end else begin
      from_head_q <= from_head_d;
    end
  end

  // Mark the head entry as the lowest bit of the mask
  for (genvar i = 0; i < Entries; i++) begin : g_head_onehot
    if (i == 0) begin : g_first
      assign head_onehot_o[i] = from_head_q[i];
    end else begin : g_rest
      assign head_onehot_o[i] = from_head_q[i] && !from_head_q[i-1];
    end
  end

  assign from_head_o = from_head_q;

  // Keep each entry's distance from the next head
  for (genvar i = 0; i < Entries; i++) begin : g_age
    always_comb begin
      if (age_q[i] >= lq_idx_t'(commit_loads_i)) begin
        age_d[i] = age_q[i] - lq_idx_t'(commit_loads_i);
      end else begin
        age_d[i] = lq_idx_t'(CountW'(age_q[i]) + CountW'(Entries) - CountW'(commit_loads_i));
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        age_q[i] <= lq_idx_t'(i);
      end else begin
        age_q[i] <= age_d[i];
      end
    end

    // Flush every entry at or past the flush point
    assign flushed_o[i] = flush_valid_i && (CountW'(age_q[i]) >= flush_distance);
  end

  // Assertions

`ifndef SYNTHESIS
  function automatic int unsigned count_valid(logic [Entries-1:0] valid);
    int unsigned total;
    total = 0;
    for (int i = 0; i < Entries; i++) begin
      total += int'(valid[i]);
    end
    return total;
  endfunction

  a_occupancy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (used <= CountW'(Entries)) && (int'(used) == count_valid(
      valid_i
  )));

  a_dispatch_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dispatch_fire_o |-> (used + CountW'(alloc_count) <= CountW'(Entries)));

  a_flush_in_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flush_valid_i |-> (flush_distance <= used));

  a_no_dispatch_in_flush :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(dispatch_valid_i && flush_valid_i));

  a_retire_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (commit_loads_i <= 3'(COMMIT_LOADS)) && (CountW'(commit_loads_i) <= used));

  // The held window and the ages follow the pointers
  for (genvar j = 1; j < DISPATCH_WIDTH; j++) begin : g_tail_check
    a_tail_window :
    assert property (@(posedge clk_i) disable iff (!rst_ni) tail_q[j] == lq_add(tail_q[0], 3'(j)));
  end

  // The head mask follows the head index
  for (genvar i = 0; i < Entries; i++) begin : g_from_head_check
    a_from_head :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        from_head_q[i] == (lq_idx_t'(i) >= head_q[LQ_IDX_W-1:0]));
  end

  for (genvar i = 0; i < Entries; i++) begin : g_age_check
    a_age :
    assert property (@(posedge clk_i) disable iff (!rst_ni) CountW'(age_q[i]) == ((lq_idx_t'(i) >=
        head_q[LQ_IDX_W-1:0]) ? CountW'(i) - CountW'(head_q[LQ_IDX_W-1:0]) :
        CountW'(i) + CountW'(Entries) - CountW'(head_q[LQ_IDX_W-1:0])));
  end
`endif

endmodule
