// Bank load data checks for the top-level simulations

module csl_bank_load_watch
  import csl_pkg::*;
#(
    parameter int unsigned WbEntries = 8
) (
    input logic clk_i,
    input logic rst_ni,

    // Fills, probes, READ notices and committed stores that the bank takes
    input logic                                        fill_taken_i,
    input csl_fill_t                                   fill_i,
    input logic                                        probe_taken_i,
    input line_t                                       probe_line_i,
    input logic                                        read_sent_valid_i,
    input line_t                                       read_sent_line_i,
    input logic                                        wb_taken_i,
    input csl_store_commit_t                           wb_i,
    input logic              [$clog2(WbEntries+1)-1:0] wb_credit_i,
    input logic                                        fence_i,
    input logic              [              SET_W-1:0] e2_set_i,

    // Store parts written into STB1 in E2
    input logic     alloc_i,
    input csl_uop_t e2_uop_i,

    // Load record in E3 and its data in E4
    input csl_e3_t e3_i,
    input csl_e4_t e4_i
);

  localparam int unsigned Ids = 1 << SQ_ID_W;

  typedef logic [XLEN-1:3] granule_t;
  typedef logic [GRANULE_BYTES-1:0][7:0] bytes_t;

  // Keep the granule and data of every store part that STB1 took
  logic [Ids-1:0][1:0] held_q;
  granule_t [Ids-1:0][1:0] granule_q;
  bytes_t [Ids-1:0][1:0] data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else if (alloc_i) begin
      held_q[e2_uop_i.sq_id][e2_uop_i.part] <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc_i) begin
      granule_q[e2_uop_i.sq_id][e2_uop_i.part] <= e2_uop_i.va[XLEN-1:3];
      data_q[e2_uop_i.sq_id][e2_uop_i.part] <= e2_uop_i.data;
    end
  end

  // Carry the STB1 sources of each load to its data
  csl_fwd_t fwd_q;
  logic load_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_q <= 1'b0;
    end else begin
      load_q <= e3_i.valid && (e3_i.uop.kind == UOP_LOAD);
    end
  end

  always_ff @(posedge clk_i) begin
    fwd_q <= e3_i.fwd;
  end

  // Match each forwarded byte against a part of the store that STB1 names
  logic [GRANULE_BYTES-1:0] matched;

  always_comb begin
    for (int b = 0; b < GRANULE_BYTES; b++) begin
      matched[b] = 1'b0;
      for (int part = 0; part < 2; part++) begin
        if (held_q[fwd_q.sq_id[b]][part] &&
            (granule_q[fwd_q.sq_id[b]][part] == e4_i.uop.va[XLEN-1:3]) &&
            (data_q[fwd_q.sq_id[b]][part][b] == e4_i.raw[b])) begin
          matched[b] = 1'b1;
        end
      end
    end
  end

  // Return an STB1 byte exactly where the record names it, with its store's data
  for (genvar b = 0; b < GRANULE_BYTES; b++) begin : g_byte
    a_bank_stb1_byte :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        e4_i.valid && load_q && fwd_q.stb1[b] |-> matched[b])
    else $error("load byte %0d differs from the STB1 store it names", b);
  end

  // Watch the line of the latest fill taken while the write buffer was empty, so that no store
  // waits for that fill. The watch closes at a second fill, a probe or a READ notice of the line
  // and at a bank fence.
  localparam int unsigned CreditW = $clog2(WbEntries + 1);

  typedef logic [LINE_BYTES-1:0][7:0] line_bytes_t;

  logic watch_q;
  logic [1:0] age_q;
  line_t line_q;
  logic [SET_W-1:0] set_q;
  line_bytes_t ref_q;
  line_bytes_t ref_e3_q;
  line_bytes_t ref_e4_q;
  line_bytes_t ref_late_q;
  logic [SET_W-1:0] set_e3_q;
  logic [SET_W-1:0] set_e4_q;
  logic open;
  logic close;
  logic stored;

  assign open = fill_taken_i && !fill_i.error && (wb_credit_i == CreditW'(WbEntries)) &&
      !wb_taken_i;
  assign close = watch_q && (fence_i || (fill_taken_i && (fill_i.line == line_q)) ||
      (probe_taken_i && (probe_line_i == line_q)) ||
      (read_sent_valid_i && (read_sent_line_i == line_q)));
  assign stored = watch_q && wb_taken_i && (wb_i.pa[PA_W-1:LINE_OFFSET_W] == line_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watch_q <= 1'b0;
      age_q   <= '0;
    end else begin
      watch_q <= open || (watch_q && !close);
      age_q   <= open ? '0 : (age_q == 2'd3) ? age_q : age_q + 2'd1;
    end
  end

  // Keep the bytes of the watched line as fills and committed stores leave them
  always_ff @(posedge clk_i) begin
    if (open) begin
      line_q <= fill_i.line;
      set_q  <= fill_i.set;
      ref_q  <= fill_i.data;
    end else if (stored) begin
      for (int b = 0; b < GRANULE_BYTES; b++) begin
        if (wb_i.mask[b]) begin
          ref_q[{wb_i.pa[LINE_OFFSET_W-1:3], 3'(b)}] <= wb_i.data[b];
        end
      end
    end
    ref_e3_q   <= ref_q;
    ref_e4_q   <= ref_e3_q;
    ref_late_q <= ref_q;
    set_e3_q   <= e2_set_i;
    set_e4_q   <= set_e3_q;
  end

  // Check loads that hit the watched copy, from an E2 cycle inside the watch
  csl_e3_t e3_q;
  logic watched;

  always_ff @(posedge clk_i) begin
    e3_q <= e3_i;
  end

  assign watched = watch_q && (age_q >= 2'd2) && e4_i.valid && load_q && e3_q.hit &&
      (set_e4_q == set_q) && (e3_q.tlb.pa[PA_W-1:LINE_OFFSET_W] == line_q);

  for (genvar b = 0; b < GRANULE_BYTES; b++) begin : g_fresh
    logic [5:0] offset;

    assign offset = {e3_q.tlb.pa[LINE_OFFSET_W-1:3], 3'(b)};

    a_bank_fresh :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        watched && e3_q.uop.mask[b] && !e3_q.fwd.stb1[b] |->
        (e4_i.raw[b] == ref_e4_q[offset]) || (e4_i.raw[b] == ref_late_q[offset]))
    else
      $error(
          "load byte %0d of line %h is %h, memory holds %h",
          b,
          line_q,
          e4_i.raw[b],
          ref_e4_q[offset]
      );
  end

endmodule

bind csl_dbank csl_bank_load_watch #(
    .WbEntries(Cfg.wb_entries)
) u_bank_load_watch (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .fill_taken_i     (fill_valid_i && fill_ready_o),
    .fill_i           (fill_i),
    .probe_taken_i    (probe_valid_i && probe_ready_o),
    .probe_line_i     (probe_i.line),
    .read_sent_valid_i(read_sent_valid_i),
    .read_sent_line_i (read_sent_line_i),
    .wb_taken_i       (wb_valid_i && wb_ready_o),
    .wb_i             (wb_i),
    .wb_credit_i      (wb_credit_o),
    .fence_i          (fence_freeze_i || fence_clear_i),
    .e2_set_i         (e2_set_q),
    .alloc_i          (stb1_alloc),
    .e2_uop_i         (e2_uop_q),
    .e3_i             (e3_o),
    .e4_i             (e4_o)
);
