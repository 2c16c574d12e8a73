// STB2 load check proof harness

module csl_check_formal
  import csl_pkg::*;
#(
    parameter csl_cfg_t Cfg = CslCfgFormal,
    localparam int unsigned Depth = Cfg.stb2_entries,
    localparam int unsigned Parts = 2,
    localparam int unsigned GranuleLsb = $clog2(GRANULE_BYTES),
    localparam int unsigned SpaceW = 2
) (
    input logic clk_i,
    input logic rst_ni,

    // STB2 state: the head, the number of entries and each part's address
    input sq_id_t                     head_i,
    input logic   [              3:0] count_i,
    input logic   [        Depth-1:0] addressed_i,
    input logic   [        Parts-1:0] known_i    [Depth],
    input logic   [       SpaceW-1:0] granule_i  [Depth][Parts],
    input logic   [GRANULE_BYTES-1:0] mask_i     [Depth][Parts],

    // Stores that left in the previous cycle, slot 1 the younger
    input logic [COMMIT_STORES-1:0]                    window_valid_i,
    input logic [COMMIT_STORES-1:0][       SpaceW-1:0] window_granule_i,
    input logic [COMMIT_STORES-1:0][GRANULE_BYTES-1:0] window_mask_i,
    input logic [COMMIT_STORES-1:0][              3:0] window_behind_i,

    // Load in E3 of slice 0
    input logic                         load_valid_i,
    input lq_id_t                       load_lq_id_i,
    input logic     [              3:0] load_ahead_i,
    input logic     [       SpaceW-1:0] load_granule_i,
    input logic     [GRANULE_BYTES-1:0] load_mask_i,
    input logic                         load_skip_i,
    input csl_fwd_t                     load_fwd_i,
    input logic                         ssbd_i,

    // Flush
    input logic   flush_valid_i,
    input lq_id_t flush_lq_id_i
);

  localparam int unsigned Stages = 3;
  localparam int unsigned IndexW = $clog2(Depth);

  function automatic sq_id_t sq_advance(sq_id_t id, int unsigned count);
    sq_id_t next;
    next = id;
    for (int step = 0; step < 2 * Depth; step++) begin
      if (step < int'(count)) begin
        next = sq_inc(next, Depth);
      end
    end
    return next;
  endfunction

  // Go back from the head by whole entries
  function automatic sq_id_t sq_back(sq_id_t id, int unsigned count);
    return sq_advance(id, 2 * Depth - count);
  endfunction

  // Entries, counted from the head
  logic [Depth-1:0] entry_valid;
  logic [Depth-1:0] entry_wrap;
  logic [Depth-1:0][3:0] entry_rank;
  sq_id_t [Depth-1:0] entry_id;
  logic [PA_W-1:GranuleLsb] granule[Depth][Parts];
  logic [COMMIT_STORES-1:0][PA_W-1:GranuleLsb] window_granule;
  sq_id_t [COMMIT_STORES-1:0] window_sq_id;

  always_comb begin
    for (int entry = 0; entry < Depth; entry++) begin
      entry_rank[entry] = 4'(IndexW'(entry) - head_i[IndexW-1:0]);
      entry_wrap[entry] = (SQ_IDX_W'(entry) >= head_i[SQ_IDX_W-1:0]) ? head_i[SQ_ID_W-1] :
          !head_i[SQ_ID_W-1];
      entry_id[entry] = {entry_wrap[entry], SQ_IDX_W'(entry)};
      entry_valid[entry] = entry_rank[entry] < count_i;
    end
    for (int entry = 0; entry < Depth; entry++) begin
      for (int part = 0; part < Parts; part++) begin
        granule[entry][part] = (PA_W - GranuleLsb)'(granule_i[entry][part]);
      end
    end
    for (int slot = 0; slot < COMMIT_STORES; slot++) begin
      window_granule[slot] = (PA_W - GranuleLsb)'(window_granule_i[slot]);
      window_sq_id[slot]   = sq_back(head_i, int'(window_behind_i[slot]));
    end
  end

  // Load record
  csl_e3_t [SLICES-1:0] e3;
  sq_id_t boundary;

  assign boundary = sq_advance(head_i, int'(load_ahead_i));

  always_comb begin
    e3 = '0;
    e3[0].valid = load_valid_i;
    e3[0].uop.kind = UOP_LOAD;
    e3[0].uop.lq_id = load_lq_id_i;
    e3[0].uop.sq_id = boundary;
    e3[0].uop.mask = load_mask_i;
    e3[0].uop.skip_stb1 = load_skip_i;
    e3[0].tlb.hit = 1'b1;
    e3[0].tlb.pa = pa_t'({load_granule_i, {GranuleLsb{1'b0}}});
    e3[0].hit = 1'b1;
    e3[0].fwd = load_fwd_i;
  end

  logic [SLICES-1:0] check_valid;
  csl_check_rsp_t [SLICES-1:0] check;

  csl_stb2_check #(
      .Cfg  (Cfg),
      .Parts(Parts)
  ) u_check (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .e3_i             (e3),
      .ssbd_i           (ssbd_i),
      .entry_valid_i    (entry_valid),
      .entry_wrap_i     (entry_wrap),
      .entry_addressed_i(addressed_i),
      .known_i          (known_i),
      .granule_i        (granule),
      .mask_i           (mask_i),
      .window_valid_i   (window_valid_i),
      .window_granule_i (window_granule),
      .window_mask_i    (window_mask_i),
      .window_sq_id_i   (window_sq_id),
      .flush_valid_i    (flush_valid_i),
      .flush_lq_id_i    (flush_lq_id_i),
      .release_valid_o  (),
      .release_o        (),
      .check_rsp_valid_o(check_valid),
      .check_rsp_o      (check)
  );

  // Reference: the youngest older store covering each byte, by rank from the head, then the
  // window, whose slot 1 is younger
  logic [GRANULE_BYTES-1:0] found;
  sq_id_t [GRANULE_BYTES-1:0] youngest;
  logic [GRANULE_BYTES-1:0] byte_ok;
  logic any_found;
  sq_id_t any_youngest;
  logic [3:0] any_rank;

  always_comb begin
    found = '0;
    youngest = '0;
    any_found = 1'b0;
    any_youngest = '0;
    any_rank = '0;
    for (int b = 0; b < GRANULE_BYTES; b++) begin
      logic [3:0] best;
      best = '0;
      for (int slot = 0; slot < COMMIT_STORES; slot++) begin
        if (window_valid_i[slot] && (window_granule_i[slot] == load_granule_i) &&
            window_mask_i[slot][b] && load_mask_i[b]) begin
          found[b] = 1'b1;
          youngest[b] = window_sq_id[slot];
        end
      end
      for (int entry = 0; entry < Depth; entry++) begin
        for (int part = 0; part < Parts; part++) begin
          if (entry_valid[entry] && (entry_rank[entry] < load_ahead_i) && known_i[entry][part] &&
              (granule_i[entry][part] == load_granule_i) && mask_i[entry][part][b] &&
              load_mask_i[b] && (!found[b] || (entry_rank[entry] >= best))) begin
            found[b] = 1'b1;
            youngest[b] = entry_id[entry];
            best = entry_rank[entry];
          end
        end
      end
      byte_ok[b] = !load_mask_i[b] || (load_fwd_i.stb1[b] ? (found[b] &&
          (youngest[b] == load_fwd_i.sq_id[b])) : !found[b]);
    end

    // Youngest covering store over all bytes, the store a waiting load names
    for (int slot = 0; slot < COMMIT_STORES; slot++) begin
      if (window_valid_i[slot] && (window_granule_i[slot] == load_granule_i) &&
          ((window_mask_i[slot] & load_mask_i) != '0)) begin
        any_found = 1'b1;
        any_youngest = window_sq_id[slot];
      end
    end
    for (int entry = 0; entry < Depth; entry++) begin
      for (int part = 0; part < Parts; part++) begin
        if (entry_valid[entry] && (entry_rank[entry] < load_ahead_i) && known_i[entry][part] &&
            (granule_i[entry][part] == load_granule_i) &&
            ((mask_i[entry][part] & load_mask_i) != '0) &&
            (!any_found || (entry_rank[entry] >= any_rank))) begin
          any_found = 1'b1;
          any_youngest = entry_id[entry];
          any_rank = entry_rank[entry];
        end
      end
    end
  end

  // Carry the reference to the cycle of the answer
  logic [Stages-1:0] ref_valid_q;
  logic [Stages-1:0][GRANULE_BYTES-1:0] ref_ok_q;
  logic [Stages-1:0] ref_found_q;
  sq_id_t [Stages-1:0] ref_youngest_q;
  logic [Stages-1:0] ref_skip_q;
  logic [Stages-1:0] ref_ssbd_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_valid_q <= '0;
    end else begin
      ref_valid_q <= {ref_valid_q[Stages-2:0], load_valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    ref_ok_q[0] <= byte_ok;
    ref_found_q[0] <= any_found;
    ref_youngest_q[0] <= any_youngest;
    ref_skip_q[0] <= load_skip_i;
    ref_ssbd_q[0] <= ssbd_i;
    for (int stage = 1; stage < Stages; stage++) begin
      ref_ok_q[stage] <= ref_ok_q[stage-1];
      ref_found_q[stage] <= ref_found_q[stage-1];
      ref_youngest_q[stage] <= ref_youngest_q[stage-1];
      ref_skip_q[stage] <= ref_skip_q[stage-1];
      ref_ssbd_q[stage] <= ref_ssbd_q[stage-1];
    end
  end

  logic answer;
  logic bytes_ok;
  logic must_wait;

  assign answer = check_valid[0];
  assign bytes_ok = &ref_ok_q[Stages-1];
  assign must_wait = ref_found_q[Stages-1] && (ref_skip_q[Stages-1] || ref_ssbd_q[Stages-1]);

  // Environment
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  assume property (@(posedge clk_i) started_q || !rst_ni);
  assume property (@(posedge clk_i) !started_q || rst_ni);

  // Keep the queue within its depth and the boundary within the queue. A skip_stb1 load
  // takes no STB1 byte. The window holds stores that left in the last cycle, in order, just
  // behind the head or a first part of the head store.
  assume property (@(posedge clk_i) count_i <= 4'(Depth));
  assume property (@(posedge clk_i) load_ahead_i <= count_i);
  assume property (@(posedge clk_i) !load_skip_i || ((load_fwd_i.stb1 & load_mask_i) == '0));
  assume property (@(posedge clk_i) head_i[SQ_IDX_W-1:0] < SQ_IDX_W'(Depth));
  assume property (@(posedge clk_i) !window_valid_i[1] || window_valid_i[0]);
  for (genvar slot = 0; slot < COMMIT_STORES; slot++) begin : g_window
    assume property (@(posedge clk_i) window_behind_i[slot] <= 4'd2);
    assume property (@(posedge clk_i) !window_valid_i[slot] ||
        (count_i + window_behind_i[slot] <= 4'(Depth)));
    assume property (@(posedge clk_i) !window_valid_i[slot] || (window_behind_i[slot] != '0) ||
        ((count_i != '0) && (load_ahead_i != '0)));
  end
  assume property (@(posedge clk_i) !window_valid_i[1] ||
      (window_behind_i[1] <= window_behind_i[0]));
  assume property (@(posedge clk_i) !flush_valid_i || !(load_valid_i && !lq_entry_older(
      load_lq_id_i, flush_lq_id_i
  )));

  // Properties
`ifdef FORMAL
  // Pass only when every byte came from the youngest older store that covers it, or from the
  // cache when there is none
  p_check_pass :
  assert property (@(posedge clk_i) !rst_ni || !(answer && check[0].pass) ||
      (ref_valid_q[Stages-1] && bytes_ok && !must_wait));

  // Fail only when a byte is wrong, and without SSBD wait only for a skip_stb1 load, on the
  // youngest covering store
  p_check_fail :
  assert property (@(posedge clk_i) !rst_ni || !(answer && !check[0].pass &&
      !check[0].wait_store) || !bytes_ok);

  p_check_wait :
  assert property (@(posedge clk_i) !rst_ni || !(answer && check[0].wait_store && !ref_ssbd_q[Stages-1]) ||
      (ref_skip_q[Stages-1] && ref_found_q[Stages-1] &&
      (check[0].wait_sq_id == ref_youngest_q[Stages-1])));
`else
  p_check_pass :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    answer && check[0].pass |-> ref_valid_q[Stages-1] && bytes_ok && !must_wait);

  p_check_fail :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    answer && !check[0].pass && !check[0].wait_store |-> !bytes_ok);

  p_check_wait :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    answer && check[0].wait_store && !ref_ssbd_q[Stages-1] |->
      ref_skip_q[Stages-1] && ref_found_q[Stages-1] &&
      (check[0].wait_sq_id == ref_youngest_q[Stages-1]));
`endif

endmodule
