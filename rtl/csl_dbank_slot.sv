// Bank slot sources and E2 selection

module csl_dbank_slot
  import csl_pkg::*;
  import csl_dbank_pkg::*;
#(
    parameter csl_cfg_t Cfg = CslCfgDefault,
    localparam int unsigned IdxW = (Cfg.wb_entries > 1) ? $clog2(Cfg.wb_entries) : 1,
    localparam int unsigned TagLsb = PAGE_OFFSET_W - LINE_OFFSET_W
) (
    input logic clk_i,
    // The assertions also sample the reset
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Slot sources
    output logic     slot_allow_o,
    input  logic     e1_valid_i,
    input  csl_uop_t e1_uop_i,
    input  logic     reroute_valid_i,
    input  csl_uop_t reroute_uop_i,
    output logic     reroute_pop_o,
    input  logic     lq_replay_valid_i,
    input  csl_uop_t lq_replay_uop_i,
    input  logic     lq_replay_wake_i,
    output logic     lq_replay_ready_o,
    input  logic     sq_replay_valid_i,
    input  csl_uop_t sq_replay_uop_i,
    output logic     sq_replay_ready_o,

    // Fills and probes
    input  logic                   fill_valid_i,
    input  line_t                  fill_line_i,
    input  logic       [SET_W-1:0] fill_set_i,
    input  logic                   probe_valid_i,
    input  csl_probe_t             probe_i,
    output logic                   probe_ready_o,

    // Write-buffer update job
    input  logic             job_valid_i,
    input  logic             job_look_i,
    input  logic             job_forced_i,
    input  logic [ IdxW-1:0] job_idx_i,
    input  logic [SET_W-1:0] job_set_i,
    input  logic [TAG_W-1:0] job_tag_i,
    output logic             job_grant_o,

    // Bank map of the bank, flush and fence
    input csl_bank_map_e bank_map_i,
    input logic          flush_valid_i,
    input csl_flush_t    flush_i,
    input logic          fence_freeze_i,
    input logic          fence_clear_i,

    // Partner bank of a replicated pair
    input  logic pair_active_i,
    input  logic partner_fill_ok_i,
    input  logic partner_probe_ok_i,
    input  logic partner_sq_ok_i,
    output logic fill_ok_o,
    output logic probe_ok_o,
    output logic sq_ok_o,

    // E2 register now and its next value
    input  slot_op_e             e2_op_i,
    input  logic     [SET_W-1:0] e2_set_i,
    input  logic     [TAG_W-1:0] e2_tag_i,
    input  logic     [ IdxW-1:0] e2_idx_i,
    input  csl_uop_t             e2_uop_i,
    output slot_op_e             next_op_o,
    output logic     [SET_W-1:0] next_set_o,
    output logic     [TAG_W-1:0] next_tag_o,
    output logic     [ IdxW-1:0] next_idx_o,
    output csl_uop_t             next_uop_o,
    output logic                 running_o
);

  // Address banks of the map in force
  int unsigned map_count;

  assign map_count = map_banks(Cfg, bank_map_i);

  // Requests
  logic  write_slot;
  logic  fill_request;
  logic  probe_request;
  logic  probe_held;
  logic  probe_first;
  logic  probe_fill_line;
  line_t guard_line_q;
  logic  wake_request;
  logic  lq_request;

  // Grants
  logic  grant_e1;
  logic  grant_fill;
  logic  grant_wake;
  logic  grant_probe;
  logic  grant_wb;
  logic  grant_reroute;
  logic  grant_lq;
  logic  grant_sq;

  // Arbitrate the slot
  assign write_slot = (e2_op_i == OP_FILL_READ) || (e2_op_i == OP_WB_READ);
  assign fill_request = fill_valid_i && !probe_first && (e2_op_i != OP_FILL_READ) &&
      (e2_op_i != OP_FILL_WRITE);

  // Let a PROBE of the line under another alias go ahead of the FILL. The L2 sends that PROBE
  // first, and a write-buffer update released by the fill would otherwise write the old copy.
  assign probe_first = probe_valid_i && (probe_i.line == fill_line_i) && (set_of_line(
      probe_i.line, probe_i.alias_bits, map_count
  ) != fill_set_i);

  // Name a probe of the line written by the last fill, for the arbiter's probe hold
  assign probe_fill_line = (e2_op_i == OP_FILL_WRITE) ? (probe_i.line == fill_line_i) :
      (probe_i.line == guard_line_q);
  assign probe_request = probe_valid_i && !probe_held;
  assign wake_request = lq_replay_valid_i && lq_replay_wake_i;
  assign lq_request = lq_replay_valid_i && !lq_replay_wake_i;

  always_ff @(posedge clk_i) begin
    if (e2_op_i == OP_FILL_WRITE) begin
      guard_line_q <= fill_line_i;
    end
  end

  csl_dbank_arb u_arb (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .write_slot_i      (write_slot),
      .e1_valid_i        (e1_valid_i),
      .fill_valid_i      (fill_request),
      .wake_valid_i      (wake_request),
      .probe_valid_i     (probe_valid_i),
      .wb_valid_i        (job_valid_i && !fence_freeze_i),
      .wb_two_slot_i     (!job_look_i),
      .wb_forced_i       (job_forced_i),
      .reroute_valid_i   (reroute_valid_i),
      .lq_valid_i        (lq_request),
      .sq_valid_i        (sq_replay_valid_i),
      .fill_write_i      (e2_op_i == OP_FILL_WRITE),
      .probe_fill_line_i (probe_fill_line),
      .probe_held_o      (probe_held),
      .wake_hidden_i     (lq_replay_wake_i && !lq_replay_valid_i),
      .fence_clear_i     (fence_clear_i),
      .running_o         (running_o),
      .slot_allow_o      (slot_allow_o),
      .grant_e1_o        (grant_e1),
      .grant_fill_o      (grant_fill),
      .grant_wake_o      (grant_wake),
      .grant_probe_o     (grant_probe),
      .grant_wb_o        (grant_wb),
      .grant_reroute_o   (grant_reroute),
      .grant_lq_o        (grant_lq),
      .grant_sq_o        (grant_sq),
      .partner_fill_ok_i (!pair_active_i || partner_fill_ok_i),
      .partner_probe_ok_i(!pair_active_i || partner_probe_ok_i),
      .partner_sq_ok_i   (partner_sq_ok_i),
      .pair_hold_i       (pair_active_i && (fill_request || probe_request)),
      .sq_pair_i         (pair_active_i && !sq_replay_uop_i.nfs),
      .fill_ok_o         (fill_ok_o),
      .probe_ok_o        (probe_ok_o),
      .sq_ok_o           (sq_ok_o)
  );

  assign reroute_pop_o = grant_reroute;
  assign lq_replay_ready_o = grant_wake || grant_lq;
  assign sq_replay_ready_o = grant_sq;
  assign probe_ready_o = grant_probe;
  assign job_grant_o = grant_wb;

  // Flush each slot source before the grant selects one. The age compare then
  // runs beside the arbiter instead of after it, because the grant arrives
  // late and a short flush path puts hold buffers in front of e2_op_q.
  logic e1_flushed;
  logic reroute_flushed;
  logic lq_replay_flushed;
  logic sq_replay_flushed;

  always_comb begin
    e1_flushed = uop_removed(flush_i, e1_uop_i.kind, e1_uop_i.lq_id, e1_uop_i.sq_id);
    reroute_flushed =
        uop_removed(flush_i, reroute_uop_i.kind, reroute_uop_i.lq_id, reroute_uop_i.sq_id);
    lq_replay_flushed =
        uop_removed(flush_i, lq_replay_uop_i.kind, lq_replay_uop_i.lq_id, lq_replay_uop_i.sq_id);
    sq_replay_flushed =
        uop_removed(flush_i, sq_replay_uop_i.kind, sq_replay_uop_i.lq_id, sq_replay_uop_i.sq_id);
  end

  // Load the winner into E2
  always_comb begin
    csl_uop_t uop;
    logic take_uop;
    logic uop_flushed;
    next_op_o = OP_IDLE;
    next_set_o = e2_set_i;
    next_tag_o = e2_tag_i;
    next_idx_o = e2_idx_i;
    next_uop_o = e2_uop_i;
    take_uop = 1'b1;
    uop = e1_uop_i;
    uop_flushed = e1_flushed;
    unique case (1'b1)
      grant_reroute: begin
        uop = reroute_uop_i;
        uop_flushed = reroute_flushed;
      end
      grant_wake, grant_lq: begin
        uop = lq_replay_uop_i;
        uop_flushed = lq_replay_flushed;
      end
      grant_sq: begin
        uop = sq_replay_uop_i;
        uop_flushed = sq_replay_flushed;
      end
      grant_e1: begin
        uop = e1_uop_i;
        uop_flushed = e1_flushed;
      end
      default: take_uop = 1'b0;
    endcase

    if (e2_op_i == OP_FILL_READ) begin
      next_op_o = OP_FILL_WRITE;
    end else if (e2_op_i == OP_WB_READ) begin
      next_op_o = OP_WB_WRITE;
    end else if (take_uop) begin
      next_uop_o = uop;
      next_set_o = set_of(uop.va, map_count);
      next_op_o  = (flush_valid_i && uop_flushed) ? OP_IDLE : OP_UOP;
    end else if (grant_fill) begin
      next_op_o  = OP_FILL_READ;
      next_set_o = fill_set_i;
      next_tag_o = fill_line_i[LINE_W-1:TagLsb];
    end else if (grant_probe) begin
      next_op_o  = OP_PROBE;
      next_set_o = set_of_line(probe_i.line, probe_i.alias_bits, map_count);
      next_tag_o = probe_i.line[LINE_W-1:TagLsb];
    end else if (grant_wb) begin
      next_op_o  = job_look_i ? OP_WB_LOOK : OP_WB_READ;
      next_set_o = job_set_i;
      next_tag_o = job_tag_i;
      next_idx_o = job_idx_i;
    end
  end

`ifndef SYNTHESIS
  // A fill never passes a probe of its line under another alias
  assert property (@(posedge clk_i) disable iff (!rst_ni) grant_fill |-> !probe_first)
  else $error("fill granted ahead of a probe of its line under another alias");

  // An update job is granted only while offered, and never during a freeze
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      grant_wb |-> job_valid_i && !fence_freeze_i)
  else $error("write-buffer job granted without an offer");
`endif

endmodule
