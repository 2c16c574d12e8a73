// LQ probe search miter of the original and the mutant

module csl_lq_snoop_miter
  import csl_pkg::*;
  import csl_lq_pkg::*;
  import csl_lq_snoop_miter_pkg::*;
(
    input logic                        clk_i,
    input logic                        rst_ni,
    input logic                        dispatch_valid_i,
    input csl_dispatch_t               dispatch_i,
    input csl_e3_t        [SLICES-1:0] e3_i,
    input csl_e4_t        [SLICES-1:0] e4_i,
    input logic                        ssbd_i,
    input logic           [SLICES-1:0] release_valid_i,
    input logic           [SLICES-1:0] release_i,
    input logic           [SLICES-1:0] check_rsp_valid_i,
    input csl_check_rsp_t [SLICES-1:0] check_rsp_i,
    input logic           [SLICES-1:0] miss_rsp_valid_i,
    input csl_miss_rsp_t  [SLICES-1:0] miss_rsp_i,
    input logic           [SLICES-1:0] wake_valid_i,
    input csl_wake_t      [SLICES-1:0] wake_i,
    input logic                        mshr_freed_i,
    input logic                        walk_done_valid_i,
    input walk_id_t                    walk_done_id_i,
    input logic                        walk_done_fault_i,
    input logic                        walk_done_access_i,
    input sq_id_t                      visible_sq_id_i,
    input logic                        probe_valid_i,
    input line_t                       probe_line_i,
    input logic                        tso_i,
    input logic                        hold_valid_i,
    input lq_id_t                      hold_lq_id_i,
    input logic           [SLICES-1:0] replay_ready_i,
    input logic                        redispatch_ready_i,
    input logic           [       2:0] commit_loads_i,
    input logic                        flush_valid_i,
    input csl_flush_t                  flush_i,
    input csl_bank_map_e               bank_map_i,
    input logic                        replay_hold_i
);

  logic started_q = 1'b0;
  logic dispatch_ready;
  lq_id_t [DISPATCH_WIDTH-1:0] dispatch_lq_id;
  logic [SLICES-1:0] load_ok;
  logic [SLICES-1:0] replay_valid;
  csl_uop_t [SLICES-1:0] replay_uop;
  logic [SLICES-1:0] replay_wake;
  csl_complete_slot_t [SLICES-1:0] complete;
  logic redispatch_valid;
  csl_redispatch_t redispatch;
  logic [SLICES-1:0] order_valid;
  lq_id_t [SLICES-1:0] order_lq_id;
  sq_id_t [SLICES-1:0] order_sq_id;
  logic ev_order_violation;
  logic ev_redispatch;

  logic [Entries-1:0] allocated;
  logic [Entries-1:0] fresh_q;
  logic [Entries-1:0] valid_entries;
  logic [Entries-1:0] performed_any;
  snoop_state_t gold_state;
  snoop_state_t gate_state;
  logic [Entries-1:0] gate_squash;
  logic [Entries-1:0] gate_tso;
  logic [Entries-1:0] gate_strict;
  logic outputs_equal;
  logic state_equal;
  logic fresh_unused;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  // Original LQ, whose own probe search is the gold copy
  csl_lq #(
      .Cfg(MiterCfg)
  ) u_lq (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .dispatch_valid_i    (dispatch_valid_i),
      .dispatch_i          (dispatch_i),
      .dispatch_ready_o    (dispatch_ready),
      .dispatch_lq_id_o    (dispatch_lq_id),
      .e3_i                (e3_i),
      .e4_i                (e4_i),
      .ssbd_i              (ssbd_i),
      .release_valid_i     (release_valid_i),
      .release_i           (release_i),
      .load_ok_o           (load_ok),
      .check_rsp_valid_i   (check_rsp_valid_i),
      .check_rsp_i         (check_rsp_i),
      .miss_rsp_valid_i    (miss_rsp_valid_i),
      .miss_rsp_i          (miss_rsp_i),
      .wake_valid_i        (wake_valid_i),
      .wake_i              (wake_i),
      .mshr_freed_i        (mshr_freed_i),
      .walk_done_valid_i   (walk_done_valid_i),
      .walk_done_id_i      (walk_done_id_i),
      .walk_done_fault_i   (walk_done_fault_i),
      .walk_done_access_i  (walk_done_access_i),
      .visible_sq_id_i     (visible_sq_id_i),
      .probe_valid_i       (probe_valid_i),
      .probe_line_i        (probe_line_i),
      .tso_i               (tso_i),
      .hold_valid_i        (hold_valid_i),
      .hold_lq_id_i        (hold_lq_id_i),
      .replay_valid_o      (replay_valid),
      .replay_uop_o        (replay_uop),
      .replay_wake_o       (replay_wake),
      .replay_ready_i      (replay_ready_i),
      .complete_o          (complete),
      .redispatch_valid_o  (redispatch_valid),
      .redispatch_ready_i  (redispatch_ready_i),
      .redispatch_o        (redispatch),
      .commit_loads_i      (commit_loads_i),
      .flush_valid_i       (flush_valid_i),
      .flush_i             (flush_i),
      .order_valid_o       (order_valid),
      .order_lq_id_o       (order_lq_id),
      .order_sq_id_o       (order_sq_id),
      .ev_order_violation_o(ev_order_violation),
      .ev_redispatch_o     (ev_redispatch),
      .bank_map_i          (bank_map_i),
      .replay_hold_i       (replay_hold_i)
  );

  // Mutant probe search, fed with what the original sees
  csl_lq_snoop_gate u_gate (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .probe_valid_i  (u_lq.u_snoop.probe_valid_i),
      .probe_line_i   (u_lq.u_snoop.probe_line_i),
      .tso_i          (u_lq.u_snoop.tso_i),
      .hold_valid_i   (u_lq.u_snoop.hold_valid_i),
      .hold_lq_id_i   (u_lq.u_snoop.hold_lq_id_i),
      .dispatch_fire_i(u_lq.u_snoop.dispatch_fire_i),
      .dispatch_i     (u_lq.u_snoop.dispatch_i),
      .slot_alloc_i   (u_lq.u_snoop.slot_alloc_i),
      .slot_id_i      (u_lq.u_snoop.slot_id_i),
      .result_i       (u_lq.u_snoop.result_i),
      .result_select_i(u_lq.u_snoop.result_select_i),
      .e3_i           (u_lq.u_snoop.e3_i),
      .from_head_i    (u_lq.u_snoop.from_head_i),
      .valid_i        (u_lq.u_snoop.valid_i),
      .id_i           (u_lq.u_snoop.id_i),
      .halted_i       (u_lq.u_snoop.halted_i),
      .faulted_i      (u_lq.u_snoop.faulted_i),
      .done_i         (u_lq.u_snoop.done_i),
      .performed_i    (u_lq.u_snoop.performed_i),
      .granule_i      (u_lq.u_snoop.granule_i),
      .flushed_i      (u_lq.u_snoop.flushed_i),
      .retire_i       (u_lq.u_snoop.retire_i),
      .squash_o       (gate_squash),
      .state_o        (gate_state),
      .tso_o          (gate_tso),
      .strict_o       (gate_strict)
  );

  assign gold_state.load = u_lq.u_snoop.load_q;
  assign gold_state.known = u_lq.u_snoop.known_q;
  assign gold_state.search = u_lq.u_snoop.search_q;
  assign gold_state.hit = u_lq.u_snoop.hit_q;
  assign gold_state.older_any = u_lq.u_snoop.older_any_q;
  assign gold_state.older_line = u_lq.u_snoop.older_line_q;
  assign gold_state.hold = u_lq.u_snoop.hold_q;

  // Track the entries not allocated since reset
  always_comb begin
    allocated = '0;
    for (int i = 0; i < Entries; i++) begin
      for (int k = 0; k < DISPATCH_WIDTH; k++) begin
        if (u_lq.u_snoop.dispatch_fire_i && u_lq.u_snoop.slot_alloc_i[k] &&
            (u_lq.u_snoop.slot_id_i[k][LQ_IDX_W-1:0] == LQ_IDX_W'(i))) begin
          allocated[i] = 1'b1;
        end
      end
      valid_entries[i] = u_lq.u_snoop.valid_i[i];
      performed_any[i] = |u_lq.u_snoop.performed_i[i];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fresh_q <= '1;
    end else begin
      fresh_q <= fresh_q & ~allocated;
    end
  end

  // Start in reset
  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
  end

  // Prove the squash outputs equal with the invariants that make the proof
  // inductive: every probe search register but the mode bits equal, the mode
  // bits equal once the entry is allocated, the strict bits equal where a hit
  // was recorded, and no entry valid or performed before its first allocation
  assign outputs_equal = u_lq.u_snoop.squash_o == gate_squash;
  assign state_equal = (gold_state == gate_state) &&
      (((u_lq.u_snoop.tso_q ^ gate_tso) & ~fresh_q) == '0) &&
      (((u_lq.u_snoop.strict_q ^ gate_strict) & gold_state.hit) == '0);
  assign fresh_unused = ((valid_entries | performed_any) & fresh_q) == '0;

  always_comb begin
    assert (outputs_equal && state_equal && fresh_unused);
  end

endmodule
