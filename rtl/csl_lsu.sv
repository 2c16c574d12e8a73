// Cassiar-LSU top level

module csl_lsu
  import csl_pkg::*;
#(
    parameter csl_cfg_t Cfg = CslCfgDefault,
    parameter type dispatch_t = csl_dispatch_t,
    parameter type dispatch_rsp_t = csl_dispatch_rsp_t,
    parameter type predict_t = csl_predict_t,
    parameter type issue_t = csl_issue_t,
    parameter type load_data_t = csl_load_data_t,
    parameter type complete_t = csl_complete_t,
    parameter type commit_t = csl_commit_t,
    parameter type redispatch_t = csl_redispatch_t,
    parameter type flush_t = csl_flush_t,
    parameter type sfence_t = csl_sfence_t,
    parameter type xlate_t = csl_xlate_t,
    parameter type ptw_req_t = csl_ptw_req_t,
    parameter type ptw_rsp_t = csl_ptw_rsp_t,
    parameter type l2_req_t = csl_l2_req_t,
    parameter type l2_rsp_t = csl_l2_rsp_t,
    parameter type reg_req_t = csl_reg_req_t,
    parameter type reg_rsp_t = csl_reg_rsp_t
) (
    input logic clk_i,
    input logic rst_ni,

    // Dispatch
    input  logic          dispatch_valid_i,
    output logic          dispatch_ready_o,
    input  dispatch_t     dispatch_i,
    output dispatch_rsp_t dispatch_rsp_o,
    output predict_t      predict_o,

    // Issue and load data, one port per slice
    input  logic       [SLICES-1:0] issue_valid_i,
    output logic       [SLICES-1:0] issue_ready_o,
    input  issue_t     [SLICES-1:0] issue_i,
    output logic       [SLICES-1:0] load_data_valid_o,
    output load_data_t [SLICES-1:0] load_data_o,

    // Completion, commit and recovery
    output complete_t   complete_o,
    input  commit_t     commit_i,
    output logic        redispatch_valid_o,
    input  logic        redispatch_ready_i,
    output redispatch_t redispatch_o,
    input  logic        flush_valid_i,
    input  flush_t      flush_i,

    // Translation
    input  logic     sfence_valid_i,
    output logic     sfence_ready_o,
    input  sfence_t  sfence_i,
    input  xlate_t   xlate_i,
    output logic     ptw_req_valid_o,
    input  logic     ptw_req_ready_i,
    output ptw_req_t ptw_req_o,
    input  logic     ptw_rsp_valid_i,
    input  ptw_rsp_t ptw_rsp_i,

    // L2
    output logic    l2_req_valid_o,
    input  logic    l2_req_ready_i,
    output l2_req_t l2_req_o,
    input  logic    l2_rsp_valid_i,
    output logic    l2_rsp_ready_o,
    input  l2_rsp_t l2_rsp_i,
    output logic    probe_ack_o,
    output logic    link_active_o,
    input  logic    link_ready_i,

    // Registers
    input  logic     reg_req_valid_i,
    output logic     reg_req_ready_o,
    input  reg_req_t reg_req_i,
    output logic     reg_rsp_valid_o,
    output reg_rsp_t reg_rsp_o
);

  localparam int unsigned Banks = SLICES;
  localparam int unsigned WbCreditW = $clog2(Cfg.wb_entries + 1);

  // Replicated pairs of variant B
  logic pair_active;

  // Dispatch handshake
  logic dispatch_fire;
  logic lq_dispatch_ready;
  logic stb2_dispatch_ready;
  lq_id_t [DISPATCH_WIDTH-1:0] dispatch_lq_id;
  sq_id_t [DISPATCH_WIDTH-1:0] dispatch_sq_id;
  amo_id_t [DISPATCH_WIDTH-1:0] dispatch_amo_id;

  // Address unit to banks
  logic [Banks-1:0] slot_allow;
  logic [Banks-1:0] e1_valid;
  csl_uop_t [Banks-1:0] e1_uop;
  logic [Banks-1:0] reroute_valid;
  csl_uop_t [Banks-1:0] reroute_uop;
  logic [Banks-1:0] reroute_pop;

  // Replays into the banks
  logic [Banks-1:0] lq_replay_valid;
  csl_uop_t [Banks-1:0] lq_replay_uop;
  logic [Banks-1:0] lq_replay_wake;
  logic [Banks-1:0] lq_replay_ready;
  logic [Banks-1:0] sq_replay_valid;
  csl_uop_t [Banks-1:0] sq_replay_uop;
  logic [Banks-1:0] sq_replay_ready;

  // Translation
  logic [Banks-1:0] e2_valid;
  csl_uop_t [Banks-1:0] e2_uop;
  csl_tlb_rsp_t [Banks-1:0] tlb_rsp;
  logic translate;
  logic walk_done_valid;
  walk_id_t walk_done_id;
  logic walk_done_fault;
  logic walk_done_access;

  // Slice results
  csl_e3_t [Banks-1:0] e3;
  csl_e4_t [Banks-1:0] e4;
  logic [Banks-1:0] check_rsp_valid;
  csl_check_rsp_t [Banks-1:0] check_rsp;
  logic [Banks-1:0] release_valid;
  logic [Banks-1:0] release_data;
  logic [Banks-1:0] load_ok;

  // Misses, fills and probes
  logic [Banks-1:0] miss_valid;
  csl_miss_req_t [Banks-1:0] miss_req;
  logic [Banks-1:0] miss_rsp_valid;
  csl_miss_rsp_t [Banks-1:0] miss_rsp;
  logic [Banks-1:0] fill_valid;
  csl_fill_t [Banks-1:0] fill;
  logic [Banks-1:0] fill_ready;
  logic [Banks-1:0] fill_done;
  logic [Banks-1:0] stage_valid;
  csl_fill_t [Banks-1:0] stage_fill;
  logic [Banks-1:0] stage_ready;
  logic [Banks-1:0] stage_done;
  logic [Banks-1:0] wake_valid;
  csl_wake_t [Banks-1:0] wake;
  logic mshr_freed;
  logic read_sent_valid;
  line_t read_sent_line;
  logic [ALIAS_W-1:0] read_sent_alias;
  logic [Banks-1:0] probe_valid;
  csl_probe_t [Banks-1:0] probe;
  logic [Banks-1:0] probe_ready;
  logic [Banks-1:0] probe_done;
  logic [Banks-1:0] port_probe_valid;
  csl_probe_t [Banks-1:0] port_probe;
  logic [Banks-1:0] port_probe_ready;
  logic [Banks-1:0] port_probe_done;
  csl_pair_t [Banks-1:0] pair_event;

  // Slice results seen behind the banks: pair copies hidden from every unit,
  // and AMOs also hidden from STB2, the LQ and the predictors
  csl_e3_t [Banks-1:0] e3_pair;
  csl_e3_t [Banks-1:0] e3_unit;
  csl_e4_t [Banks-1:0] e4_unit;

  // Store commit path
  logic [Banks-1:0] wb_valid;
  csl_store_commit_t [Banks-1:0] wb_store;
  logic [Banks-1:0] wb_ready;
  logic [Banks-1:0][WbCreditW-1:0] wb_credit;
  logic [Banks-1:0][WbCreditW-1:0] wb_free;
  logic [COMMIT_STORES-1:0] drain_valid;
  csl_store_commit_t [COMMIT_STORES-1:0] drain_store;
  logic drain_ready;
  sq_id_t visible_sq_id;
  sq_id_t stb2_head_sq_id;
  logic stb2_empty;
  logic [Cfg.stb2_entries-1:0] stb2_uncommitted;
  logic [Cfg.stb2_entries-1:0] stb2_wrap;
  logic [Banks-1:0] copy_live;

  // L2 port internals
  logic read_valid;
  logic read_ready;
  csl_l2_req_t read_req;
  logic write_valid;
  logic write_ready;
  csl_l2_req_t write_req;
  logic fill_rsp_valid;
  logic fill_rsp_ready;
  csl_l2_rsp_t fill_rsp;
  logic write_ack;
  logic write_ack_error;
  logic link_up;
  logic read_query_valid;
  line_t read_query_line;
  logic drain_holds_line;
  logic drain_acked;

  // Atomics and fences
  logic amo_dispatch_ready;
  csl_complete_slot_t [SLICES-1:0] lq_complete;
  csl_complete_slot_t [SLICES-1:0] stb2_complete;
  logic [SLICES-1:0] lq_complete_taken;
  logic [SLICES-1:0] stb2_complete_taken;
  logic [Banks-1:0] amo_e3_claim;
  logic amo_drain_barrier;
  logic drain_write_ack;
  logic amo_write_ack_taken;
  logic amo_complete_valid;
  logic amo_complete_ready;
  csl_complete_slot_t amo_complete;
  logic [Banks-1:0] fill_seen;
  logic [Banks-1:0][SET_W-1:0] fill_set;

  logic amo_order_hold_valid;
  lq_id_t amo_order_hold_lq_id;

  // LR, SC and AMO paths
  logic [SLICES-1:0] issue_store;
  lq_id_t [SLICES-1:0] issue_lq_id;
  sq_id_t [SLICES-1:0] issue_sq_id;
  logic [SLICES-1:0] issue_atomic;
  issue_t [SLICES-1:0] agu_issue;
  line_t amo_mshr_query_line;
  logic amo_mshr_line_open;
  logic amo_read_block_valid;
  line_t amo_read_block_line;
  logic amo_ack_hold;
  line_t amo_ack_hold_line;
  line_t amo_probe_ack_line;
  logic amo_inval_valid;
  logic amo_inval_ready;
  csl_probe_t amo_inval;
  logic amo_inval_done;
  logic amo_snoop_valid;
  line_t amo_snoop_line;
  logic sc_snoop_pending_q;
  line_t sc_snoop_line_q;
  logic probe_snoop;
  logic amo_l2_req_valid;
  logic amo_l2_req_ready;
  csl_l2_req_t amo_l2_req;
  logic amo_rsp_valid;
  logic amo_sc_done_valid;
  sq_id_t amo_sc_done_sq_id;
  logic amo_sc_done_success;
  logic amo_redispatch_valid;
  csl_redispatch_t amo_redispatch;
  logic lq_redispatch_valid;
  logic lq_redispatch_ready;
  csl_redispatch_t lq_redispatch;
  logic lq_ev_redispatch;
  logic amo_redispatch_first;
  logic amo_redispatch_ready;
  logic redispatch_taken;

  // Control
  logic tso_mode;
  logic ssbd;
  logic drain_arm;
  logic drain_track;
  sq_id_t drain_point;
  logic drain_barrier;
  logic drain_switch_acked;
  logic snoop_valid;
  line_t snoop_line;
  logic [Banks-1:0] ev_reroute;
  logic [Banks-1:0] ev_replay;
  logic [Banks-1:0] ev_miss;
  logic [Banks-1:0] ev_load;
  logic [Banks-1:0] ev_store;
  logic [Banks-1:0] ev_check_wait;
  logic ev_order_violation;
  logic ev_redispatch;
  csl_bank_map_e bank_map;
  csl_bank_map_e bank_map_agu;
  csl_bank_map_e bank_map_request;
  csl_bank_map_e bank_map_stb2;
  csl_bank_map_e bank_map_lq;
  csl_bank_map_e bank_map_mshr;
  csl_bank_map_e bank_map_l2_port;
  csl_bank_map_e bank_map_amo;
  csl_bank_map_e bank_map_pred;

  // Bank fence
  logic fence_active;
  logic fence_freeze;
  logic fence_clear;
  logic fence_quiet;
  logic fence_idle;
  logic agu_idle;
  logic mshr_idle;
  logic [Banks-1:0] bank_uop_idle;
  logic [Banks-1:0] bank_idle;
  logic [Banks-1:0] probe_offer;

  // Ordering violations for the store-set predictor
  logic [Banks-1:0] order_valid;
  lq_id_t [Banks-1:0] order_lq_id;
  sq_id_t [Banks-1:0] order_sq_id;

  assign pair_active = pairs_replicated(Cfg, bank_map);

  // Accept a dispatch group whole
  assign dispatch_ready_o = lq_dispatch_ready & stb2_dispatch_ready & amo_dispatch_ready;
  assign dispatch_fire = dispatch_valid_i & dispatch_ready_o;

  for (genvar slot = 0; slot < DISPATCH_WIDTH; slot++) begin : g_dispatch_rsp
    assign dispatch_rsp_o.slot[slot].lq_id  = dispatch_lq_id[slot];
    assign dispatch_rsp_o.slot[slot].sq_id  = dispatch_sq_id[slot];
    assign dispatch_rsp_o.slot[slot].amo_id = dispatch_amo_id[slot];
  end

  // Predictors
  csl_pred #(
      .Cfg      (Cfg),
      .predict_t(predict_t)
  ) u_pred (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .dispatch_fire_i  (dispatch_fire),
      .dispatch_i       (dispatch_i),
      .dispatch_rsp_i   (dispatch_rsp_o),
      .predict_o        (predict_o),
      .e3_i             (e3_unit),
      .check_rsp_valid_i(check_rsp_valid),
      .check_rsp_i      (check_rsp),
      .order_valid_i    (order_valid),
      .order_lq_id_i    (order_lq_id),
      .order_sq_id_i    (order_sq_id),
      .commit_loads_i   (commit_i.loads),
      .commit_stores_i  (commit_i.stores),
      .flush_valid_i    (flush_valid_i),
      .flush_sq_id_i    (flush_i.sq_id),
      .bank_map_i       (bank_map_pred)
  );

  // Issue an SC or AMO as a store kept out of STB1, on the slice that took it
  for (genvar slice = 0; slice < SLICES; slice++) begin : g_issue
    assign issue_store[slice] = issue_valid_i[slice] && issue_i[slice].is_store;
    assign issue_lq_id[slice] = issue_i[slice].lq_id;
    assign issue_sq_id[slice] = issue_i[slice].sq_id;

    always_comb begin
      agu_issue[slice] = issue_i[slice];
      if (issue_atomic[slice]) begin
        agu_issue[slice].nfs = 1'b1;
      end
    end
  end

  // Address generation, bank check and reroute
  csl_agu #(
      .Cfg(Cfg)
  ) u_agu (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .issue_valid_i  (issue_valid_i),
      .issue_ready_o  (issue_ready_o),
      .issue_i        (agu_issue),
      .slot_allow_i   (slot_allow),
      .e1_valid_o     (e1_valid),
      .e1_uop_o       (e1_uop),
      .reroute_valid_o(reroute_valid),
      .reroute_uop_o  (reroute_uop),
      .reroute_pop_i  (reroute_pop),
      .flush_valid_i  (flush_valid_i),
      .flush_i        (flush_i),
      .bank_map_i     (bank_map_agu),
      .translate_i    (translate),
      .issue_hold_i   (fence_active),
      .idle_o         (agu_idle),
      .ev_reroute_o   (ev_reroute)
  );

  // Translation
  csl_dtlb #(
      .Cfg(Cfg)
  ) u_dtlb (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .lookup_valid_i    (e2_valid),
      .lookup_uop_i      (e2_uop),
      .rsp_o             (tlb_rsp),
      .xlate_i           (xlate_i),
      .translate_o       (translate),
      .sfence_valid_i    (sfence_valid_i),
      .sfence_ready_o    (sfence_ready_o),
      .sfence_i          (sfence_i),
      .ptw_req_valid_o   (ptw_req_valid_o),
      .ptw_req_ready_i   (ptw_req_ready_i),
      .ptw_req_o         (ptw_req_o),
      .ptw_rsp_valid_i   (ptw_rsp_valid_i),
      .ptw_rsp_i         (ptw_rsp_i),
      .walk_done_valid_o (walk_done_valid),
      .walk_done_id_o    (walk_done_id),
      .walk_done_fault_o (walk_done_fault),
      .walk_done_access_o(walk_done_access)
  );

  // Cache banks
  for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
    csl_dbank #(
        .Cfg (Cfg),
        .Bank(bank)
    ) u_dbank (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .slot_allow_o     (slot_allow[bank]),
        .e1_valid_i       (e1_valid[bank]),
        .e1_uop_i         (e1_uop[bank]),
        .reroute_valid_i  (reroute_valid[bank]),
        .reroute_uop_i    (reroute_uop[bank]),
        .reroute_pop_o    (reroute_pop[bank]),
        .lq_replay_valid_i(lq_replay_valid[bank] && !fence_active),
        .lq_replay_uop_i  (lq_replay_uop[bank]),
        .lq_replay_wake_i (lq_replay_wake[bank]),
        .lq_replay_ready_o(lq_replay_ready[bank]),
        .sq_replay_valid_i(sq_replay_valid[bank]),
        .sq_replay_uop_i  (sq_replay_uop[bank]),
        .sq_replay_ready_o(sq_replay_ready[bank]),
        .fill_valid_i     (fill_valid[bank]),
        .fill_i           (fill[bank]),
        .fill_ready_o     (fill_ready[bank]),
        .fill_done_o      (fill_done[bank]),
        .probe_valid_i    (probe_offer[bank]),
        .probe_i          (probe[bank]),
        .probe_ready_o    (probe_ready[bank]),
        .probe_done_o     (probe_done[bank]),
        .read_sent_valid_i(read_sent_valid),
        .read_sent_line_i (read_sent_line),
        .read_sent_alias_i(read_sent_alias),
        .wb_valid_i       (wb_valid[bank]),
        .wb_i             (wb_store[bank]),
        .wb_ready_o       (wb_ready[bank]),
        .wb_credit_o      (wb_free[bank]),
        .e2_valid_o       (e2_valid[bank]),
        .e2_uop_o         (e2_uop[bank]),
        .tlb_rsp_i        (tlb_rsp[bank]),
        .e3_o             (e3[bank]),
        .e4_o             (e4[bank]),
        .flush_valid_i    (flush_valid_i),
        .flush_i          (flush_i),
        .stb1_purge_i     (fence_clear),
        .copy_live_i      (copy_live[bank]),
        .map_request_i    (bank_map_request),
        .pair_active_i    (pair_active),
        .pair_i           (pair_event[bank^1]),
        .pair_o           (pair_event[bank]),
        .fence_freeze_i   (fence_freeze),
        .fence_clear_i    (fence_clear),
        .uop_idle_o       (bank_uop_idle[bank]),
        .idle_o           (bank_idle[bank])
    );

    // Hold probes and the STB2 write-out while a fence freezes the banks. The
    // write-out stage still hands its stores on in the first freeze cycle, so
    // it is empty when the clear drops the write buffers.
    assign probe_offer[bank] = probe_valid[bank] && !fence_freeze;
    assign wb_credit[bank]   = fence_freeze ? '0 : wb_free[bank];

    // Give a replicated pair the fills and probes of its lower bank
    if (Cfg.variant == VARIANT_B && (bank % 2) == 1) begin : g_upper
      assign fill_valid[bank] = pair_active ? stage_valid[bank-1] : stage_valid[bank];
      assign fill[bank] = pair_active ? stage_fill[bank-1] : stage_fill[bank];
      assign probe_valid[bank] = pair_active ? port_probe_valid[bank-1] : port_probe_valid[bank];
      assign probe[bank] = pair_active ? port_probe[bank-1] : port_probe[bank];
      assign stage_ready[bank] = !pair_active && fill_ready[bank];
      assign stage_done[bank] = !pair_active && fill_done[bank];
      assign port_probe_ready[bank] = !pair_active && probe_ready[bank];
      assign port_probe_done[bank] = !pair_active && probe_done[bank];
    end else begin : g_own
      assign fill_valid[bank] = stage_valid[bank];
      assign fill[bank] = stage_fill[bank];
      assign probe_valid[bank] = port_probe_valid[bank];
      assign probe[bank] = port_probe[bank];
      assign stage_ready[bank] = fill_ready[bank];
      assign stage_done[bank] = fill_done[bank];
      assign port_probe_ready[bank] = probe_ready[bank];
      assign port_probe_done[bank] = probe_done[bank];
    end

    // Look up the store of a pair copy in E2 of an upper bank
    if ((Cfg.variant == VARIANT_B) && ((bank % 2) == 1)) begin : g_copy_live
      logic [SQ_IDX_W-1:0] copy_index;
      assign copy_index = e2_uop[bank].sq_id[SQ_IDX_W-1:0];
      assign copy_live[bank] = stb2_uncommitted[copy_index] &&
          (stb2_wrap[copy_index] == e2_uop[bank].sq_id[SQ_ID_W-1]);
    end else begin : g_no_copy
      assign copy_live[bank] = 1'b0;
    end

    // Hide the upper half of a pair-issued store from the units behind the banks
    always_comb begin
      e3_pair[bank] = e3[bank];
      e4_unit[bank] = e4[bank];
      if (e3[bank].uop.pair_copy) begin
        e3_pair[bank].valid = 1'b0;
      end
      if (e4[bank].uop.pair_copy) begin
        e4_unit[bank].valid = 1'b0;
      end
    end

    // Form the miss request from E3
    assign miss_valid[bank] = e3[bank].valid && (e3[bank].uop.kind == UOP_LOAD) &&
        e3[bank].tlb.hit && !e3[bank].tlb.fault && !e3[bank].uop.agu_fault && !e3[bank].hit;
    assign miss_req[bank].lq_id = e3[bank].uop.lq_id;
    assign miss_req[bank].line = e3[bank].tlb.pa[PA_W-1:LINE_OFFSET_W];
    assign miss_req[bank].alias_bits = alias_of(e3[bank].uop.va, map_banks(Cfg, bank_map));

    // Drive the load data port in E4
    assign load_data_valid_o[bank] = e4[bank].valid && (e4[bank].uop.kind != UOP_STORE);
    assign load_data_o[bank].cancel = !load_ok[bank];
    assign load_data_o[bank].lq_id = e4[bank].uop.lq_id;
    assign load_data_o[bank].data = e4[bank].data;

    assign ev_replay[bank] = (lq_replay_valid[bank] && lq_replay_ready[bank]) ||
        (sq_replay_valid[bank] && sq_replay_ready[bank] && !sq_replay_uop[bank].pair_copy);
    assign ev_miss[bank] = miss_valid[bank];
    assign ev_load[bank] = e3[bank].valid && (e3[bank].uop.kind == UOP_LOAD);
    assign ev_store[bank] = e3_unit[bank].valid && (e3_unit[bank].uop.kind == UOP_STORE);
    assign ev_check_wait[bank] = check_rsp_valid[bank] && check_rsp[bank].wait_store;

    // Hide an AMO in E3 from STB2, the LQ and the predictors, which hold no entry for it
    always_comb begin
      e3_unit[bank] = e3_pair[bank];
      if (amo_e3_claim[bank]) begin
        e3_unit[bank].valid = 1'b0;
      end
    end
  end

  // Second-level store buffer
  csl_stb2 #(
      .Cfg(Cfg)
  ) u_stb2 (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .dispatch_valid_i  (dispatch_fire),
      .dispatch_i        (dispatch_i),
      .dispatch_ready_o  (stb2_dispatch_ready),
      .dispatch_sq_id_o  (dispatch_sq_id),
      .e3_i              (e3_unit),
      .ssbd_i            (ssbd),
      .release_valid_o   (release_valid),
      .release_o         (release_data),
      .check_rsp_valid_o (check_rsp_valid),
      .check_rsp_o       (check_rsp),
      .complete_o        (stb2_complete),
      .replay_valid_o    (sq_replay_valid),
      .replay_uop_o      (sq_replay_uop),
      .replay_ready_i    (sq_replay_ready),
      .walk_done_valid_i (walk_done_valid),
      .walk_done_id_i    (walk_done_id),
      .walk_done_fault_i (walk_done_fault),
      .walk_done_access_i(walk_done_access),
      .commit_stores_i   (commit_i.stores),
      .drain_valid_o     (drain_valid),
      .drain_o           (drain_store),
      .drain_ready_i     (drain_ready),
      .wb_credit_i       (wb_credit),
      .wb_valid_o        (wb_valid),
      .wb_o              (wb_store),
      .wb_ready_i        (wb_ready),
      .visible_sq_id_o   (visible_sq_id),
      .head_sq_id_o      (stb2_head_sq_id),
      .uncommitted_o     (stb2_uncommitted),
      .wrap_o            (stb2_wrap),
      .empty_o           (stb2_empty),
      .flush_valid_i     (flush_valid_i),
      .flush_i           (flush_i),
      .bank_map_i        (bank_map_stb2),
      .replay_hold_i     (fence_active),
      .sc_done_valid_i   (amo_sc_done_valid),
      .sc_done_sq_id_i   (amo_sc_done_sq_id),
      .sc_done_success_i (amo_sc_done_success)
  );

  // Search the LQ in the cycle the probe's bank is done. A probe or an AMO invalidation
  // goes first, and the search of a successful SC then waits a cycle, which is safe
  // because probes are at least three cycles apart.
  always_comb begin
    probe_snoop = 1'b0;
    snoop_valid = 1'b0;
    // Pick the atomics line without its valid, which follows the L2 ready late in the cycle
    snoop_line  = sc_snoop_pending_q ? sc_snoop_line_q : amo_snoop_line;
    for (int bank = 0; bank < Banks; bank++) begin
      if (port_probe_done[bank]) begin
        probe_snoop = 1'b1;
        snoop_valid = 1'b1;
        snoop_line  = port_probe[bank].line;
      end
    end
    if (!probe_snoop && (sc_snoop_pending_q || amo_snoop_valid)) begin
      snoop_valid = 1'b1;
    end
  end

  // Load the SC line in every cycle without a waiting search, to keep the late valid off
  // the enable
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sc_snoop_pending_q <= 1'b0;
      sc_snoop_line_q <= '0;
    end else begin
      sc_snoop_pending_q <= probe_snoop && (amo_snoop_valid || sc_snoop_pending_q);
      if (!sc_snoop_pending_q) begin
        sc_snoop_line_q <= amo_snoop_line;
      end
    end
  end

  // Load queue
  csl_lq #(
      .Cfg(Cfg)
  ) u_lq (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .dispatch_valid_i    (dispatch_fire),
      .dispatch_i          (dispatch_i),
      .dispatch_ready_o    (lq_dispatch_ready),
      .dispatch_lq_id_o    (dispatch_lq_id),
      .e3_i                (e3_unit),
      .e4_i                (e4_unit),
      .ssbd_i              (ssbd),
      .release_valid_i     (release_valid),
      .release_i           (release_data),
      .load_ok_o           (load_ok),
      .check_rsp_valid_i   (check_rsp_valid),
      .check_rsp_i         (check_rsp),
      .miss_rsp_valid_i    (miss_rsp_valid),
      .miss_rsp_i          (miss_rsp),
      .wake_valid_i        (wake_valid),
      .wake_i              (wake),
      .mshr_freed_i        (mshr_freed),
      .walk_done_valid_i   (walk_done_valid),
      .walk_done_id_i      (walk_done_id),
      .walk_done_fault_i   (walk_done_fault),
      .walk_done_access_i  (walk_done_access),
      .visible_sq_id_i     (visible_sq_id),
      .probe_valid_i       (snoop_valid),
      .probe_line_i        (snoop_line),
      .tso_i               (tso_mode),
      .hold_valid_i        (amo_order_hold_valid),
      .hold_lq_id_i        (amo_order_hold_lq_id),
      .replay_valid_o      (lq_replay_valid),
      .replay_uop_o        (lq_replay_uop),
      .replay_wake_o       (lq_replay_wake),
      .replay_ready_i      (lq_replay_ready),
      .complete_o          (lq_complete),
      .redispatch_valid_o  (lq_redispatch_valid),
      .redispatch_ready_i  (lq_redispatch_ready),
      .redispatch_o        (lq_redispatch),
      .commit_loads_i      (commit_i.loads),
      .flush_valid_i       (flush_valid_i),
      .flush_i             (flush_i),
      .order_valid_o       (order_valid),
      .order_lq_id_o       (order_lq_id),
      .order_sq_id_o       (order_sq_id),
      .ev_order_violation_o(ev_order_violation),
      .ev_redispatch_o     (lq_ev_redispatch),
      .bank_map_i          (bank_map_lq),
      .replay_hold_i       (fence_active)
  );

  // Present the redispatch of an LR or AMO at the head first, since it is older than any
  // load. When the LQ names the same LR, its request is kept for its skip_stb1 bit.
  assign amo_redispatch_first = amo_redispatch_valid &&
      !(lq_redispatch_valid && (lq_redispatch.lq_id == amo_redispatch.lq_id));
  assign redispatch_valid_o = amo_redispatch_valid || lq_redispatch_valid;
  assign redispatch_o = amo_redispatch_first ? amo_redispatch : lq_redispatch;
  assign lq_redispatch_ready = redispatch_ready_i && !amo_redispatch_first;
  assign amo_redispatch_ready = redispatch_ready_i && amo_redispatch_valid &&
      (redispatch_o.lq_id == amo_redispatch.lq_id);
  assign ev_redispatch = lq_ev_redispatch || (amo_redispatch_first && redispatch_ready_i);
  assign redispatch_taken = redispatch_valid_o && redispatch_ready_i;

  // Miss handling
  csl_mshr #(
      .Cfg(Cfg)
  ) u_mshr (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .miss_valid_i      (miss_valid),
      .miss_req_i        (miss_req),
      .miss_rsp_valid_o  (miss_rsp_valid),
      .miss_rsp_o        (miss_rsp),
      .read_query_valid_o(read_query_valid),
      .read_query_line_o (read_query_line),
      .drain_holds_line_i(drain_holds_line),
      .read_valid_o      (read_valid),
      .read_ready_i      (read_ready),
      .read_o            (read_req),
      .read_sent_valid_o (read_sent_valid),
      .read_sent_line_o  (read_sent_line),
      .read_sent_alias_o (read_sent_alias),
      .fill_rsp_valid_i  (fill_rsp_valid),
      .fill_rsp_ready_o  (fill_rsp_ready),
      .fill_rsp_i        (fill_rsp),
      .fill_valid_o      (stage_valid),
      .fill_o            (stage_fill),
      .fill_ready_i      (stage_ready),
      .fill_done_i       (stage_done),
      .wake_valid_o      (wake_valid),
      .wake_o            (wake),
      .mshr_freed_o      (mshr_freed),
      .bank_map_i        (bank_map_mshr),
      .idle_o            (mshr_idle),
      .line_query_i      (amo_mshr_query_line),
      .line_open_o       (amo_mshr_line_open),
      .read_block_valid_i(amo_read_block_valid),
      .read_block_line_i (amo_read_block_line)
  );

  // Write-through drain
  csl_drain #(
      .Cfg(Cfg)
  ) u_drain (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .store_valid_i   (drain_valid),
      .store_i         (drain_store),
      .store_ready_o   (drain_ready),
      .stb2_head_i     (stb2_head_sq_id),
      .tso_i           (tso_mode),
      .barrier_i       (amo_drain_barrier),
      .switch_arm_i    (drain_arm),
      .switch_track_i  (drain_track),
      .switch_point_i  (drain_point),
      .switch_barrier_i(drain_barrier),
      .switch_acked_o  (drain_switch_acked),
      .query_valid_i   (read_query_valid),
      .query_line_i    (read_query_line),
      .query_hit_o     (drain_holds_line),
      .write_valid_o   (write_valid),
      .write_ready_i   (write_ready),
      .write_o         (write_req),
      .write_ack_i     (drain_write_ack),
      .acked_o         (drain_acked)
  );

  // L2 channels, probes and link
  csl_l2_port #(
      .Cfg(Cfg)
  ) u_l2_port (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .l2_req_valid_o  (l2_req_valid_o),
      .l2_req_ready_i  (l2_req_ready_i),
      .l2_req_o        (l2_req_o),
      .l2_rsp_valid_i  (l2_rsp_valid_i),
      .l2_rsp_ready_o  (l2_rsp_ready_o),
      .l2_rsp_i        (l2_rsp_i),
      .probe_ack_o     (probe_ack_o),
      .link_active_o   (link_active_o),
      .link_ready_i    (link_ready_i),
      .link_up_o       (link_up),
      .read_valid_i    (read_valid),
      .read_ready_o    (read_ready),
      .read_i          (read_req),
      .write_valid_i   (write_valid),
      .write_ready_o   (write_ready),
      .write_i         (write_req),
      .fill_valid_o    (fill_rsp_valid),
      .fill_ready_i    (fill_rsp_ready),
      .fill_o          (fill_rsp),
      .write_ack_o     (write_ack),
      .write_error_o   (write_ack_error),
      .probe_valid_o   (port_probe_valid),
      .probe_o         (port_probe),
      .probe_ready_i   (port_probe_ready),
      .probe_done_i    (port_probe_done),
      .probe_ack_line_o(amo_probe_ack_line),
      .amo_valid_i     (amo_l2_req_valid),
      .amo_ready_o     (amo_l2_req_ready),
      .amo_i           (amo_l2_req),
      .amo_rsp_valid_o (amo_rsp_valid),
      .inval_valid_i   (amo_inval_valid),
      .inval_ready_o   (amo_inval_ready),
      .inval_i         (amo_inval),
      .inval_done_o    (amo_inval_done),
      .ack_hold_i      (amo_ack_hold),
      .ack_hold_line_i (amo_ack_hold_line),
      .bank_map_i      (bank_map_l2_port)
  );

  // Atomics and fences
  for (genvar bank = 0; bank < Banks; bank++) begin : g_fill_seen
    assign fill_seen[bank] = fill_valid[bank] && fill_ready[bank];
    assign fill_set[bank]  = fill[bank].set;
  end

  csl_amo #(
      .Cfg     (Cfg),
      .l2_req_t(csl_l2_req_t),
      .l2_rsp_t(csl_l2_rsp_t)
  ) u_amo (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .dispatch_valid_i      (dispatch_fire),
      .dispatch_i            (dispatch_i),
      .dispatch_lq_id_i      (dispatch_lq_id),
      .dispatch_sq_id_i      (dispatch_sq_id),
      .dispatch_amo_id_o     (dispatch_amo_id),
      .dispatch_ready_o      (amo_dispatch_ready),
      .e3_i                  (e3_pair),
      .e4_i                  (e4_unit),
      .load_ok_i             (load_ok),
      .walk_done_valid_i     (walk_done_valid),
      .walk_done_id_i        (walk_done_id),
      .walk_done_fault_i     (walk_done_fault),
      .walk_done_access_i    (walk_done_access),
      .load_complete_i       (lq_complete),
      .load_complete_taken_o (lq_complete_taken),
      .store_complete_i      (stb2_complete),
      .store_complete_taken_o(stb2_complete_taken),
      .e3_amo_o              (amo_e3_claim),
      .issue_store_i         (issue_store),
      .issue_ready_i         (issue_ready_o),
      .issue_lq_id_i         (issue_lq_id),
      .issue_sq_id_i         (issue_sq_id),
      .issue_atomic_o        (issue_atomic),
      .go_i                  (commit_i.go),
      .go_rob_id_i           (commit_i.go_rob_id),
      .flush_valid_i         (flush_valid_i),
      .flush_i               (flush_i),
      .visible_sq_id_i       (visible_sq_id),
      .drain_acked_i         (drain_acked),
      .write_ack_i           (write_ack),
      .write_ack_taken_o     (amo_write_ack_taken),
      .barrier_valid_o       (amo_drain_barrier),
      .barrier_ready_i       (1'b1),
      .mshr_query_line_o     (amo_mshr_query_line),
      .mshr_line_open_i      (amo_mshr_line_open),
      .read_block_valid_o    (amo_read_block_valid),
      .read_block_line_o     (amo_read_block_line),
      .probe_ack_i           (probe_ack_o),
      .probe_ack_line_i      (amo_probe_ack_line),
      .ack_hold_o            (amo_ack_hold),
      .ack_hold_line_o       (amo_ack_hold_line),
      .fill_seen_i           (fill_seen),
      .fill_set_i            (fill_set),
      .inval_valid_o         (amo_inval_valid),
      .inval_ready_i         (amo_inval_ready),
      .inval_o               (amo_inval),
      .inval_done_i          (amo_inval_done),
      .snoop_valid_o         (amo_snoop_valid),
      .snoop_line_o          (amo_snoop_line),
      .order_hold_valid_o    (amo_order_hold_valid),
      .order_hold_lq_id_o    (amo_order_hold_lq_id),
      .l2_req_valid_o        (amo_l2_req_valid),
      .l2_req_ready_i        (amo_l2_req_ready),
      .l2_req_o              (amo_l2_req),
      .amo_rsp_valid_i       (amo_rsp_valid),
      .amo_rsp_i             (l2_rsp_i),
      .sc_done_valid_o       (amo_sc_done_valid),
      .sc_done_sq_id_o       (amo_sc_done_sq_id),
      .sc_done_success_o     (amo_sc_done_success),
      .redispatch_valid_o    (amo_redispatch_valid),
      .redispatch_ready_i    (amo_redispatch_ready),
      .redispatch_o          (amo_redispatch),
      .redispatch_taken_i    (redispatch_taken),
      .port_redispatch_i     (redispatch_o),
      .complete_valid_o      (amo_complete_valid),
      .complete_ready_i      (amo_complete_ready),
      .complete_o            (amo_complete),
      .bank_map_i            (bank_map_amo)
  );

  assign drain_write_ack = write_ack && !amo_write_ack_taken;

  // Give the completions of LR and SC to the atomics unit
  always_comb begin
    complete_o.load = lq_complete;
    for (int k = 0; k < SLICES; k++) begin
      if (lq_complete_taken[k]) begin
        complete_o.load[k].valid = 1'b0;
      end
    end
  end

  // Put an atomics completion into the first other slot that STB2 leaves free
  always_comb begin
    complete_o.other   = stb2_complete;
    amo_complete_ready = 1'b0;
    for (int k = 0; k < SLICES; k++) begin
      if (stb2_complete_taken[k]) begin
        complete_o.other[k].valid = 1'b0;
      end
    end
    for (int k = 0; k < SLICES; k++) begin
      if (!complete_o.other[k].valid && !amo_complete_ready) begin
        amo_complete_ready = 1'b1;
        if (amo_complete_valid) begin
          complete_o.other[k] = amo_complete;
        end
      end
    end
  end

  // Let a fence go on once nothing issued under the old map is in flight
  assign fence_quiet = agu_idle && mshr_idle && (&bank_uop_idle) && !(|sq_replay_valid);
  assign fence_idle  = &bank_idle;

  // Registers and counters
  csl_ctl #(
      .Cfg(Cfg)
  ) u_ctl (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .reg_req_valid_i     (reg_req_valid_i),
      .reg_req_ready_o     (reg_req_ready_o),
      .reg_req_i           (reg_req_i),
      .reg_rsp_valid_o     (reg_rsp_valid_o),
      .reg_rsp_o           (reg_rsp_o),
      .tso_o               (tso_mode),
      .ssbd_o              (ssbd),
      .flush_valid_i       (flush_valid_i),
      .flush_sq_id_i       (flush_i.sq_id),
      .stb2_head_i         (visible_sq_id),
      .stb2_tail_i         (dispatch_sq_id[0]),
      .drain_arm_o         (drain_arm),
      .drain_track_o       (drain_track),
      .drain_point_o       (drain_point),
      .drain_barrier_o     (drain_barrier),
      .drain_switch_acked_i(drain_switch_acked),
      .bank_map_o          (bank_map),
      .bank_map_agu_o      (bank_map_agu),
      .bank_map_request_o  (bank_map_request),
      .bank_map_stb2_o     (bank_map_stb2),
      .bank_map_lq_o       (bank_map_lq),
      .bank_map_mshr_o     (bank_map_mshr),
      .bank_map_l2_port_o  (bank_map_l2_port),
      .bank_map_amo_o      (bank_map_amo),
      .bank_map_pred_o     (bank_map_pred),
      .fence_active_o      (fence_active),
      .fence_freeze_o      (fence_freeze),
      .fence_clear_o       (fence_clear),
      .fence_quiet_i       (fence_quiet),
      .fence_idle_i        (fence_idle),
      .link_up_i           (link_up),
      .stb2_empty_i        (stb2_empty),
      .drain_acked_i       (drain_acked),
      .write_error_i       (write_ack & write_ack_error),
      .ev_load_i           (ev_load),
      .ev_store_i          (ev_store),
      .ev_check_wait_i     (ev_check_wait),
      .ev_order_violation_i(ev_order_violation),
      .ev_redispatch_i     (ev_redispatch),
      .ev_reroute_i        (ev_reroute),
      .ev_replay_i         (ev_replay),
      .ev_miss_i           (ev_miss)
  );

  // Assertions

`ifndef SYNTHESIS
  // Keep issue closed for the whole fence
  assert property (@(posedge clk_i) disable iff (!rst_ni) fence_active |-> issue_ready_o == '0)
  else $error("issue open during a bank fence");

  // Give a bank slot only to a µop of that bank under the map in force, so none
  // started under the old map reaches E2 after the switch. Stores predicted not
  // to forward stay on their slice, and variant B spreads pairs over two banks.
  for (genvar bank = 0; bank < Banks; bank++) begin : g_map_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        e2_valid[bank] && (Cfg.variant == VARIANT_A) &&
        !((e2_uop[bank].kind == UOP_STORE) && e2_uop[bank].nfs) |->
        bank_of(
        e2_uop[bank].va, map_banks(Cfg, bank_map)
    ) == SLICE_W'(bank))
    else $error("bank %0d took a µop of another bank", bank);

    // Keep each bank's copy of the map equal to the map in force
    assert property (@(posedge clk_i) disable iff (!rst_ni) g_bank[bank].u_dbank.map_q == bank_map)
    else $error("bank %0d map copy differs from the map in force", bank);
  end

  logic reset_active;

  assign reset_active = !rst_ni;

  a_l2_req_held :
  assert property (@(posedge clk_i) disable iff (reset_active)
    l2_req_valid_o && !l2_req_ready_i |=> l2_req_valid_o && $stable(
      l2_req_o
  ));

  a_ptw_req_held :
  assert property (@(posedge clk_i) disable iff (reset_active)
    ptw_req_valid_o && !ptw_req_ready_i |=> ptw_req_valid_o && $stable(
      ptw_req_o
  ));

  // A waiting redispatch request may only be replaced by one for an older µop
  a_redispatch_held :
  assert property (@(posedge clk_i) disable iff (reset_active)
    redispatch_valid_o && !redispatch_ready_i && !flush_valid_i |=> redispatch_valid_o && ($stable(
      redispatch_o
  ) || lq_older(
      redispatch_o.lq_id, $past(redispatch_o.lq_id)
  )));

  a_no_l2_req_before_link :
  assert property (@(posedge clk_i) disable iff (reset_active)
    l2_req_valid_o |-> link_ready_i && link_active_o);

  a_sc_snoop_once :
  assert property (@(posedge clk_i) disable iff (reset_active) sc_snoop_pending_q |-> !probe_snoop);

  // The waiting SC line is loaded only while no search waits, so no second SC search may come then
  a_sc_snoop_single :
  assert property (@(posedge clk_i) disable iff (reset_active) sc_snoop_pending_q |-> !amo_snoop_valid);

  // Count each dispatched µop until it completes or a flush removes it
  localparam int unsigned RobIds = 1 << $bits(rob_id_t);

  logic [RobIds-1:0] rob_open;
  mem_op_e rob_op[RobIds];
  lq_id_t rob_lq_id[RobIds];
  sq_id_t rob_sq_id[RobIds];
  amo_id_t rob_amo_id[RobIds];

  function automatic logic flush_removes(rob_id_t rob, csl_flush_t flush);
    logic removes;
    unique case (rob_op[rob])
      MEM_LOAD, MEM_LR, MEM_AMO: removes = !lq_entry_older(rob_lq_id[rob], flush.lq_id);
      MEM_STORE, MEM_SC: removes = !sq_entry_older(rob_sq_id[rob], flush.sq_id);
      default: removes = !amo_entry_older(rob_amo_id[rob], flush.amo_id);
    endcase
    return removes;
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rob_open <= '0;
    end else begin
      automatic logic [RobIds-1:0] open_next = rob_open;

      for (int k = 0; k < 2 * SLICES; k++) begin
        automatic
        logic
        done_valid = (k < SLICES) ? complete_o.load[k].valid : complete_o.other[k-SLICES].valid;
        automatic
        rob_id_t
        done_rob = (k < SLICES) ? complete_o.load[k].rob_id : complete_o.other[k-SLICES].rob_id;
        if (done_valid && !(flush_valid_i && rob_open[done_rob] && flush_removes(
                done_rob, flush_i
            ))) begin
          a_completion_outstanding :
          assert (open_next[done_rob])
          else $error("completion of ROB id %0d, which is not outstanding", done_rob);
          open_next[done_rob] = 1'b0;
        end
      end

      if (flush_valid_i) begin
        for (int unsigned rob = 0; rob < RobIds; rob++) begin
          if (open_next[rob] && flush_removes(rob_id_t'(rob), flush_i)) begin
            open_next[rob] = 1'b0;
          end
        end
      end

      if (dispatch_fire) begin
        for (int k = 0; k < DISPATCH_WIDTH; k++) begin
          if (dispatch_i.slot[k].valid) begin
            automatic rob_id_t rob = dispatch_i.slot[k].rob_id;
            a_dispatch_once :
            assert (!open_next[rob])
            else $error("ROB id %0d dispatched again before it completed", rob);
            open_next[rob] = 1'b1;
            rob_op[rob] <= dispatch_i.slot[k].op;
            rob_lq_id[rob] <= dispatch_rsp_o.slot[k].lq_id;
            rob_sq_id[rob] <= dispatch_rsp_o.slot[k].sq_id;
            rob_amo_id[rob] <= dispatch_rsp_o.slot[k].amo_id;
          end
        end
      end

      rob_open <= open_next;
    end
  end

  // Count probes taken from the channel against their acknowledgements
  logic [1:0] probes_open_q;
  logic probe_taken;
  assign probe_taken = l2_rsp_valid_i && l2_rsp_ready_o && (l2_rsp_i.op == L2_PROBE);
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      probes_open_q <= '0;
    end else begin
      probes_open_q <= probes_open_q + 2'(probe_taken) - 2'(probe_ack_o);
    end
  end

  // One acknowledgement per probe, and at most one probe open
  assert property (@(posedge clk_i) disable iff (!rst_ni) probe_ack_o |-> probes_open_q != '0)
  else $error("probe acknowledged twice");
  assert property (@(posedge clk_i) disable iff (!rst_ni) probes_open_q <= 2'd1)
  else $error("probe taken before the last one was acknowledged");

  // Write a store part into an STB1 only while STB2 holds it uncommitted under the same SQ id and
  // wrap bit, so that no entry outlives its store. A part other than a pair copy is written before
  // its translation or by its replay, and never while it waits for a walk.
  for (genvar bank = 0; bank < Banks; bank++) begin : g_stb1_check
    sq_id_t alloc_sq_id;
    logic [SQ_IDX_W-1:0] alloc_index;
    logic alloc_part;
    logic alloc_copy;

    assign alloc_sq_id = g_bank[bank].u_dbank.e2_uop_q.sq_id;
    assign alloc_index = alloc_sq_id[SQ_IDX_W-1:0];
    assign alloc_part  = g_bank[bank].u_dbank.e2_uop_q.split && g_bank[bank].u_dbank.e2_uop_q.part;
    assign alloc_copy  = g_bank[bank].u_dbank.e2_uop_q.pair_copy;

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        g_bank[bank].u_dbank.u_stb1.alloc_kept |-> stb2_uncommitted[alloc_index] &&
        (stb2_wrap[alloc_index] == alloc_sq_id[SQ_ID_W-1]) &&
        (alloc_copy || u_stb2.stb1_open[alloc_index][alloc_part]))
    else $error("bank %0d wrote STB1 for SQ id %h, not open in STB2", bank, alloc_sq_id);
  end

  // Replicated pairs take fills and probes in the same slots and keep the same lines
  if (Cfg.variant == VARIANT_B) begin : g_pair_check
    for (genvar pair = 0; pair < Banks / 2; pair++) begin : g_pair
      localparam int unsigned Lower = 2 * pair;
      localparam int unsigned Upper = 2 * pair + 1;

      assert property (@(posedge clk_i) disable iff (!rst_ni)
          pair_active |-> (fill_ready[Lower] == fill_ready[Upper]) &&
          (fill_done[Lower] == fill_done[Upper]))
      else $error("pair %0d took a fill in different slots", pair);

      assert property (@(posedge clk_i) disable iff (!rst_ni)
          pair_active |-> (probe_ready[Lower] == probe_ready[Upper]) &&
          (probe_done[Lower] == probe_done[Upper]))
      else $error("pair %0d took a probe in different slots", pair);

      assert property (@(posedge clk_i) disable iff (!rst_ni)
          pair_active |->
          (g_bank[Lower].u_dbank.u_array.valid_q == g_bank[Upper].u_dbank.u_array.valid_q) &&
          (g_bank[Lower].u_dbank.u_array.plru_q == g_bank[Upper].u_dbank.u_array.plru_q))
      else $error("pair %0d valid bits or replacement state differ", pair);

      assert property (@(posedge clk_i) disable iff (!rst_ni)
          pair_active && fill_ready[Lower] |->
          (g_bank[Lower].u_dbank.u_array.fill_way == g_bank[Upper].u_dbank.u_array.fill_way) &&
          (g_bank[Lower].u_dbank.e2_set_q == g_bank[Upper].u_dbank.e2_set_q) &&
          (g_bank[Lower].u_dbank.e2_tag_q == g_bank[Upper].u_dbank.e2_tag_q))
      else $error("pair %0d wrote a fill into different ways", pair);

      // A store replay of the pair loses at most one slot more than a replay of one bank to
      // sources outside the replay bound, because each bank can give one slot to its own aged
      // LQ replay while the other waits
      localparam int unsigned PairLostMax = 5;
      logic pair_offer;
      logic pair_higher;
      logic [3:0] pair_lost_q;
      assign pair_offer = pair_active && sq_replay_valid[Upper] && sq_replay_uop[Upper].pair_copy;
      assign pair_higher = g_bank[Lower].u_dbank.u_slot.u_arb.replay_higher ||
          g_bank[Upper].u_dbank.u_slot.u_arb.replay_higher;
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          pair_lost_q <= '0;
        end else if (!pair_offer || sq_replay_ready[Upper]) begin
          pair_lost_q <= '0;
        end else if (!pair_higher && (pair_lost_q != '1)) begin
          pair_lost_q <= pair_lost_q + 4'd1;
        end
      end
      assert property (@(posedge clk_i) disable iff (!rst_ni) pair_lost_q <= 4'(PairLostMax))
      else $error("pair %0d store replay waited past its bound", pair);
    end
  end
`endif

endmodule
