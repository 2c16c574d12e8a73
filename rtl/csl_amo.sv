// Atomics and fences

module csl_amo
  import csl_pkg::*;
  import csl_amo_pkg::*;
#(
    parameter csl_cfg_t Cfg = CslCfgDefault,
    parameter type l2_req_t = csl_l2_req_t,
    parameter type l2_rsp_t = csl_l2_rsp_t
) (
    input logic clk_i,
    input logic rst_ni,

    // Dispatch
    input  logic                               dispatch_valid_i,
    input  csl_dispatch_t                      dispatch_i,
    input  lq_id_t        [DISPATCH_WIDTH-1:0] dispatch_lq_id_i,
    input  sq_id_t        [DISPATCH_WIDTH-1:0] dispatch_sq_id_i,
    output amo_id_t       [DISPATCH_WIDTH-1:0] dispatch_amo_id_o,
    output logic                               dispatch_ready_o,

    // Slice results and unit completions
    input  csl_e3_t            [SLICES-1:0] e3_i,
    input  csl_e4_t            [SLICES-1:0] e4_i,
    input  logic               [SLICES-1:0] load_ok_i,
    input  logic                            walk_done_valid_i,
    input  walk_id_t                        walk_done_id_i,
    input  logic                            walk_done_fault_i,
    input  logic                            walk_done_access_i,
    input  csl_complete_slot_t [SLICES-1:0] load_complete_i,
    output logic               [SLICES-1:0] load_complete_taken_o,
    input  csl_complete_slot_t [SLICES-1:0] store_complete_i,
    output logic               [SLICES-1:0] store_complete_taken_o,
    output logic               [SLICES-1:0] e3_amo_o,
    input  logic               [SLICES-1:0] issue_store_i,
    input  logic               [SLICES-1:0] issue_ready_i,
    input  lq_id_t             [SLICES-1:0] issue_lq_id_i,
    input  sq_id_t             [SLICES-1:0] issue_sq_id_i,
    output logic               [SLICES-1:0] issue_atomic_o,

    // Go and flush
    input logic       go_i,
    input rob_id_t    go_rob_id_i,
    input logic       flush_valid_i,
    input csl_flush_t flush_i,

    // Older stores
    input  sq_id_t visible_sq_id_i,
    input  logic   drain_acked_i,
    input  logic   write_ack_i,
    output logic   write_ack_taken_o,
    output logic   barrier_valid_o,
    input  logic   barrier_ready_i,

    // Misses of the line of an AMO
    output line_t mshr_query_line_o,
    input  logic  mshr_line_open_i,
    output logic  read_block_valid_o,
    output line_t read_block_line_o,

    // Probes and fills
    input  logic                          probe_ack_i,
    input  line_t                         probe_ack_line_i,
    output logic                          ack_hold_o,
    output line_t                         ack_hold_line_o,
    input  logic  [SLICES-1:0]            fill_seen_i,
    input  logic  [SLICES-1:0][SET_W-1:0] fill_set_i,

    // L1 invalidation and LQ search
    output logic       inval_valid_o,
    input  logic       inval_ready_i,
    output csl_probe_t inval_o,
    input  logic       inval_done_i,
    output logic       snoop_valid_o,
    output line_t      snoop_line_o,
    output logic       order_hold_valid_o,
    output lq_id_t     order_hold_lq_id_o,

    // L2 requests and AMO responses
    output logic    l2_req_valid_o,
    input  logic    l2_req_ready_i,
    output l2_req_t l2_req_o,
    input  logic    amo_rsp_valid_i,
    input  l2_rsp_t amo_rsp_i,

    // SC outcome for STB2
    output logic   sc_done_valid_o,
    output sq_id_t sc_done_sq_id_o,
    output logic   sc_done_success_o,

    // Redispatch of an LR or AMO at the head, and every request the core takes
    output logic            redispatch_valid_o,
    input  logic            redispatch_ready_i,
    output csl_redispatch_t redispatch_o,
    input  logic            redispatch_taken_i,
    input  csl_redispatch_t port_redispatch_i,

    // Completion
    output logic               complete_valid_o,
    input  logic               complete_ready_i,
    output csl_complete_slot_t complete_o,

    // Bank map in force
    input csl_bank_map_e bank_map_i
);

  // Virtual address bits that select the bank and set under every map
  localparam int unsigned ResvIndexMsb = 13;

  // Address banks and aliases of the map in force
  int unsigned map_count;
  logic [ALIAS_W-1:0] last_alias;

  assign map_count  = map_banks(Cfg, bank_map_i);
  assign last_alias = (map_count == 4) ? ALIAS_W'(3) : ALIAS_W'(1);

  typedef enum logic [3:0] {
    EXEC_IDLE       = 4'd0,
    EXEC_BARRIER    = 4'd1,
    EXEC_ACKS       = 4'd2,
    EXEC_LR         = 4'd3,
    EXEC_DECIDE     = 4'd4,
    EXEC_WRITE      = 4'd5,
    EXEC_MSHR       = 4'd6,
    EXEC_INVAL      = 4'd7,
    EXEC_INVAL_WAIT = 4'd8,
    EXEC_AMO        = 4'd9,
    EXEC_RESP       = 4'd10,
    EXEC_REDISPATCH = 4'd11,
    EXEC_DONE       = 4'd12
  } exec_state_e;

  // Record queue
  logic head_valid;
  amo_record_t head;
  logic pop;
  logic head_failed;
  logic exc_valid;
  csl_complete_slot_t exc_slot;
  amo_idx_t exc_index;
  logic exc_taken;
  logic exc_offer_valid_q;
  csl_complete_slot_t exc_offer_q;
  amo_idx_t exc_offer_index_q;

  // Execution state
  exec_state_e state_q;
  exec_state_e state_d;
  logic go_pending_q;
  rob_id_t go_rob_q;
  logic [XLEN-1:0] value_q;
  logic [XLEN-1:0] value_d;
  logic error_q;
  logic error_d;
  logic [ALIAS_W-1:0] alias_q;
  logic [ALIAS_W-1:0] alias_d;
  logic sc_ack_pending_q;
  logic start;
  logic head_removed;
  logic flush_owed_q;

  // Reservation
  logic resv_valid_q;
  line_t resv_line_q;
  logic [ResvIndexMsb:LINE_OFFSET_W] resv_index_q;
  logic [XLEN-1:0] resv_va;
  logic [SLICE_W-1:0] resv_bank;
  logic [SET_W-1:0] resv_set_index;
  logic fill_on_resv;
  logic resv_set;
  logic resv_clear;

  // Head views
  line_t head_line;
  logic older_left;
  logic older_acked;
  logic write_then_read;
  logic probe_on_head;
  logic lr_ready;
  logic exception_known;
  logic address_known;
  logic sc_success;
  logic [XLEN-1:0] operand;
  logic [LINE_BYTES*8-1:0] old_line;

  // Squash bound
  logic queue_hold_valid;
  lq_id_t queue_hold_lq_id;
  logic sc_hold;

  csl_amo_queue #(
      .Cfg(Cfg)
  ) u_queue (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .dispatch_valid_i      (dispatch_valid_i),
      .dispatch_i            (dispatch_i),
      .dispatch_lq_id_i      (dispatch_lq_id_i),
      .dispatch_sq_id_i      (dispatch_sq_id_i),
      .dispatch_amo_id_o     (dispatch_amo_id_o),
      .dispatch_ready_o      (dispatch_ready_o),
      .e3_i                  (e3_i),
      .e4_i                  (e4_i),
      .load_ok_i             (load_ok_i),
      .walk_done_valid_i     (walk_done_valid_i),
      .walk_done_id_i        (walk_done_id_i),
      .walk_done_fault_i     (walk_done_fault_i),
      .walk_done_access_i    (walk_done_access_i),
      .load_complete_i       (load_complete_i),
      .load_complete_taken_o (load_complete_taken_o),
      .store_complete_i      (store_complete_i),
      .store_complete_taken_o(store_complete_taken_o),
      .e3_amo_o              (e3_amo_o),
      .issue_store_i         (issue_store_i),
      .issue_ready_i         (issue_ready_i),
      .issue_lq_id_i         (issue_lq_id_i),
      .issue_sq_id_i         (issue_sq_id_i),
      .issue_atomic_o        (issue_atomic_o),
      .probe_ack_i           (probe_ack_i),
      .probe_ack_line_i      (probe_ack_line_i),
      .flush_valid_i         (flush_valid_i),
      .flush_i               (flush_i),
      .head_valid_o          (head_valid),
      .head_o                (head),
      .head_removed_o        (head_removed),
      .pop_i                 (pop),
      .head_failed_i         (head_failed),
      .exc_valid_o           (exc_valid),
      .exc_o                 (exc_slot),
      .exc_index_o           (exc_index),
      .exc_taken_i           (exc_taken),
      .exc_taken_index_i     (exc_offer_index_q),
      .order_hold_valid_o    (queue_hold_valid),
      .order_hold_lq_id_o    (queue_hold_lq_id)
  );

  // Derive the head conditions
  assign head_line = head.pa[PA_W-1:LINE_OFFSET_W];
  // Compare the STB2 head as a live entry, because a µop dispatched into a full STB2 has the
  // head's index and the other wrap bit
  assign older_left = !sq_entry_older(visible_sq_id_i, head.sq_id);
  assign older_acked = older_left && drain_acked_i && !sc_ack_pending_q;
  assign write_then_read = (head.op == MEM_FENCE) &&
      (head.pred[FENCE_W] || head.pred[FENCE_O]) && (head.succ[FENCE_R] || head.succ[FENCE_I]);
  assign probe_on_head = probe_ack_i && (probe_ack_line_i == head_line);
  assign lr_ready = head.unit_done && head.lr_read;
  assign exception_known = head.misaligned || head.fault;
  // An AMO counts its address as known once translated, so a walk that ends in a fault leaves
  // no barrier behind
  assign address_known = is_fence_op(
      head.op
  ) || ((head.op == MEM_AMO) ? head.translated : head.unit_done);
  assign sc_success = resv_valid_q && (resv_line_q == head_line) && !probe_on_head;
  assign operand = XLEN'(head.data >> {head.pa[2:0], 3'b000});
  assign old_line = amo_rsp_i.data >> {head.pa[LINE_OFFSET_W-1:0], 3'b000};

  // Start the head once go names it. A head that the core owes a flush to stays idle, even while
  // the core holds its go.
  assign start = (state_q == EXEC_IDLE) && go_pending_q && head_valid &&
      !head.exc_sent && !exception_known && (head.rob_id == go_rob_q) && !flush_valid_i &&
      !flush_owed_q;

  // Step through the execution of the head
  always_comb begin
    state_d = state_q;
    value_d = value_q;
    error_d = error_q;
    alias_d = alias_q;
    sc_done_valid_o = 1'b0;
    snoop_valid_o = 1'b0;

    unique case (state_q)
      EXEC_IDLE: begin
        if (start) begin
          value_d = '0;
          error_d = 1'b0;
          unique case (head.op)
            MEM_LR:  state_d = head.rl ? EXEC_BARRIER : EXEC_LR;
            MEM_SC:  state_d = head.rl ? EXEC_BARRIER : EXEC_ACKS;
            MEM_AMO: state_d = head.reissue ? EXEC_REDISPATCH : EXEC_BARRIER;
            default: state_d = EXEC_BARRIER;
          endcase
        end
      end
      EXEC_BARRIER: begin
        if ((head.op == MEM_AMO) && head.reissue) begin
          state_d = EXEC_REDISPATCH;
        end else if (barrier_valid_o && barrier_ready_i) begin
          state_d = (is_fence_op(head.op) && !write_then_read) ? EXEC_DONE : EXEC_ACKS;
        end
      end
      EXEC_ACKS: begin
        if ((head.op == MEM_AMO) && head.reissue) begin
          state_d = EXEC_REDISPATCH;
        end else if (older_acked) begin
          unique case (head.op)
            MEM_LR: state_d = EXEC_LR;
            MEM_SC:
            state_d = (head.unit_done && head.translated && !exception_known) ?
                EXEC_DECIDE : EXEC_ACKS;
            MEM_AMO: state_d = (head.translated && !exception_known) ? EXEC_MSHR : EXEC_ACKS;
            default: state_d = EXEC_DONE;
          endcase
        end
      end
      EXEC_LR: begin
        if (lr_ready && !exception_known) begin
          if (head.lr_intact && !probe_on_head) begin
            value_d = head.lr_value;
            state_d = EXEC_DONE;
          end else begin
            state_d = EXEC_REDISPATCH;
          end
        end
      end
      EXEC_DECIDE: begin
        sc_done_valid_o = 1'b1;
        value_d = XLEN'(!sc_success);
        state_d = sc_success ? EXEC_WRITE : EXEC_DONE;
      end
      EXEC_WRITE: begin
        if (l2_req_ready_i) begin
          snoop_valid_o = 1'b1;
          state_d = EXEC_DONE;
        end
      end
      EXEC_MSHR: begin
        if (!mshr_line_open_i) begin
          alias_d = '0;
          state_d = EXEC_INVAL;
        end
      end
      EXEC_INVAL: begin
        if (inval_ready_i) begin
          state_d = EXEC_INVAL_WAIT;
        end
      end
      EXEC_INVAL_WAIT: begin
        if (inval_done_i) begin
          alias_d = alias_q + ALIAS_W'(1);
          state_d = (alias_q == last_alias) ? EXEC_AMO : EXEC_INVAL;
        end
      end
      EXEC_AMO: begin
        if (l2_req_ready_i) begin
          state_d = EXEC_RESP;
        end
      end
      EXEC_RESP: begin
        if (amo_rsp_valid_i) begin
          error_d = amo_rsp_i.error;
          value_d = extend_value(old_line[XLEN-1:0], head.size);
          state_d = EXEC_DONE;
        end
      end
      EXEC_REDISPATCH: begin
        if (redispatch_ready_i) begin
          state_d = EXEC_IDLE;
        end
      end
      EXEC_DONE: begin
        if (complete_ready_i) begin
          state_d = EXEC_IDLE;
        end else if ((head.op == MEM_LR) && probe_on_head) begin
          state_d = EXEC_REDISPATCH;
        end
      end
      default: state_d = EXEC_IDLE;
    endcase

    // Give up a µop whose exception became known after go, which then has no other effect
    if (exception_known && ((state_q == EXEC_BARRIER) || (state_q == EXEC_ACKS) ||
                            (state_q == EXEC_LR))) begin
      state_d = EXEC_IDLE;
    end

    // Abandon the head when a flush removes it
    if (head_removed) begin
      state_d = EXEC_IDLE;
    end
  end

  // Keep the record of an AMO that completes with an error until the trap flushes it, so that
  // every flush point lies between the oldest record and the tail
  assign pop = (state_q == EXEC_DONE) && complete_ready_i && !error_q;
  assign head_failed = (state_q == EXEC_DONE) && complete_ready_i && error_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= EXEC_IDLE;
      go_pending_q <= 1'b0;
      go_rob_q <= '0;
      value_q <= '0;
      error_q <= 1'b0;
      alias_q <= '0;
      sc_ack_pending_q <= 1'b0;
    end else begin
      state_q <= state_d;
      value_q <= value_d;
      error_q <= error_d;
      alias_q <= alias_d;
      // Take go only while idle, because the core may hold it until the completion
      if (go_i && (state_q == EXEC_IDLE) && !start && !head_removed) begin
        go_pending_q <= 1'b1;
        go_rob_q <= go_rob_id_i;
      end else if (start || head_removed) begin
        go_pending_q <= 1'b0;
      end
      if ((state_q == EXEC_WRITE) && l2_req_ready_i) begin
        sc_ack_pending_q <= 1'b1;
      end else if (write_ack_i) begin
        sc_ack_pending_q <= 1'b0;
      end
    end
  end

  // Note a redispatch request that removes the head, which the core answers with a flush
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_owed_q <= 1'b0;
    end else if (flush_valid_i) begin
      flush_owed_q <= 1'b0;
    end else if (redispatch_taken_i && head_valid && redispatch_removes(
            head, port_redispatch_i.lq_id, port_redispatch_i.sq_id
        )) begin
      flush_owed_q <= 1'b1;
    end
  end

  // Find the bank and set of the reserved line under the map in force. Both banks of a variant B
  // pair take each fill, so either one evicting from the set clears the reservation.
  assign resv_va = XLEN'({resv_index_q, LINE_OFFSET_W'(0)});
  assign resv_bank = home_bank(Cfg, bank_map_i, resv_va);
  assign resv_set_index = set_of(resv_va, map_count);

  always_comb begin
    fill_on_resv = 1'b0;
    for (int bank = 0; bank < SLICES; bank++) begin
      logic [SLICE_W-1:0] bank_index;
      bank_index = SLICE_W'(bank);
      if (fill_seen_i[bank] && (fill_set_i[bank] == resv_set_index) &&
          (bank_index[SLICE_W-1:1] == resv_bank[SLICE_W-1:1]) &&
          ((bank_index[0] == resv_bank[0]) || (Cfg.variant == VARIANT_B))) begin
        fill_on_resv = 1'b1;
      end
    end
  end

  // Set the reservation when the LR completes. It then replaces the old one even when the old
  // line is probed or its set filled in the same cycle.
  assign resv_set = (state_q == EXEC_DONE) && complete_ready_i && (head.op == MEM_LR) &&
      !head_removed;
  assign resv_clear = (state_q == EXEC_DECIDE) ||
      (resv_valid_q && probe_ack_i && (probe_ack_line_i == resv_line_q)) ||
      (resv_valid_q && fill_on_resv);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resv_valid_q <= 1'b0;
      resv_line_q  <= '0;
      resv_index_q <= '0;
    end else begin
      if (resv_set) begin
        resv_valid_q <= !probe_on_head;
        resv_line_q  <= head_line;
        resv_index_q <= head.va[ResvIndexMsb:LINE_OFFSET_W];
      end else if (resv_clear) begin
        resv_valid_q <= 1'b0;
      end
    end
  end

  // Drive the unit outputs
  assign write_ack_taken_o = sc_ack_pending_q && write_ack_i;
  assign barrier_valid_o = (state_q == EXEC_BARRIER) && older_left && address_known &&
      !exception_known;
  assign mshr_query_line_o = head_line;
  assign read_block_valid_o = (state_q == EXEC_INVAL) || (state_q == EXEC_INVAL_WAIT) ||
      (state_q == EXEC_AMO) || (state_q == EXEC_RESP);
  assign read_block_line_o = head_line;
  // Release a held acknowledgement in the cycle the L2 takes the SC's WRITE, which the L2 then
  // orders before the remote write
  assign ack_hold_o = (state_q == EXEC_WRITE) && !l2_req_ready_i;
  assign ack_hold_line_o = head_line;
  assign inval_valid_o = state_q == EXEC_INVAL;
  assign inval_o.line = head_line;
  assign inval_o.alias_bits = alias_q;
  // Take the search line of the SC from the reservation, which equals the head line in
  // EXEC_WRITE, to keep the head select of the queue off the LQ search
  assign snoop_line_o = resv_line_q;

  // Hold younger loads from the success decision of an SC until it completes, so that its
  // own LQ search squashes them. The head is the oldest record, so its bound comes first.
  assign sc_hold = head_valid && (head.op == MEM_SC) &&
      ((state_q == EXEC_WRITE) || ((state_q == EXEC_DONE) && (value_q == '0)));
  assign order_hold_valid_o = sc_hold || queue_hold_valid;
  assign order_hold_lq_id_o = sc_hold ? head.lq_id : queue_hold_lq_id;
  assign sc_done_sq_id_o = head.sq_id;
  assign sc_done_success_o = sc_success;

  // Form the L2 request of the head
  always_comb begin
    l2_req_o = '0;
    l2_req_o.line = head_line;
    if (state_q == EXEC_WRITE) begin
      l2_req_o.op = L2_WRITE;
      for (int b = 0; b < GRANULE_BYTES; b++) begin
        l2_req_o.data[{head.pa[LINE_OFFSET_W-1:3], 3'(b)}] = head.data[b];
        l2_req_o.mask[{head.pa[LINE_OFFSET_W-1:3], 3'(b)}] = head.mask[b];
      end
    end else begin
      l2_req_o.op = L2_AMO;
      l2_req_o.amo_op = head.amo_op;
      l2_req_o.amo_size = head.size;
      l2_req_o.amo_offset = head.pa[LINE_OFFSET_W-1:0];
      l2_req_o.amo_operand = (head.size == SIZE_W) ? {32'b0, operand[31:0]} : operand;
      l2_req_o.aq = head.aq;
      l2_req_o.rl = head.rl;
    end
  end

  assign l2_req_valid_o = (state_q == EXEC_WRITE) || (state_q == EXEC_AMO);

  assign redispatch_valid_o = state_q == EXEC_REDISPATCH;
  assign redispatch_o.rob_id = head.rob_id;
  assign redispatch_o.lq_id = head.lq_id;
  assign redispatch_o.sq_id = head.sq_id;
  assign redispatch_o.skip_stb1 = 1'b0;

  // Register the completions. The head's completion is formed on the way
  // into EXEC_DONE and offered in that state. An exception is offered in the
  // cycle after the queue finds it, but not in the cycle after it was taken,
  // because the queue marks it sent only at the end of that cycle.
  csl_complete_slot_t done_q;
  csl_complete_slot_t done_d;

  always_comb begin
    done_d = '0;
    done_d.valid = 1'b1;
    done_d.rob_id = head.rob_id;
    done_d.exception = error_d;
    done_d.cause = error_d ? CauseStoreAccess : '0;
    done_d.tval = error_d ? head.va : '0;
    done_d.value = error_d ? '0 : value_d;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q <= '0;
      exc_offer_valid_q <= 1'b0;
      exc_offer_q <= '0;
      exc_offer_index_q <= '0;
    end else begin
      if (state_d == EXEC_DONE) begin
        done_q <= done_d;
      end
      exc_offer_valid_q <= exc_valid && !exc_taken && !flush_valid_i;
      exc_offer_q <= exc_slot;
      exc_offer_index_q <= exc_index;
    end
  end

  // Complete the head first, so that its stated bound holds, then exceptions
  assign exc_taken = exc_offer_valid_q && complete_ready_i && (state_q != EXEC_DONE);
  assign complete_valid_o = exc_offer_valid_q || (state_q == EXEC_DONE);
  assign complete_o = (state_q == EXEC_DONE) ? done_q : exc_offer_q;

  // Assertions
`ifndef SYNTHESIS
  logic reset_active;

  assign reset_active = !rst_ni;

  a_go_names_head :
  assert property (@(posedge clk_i) disable iff (reset_active)
    (state_q == EXEC_IDLE) && go_pending_q && head_valid |-> head.rob_id == go_rob_q);

  a_go_held_for_head :
  assert property (@(posedge clk_i) disable iff (reset_active)
    go_i && (state_q != EXEC_IDLE) && (state_q != EXEC_REDISPATCH) |-> go_rob_id_i == head.rob_id);

  a_request_held :
  assert property (@(posedge clk_i) disable iff (reset_active)
    l2_req_valid_o && !l2_req_ready_i |=> l2_req_valid_o && $stable(
      l2_req_o
  ));

  a_amo_response_expected :
  assert property (@(posedge clk_i) disable iff (reset_active)
    amo_rsp_valid_i |-> state_q == EXEC_RESP);

  a_snoop_line_reserved :
  assert property (@(posedge clk_i) disable iff (reset_active)
    (state_q == EXEC_WRITE) |-> resv_line_q == head_line);

  a_one_ack_pending :
  assert property (@(posedge clk_i) disable iff (reset_active)
    (state_q == EXEC_WRITE) |-> !sc_ack_pending_q);

  // The core flushes a started head only to answer a redispatch request that removes it
  a_no_head_flush_after_go :
  assert property (@(posedge clk_i) disable iff (reset_active)
    head_removed |-> (state_q == EXEC_IDLE) || (state_q == EXEC_REDISPATCH) || head.exc_sent ||
      flush_owed_q);

  a_no_request_when_flush_owed :
  assert property (@(posedge clk_i) disable iff (reset_active)
    flush_owed_q |-> !l2_req_valid_o && !inval_valid_o && !sc_done_valid_o);

  a_inval_done_expected :
  assert property (@(posedge clk_i) disable iff (reset_active)
    inval_done_i |-> state_q == EXEC_INVAL_WAIT);
`endif

endmodule
