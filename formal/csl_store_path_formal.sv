// Store path proof harness

module csl_store_path_formal
  import csl_pkg::*;
#(
    parameter csl_cfg_t Cfg = CslCfgFormal,
    parameter bit ResetTso = 1'b0,
    parameter bit SameLine = 1'b1,
    parameter bit Stream = 1'b0,
    localparam int unsigned Lanes = 2,
    localparam int unsigned GranuleShift = $clog2(GRANULE_BYTES),
    localparam int unsigned GranuleW = LINE_OFFSET_W - GranuleShift,
    localparam int unsigned IndexW = $clog2(Cfg.stb2_entries),
    localparam int unsigned WbCreditW = $clog2(Cfg.wb_entries + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // Core: dispatch, commit and flush
    input logic                      dispatch_valid_i,
    input logic [DISPATCH_WIDTH-1:0] dispatch_store_i,
    input logic [DISPATCH_WIDTH-1:0] dispatch_split_i,
    input logic [               1:0] commit_count_i,
    input logic                      flush_valid_i,
    input logic [               3:0] flush_ahead_i,

    // Store parts in E3 of the two slices
    input logic [Lanes-1:0]                    e3_valid_i,
    input logic [Lanes-1:0][       IndexW-1:0] e3_entry_i,
    input logic [Lanes-1:0]                    e3_part_i,
    input logic [Lanes-1:0]                    e3_line_i,
    input logic [Lanes-1:0][     GranuleW-1:0] e3_granule_i,
    input logic [Lanes-1:0][GRANULE_BYTES-1:0] e3_mask_i,

    // Write buffers, fences, mode writes and the miss path
    input logic [SLICES-1:0][WbCreditW-1:0] wb_credit_i,
    input logic                             barrier_i,
    input logic                             mode_write_i,
    input logic                             mode_tso_i,
    input logic                             query_valid_i,
    input logic                             query_line_i,
    input logic                             read_valid_i,

    // L2
    input logic link_ready_i,
    input logic l2_req_ready_i,
    input logic l2_ack_i,

    // Watched bytes and the choice of the two watched stores
    input logic                     first_line_i,
    input logic [ GranuleShift-1:0] first_offset_i,
    input logic                     second_line_i,
    input logic [ GranuleShift-1:0] second_offset_i,
    input logic [COMMIT_STORES-1:0] pick_first_i,
    input logic [COMMIT_STORES-1:0] pick_second_i
);

  localparam int unsigned Depth = Cfg.stb2_entries;

  localparam int unsigned Slots = COMMIT_STORES;
  // Program order tags of six bits, in the low bits of every data byte. No task dispatches more
  // than 62 stores, which p_path_tags_fit checks, and the bits above the tag are left out of the
  // proofs to keep the data path small.
  localparam int unsigned TagW = 6;

  typedef logic [TagW-1:0] tag_t;

  function automatic sq_id_t sq_advance(sq_id_t id, logic [3:0] count);
    sq_id_t next;
    next = id;
    for (int step = 0; step < 8; step++) begin
      if (step < int'(count)) begin
        next = sq_inc(next, Depth);
      end
    end
    return next;
  endfunction

  function automatic logic [3:0] sq_span(sq_id_t from, sq_id_t to);
    logic [4:0] span;
    span = 5'(to[SQ_IDX_W-1:0]) - 5'(from[SQ_IDX_W-1:0]);
    if (from[SQ_ID_W-1] != to[SQ_ID_W-1]) span = span + 5'(Depth);
    return span[3:0];
  endfunction

  function automatic pa_t part_address(logic line, logic [GranuleW-1:0] granule);
    return pa_t'({line, granule, {GranuleShift{1'b0}}});
  endfunction

  // Units under proof
  logic stb2_dispatch_ready;
  sq_id_t [DISPATCH_WIDTH-1:0] dispatch_sq_id;
  csl_dispatch_t dispatch;
  csl_e3_t [SLICES-1:0] e3;
  csl_complete_slot_t [SLICES-1:0] complete;
  logic [Slots-1:0] drain_valid;
  csl_store_commit_t [Slots-1:0] drain_store;
  logic drain_ready;
  logic [SLICES-1:0] wb_valid;
  csl_store_commit_t [SLICES-1:0] wb_store;
  sq_id_t visible_sq_id;
  sq_id_t stb2_head_id;
  logic stb2_empty;
  csl_flush_t flush;
  sq_id_t tail_q;
  sq_id_t commit_q;

  logic tso;
  logic switch_arm;
  logic switch_track;
  sq_id_t switch_point;
  logic switch_barrier;
  logic switch_acked;
  logic query_hit;
  logic write_valid;
  logic write_ready;
  csl_l2_req_t write;
  logic write_ack;
  logic acked;

  logic l2_req_valid;
  csl_l2_req_t l2_req;
  csl_l2_rsp_t l2_rsp;
  logic l2_rsp_ready;
  logic read_ready;
  csl_l2_req_t read;
  logic link_up;

  always_comb begin
    dispatch = '0;
    for (int slot = 0; slot < DISPATCH_WIDTH; slot++) begin
      dispatch.slot[slot].valid = dispatch_store_i[slot];
      dispatch.slot[slot].op = MEM_STORE;
      dispatch.slot[slot].size = SIZE_D;
      dispatch.slot[slot].rob_id = rob_id_t'(dispatch_sq_id[slot]);
    end
  end

  csl_stb2 #(
      .Cfg(Cfg)
  ) u_stb2 (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .dispatch_valid_i  (dispatch_valid_i),
      .dispatch_i        (dispatch),
      .dispatch_ready_o  (stb2_dispatch_ready),
      .dispatch_sq_id_o  (dispatch_sq_id),
      .e3_i              (e3),
      .ssbd_i            (1'b0),
      .release_valid_o   (),
      .release_o         (),
      .check_rsp_valid_o (),
      .check_rsp_o       (),
      .complete_o        (complete),
      .replay_valid_o    (),
      .replay_uop_o      (),
      .replay_ready_i    ('0),
      .walk_done_valid_i (1'b0),
      .walk_done_id_i    ('0),
      .walk_done_fault_i (1'b0),
      .walk_done_access_i(1'b0),
      .commit_stores_i   (commit_count_i),
      .drain_valid_o     (drain_valid),
      .drain_o           (drain_store),
      .drain_ready_i     (drain_ready),
      .wb_valid_o        (wb_valid),
      .wb_o              (wb_store),
      .wb_credit_i       (wb_credit_i),
      .wb_ready_i        ('1),
      .visible_sq_id_o   (visible_sq_id),
      .head_sq_id_o      (stb2_head_id),
      .empty_o           (stb2_empty),
      .flush_valid_i     (flush_valid_i),
      .flush_i           (flush),
      .bank_map_i        (MAP_FULL),
      .replay_hold_i     (1'b0),
      .sc_done_valid_i   (1'b0),
      .sc_done_sq_id_i   ('0),
      .sc_done_success_i (1'b0)
  );

  csl_switch_env #(
      .ResetTso(ResetTso)
  ) u_switch (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .write_i      (mode_write_i),
      .write_tso_i  (mode_tso_i),
      .flush_valid_i(flush_valid_i),
      .flush_sq_id_i(flush.sq_id),
      .head_i       (visible_sq_id),
      .tail_i       (tail_q),
      .tso_o        (tso),
      .arm_o        (switch_arm),
      .track_o      (switch_track),
      .point_o      (switch_point),
      .barrier_o    (switch_barrier),
      .acked_i      (switch_acked),
      .busy_o       ()
  );

  csl_drain #(
      .Cfg(Cfg)
  ) u_drain (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .store_valid_i   (drain_valid),
      .store_i         (drain_store),
      .store_ready_o   (drain_ready),
      .stb2_head_i     (stb2_head_id),
      .tso_i           (tso),
      .barrier_i       (barrier_i),
      .switch_arm_i    (switch_arm),
      .switch_track_i  (switch_track),
      .switch_point_i  (switch_point),
      .switch_barrier_i(switch_barrier),
      .switch_acked_o  (switch_acked),
      .query_valid_i   (query_valid_i),
      .query_line_i    (line_t'(query_line_i)),
      .query_hit_o     (query_hit),
      .write_valid_o   (write_valid),
      .write_ready_i   (write_ready),
      .write_o         (write),
      .write_ack_i     (write_ack),
      .acked_o         (acked)
  );

  always_comb begin
    read = '0;
    read.op = L2_READ;
    l2_rsp = '0;
    l2_rsp.op = L2_WRITE_ACK;
  end

  csl_l2_port #(
      .Cfg(Cfg)
  ) u_l2_port (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .l2_req_valid_o  (l2_req_valid),
      .l2_req_ready_i  (l2_req_ready_i),
      .l2_req_o        (l2_req),
      .l2_rsp_valid_i  (l2_ack_i),
      .l2_rsp_ready_o  (l2_rsp_ready),
      .l2_rsp_i        (l2_rsp),
      .probe_ack_o     (),
      .link_active_o   (),
      .link_ready_i    (link_ready_i),
      .link_up_o       (link_up),
      .read_valid_i    (read_valid_i),
      .read_ready_o    (read_ready),
      .read_i          (read),
      .write_valid_i   (write_valid),
      .write_ready_o   (write_ready),
      .write_i         (write),
      .amo_valid_i     (1'b0),
      .amo_ready_o     (),
      .amo_i           ('0),
      .amo_rsp_valid_o (),
      .fill_valid_o    (),
      .fill_ready_i    (1'b1),
      .fill_o          (),
      .write_ack_o     (write_ack),
      .write_error_o   (),
      .probe_valid_o   (),
      .probe_o         (),
      .probe_ready_i   ('0),
      .probe_done_i    ('0),
      .bank_map_i      (MAP_FULL),
      .probe_ack_line_o(),
      .inval_valid_i   (1'b0),
      .inval_ready_o   (),
      .inval_i         ('0),
      .inval_done_o    (),
      .ack_hold_i      (1'b0),
      .ack_hold_line_i ('0)
  );

  // Start from reset
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  // Core model of STB2 entries: program order tag, split flag, E3 parts and completion.
  // Entries from the commit pointer to the tail are dispatched and not committed.
  logic [Depth-1:0] split_q;
  logic [Depth-1:0] done_q;
  logic [Depth-1:0][1:0] executed_q;
  logic [Depth-1:0] young_q;
  tag_t [Depth-1:0] tag_q;
  logic [Depth-1:0][1:0] part_line_q;
  logic [Depth-1:0][1:0][GranuleW-1:0] part_granule_q;
  logic [Depth-1:0][1:0][GRANULE_BYTES-1:0] part_mask_q;
  tag_t next_tag_q;
  logic [2:0] store_count;
  sq_id_t commit_next;
  sq_id_t flush_point;
  logic [3:0] uncommitted;
  logic [Depth-1:0] live;

  // Identifier of an entry, whose wrap bit follows from the commit pointer
  function automatic sq_id_t entry_id(logic [SQ_IDX_W-1:0] entry);
    return {(entry >= commit_q[SQ_IDX_W-1:0]) ? commit_q[SQ_ID_W-1] : !commit_q[SQ_ID_W-1], entry};
  endfunction

  function automatic logic [2:0] slot_rank(int slot);
    logic [2:0] rank;
    rank = '0;
    for (int lower = 0; lower < DISPATCH_WIDTH; lower++) begin
      if (lower < slot) rank = rank + 3'(dispatch_store_i[lower]);
    end
    return rank;
  endfunction

  always_comb begin
    store_count = '0;
    for (int slot = 0; slot < DISPATCH_WIDTH; slot++) begin
      store_count = store_count + 3'(dispatch_store_i[slot]);
    end
    commit_next = sq_advance(commit_q, 4'(commit_count_i));
    flush_point = sq_advance(commit_next, flush_ahead_i);
    flush = '0;
    flush.sq_id = flush_point;
    uncommitted = sq_span(commit_q, tail_q);
    for (int entry = 0; entry < Depth; entry++) begin
      live[entry] = sq_span(commit_q, entry_id(SQ_IDX_W'(entry))) < uncommitted;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      split_q <= '0;
      done_q <= '0;
      executed_q <= '0;
      young_q <= '0;
      tag_q <= '0;
      next_tag_q <= tag_t'(1);
      tail_q <= '0;
      commit_q <= '0;
    end else begin
      young_q  <= '0;
      commit_q <= commit_next;
      if (flush_valid_i) begin
        tail_q <= flush_point;
      end else if (dispatch_valid_i) begin
        tail_q <= sq_advance(tail_q, 4'(store_count));
        next_tag_q <= next_tag_q + tag_t'(store_count);
      end
      for (int slot = 0; slot < DISPATCH_WIDTH; slot++) begin
        if (dispatch_valid_i && !flush_valid_i && dispatch_store_i[slot]) begin
          young_q[dispatch_sq_id[slot][SQ_IDX_W-1:0]] <= 1'b1;
          split_q[dispatch_sq_id[slot][SQ_IDX_W-1:0]] <= dispatch_split_i[slot];
          done_q[dispatch_sq_id[slot][SQ_IDX_W-1:0]] <= 1'b0;
          executed_q[dispatch_sq_id[slot][SQ_IDX_W-1:0]] <= '0;
          tag_q[dispatch_sq_id[slot][SQ_IDX_W-1:0]] <= next_tag_q + tag_t'(slot_rank(slot));
        end
      end
      for (int lane = 0; lane < Lanes; lane++) begin
        if (e3_valid_i[lane]) begin
          executed_q[e3_entry_i[lane]][e3_part_i[lane]] <= 1'b1;
        end
      end
      for (int slice = 0; slice < SLICES; slice++) begin
        if (complete[slice].valid) begin
          done_q[complete[slice].rob_id[SQ_IDX_W-1:0]] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int lane = 0; lane < Lanes; lane++) begin
      if (e3_valid_i[lane]) begin
        part_line_q[e3_entry_i[lane]][e3_part_i[lane]] <= e3_line_i[lane];
        part_granule_q[e3_entry_i[lane]][e3_part_i[lane]] <= e3_granule_i[lane];
        part_mask_q[e3_entry_i[lane]][e3_part_i[lane]] <= e3_mask_i[lane];
      end
    end
  end

  // Drive the E3 records of store parts, with the program order tag in every data byte
  always_comb begin
    e3 = '0;
    for (int lane = 0; lane < Lanes; lane++) begin
      e3[lane].valid = e3_valid_i[lane];
      e3[lane].uop.kind = UOP_STORE;
      e3[lane].uop.size = SIZE_D;
      e3[lane].uop.sq_id = entry_id(SQ_IDX_W'(e3_entry_i[lane]));
      e3[lane].uop.va = va_t'(part_address(e3_line_i[lane], e3_granule_i[lane]));
      e3[lane].uop.mask = e3_mask_i[lane];
      e3[lane].uop.split = split_q[e3_entry_i[lane]];
      e3[lane].uop.part = e3_part_i[lane];
      for (int b = 0; b < GRANULE_BYTES; b++) begin
        e3[lane].uop.data[b] = 8'(tag_q[e3_entry_i[lane]]);
      end
      e3[lane].tlb.hit = 1'b1;
      e3[lane].tlb.pa = part_address(e3_line_i[lane], e3_granule_i[lane]);
      e3[lane].hit = 1'b1;
    end
  end

  // Follow the records leaving STB2 into the drain
  logic [Slots-1:0] leave;
  logic [Slots-1:0] leave_last;
  logic half_q;
  logic half_next;

  always_comb begin
    logic half;
    half = half_q;
    for (int slot = 0; slot < Slots; slot++) begin
      leave[slot] = drain_valid[slot] && drain_ready;
      leave_last[slot] = !split_q[drain_store[slot].sq_id[SQ_IDX_W-1:0]] || half;
      if (leave[slot]) begin
        half = !leave_last[slot];
      end
    end
    half_next = half;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      half_q <= 1'b0;
    end else begin
      half_q <= half_next;
    end
  end

  // Watched bytes and stores
  logic first_line_q;
  logic [GranuleShift-1:0] first_offset_q;
  logic second_line_q;
  logic [GranuleShift-1:0] second_offset_q;

  always_ff @(posedge clk_i) begin
    first_line_q <= first_line_i;
    first_offset_q <= first_offset_i;
    second_line_q <= second_line_i;
    second_offset_q <= second_offset_i;
  end

  function automatic logic covers(int entry, logic line, logic [GranuleShift-1:0] offset);
    logic hit;
    hit = 1'b0;
    for (int part = 0; part < 2; part++) begin
      if ((part == 0 || split_q[entry]) && (part_line_q[entry][part] == line) &&
          (part_granule_q[entry][part] == '0) && part_mask_q[entry][part][offset]) begin
        hit = 1'b1;
      end
    end
    return hit;
  endfunction

  logic [Slots-1:0] commit_fire;
  logic [Slots-1:0][SQ_IDX_W-1:0] commit_entry;
  logic [Slots-1:0] covers_first;
  logic [Slots-1:0] covers_second;
  logic [Slots-1:0] is_first;
  logic [Slots-1:0] is_second;
  logic first_taken_q;
  logic second_taken_q;
  tag_t first_tag_q;
  tag_t second_tag_q;
  sq_id_t first_id_q;
  sq_id_t second_id_q;
  tag_t first_expect_q;
  tag_t second_expect_q;

  // Note the commit of a store split inside one line, ahead of the first watched store
  logic [Slots-1:0] split_in_line;
  logic split_seen_q;
  logic first_behind_split_q;

  always_comb begin
    for (int step = 0; step < Slots; step++) begin
      commit_fire[step] = step < int'(commit_count_i);
      commit_entry[step] = sq_advance(commit_q, 4'(step)) [SQ_IDX_W-1:0];
      covers_first[step] = covers(int'(commit_entry[step]), first_line_i, first_offset_i);
      covers_second[step] = covers(int'(commit_entry[step]), second_line_i, second_offset_i);
      split_in_line[step] = commit_fire[step] && split_q[commit_entry[step]] &&
          (part_line_q[commit_entry[step]][0] == part_line_q[commit_entry[step]][1]);
    end

    // Take the first watched store, then the second strictly after it
    is_first = '0;
    if (!first_taken_q) begin
      if (commit_fire[0] && pick_first_i[0] && covers_first[0]) begin
        is_first[0] = 1'b1;
      end else if (commit_fire[1] && pick_first_i[1] && covers_first[1]) begin
        is_first[1] = 1'b1;
      end
    end
    is_second = '0;
    if (!second_taken_q) begin
      if (first_taken_q && commit_fire[0] && pick_second_i[0] && covers_second[0]) begin
        is_second[0] = 1'b1;
      end else if ((first_taken_q || is_first[0]) && commit_fire[1] && pick_second_i[1] &&
                   covers_second[1]) begin
        is_second[1] = 1'b1;
      end
    end
  end

  // Order of the pair at the drain: a barrier after the first has left, or TSO when the
  // second arrives
  logic first_gone_q;
  logic second_seen_q;
  logic fenced_q;
  logic tso_ordered_q;
  logic [Slots-1:0] leave_first_last;
  logic [Slots-1:0] leave_second;

  always_comb begin
    for (int slot = 0; slot < Slots; slot++) begin
      leave_first_last[slot] = first_taken_q && leave[slot] && leave_last[slot] &&
          (drain_store[slot].sq_id == first_id_q);
      leave_second[slot] = second_taken_q && leave[slot] && (drain_store[slot].sq_id == second_id_q);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_taken_q <= 1'b0;
      second_taken_q <= 1'b0;
      first_tag_q <= '0;
      second_tag_q <= '0;
      first_id_q <= '0;
      second_id_q <= '0;
      first_expect_q <= '0;
      second_expect_q <= '0;
      first_gone_q <= 1'b0;
      second_seen_q <= 1'b0;
      split_seen_q <= 1'b0;
      first_behind_split_q <= 1'b0;
      fenced_q <= 1'b0;
      tso_ordered_q <= 1'b0;
    end else begin
      if (|split_in_line) begin
        split_seen_q <= 1'b1;
      end
      if (is_first[0]) begin
        first_behind_split_q <= split_seen_q;
      end else if (is_first[1]) begin
        first_behind_split_q <= split_seen_q || split_in_line[0];
      end
      for (int step = 0; step < Slots; step++) begin
        if (is_first[step]) begin
          first_taken_q <= 1'b1;
          first_tag_q <= tag_q[commit_entry[step]];
          first_id_q <= entry_id(commit_entry[step]);
        end
        if (is_second[step]) begin
          second_taken_q <= 1'b1;
          second_tag_q <= tag_q[commit_entry[step]];
          second_id_q <= entry_id(commit_entry[step]);
        end
        if (commit_fire[step] && covers_first[step]) begin
          first_expect_q <= tag_q[commit_entry[step]];
        end
        if (commit_fire[step] && covers_second[step]) begin
          second_expect_q <= tag_q[commit_entry[step]];
        end
      end
      if (|leave_first_last) begin
        first_gone_q <= 1'b1;
      end
      if (|leave_second) begin
        second_seen_q <= 1'b1;
        if (!second_seen_q) begin
          tso_ordered_q <= tso;
        end else if (!tso) begin
          tso_ordered_q <= 1'b0;
        end
      end
      if ((barrier_i || switch_barrier) && first_gone_q && !second_seen_q) begin
        fenced_q <= 1'b1;
      end
    end
  end

  // L2 model of the watched bytes and the WRITEs owed an acknowledgement
  logic l2_write;
  logic write_first;
  logic write_second;
  tag_t write_first_tag;
  tag_t write_second_tag;
  tag_t first_memory_q;
  tag_t second_memory_q;
  logic first_written_q;
  logic [7:0] owed_q;

  assign l2_write = l2_req_valid && l2_req_ready_i && (l2_req.op == L2_WRITE);
  assign write_first = l2_write && (l2_req.line == line_t'(first_line_q)) &&
      l2_req.mask[first_offset_q];
  assign write_second = l2_write && (l2_req.line == line_t'(second_line_q)) &&
      l2_req.mask[second_offset_q];
  assign write_first_tag = tag_t'(l2_req.data[first_offset_q]);
  assign write_second_tag = tag_t'(l2_req.data[second_offset_q]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_memory_q <= '0;
      second_memory_q <= '0;
      first_written_q <= 1'b0;
      owed_q <= '0;
    end else begin
      if (write_first) begin
        first_memory_q <= write_first_tag;
        if (first_taken_q && (write_first_tag == first_tag_q)) begin
          first_written_q <= 1'b1;
        end
      end
      if (write_second) begin
        second_memory_q <= write_second_tag;
      end
      owed_q <= owed_q + 8'(l2_write) - 8'(l2_ack_i && l2_rsp_ready);
    end
  end

  // Environment
  logic ordered;
  logic read_valid_q;
  logic read_ready_q;

  assign ordered = SameLine || fenced_q || tso_ordered_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= 1'b0;
      read_ready_q <= 1'b0;
    end else begin
      read_valid_q <= read_valid_i;
      read_ready_q <= read_ready;
    end
  end

  // Reset once at the start
  assume property (@(posedge clk_i) started_q || !rst_ni);
  assume property (@(posedge clk_i) !started_q || rst_ni);

  // Keep the watched bytes fixed, in the first granule of line 0 or 1
  assume property (@(posedge clk_i) !started_q || (first_line_i == first_line_q));
  assume property (@(posedge clk_i) !started_q || (first_offset_i == first_offset_q));
  assume property (@(posedge clk_i) !started_q || (second_line_i == second_line_q));
  assume property (@(posedge clk_i) !started_q || (second_offset_i == second_offset_q));
  assume property (@(posedge clk_i) !SameLine || (second_line_i == first_line_i));

  // Dispatch stores only when STB2 is ready and never in a flush cycle
  assume property (@(posedge clk_i) !dispatch_valid_i || stb2_dispatch_ready);
  assume property (@(posedge clk_i) !dispatch_valid_i || !flush_valid_i);

  // Send each part of a live store to E3 once, from the second cycle after its dispatch, one
  // lane at a time
  for (genvar lane = 0; lane < Lanes; lane++) begin : g_e3
    assume property (@(posedge clk_i) !e3_valid_i[lane] || (live[e3_entry_i[lane]] &&
        !young_q[e3_entry_i[lane]] && !executed_q[e3_entry_i[lane]][e3_part_i[lane]]));
    assume property (@(posedge clk_i) !e3_valid_i[lane] || !e3_part_i[lane] ||
        split_q[e3_entry_i[lane]]);
    assume property (@(posedge clk_i) !e3_valid_i[lane] || (e3_mask_i[lane] != '0));
  end
  assume property (@(posedge clk_i) !(e3_valid_i[0] && e3_valid_i[1] &&
      (e3_entry_i[0] == e3_entry_i[1]) && (e3_part_i[0] == e3_part_i[1])));

  // Commit completed stores from the oldest, never more than are live
  assume property (@(posedge clk_i) commit_count_i <= 2'd2);
  for (genvar step = 0; step < Slots; step++) begin : g_commit
    assume property (@(posedge clk_i) !commit_fire[step] ||
        (done_q[commit_entry[step]] && (uncommitted > 4'(step))));
  end

  // Flush to an uncommitted store or the tail
  assume property (@(posedge clk_i) !flush_valid_i || (flush_ahead_i <= sq_span(
      commit_next, tail_q
  )));

  // Place a fence barrier only between whole stores
  assume property (@(posedge clk_i) !barrier_i || !half_q);

  // Report any free count up to the write-buffer size. A buffer takes every store that its
  // credit admitted, so its ready is tied high.
  for (genvar bank = 0; bank < SLICES; bank++) begin : g_credit
    assume property (@(posedge clk_i) wb_credit_i[bank] <= WbCreditW'(Cfg.wb_entries));
  end

  // Hold a READ until the port takes it, keep the link up, and acknowledge only WRITEs that
  // the L2 took, in order
  assume property (@(posedge clk_i) !(read_valid_q && !read_ready_q) || read_valid_i);
  assume property (@(posedge clk_i) !link_up || link_ready_i);
  assume property (@(posedge clk_i) !l2_ack_i || (owed_q != 8'd0));

  // Narrow the environment for deep streams. The L2 takes every request at once, the write
  // buffers always have room, no flush, READ or line query comes, and a dispatch group holds at
  // most two stores. Each is a behaviour that the contracts allow, and leaving the others out
  // lets the solver reach stores deep in a stream.
  if (Stream) begin : g_stream
    assume property (@(posedge clk_i) l2_req_ready_i);
    assume property (@(posedge clk_i) !flush_valid_i);
    assume property (@(posedge clk_i) !read_valid_i && !query_valid_i);
    assume property (@(posedge clk_i) $countones(dispatch_store_i) <= 2);

    // Watch byte 0 and byte 0 or 1 of the granule. Every byte lane is handled alike, and the
    // full environment keeps both offsets free.
    assume property (@(posedge clk_i) first_offset_i == '0);
    assume property (@(posedge clk_i) second_offset_i[GranuleShift-1:1] == '0);
    for (genvar bank = 0; bank < SLICES; bank++) begin : g_room
      assume property (@(posedge clk_i) wb_credit_i[bank] == WbCreditW'(Cfg.wb_entries));
    end
  end

  // Properties
`ifdef FORMAL
  // Carry the first watched store to the L2 in one WRITE
  p_path_once :
  assert property (@(posedge clk_i) !rst_ni || !(write_first && first_written_q &&
      (write_first_tag == first_tag_q)));

  // Never overwrite a byte with an older store
  p_path_byte_order :
  assert property (@(posedge clk_i) !rst_ni || !write_first || (write_first_tag >= first_memory_q));

  // Never write a store that is not committed
  p_path_committed :
  assert property (@(posedge clk_i) !rst_ni || !write_first || (write_first_tag <= first_expect_q));

  // Never show the second store before the first when the pair is ordered
  p_path_pair_order :
  assert property (@(posedge clk_i) !rst_ni || !(ordered && first_taken_q && second_taken_q &&
      (second_memory_q >= second_tag_q) && (first_memory_q < first_tag_q)));

  // Hold the youngest committed store of each byte once every store has left and been acknowledged
  p_path_landed :
  assert property (@(posedge clk_i) !rst_ni || !(acked && (commit_q == visible_sq_id) &&
      !half_q) || ((first_memory_q == first_expect_q) && (second_memory_q == second_expect_q)));

  // Give every dispatched store a tag below the wrap
  p_path_tags_fit :
  assert property (@(posedge clk_i) !rst_ni || !dispatch_valid_i || flush_valid_i || (
      (TagW + 1)'(next_tag_q) + (TagW + 1)'(store_count) < (TagW + 1)'(1 << TagW)));

  // Reach the order, landing and switch cases
`ifdef CHECK_COVER
  c_path_pair_written :
  cover property (@(posedge clk_i) rst_ni && ordered && second_taken_q &&
      (second_memory_q == second_tag_q) && (first_memory_q == first_tag_q) && !SameLine);

  c_path_landed_after_switch :
  cover property (@(posedge clk_i) rst_ni && acked && first_written_q && tso != ResetTso);

  // Write a store that was committed behind two older ones
  c_path_behind_written :
  cover property (@(posedge clk_i) rst_ni && write_first && first_taken_q &&
      (write_first_tag == first_tag_q) && (first_tag_q > tag_t'(2)));

  // Let the second part of a store split inside one line join its first part in the drain
  c_path_split_joined :
  cover property (@(posedge clk_i) rst_ni && u_drain.joining && u_drain.accept);

  // Write a store that was committed behind a store split inside one line
  c_path_after_split_written :
  cover property (@(posedge clk_i) rst_ni && write_first && first_taken_q &&
      (write_first_tag == first_tag_q) && first_behind_split_q);
`endif

`else
  p_path_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    write_first && (write_first_tag == first_tag_q) |-> !first_written_q);

  p_path_byte_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    write_first |-> write_first_tag >= first_memory_q);

  p_path_committed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    write_first |-> write_first_tag <= first_expect_q);

  p_path_pair_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ordered && first_taken_q && second_taken_q && (second_memory_q >= second_tag_q) |->
      first_memory_q >= first_tag_q);

  p_path_landed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    acked && (commit_q == visible_sq_id) && !half_q |->
      (first_memory_q == first_expect_q) && (second_memory_q == second_expect_q));

  p_path_tags_fit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    dispatch_valid_i && !flush_valid_i |->
      (TagW + 1)'(next_tag_q) + (TagW + 1)'(store_count) < (TagW + 1)'(1 << TagW));
`endif

endmodule
