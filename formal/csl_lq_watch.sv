// Load queue checks for the top-level simulations

module csl_lq_watch
  import csl_pkg::*;
#(
    parameter int unsigned Entries = 8
) (
    input logic clk_i,
    input logic rst_ni,

    // Dispatch, commit and flush of the core
    input logic                               dispatch_valid_i,
    input logic                               dispatch_ready_i,
    input csl_dispatch_t                      dispatch_i,
    input lq_id_t        [DISPATCH_WIDTH-1:0] dispatch_lq_id_i,
    input logic          [               2:0] commit_loads_i,
    input logic                               flush_valid_i,
    input csl_flush_t                         flush_i,

    // Entries and the completions the LQ sends
    input logic   [Entries-1:0] entry_valid_i,
    input logic   [ SLICES-1:0] fast_valid_i,
    input lq_id_t [ SLICES-1:0] fast_lq_id_i,
    input logic   [Entries-1:0] sent_i
);

  localparam int unsigned IndexW = $clog2(Entries);

  typedef logic [IndexW-1:0] index_t;

  // Advance an identifier by a count, wrapping at the queue size
  function automatic lq_id_t id_add(lq_id_t id, logic [2:0] amount);
    logic [LQ_IDX_W:0] sum;
    sum = {1'b0, id[LQ_IDX_W-1:0]} + (LQ_IDX_W + 1)'(amount);
    if (sum >= (LQ_IDX_W + 1)'(Entries)) begin
      return {~id[LQ_ID_W-1], LQ_IDX_W'(sum - (LQ_IDX_W + 1)'(Entries))};
    end
    return {id[LQ_ID_W-1], sum[LQ_IDX_W-1:0]};
  endfunction

  // Distance of an identifier from the head
  function automatic logic [LQ_IDX_W:0] position(lq_id_t id, lq_id_t head);
    logic [LQ_IDX_W:0] number;
    logic [LQ_IDX_W:0] first;
    number = (LQ_IDX_W + 1)'(id[LQ_IDX_W-1:0]) + (id[LQ_ID_W-1] ? (LQ_IDX_W + 1)'(Entries) : '0);
    first = (LQ_IDX_W + 1)'(head[LQ_IDX_W-1:0]) + (head[LQ_ID_W-1] ? (LQ_IDX_W + 1)'(Entries) : '0);
    return (number >= first) ? number - first : number + (LQ_IDX_W + 1)'(2 * Entries) - first;
  endfunction

  // Core model of the queue
  logic [Entries-1:0] live_q;
  lq_id_t [Entries-1:0] id_q;
  logic [Entries-1:0] completed_q;
  lq_id_t head_q;
  logic [Entries-1:0] allocate;
  logic [Entries-1:0] removed;
  logic [Entries-1:0] completes;
  logic [Entries-1:0] in_commit;

  always_comb begin
    allocate  = '0;
    removed   = '0;
    completes = sent_i;
    in_commit = '0;
    for (int k = 0; k < DISPATCH_WIDTH; k++) begin
      if (dispatch_valid_i && dispatch_ready_i && dispatch_i.slot[k].valid &&
          (dispatch_i.slot[k].op inside {MEM_LOAD, MEM_LR, MEM_AMO})) begin
        allocate[index_t'(dispatch_lq_id_i[k])] = 1'b1;
      end
    end
    for (int j = 0; j < COMMIT_LOADS; j++) begin
      if (3'(j) < commit_loads_i) begin
        in_commit[index_t'(id_add(head_q, 3'(j)))] = 1'b1;
      end
    end
    for (int i = 0; i < Entries; i++) begin
      removed[i] = in_commit[i] || (flush_valid_i && live_q[i] &&
                                    (position(id_q[i], head_q) >= position(flush_i.lq_id, head_q)));
    end
    for (int b = 0; b < SLICES; b++) begin
      if (fast_valid_i[b]) begin
        completes[index_t'(fast_lq_id_i[b])] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= '0;
      completed_q <= '0;
      head_q <= '0;
    end else begin
      head_q <= id_add(head_q, commit_loads_i);
      for (int i = 0; i < Entries; i++) begin
        if (completes[i]) begin
          completed_q[i] <= 1'b1;
        end
        if (removed[i]) begin
          live_q[i] <= 1'b0;
        end
        if (allocate[i]) begin
          live_q[i] <= 1'b1;
          completed_q[i] <= 1'b0;
        end
      end
      for (int k = 0; k < DISPATCH_WIDTH; k++) begin
        if (allocate[index_t'(dispatch_lq_id_i[k])]) begin
          id_q[index_t'(dispatch_lq_id_i[k])] <= dispatch_lq_id_i[k];
        end
      end
    end
  end

  // Complete a load once
  for (genvar i = 0; i < Entries; i++) begin : g_entry
    a_lq_complete_once :
    assert property (@(posedge clk_i) disable iff (!rst_ni) completes[i] |-> !completed_q[i])
    else $error("LQ entry %0d completed twice", i);

    // Keep every entry older than the flush
    a_lq_flush_keeps_older :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        live_q[i] && !removed[i] |=> entry_valid_i[i])
    else $error("LQ entry %0d lost without commit or flush", i);
  end

  // Never hand out an entry in use
  a_lq_allocate_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (allocate & live_q & ~removed) == '0)
  else $error("LQ entry handed out while in use");

endmodule

bind csl_lq csl_lq_watch #(
    .Entries(Cfg.lq_entries)
) u_lq_watch (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .dispatch_valid_i(dispatch_valid_i),
    .dispatch_ready_i(dispatch_ready_o),
    .dispatch_i      (dispatch_i),
    .dispatch_lq_id_i(dispatch_lq_id_o),
    .commit_loads_i  (commit_loads_i),
    .flush_valid_i   (flush_valid_i),
    .flush_i         (flush_i),
    .entry_valid_i   (entry_valid),
    .fast_valid_i    (fast_valid),
    .fast_lq_id_i    (fast_lq_id),
    .sent_i          (completion_sent)
);
