// Data cache bank

module csl_dbank
  import csl_pkg::*;
  import csl_dbank_pkg::*;
#(
    parameter csl_cfg_t Cfg = CslCfgDefault,
    parameter int unsigned Bank = 0,
    localparam int unsigned CreditW = $clog2(Cfg.wb_entries + 1)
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
    input  logic                     fill_valid_i,
    input  csl_fill_t                fill_i,
    output logic                     fill_ready_o,
    output logic                     fill_done_o,
    input  logic                     probe_valid_i,
    input  csl_probe_t               probe_i,
    output logic                     probe_ready_o,
    output logic                     probe_done_o,
    input  logic                     read_sent_valid_i,
    input  line_t                    read_sent_line_i,
    input  logic       [ALIAS_W-1:0] read_sent_alias_i,

    // Committed stores
    input  logic                            wb_valid_i,
    input  csl_store_commit_t               wb_i,
    output logic                            wb_ready_o,
    output logic              [CreditW-1:0] wb_credit_o,

    // Pipeline
    output logic         e2_valid_o,
    output csl_uop_t     e2_uop_o,
    input  csl_tlb_rsp_t tlb_rsp_i,
    output csl_e3_t      e3_o,
    output csl_e4_t      e4_o,

    // Flush, STB1 purge and the bank map
    input logic          flush_valid_i,
    input csl_flush_t    flush_i,
    input logic          stb1_purge_i,
    input logic          copy_live_i,
    input csl_bank_map_e map_request_i,

    // Bank fence
    input  logic fence_freeze_i,
    input  logic fence_clear_i,
    output logic uop_idle_o,
    output logic idle_o,

    // Partner bank of a replicated pair
    input  logic      pair_active_i,
    input  csl_pair_t pair_i,
    output csl_pair_t pair_o
);

  localparam int unsigned Entries = Cfg.wb_entries;
  localparam int unsigned IdxW = (Entries > 1) ? $clog2(Entries) : 1;
  localparam int unsigned HalfBit = LINE_OFFSET_W - 1;
  localparam int unsigned TagLsb = PAGE_OFFSET_W - LINE_OFFSET_W;

  typedef logic [TAG_W-1:0] tag_t;
  typedef logic [SET_W-1:0] set_t;

  // Align and extend a load from its granule
  function automatic logic [XLEN-1:0] align_load(logic [GRANULE_BYTES-1:0][7:0] granule,
                                                 mem_size_e size, logic is_unsigned,
                                                 logic [2:0] offset);
    logic [XLEN-1:0] shifted;
    logic [XLEN-1:0] value;
    shifted = granule >> {offset, 3'b000};
    unique case (size)
      SIZE_B:  value = {{(XLEN - 8) {!is_unsigned && shifted[7]}}, shifted[7:0]};
      SIZE_H:  value = {{(XLEN - 16) {!is_unsigned && shifted[15]}}, shifted[15:0]};
      SIZE_W:  value = {{(XLEN - 32) {!is_unsigned && shifted[31]}}, shifted[31:0]};
      SIZE_D:  value = shifted;
      default: value = shifted;
    endcase
    return value;
  endfunction

  // Keep the bank's own copy of the bank map. It loads at the end of the clear cycle from the
  // registered BANKS request, at the same edge as the map in force, so the slot path starts at
  // a flop of this bank.
  csl_bank_map_e map_q;
  int unsigned   map_count;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      map_q <= MAP_FULL;
    end else if (fence_clear_i) begin
      map_q <= map_request_i;
    end
  end

  assign map_count = map_banks(Cfg, map_q);

  // Slot
  logic running;
  logic grant_wb;

  // Write buffer
  logic [Entries-1:0] wb_busy;
  logic job_valid;
  logic [IdxW-1:0] job_idx;
  logic job_look;
  set_t job_set;
  tag_t job_tag;
  logic wb_forced;
  logic rmw_valid;
  logic rmw_ok;
  logic [LINE_BYTES-1:0] rmw_mask;
  logic [LINE_BYTES-1:0][7:0] rmw_data;
  logic look_valid;
  logic look_ok;
  logic [GRANULE_BYTES-1:0] wb_mask;
  logic [GRANULE_BYTES-1:0][7:0] wb_data;
  logic wb_stale;

  // Stages
  slot_op_e e2_op_q;
  slot_op_e e2_op_d;
  set_t e2_set_q;
  set_t e2_set_d;
  tag_t e2_tag_q;
  tag_t e2_tag_d;
  logic [IdxW-1:0] e2_idx_q;
  logic [IdxW-1:0] e2_idx_d;
  csl_uop_t e2_uop_q;
  csl_uop_t e2_uop_d;
  slot_op_e e3_op_q;
  set_t e3_set_q;
  tag_t e3_tag_q;
  logic [IdxW-1:0] e3_idx_q;
  csl_uop_t e3_uop_q;
  logic e4_valid_q;
  csl_uop_t e4_uop_q;
  logic [XLEN-1:0] e4_data_q;
  logic [GRANULE_BYTES-1:0][7:0] e4_raw_q;
  logic fill_done_q;
  logic probe_done_q;

  // Arrays
  logic fill_error_q;
  tag_t compare_tag;
  logic tag_hit;
  logic [WAY_W-1:0] hit_way;
  logic e3_uop_valid;
  logic e3_load;
  logic translated;
  logic [GRANULE_BYTES-1:0][7:0] array_granule;
  logic [GRANULE_BYTES-1:0][7:0] merged;
  logic fill_ok;
  logic probe_ok;
  logic sq_ok;
  csl_pair_t replace;

  // STB1
  logic stb1_alloc;
  logic stb1_search;
  logic stb1_upper;
  csl_fwd_t stb1_fwd;
  logic [GRANULE_BYTES-1:0][7:0] stb1_data;
  logic [GRANULE_BYTES-1:0] stb1_take;
  logic all_stb1;

  // Arbitrate the slot and choose the next E2 operation
  csl_dbank_slot #(
      .Cfg(Cfg)
  ) u_slot (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .slot_allow_o      (slot_allow_o),
      .e1_valid_i        (e1_valid_i),
      .e1_uop_i          (e1_uop_i),
      .reroute_valid_i   (reroute_valid_i),
      .reroute_uop_i     (reroute_uop_i),
      .reroute_pop_o     (reroute_pop_o),
      .lq_replay_valid_i (lq_replay_valid_i),
      .lq_replay_uop_i   (lq_replay_uop_i),
      .lq_replay_wake_i  (lq_replay_wake_i),
      .lq_replay_ready_o (lq_replay_ready_o),
      .sq_replay_valid_i (sq_replay_valid_i),
      .sq_replay_uop_i   (sq_replay_uop_i),
      .sq_replay_ready_o (sq_replay_ready_o),
      .fill_valid_i      (fill_valid_i),
      .fill_line_i       (fill_i.line),
      .fill_set_i        (fill_i.set),
      .probe_valid_i     (probe_valid_i),
      .probe_i           (probe_i),
      .probe_ready_o     (probe_ready_o),
      .job_valid_i       (job_valid),
      .job_look_i        (job_look),
      .job_forced_i      (wb_forced),
      .job_idx_i         (job_idx),
      .job_set_i         (job_set),
      .job_tag_i         (job_tag),
      .job_grant_o       (grant_wb),
      .bank_map_i        (map_q),
      .flush_valid_i     (flush_valid_i),
      .flush_i           (flush_i),
      .fence_freeze_i    (fence_freeze_i),
      .fence_clear_i     (fence_clear_i),
      .pair_active_i     (pair_active_i),
      .partner_fill_ok_i (pair_i.fill_ok),
      .partner_probe_ok_i(pair_i.probe_ok),
      .partner_sq_ok_i   (pair_i.sq_ok),
      .fill_ok_o         (fill_ok),
      .probe_ok_o        (probe_ok),
      .sq_ok_o           (sq_ok),
      .e2_op_i           (e2_op_q),
      .e2_set_i          (e2_set_q),
      .e2_tag_i          (e2_tag_q),
      .e2_idx_i          (e2_idx_q),
      .e2_uop_i          (e2_uop_q),
      .next_op_o         (e2_op_d),
      .next_set_o        (e2_set_d),
      .next_tag_o        (e2_tag_d),
      .next_idx_o        (e2_idx_d),
      .next_uop_o        (e2_uop_d),
      .running_o         (running)
  );

  // Hand the fill over in its write slot
  assign fill_ready_o = e2_op_q == OP_FILL_WRITE;

  // Translate loads and stores in E2
  assign e2_valid_o = (e2_op_q == OP_UOP) && (e2_uop_q.kind != UOP_RETURN);
  assign e2_uop_o = e2_uop_q;

  // Compare the tag row read in E2 with the PA of a µop, or with the line of other work
  assign compare_tag = (e3_op_q == OP_UOP) ? tlb_rsp_i.pa[PA_W-1:PAGE_OFFSET_W] : e3_tag_q;

  // Write buffer read-modify-write and alias lookups
  assign rmw_valid = e2_op_q == OP_WB_WRITE;
  assign look_valid = e3_op_q == OP_WB_LOOK;

  // Keep the entries that E2 and E3 hold as one-hot registers. The E2 index
  // also selects the bytes of the write half, and its fan-out stays off the
  // write buffer's job pick.
  logic [Entries-1:0] e2_busy_q;
  logic [Entries-1:0] e3_busy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      e2_busy_q <= '0;
      e3_busy_q <= '0;
    end else begin
      if (e2_op_q == OP_WB_READ) begin
        e2_busy_q <= e2_busy_q;
      end else if (grant_wb) begin
        e2_busy_q <= Entries'(1) << job_idx;
      end else begin
        e2_busy_q <= '0;
      end
      e3_busy_q <= e2_busy_q;
    end
  end

  assign wb_busy = e2_busy_q | e3_busy_q;

  csl_dbank_wb #(
      .Cfg (Cfg),
      .Bank(Bank)
  ) u_wb (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .bank_map_i       (map_q),
      .drop_i           (fence_clear_i),
      .enable_i         (running),
      .store_valid_i    (wb_valid_i),
      .store_i          (wb_i),
      .store_ready_o    (wb_ready_o),
      .credit_o         (wb_credit_o),
      .read_sent_valid_i(read_sent_valid_i),
      .read_sent_line_i (read_sent_line_i),
      .read_sent_alias_i(read_sent_alias_i),
      .fill_write_i     (e2_op_q == OP_FILL_WRITE),
      .fill_line_i      (fill_i.line),
      .busy_i           (wb_busy),
      .job_grant_i      (grant_wb),
      .job_valid_o      (job_valid),
      .job_idx_o        (job_idx),
      .job_look_o       (job_look),
      .job_set_o        (job_set),
      .job_tag_o        (job_tag),
      .forced_o         (wb_forced),
      .rmw_valid_i      (rmw_valid),
      .rmw_idx_i        (e2_idx_q),
      .rmw_hit_i        (tag_hit),
      .rmw_ok_o         (rmw_ok),
      .rmw_mask_o       (rmw_mask),
      .rmw_data_o       (rmw_data),
      .look_valid_i     (look_valid),
      .look_idx_i       (e3_idx_q),
      .look_hit_i       (tag_hit),
      .look_ok_o        (look_ok),
      .lookup_line_i    (tlb_rsp_i.pa[PA_W-1:LINE_OFFSET_W]),
      .lookup_alias_i   (alias_of(e3_uop_q.va, map_count)),
      .lookup_granule_i (e3_uop_q.va[LINE_OFFSET_W-1:3]),
      .lookup_mask_o    (wb_mask),
      .lookup_data_o    (wb_data),
      .lookup_stale_o   (wb_stale)
  );

  // Read and write the arrays from E2, compare in E3
  csl_dbank_array #(
      .Bank(Bank)
  ) u_array (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .set_i        (e2_set_q),
      .load_read_i  ((e2_op_q == OP_UOP) && (e2_uop_q.kind == UOP_LOAD)),
      .load_half_i  (e2_uop_q.va[HalfBit]),
      .tag_read_i   (e2_op_q inside {OP_FILL_READ, OP_PROBE, OP_WB_LOOK}),
      .wb_read_i    (e2_op_q == OP_WB_READ),
      .wb_write_i   (rmw_valid),
      .wb_ok_i      (rmw_ok),
      .wb_mask_i    (rmw_mask),
      .wb_data_i    (rmw_data),
      .fill_write_i (e2_op_q == OP_FILL_WRITE),
      .fill_error_i (fill_error_q),
      .fill_tag_i   (e2_tag_q),
      .fill_data_i  (fill_i.data),
      .e3_set_i     (e3_set_q),
      .compare_tag_i(compare_tag),
      .granule_i    (e3_uop_q.va[LINE_OFFSET_W-1:3]),
      .tag_hit_o    (tag_hit),
      .hit_way_o    (hit_way),
      .granule_o    (array_granule),
      .touch_i      (e3_load && translated),
      .probe_i      (e3_op_q == OP_PROBE),
      .look_ok_i    (look_valid && look_ok),
      .clear_i      (fence_clear_i),
      .pair_active_i(pair_active_i),
      .pair_i       (pair_i),
      .pair_o       (replace)
  );

  // Send the partner the arbiter's slot flags with the replacement events
  always_comb begin
    pair_o = replace;
    pair_o.fill_ok = fill_ok;
    pair_o.probe_ok = probe_ok;
    pair_o.sq_ok = sq_ok;
  end

  assign e3_uop_valid = e3_op_q == OP_UOP;
  assign e3_load = e3_uop_valid && (e3_uop_q.kind == UOP_LOAD);
  assign translated = tlb_rsp_i.hit && !tlb_rsp_i.fault && !e3_uop_q.agu_fault;

  // Write stores into STB1 at the end of E2 and search it for loads. A pair copy is written only
  // while STB2 holds its store uncommitted (copy_live_i), because it can reach the bank after
  // the lower half has completed the store.
  assign stb1_alloc = (e2_op_q == OP_UOP) && (e2_uop_q.kind == UOP_STORE) && !e2_uop_q.nfs &&
      (copy_live_i || !e2_uop_q.pair_copy) && !(flush_valid_i && uop_removed(
      flush_i, e2_uop_q.kind, e2_uop_q.lq_id, e2_uop_q.sq_id
  ));
  assign stb1_search = (e2_op_q == OP_UOP) && (e2_uop_q.kind == UOP_LOAD) && !e2_uop_q.skip_stb1;

  // Mark the second part of a split store as the upper part when both parts lie in one line, and
  // so in this bank. A second part at the start of a line belongs to another bank's line.
  assign stb1_upper = e2_uop_q.split && e2_uop_q.part && (e2_uop_q.va[LINE_OFFSET_W-1:3] != '0);

  csl_stb1 #(
      .Cfg(Cfg)
  ) u_stb1 (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .alloc_valid_i (stb1_alloc),
      .alloc_va_i    (e2_uop_q.va[XLEN-1:3]),
      .alloc_mask_i  (e2_uop_q.mask),
      .alloc_data_i  (e2_uop_q.data),
      .alloc_sq_id_i (e2_uop_q.sq_id),
      .alloc_upper_i (stb1_upper),
      .translate_ok_i(translated),
      .translate_pa_i(tlb_rsp_i.pa[PA_W-1:3]),
      .search_valid_i(stb1_search),
      .search_va_i   (e2_uop_q.va[XLEN-1:3]),
      .load_pa_i     (tlb_rsp_i.pa[PA_W-1:3]),
      .fwd_o         (stb1_fwd),
      .fwd_data_o    (stb1_data),
      .leave_valid_i (wb_valid_i && wb_ready_o),
      .leave_sq_id_i (wb_i.sq_id),
      .flush_valid_i (flush_valid_i),
      .flush_sq_id_i (flush_i.sq_id),
      .purge_all_i   (stb1_purge_i)
  );

  // Merge STB1, write-buffer and array bytes in E3
  assign stb1_take = stb1_fwd.stb1 & e3_uop_q.mask & {GRANULE_BYTES{e3_load && translated}};

  always_comb begin
    for (int b = 0; b < GRANULE_BYTES; b++) begin
      if (stb1_take[b]) begin
        merged[b] = stb1_data[b];
      end else if (wb_mask[b]) begin
        merged[b] = wb_data[b];
      end else begin
        merged[b] = array_granule[b];
      end
    end
  end
  // Write-buffer bytes need the line present, STB1 bytes do not
  assign all_stb1 = (e3_uop_q.mask & ~stb1_take) == '0;

  assign e3_o.valid = e3_uop_valid;
  assign e3_o.uop = e3_uop_q;
  assign e3_o.tlb = tlb_rsp_i;
  // A load misses without its line even when the write buffer holds all its bytes, because a
  // remote write may have invalidated the line after them. A copy that a write-buffer purge
  // will remove misses too, because it lacks the dropped bytes.
  assign e3_o.hit = e3_load && translated && ((tag_hit && !wb_stale) || all_stb1);
  assign e3_o.way = hit_way;
  assign e3_o.fwd.stb1 = stb1_take;
  assign e3_o.fwd.sq_id = stb1_fwd.sq_id;

  // Take the fill's error flag from the cycle of its read. The fill is held unchanged until its
  // write slot, and the flag then reaches the valid bits from a flop.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_error_q <= 1'b0;
    end else begin
      fill_error_q <= fill_i.error;
    end
  end

  // Advance the stages
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      e2_op_q <= OP_IDLE;
      e3_op_q <= OP_IDLE;
      e4_valid_q <= 1'b0;
      fill_done_q <= 1'b0;
      probe_done_q <= 1'b0;
    end else begin
      e2_op_q <= e2_op_d;
      if ((e2_op_q == OP_UOP) && (flush_valid_i && uop_removed(
              flush_i, e2_uop_q.kind, e2_uop_q.lq_id, e2_uop_q.sq_id
          ))) begin
        e3_op_q <= OP_IDLE;
      end else begin
        e3_op_q <= e2_op_q;
      end
      e4_valid_q <= e3_uop_valid && !(flush_valid_i && uop_removed(
          flush_i, e3_uop_q.kind, e3_uop_q.lq_id, e3_uop_q.sq_id
      ));
      fill_done_q <= e2_op_q == OP_FILL_WRITE;
      probe_done_q <= e3_op_q == OP_PROBE;
    end
  end

  always_ff @(posedge clk_i) begin
    e2_set_q <= e2_set_d;
    e2_tag_q <= e2_tag_d;
    e2_idx_q <= e2_idx_d;
    e2_uop_q <= e2_uop_d;
    e3_set_q <= e2_set_q;
    e3_tag_q <= e2_tag_q;
    e3_idx_q <= e2_idx_q;
    e3_uop_q <= e2_uop_q;
    e4_uop_q <= e3_uop_q;
    e4_raw_q <= merged;
    if (e3_uop_q.kind == UOP_RETURN) begin
      e4_data_q <= e3_uop_q.data;
    end else begin
      e4_data_q <= align_load(merged, e3_uop_q.size, e3_uop_q.is_unsigned, e3_uop_q.va[2:0]);
    end
  end

  assign e4_o.valid = e4_valid_q;
  assign e4_o.uop = e4_uop_q;
  assign e4_o.data = e4_data_q;
  assign e4_o.raw = e4_raw_q;
  assign fill_done_o = fill_done_q;
  assign probe_done_o = probe_done_q;

  // Report the stages empty of µops and fills, and empty of everything
  assign uop_idle_o = !(e2_op_q inside {OP_UOP, OP_FILL_READ, OP_FILL_WRITE}) &&
      !(e3_op_q inside {OP_UOP, OP_FILL_READ, OP_FILL_WRITE});
  assign idle_o = (e2_op_q == OP_IDLE) && (e3_op_q == OP_IDLE);

`ifndef SYNTHESIS
  logic fill_set_ok;
  logic [ALIAS_W-1:0] fill_alias;
  assign fill_alias = (map_count == 4) ? fill_i.set[SET_W-1-:ALIAS_W] :
      ALIAS_W'(fill_i.set[SET_W-1]);
  assign fill_set_ok = fill_i.set == set_of_line(fill_i.line, fill_alias, map_count);

  // Reserved pairs: nothing touches the set between read and write
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      e3_op_q == OP_FILL_READ |-> e2_op_q == OP_FILL_WRITE && e2_set_q == e3_set_q)
  else $error("fill read not followed by its write");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      e3_op_q == OP_WB_READ |-> e2_op_q == OP_WB_WRITE && e2_set_q == e3_set_q &&
      e2_idx_q == e3_idx_q)
  else $error("write-buffer read not followed by its write");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      e2_op_q inside {OP_FILL_WRITE, OP_WB_WRITE} |-> e3_op_q inside {OP_FILL_READ, OP_WB_READ})
  else $error("array write without its reserved read");

  // Fill handshake
  logic fill_held;
  csl_fill_t fill_last;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_held <= 1'b0;
    end else begin
      fill_held <= fill_valid_i && !fill_ready_o;
    end
  end
  always_ff @(posedge clk_i) begin
    fill_last <= fill_i;
  end
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fill_held |-> fill_valid_i && fill_i == fill_last)
  else $error("fill withdrawn or changed before ready");
  assert property (@(posedge clk_i) disable iff (!rst_ni) fill_ready_o |-> fill_valid_i)
  else $error("fill ready without a fill");
  assert property (@(posedge clk_i) disable iff (!rst_ni) e2_op_d == OP_FILL_READ |-> fill_set_ok)
  else $error("fill set does not match its line");
  assert property (@(posedge clk_i) disable iff (!rst_ni) fill_ready_o |=> fill_done_o)
  else $error("fill done missing after the write");

  // Find a copy of the fill's line under another alias
  logic fill_other_copy;
  always_comb begin
    set_t other_set;
    fill_other_copy = 1'b0;
    for (int a = 0; a < (1 << ALIAS_W); a++) begin
      other_set = set_of_line(fill_i.line, ALIAS_W'(a), map_count);
      for (int w = 0; w < WAYS; w++) begin
        if ((other_set != fill_i.set) && u_array.valid_q[other_set][w] &&
            (u_array.shadow_tag_q[other_set][w] == fill_i.line[LINE_W-1:TagLsb])) begin
          fill_other_copy = 1'b1;
        end
      end
    end
  end

  // A fill is written only with its line absent under every other alias. A PROBE of another
  // alias may still meet the write, but then it finds nothing, so a write-buffer update released
  // by the fill can reach no older copy.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      e2_op_q == OP_FILL_WRITE && !fill_i.error |-> !fill_other_copy)
  else $error("fill written with a copy of its line under another alias");

  // Probe handshake
  assert property (@(posedge clk_i) disable iff (!rst_ni) probe_ready_o |-> probe_valid_i)
  else $error("probe ready without a probe");
  assert property (@(posedge clk_i) disable iff (!rst_ni) probe_ready_o |-> ##3 probe_done_o)
  else $error("probe done missing");

  // Every µop in E2 reaches E3 unless flushed
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      e2_op_q == OP_UOP && !(flush_valid_i && uop_removed(
      flush_i, e2_uop_q.kind, e2_uop_q.lq_id, e2_uop_q.sq_id
  )) |=> e3_o.valid)
  else $error("µop lost between E2 and E3");

  // STB1 bytes go only to loads that translated, and make a hit without the line only whole
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (e3_o.fwd.stb1 != '0) |-> e3_load && translated)
  else $error("STB1 bytes for a µop that is not a translated load");
  assert property (@(posedge clk_i) disable iff (!rst_ni) e3_o.hit && !tag_hit |-> all_stb1)
  else $error("hit without the line and without every byte from STB1");

  // The busy entries are those of the write-buffer operations in E2 and E3
  logic [Entries-1:0] busy_decoded;
  always_comb begin
    busy_decoded = '0;
    if (e2_op_q inside {OP_WB_READ, OP_WB_WRITE, OP_WB_LOOK}) begin
      busy_decoded[e2_idx_q] = 1'b1;
    end
    if (e3_op_q inside {OP_WB_READ, OP_WB_WRITE, OP_WB_LOOK}) begin
      busy_decoded[e3_idx_q] = 1'b1;
    end
  end
  assert property (@(posedge clk_i) disable iff (!rst_ni) wb_busy == busy_decoded)
  else $error("write-buffer busy entries differ from the stages");

  // Clear the lines only with the stages empty
  assert property (@(posedge clk_i) disable iff (!rst_ni) fence_clear_i |-> idle_o)
  else $error("bank cleared with an operation in flight");

`endif

  // Fill identifiers stay with the miss unit
  logic unused_fill;
  assign unused_fill = ^fill_i.mshr_id;

endmodule
