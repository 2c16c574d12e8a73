// Load completion checks for the top-level simulations

module csl_load_watch
  import csl_pkg::*;
#(
    parameter int unsigned Entries = 8
) (
    input logic clk_i,
    input logic rst_ni,

    // Slice results and check answers
    input csl_e3_t        [SLICES-1:0] e3_i,
    input logic           [SLICES-1:0] check_rsp_valid_i,
    input csl_check_rsp_t [SLICES-1:0] check_rsp_i,

    // Entries and the completions the LQ sends
    input logic               [Entries-1:0] entry_valid_i,
    input logic               [ SLICES-1:0] fast_valid_i,
    input lq_id_t             [ SLICES-1:0] fast_lq_id_i,
    input logic               [Entries-1:0] sent_i,
    input csl_complete_slot_t [Entries-1:0] sent_info_i
);

  localparam int unsigned Stages = 3;
  localparam int unsigned IndexW = $clog2(Entries);

  typedef logic [IndexW-1:0] index_t;

  // Follow each access that read the cache to its check answer three cycles later
  logic [SLICES-1:0][Stages-1:0] follow_q;
  lq_id_t [SLICES-1:0][Stages-1:0] follow_id_q;
  logic [SLICES-1:0][Stages-1:0] follow_part_q;
  logic [SLICES-1:0] access;
  logic [SLICES-1:0] read;

  for (genvar b = 0; b < SLICES; b++) begin : g_access
    assign access[b] = e3_i[b].valid && (e3_i[b].uop.kind == UOP_LOAD);
    assign read[b] = access[b] && e3_i[b].tlb.hit && !e3_i[b].tlb.fault && !e3_i[b].uop.agu_fault &&
        e3_i[b].hit;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      follow_q <= '0;
    end else begin
      for (int b = 0; b < SLICES; b++) begin
        follow_q[b] <= {follow_q[b][Stages-2:0], read[b]};
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int b = 0; b < SLICES; b++) begin
      follow_id_q[b]   <= {follow_id_q[b][Stages-2:0], e3_i[b].uop.lq_id};
      follow_part_q[b] <= {follow_part_q[b][Stages-2:0], e3_i[b].uop.part};
    end
  end

  // Record, per part, whether its latest access passed its check
  logic [Entries-1:0][1:0] passed_q;
  logic [Entries-1:0][1:0] passed_now;
  logic [Entries-1:0] split_q;

  always_comb begin
    passed_now = passed_q;
    for (int b = 0; b < SLICES; b++) begin
      if (follow_q[b][Stages-1] && check_rsp_valid_i[b] && check_rsp_i[b].pass &&
          (check_rsp_i[b].lq_id == follow_id_q[b][Stages-1])) begin
        passed_now[index_t'(follow_id_q[b][Stages-1])][follow_part_q[b][Stages-1]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      passed_q <= '0;
      split_q  <= '0;
    end else begin
      passed_q <= passed_now;
      for (int b = 0; b < SLICES; b++) begin
        if (access[b]) begin
          passed_q[index_t'(e3_i[b].uop.lq_id)][e3_i[b].uop.part] <= 1'b0;
          split_q[index_t'(e3_i[b].uop.lq_id)] <= e3_i[b].uop.split;
        end
      end
      for (int i = 0; i < Entries; i++) begin
        if (!entry_valid_i[i]) begin
          passed_q[i] <= '0;
        end
      end
    end
  end

  // Name the entries whose every part passed. The assertions index this vector, because a function
  // that read the registers itself would see their values after the clock edge.
  logic [Entries-1:0] checked;

  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      checked[i] = passed_now[i][0] && (!split_q[i] || passed_now[i][1]);
    end
  end

  // Complete a load only when every part read the cache and passed its check
  for (genvar b = 0; b < SLICES; b++) begin : g_fast
    a_watch_fast_checked :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        fast_valid_i[b] |-> checked[index_t'(fast_lq_id_i[b])]);
  end

  for (genvar i = 0; i < Entries; i++) begin : g_sent
    a_watch_sent_checked :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      sent_i[i] && !sent_info_i[i].exception |-> checked[i]);
  end

endmodule

bind csl_lq csl_load_watch #(
    .Entries(Cfg.lq_entries)
) u_load_watch (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .e3_i             (e3_i),
    .check_rsp_valid_i(check_rsp_valid_i),
    .check_rsp_i      (check_rsp_i),
    .entry_valid_i    (entry_valid),
    .fast_valid_i     (fast_valid),
    .fast_lq_id_i     (fast_lq_id),
    .sent_i           (completion_sent),
    .sent_info_i      (completion_info)
);
