// Bank load data proof harness

module csl_bank_load_formal
  import csl_pkg::*;
#(
    parameter csl_cfg_t Cfg = CslCfgFormal,
    localparam int unsigned GranuleW = LINE_OFFSET_W - 3
) (
    input logic clk_i,
    input logic rst_ni,

    // Issued µops, fills, probes and committed stores
    input logic                            e1_valid_i,
    input csl_uop_t                        e1_uop_i,
    input logic                            fill_valid_i,
    input csl_fill_t                       fill_i,
    input logic                            probe_valid_i,
    input csl_probe_t                      probe_i,
    input logic                            read_sent_valid_i,
    input line_t                           read_sent_line_i,
    input logic              [ALIAS_W-1:0] read_sent_alias_i,
    input logic                            wb_valid_i,
    input csl_store_commit_t               wb_i,

    // Translation of the µop in E3, flushes and purges
    input csl_tlb_rsp_t tlb_rsp_i,
    input logic         flush_valid_i,
    input csl_flush_t   flush_i,
    input logic         stb1_purge_i,

    // Watched byte
    input line_t                watch_line_i,
    input logic  [GranuleW-1:0] watch_granule_i,
    input logic  [         2:0] watch_byte_i,
    input logic  [ ALIAS_W-1:0] watch_alias_i
);

  localparam int unsigned CreditW = $clog2(Cfg.wb_entries + 1);
  // Code of the write half of a write-buffer update in the E2 register of csl_dbank
  localparam logic [2:0] OpWbWrite = 3'd6;

  logic slot_allow;
  logic reroute_pop;
  logic lq_replay_ready;
  logic sq_replay_ready;
  logic fill_ready;
  logic fill_done;
  logic probe_ready;
  logic probe_done;
  logic wb_ready;
  logic [CreditW-1:0] wb_credit;
  logic e2_valid;
  csl_uop_t e2_uop;
  csl_e3_t e3;
  csl_e4_t e4;
  logic uop_idle;
  logic idle;
  csl_pair_t pair;
  csl_uop_t idle_uop;

  assign idle_uop = '0;

  csl_dbank #(
      .Cfg (Cfg),
      .Bank(0)
  ) u_bank (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .slot_allow_o     (slot_allow),
      .e1_valid_i       (e1_valid_i),
      .e1_uop_i         (e1_uop_i),
      .reroute_valid_i  (1'b0),
      .reroute_uop_i    (idle_uop),
      .reroute_pop_o    (reroute_pop),
      .lq_replay_valid_i(1'b0),
      .lq_replay_uop_i  (idle_uop),
      .lq_replay_wake_i (1'b0),
      .lq_replay_ready_o(lq_replay_ready),
      .sq_replay_valid_i(1'b0),
      .sq_replay_uop_i  (idle_uop),
      .sq_replay_ready_o(sq_replay_ready),
      .fill_valid_i     (fill_valid_i),
      .fill_i           (fill_i),
      .fill_ready_o     (fill_ready),
      .fill_done_o      (fill_done),
      .probe_valid_i    (probe_valid_i),
      .probe_i          (probe_i),
      .probe_ready_o    (probe_ready),
      .probe_done_o     (probe_done),
      .read_sent_valid_i(read_sent_valid_i),
      .read_sent_line_i (read_sent_line_i),
      .read_sent_alias_i(read_sent_alias_i),
      .wb_valid_i       (wb_valid_i),
      .wb_i             (wb_i),
      .wb_ready_o       (wb_ready),
      .wb_credit_o      (wb_credit),
      .e2_valid_o       (e2_valid),
      .e2_uop_o         (e2_uop),
      .tlb_rsp_i        (tlb_rsp_i),
      .e3_o             (e3),
      .e4_o             (e4),
      .flush_valid_i    (flush_valid_i),
      .flush_i          (flush_i),
      .stb1_purge_i     (stb1_purge_i),
      .copy_live_i      (1'b1),
      .map_request_i    (MAP_FULL),
      .fence_freeze_i   (1'b0),
      .fence_clear_i    (1'b0),
      .uop_idle_o       (uop_idle),
      .idle_o           (idle),
      .pair_active_i    (1'b0),
      .pair_i           ('0),
      .pair_o           (pair)
  );

  // Environment
  logic started_q = 1'b0;
  logic allow_q;
  logic fill_held_q;
  csl_fill_t fill_last_q;
  logic probe_held_q;
  csl_probe_t probe_last_q;
  logic wb_held_q;
  csl_store_commit_t wb_last_q;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
    fill_last_q <= fill_i;
    probe_last_q <= probe_i;
    wb_last_q <= wb_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      allow_q <= 1'b0;
      fill_held_q <= 1'b0;
      probe_held_q <= 1'b0;
      wb_held_q <= 1'b0;
    end else begin
      allow_q <= slot_allow;
      fill_held_q <= fill_valid_i && !fill_ready;
      probe_held_q <= probe_valid_i && !probe_ready;
      wb_held_q <= wb_valid_i && !wb_ready;
    end
  end

  assume property (@(posedge clk_i) started_q || !rst_ni);
  assume property (@(posedge clk_i) !started_q || rst_ni);

  // Keep the watched byte fixed
  line_t watch_line_q;
  logic [GranuleW-1:0] watch_granule_q;
  logic [2:0] watch_byte_q;
  logic [ALIAS_W-1:0] watch_alias_q;

  always_ff @(posedge clk_i) begin
    watch_line_q <= watch_line_i;
    watch_granule_q <= watch_granule_i;
    watch_byte_q <= watch_byte_i;
    watch_alias_q <= watch_alias_i;
  end

  assume property (@(posedge clk_i) !started_q || ((watch_line_i == watch_line_q) &&
      (watch_granule_i == watch_granule_q) && (watch_byte_i == watch_byte_q) &&
      (watch_alias_i == watch_alias_q)));
  assume property (@(posedge clk_i) !watch_line_i[0] && !watch_alias_i[1]);

  // Issue loads and stores of this bank into promised slots. Store bytes carry their SQ id with
  // bit 7 set, and memory bytes have bit 7 clear.
  assume property (@(posedge clk_i) !e1_valid_i || allow_q);
  assume property (@(posedge clk_i) e1_uop_i.kind inside {UOP_LOAD, UOP_STORE});
  assume property (@(posedge clk_i) !e1_uop_i.va[6] && !e1_uop_i.pair_copy);
  for (genvar b = 0; b < GRANULE_BYTES; b++) begin : g_tags
    assume property (@(posedge clk_i) e1_uop_i.data[b] == {1'b1, e1_uop_i.sq_id[6:0]});
    assume property (@(posedge clk_i) !wb_i.data[b][7]);
  end
  for (genvar b = 0; b < LINE_BYTES; b++) begin : g_fill_tags
    assume property (@(posedge clk_i) !fill_i.data[b][7]);
  end

  // Keep every access within two tags and the two alias sets 0 and 32 of the bank, the words that
  // the macro model of the proof holds
  assume property (@(posedge clk_i) (e1_uop_i.va[XLEN-1:13] == '0) && (e1_uop_i.va[11:7] == '0));
  assume property (@(posedge clk_i) (tlb_rsp_i.pa[PA_W-1:13] == '0));
  assume property (@(posedge clk_i) (fill_i.line[LINE_W-1:7] == '0) && (fill_i.line[5:1] == '0));
  assume property (@(posedge clk_i) (probe_i.line[LINE_W-1:7] == '0) && (probe_i.line[5:1] == '0));
  assume property (@(posedge clk_i) (wb_i.pa[PA_W-1:13] == '0) && (wb_i.pa[11:7] == '0));
  assume property (@(posedge clk_i) (read_sent_line_i[LINE_W-1:7] == '0) &&
      (read_sent_line_i[5:1] == '0));

`ifdef ARRAY_FREE
  // Let the free array and write buffer give memory bytes, with bit 7 clear
  for (genvar b = 0; b < GRANULE_BYTES; b++) begin : g_array_tags
    assume property (@(posedge clk_i) !u_bank.array_granule[b][7] && !u_bank.wb_data[b][7]);
  end
`endif

  // Translate with the page offset of the VA
  assume property (@(posedge clk_i) tlb_rsp_i.pa[PAGE_OFFSET_W-1:0] ==
      e3.uop.va[PAGE_OFFSET_W-1:0]);

  // Hold a fill, a probe or a committed store until it is taken
  assume property (@(posedge clk_i) !fill_held_q || (fill_valid_i && (fill_i == fill_last_q)));
  assume property (@(posedge clk_i) !probe_held_q || (probe_valid_i && (probe_i == probe_last_q)));
  assume property (@(posedge clk_i) !wb_held_q || (wb_valid_i && (wb_i == wb_last_q)));

  // Fill lines of this bank into the set of their alias
  assume property (@(posedge clk_i) !fill_valid_i || (!fill_i.line[0] &&
      (fill_i.set[SET_W-2:0] == fill_i.line[SET_W-1:1])));
  assume property (@(posedge clk_i) !probe_valid_i || !probe_i.line[0]);
  assume property (@(posedge clk_i) !wb_valid_i || !wb_i.pa[LINE_OFFSET_W]);

  // Reference value of the watched byte. The watched line is filled once, under the watched
  // alias and without a READ, and it takes committed stores only after that fill, so no store
  // waits for its fill.
  logic fill_watched;
  logic store_watched;
  logic ref_valid_q;
  logic [7:0] ref_q;
  logic fill_taken_q;

  assign fill_watched = fill_valid_i && (fill_i.line == watch_line_i);
  assign store_watched = wb_valid_i && wb_ready &&
      (wb_i.pa[PA_W-1:LINE_OFFSET_W] == watch_line_i) &&
      (wb_i.pa[LINE_OFFSET_W-1:3] == watch_granule_i) && wb_i.mask[watch_byte_i];

  assume property (@(posedge clk_i) !fill_watched || (!fill_taken_q && (fill_i.set == set_of_line(
      fill_i.line, watch_alias_i, 2
  ))));
  assume property (@(posedge clk_i) !read_sent_valid_i || (read_sent_line_i != watch_line_i));
  assume property (@(posedge clk_i) !wb_valid_i || (wb_i.pa[PA_W-1:LINE_OFFSET_W] != watch_line_i)
      || ref_valid_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_valid_q  <= 1'b0;
      fill_taken_q <= 1'b0;
    end else begin
      if (fill_watched && fill_ready) begin
        fill_taken_q <= 1'b1;
        ref_valid_q  <= !fill_i.error;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (fill_watched && fill_ready) begin
      ref_q <= fill_i.data[{watch_granule_i, watch_byte_i}];
    end else if (store_watched) begin
      ref_q <= wb_i.data[watch_byte_i];
    end
  end

  // Carry the reference of each E2 access to its data in E4. A store taken in the cycle of the
  // E2 access may be seen or not, so the reference of the E3 cycle is carried too.
  logic ref_valid_e3_q;
  logic [7:0] ref_e3_q;
  logic ref_valid_e4_q;
  logic [7:0] ref_e4_q;
  logic [7:0] ref_late_e4_q;
  csl_e3_t e3_q;

  always_ff @(posedge clk_i) begin
    ref_valid_e3_q <= ref_valid_q;
    ref_e3_q <= ref_q;
    ref_valid_e4_q <= ref_valid_e3_q;
    ref_e4_q <= ref_e3_q;
    ref_late_e4_q <= ref_q;
    e3_q <= e3;
  end

  logic e4_load;
  logic e4_watched;

  assign e4_load = e4.valid && (e4.uop.kind == UOP_LOAD);
  assign e4_watched = e4_load && e3_q.hit && !e3_q.fwd.stb1[watch_byte_q] &&
      e3_q.uop.mask[watch_byte_q] && (e3_q.tlb.pa[PA_W-1:LINE_OFFSET_W] == watch_line_q) &&
      (e3_q.tlb.pa[LINE_OFFSET_W-1:3] == watch_granule_q);

  // Mark loads that read after a fill, after a store of the watched byte, and after the array
  // write of that store
  logic stored_q;
  logic written_q;
  logic [2:0] after_store_q;
  logic [2:0] after_write_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stored_q <= 1'b0;
      written_q <= 1'b0;
      after_store_q <= '0;
      after_write_q <= '0;
    end else begin
      stored_q <= stored_q || store_watched;
      written_q <= written_q || (stored_q && (u_bank.e2_op_q == OpWbWrite));
      after_store_q <= {after_store_q[1:0], e2_valid && stored_q};
      after_write_q <= {after_write_q[1:0], e2_valid && written_q};
    end
  end

  // Properties
`ifdef FORMAL
`ifdef CHECK_COVER
  c_bank_fill_read :
  cover property (@(posedge clk_i) rst_ni && e4_watched);
  c_bank_store_read :
  cover property (@(posedge clk_i) rst_ni && e4_watched && after_store_q[1]);
  c_bank_written_read :
  cover property (@(posedge clk_i) rst_ni && e4_watched && after_write_q[1]);
`elsif CHECK_FRESH
  // Return the latest fill or committed store of the watched byte as of the E2 access, or the
  // store taken in that cycle
  p_bank_fresh :
  assert property (@(posedge clk_i) !rst_ni || !e4_watched || (ref_valid_e4_q &&
      ((e4.raw[watch_byte_q] == ref_e4_q) || (e4.raw[watch_byte_q] == ref_late_e4_q))));
`else
  for (genvar b = 0; b < GRANULE_BYTES; b++) begin : g_byte
    // Return an STB1 byte exactly where the record names it, with its store's data
    p_bank_stb1_byte :
    assert property (@(posedge clk_i) !rst_ni || !e4_load || !e3_q.fwd.stb1[b] ||
        (e4.raw[b] == {1'b1, e3_q.fwd.sq_id[b][6:0]}));

    // Return a memory byte where the record names no STB1 byte
    p_bank_cache_byte :
    assert property (@(posedge clk_i) !rst_ni || !e4_load || !e3_q.hit || e3_q.fwd.stb1[b] ||
        !e3_q.uop.mask[b] || !e4.raw[b][7]);
  end
`endif
`else
  for (genvar b = 0; b < GRANULE_BYTES; b++) begin : g_byte
    p_bank_stb1_byte :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        e4_load && e3_q.fwd.stb1[b] |-> e4.raw[b] == {1'b1, e3_q.fwd.sq_id[b][6:0]});
    p_bank_cache_byte :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        e4_load && e3_q.hit && !e3_q.fwd.stb1[b] && e3_q.uop.mask[b] |-> !e4.raw[b][7]);
  end
  p_bank_fresh :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      e4_watched |-> ref_valid_e4_q &&
      (e4.raw[watch_byte_q] == ref_e4_q || e4.raw[watch_byte_q] == ref_late_e4_q));
`endif

endmodule
