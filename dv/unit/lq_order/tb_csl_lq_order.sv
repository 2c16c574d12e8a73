// LQ ordering search testbench

module tb_csl_lq_order;
  import csl_pkg::*;

  localparam int unsigned Entries = 160;
  localparam int unsigned RandomRuns = 4000;
  localparam int unsigned Granules = 3;

  typedef logic [PA_W-1:3] granule_t;

  logic clk;
  logic rst_n;
  logic [SLICES-1:0] store_valid;
  csl_store_search_t [SLICES-1:0] store;
  logic [Entries-1:0] wrap;
  logic [Entries-1:0][1:0] performed;
  logic [Entries-1:0][1:0][PA_W-1:3] granule;
  logic [Entries-1:0][1:0][GRANULE_BYTES-1:0] mask;
  logic [SLICES-1:0] load_valid;
  csl_check_req_t [SLICES-1:0] load;
  logic flush_valid;
  lq_id_t flush_lq_id;
  logic [Entries-1:0] violation;
  logic any;
  logic [SLICES-1:0] found;
  lq_id_t [SLICES-1:0] found_lq_id;
  sq_id_t [SLICES-1:0] found_sq_id;

  granule_t granule_pool[Granules];
  int unsigned checks;
  int unsigned single_top;
  int unsigned load_hits;
  int unsigned flushed_hits;

  csl_lq_order #(
      .Entries(Entries)
  ) u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .store_valid_i(store_valid),
      .store_i      (store),
      .wrap_i       (wrap),
      .performed_i  (performed),
      .granule_i    (granule),
      .mask_i       (mask),
      .load_valid_i (load_valid),
      .load_i       (load),
      .flush_valid_i(flush_valid),
      .flush_lq_id_i(flush_lq_id),
      .violation_o  (violation),
      .any_o        (any),
      .found_o      (found),
      .found_lq_id_o(found_lq_id),
      .found_sq_id_o(found_sq_id)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  // Age by the wrap bit, as the interface numbers LQ entries
  function automatic bit younger_or_same(logic [LQ_ID_W-1:0] entry, logic [LQ_ID_W-1:0] point);
    int unsigned entry_index;
    int unsigned point_index;
    entry_index = entry[LQ_IDX_W-1:0];
    point_index = point[LQ_IDX_W-1:0];
    if (entry[LQ_ID_W-1] == point[LQ_ID_W-1]) return entry_index >= point_index;
    return entry_index < point_index;
  endfunction

  function automatic bit overlap(granule_t granule_a, logic [7:0] mask_a, granule_t granule_b,
                                 logic [7:0] mask_b);
    return granule_a == granule_b && (mask_a & mask_b) != 0;
  endfunction

  // Compare every output with a search written out entry by entry. The
  // violations are seen at once and the reports after the next clock edge.
  task automatic check(string what);
    logic [Entries-1:0] expect_violation;
    bit expect_found[SLICES];
    logic [LQ_ID_W-1:0] expect_id[SLICES];
    sq_id_t expect_sq_id[SLICES];
    #1;
    expect_violation = '0;
    for (int s = 0; s < SLICES; s++) begin
      expect_found[s] = 0;
      expect_id[s] = '0;
      expect_sq_id[s] = store[s].sq_id;
      for (int i = 0; i < Entries; i++) begin
        logic [LQ_ID_W-1:0] id;
        bit hit;
        id  = {wrap[i], LQ_IDX_W'(i)};
        hit = 0;
        if (store_valid[s] && younger_or_same(id, store[s].lq_id)) begin
          for (int p = 0; p < 2; p++)
          if (performed[i][p] && overlap(
                  granule[i][p], mask[i][p], store[s].granule, store[s].mask
              ))
            hit = 1;
        end
        for (int l = 0; l < SLICES; l++) begin
          if (load_valid[l] && store_valid[s] && load[l].lq_id[LQ_IDX_W-1:0] == LQ_IDX_W'(i) &&
              younger_or_same(
                  load[l].lq_id, store[s].lq_id
              ) && overlap(
                  load[l].granule, load[l].mask, store[s].granule, store[s].mask
              )) begin
            hit = 1;
            load_hits++;
          end
        end
        if (hit) begin
          expect_violation[i] = 1'b1;
          if (flush_valid && younger_or_same(id, flush_lq_id)) begin
            flushed_hits++;
          end else begin
            if (!expect_found[s]) expect_id[s] = id;
            expect_found[s] = 1;
          end
        end
      end
    end
    if (violation != expect_violation)
      $fatal(1, "%s: violations %h, expected %h", what, violation, expect_violation);
    if (any != (expect_violation != '0)) $fatal(1, "%s: any %b", what, any);

    @(posedge clk);
    #1;
    for (int s = 0; s < SLICES; s++) begin
      if (found[s] != expect_found[s])
        $fatal(1, "%s: store %0d found %b, expected %b", what, s, found[s], expect_found[s]);
      if (expect_found[s] && found_lq_id[s] != expect_id[s])
        $fatal(1, "%s: store %0d named lq %h, expected %h", what, s, found_lq_id[s], expect_id[s]);
      if (expect_found[s] && found_sq_id[s] != expect_sq_id[s])
        $fatal(
            1, "%s: store %0d named sq %h, expected %h", what, s, found_sq_id[s], expect_sq_id[s]
        );
    end
    checks++;
  endtask

  task automatic clear();
    store_valid = '0;
    store = '0;
    wrap = '0;
    performed = '0;
    granule = '0;
    mask = '0;
    load_valid = '0;
    load = '0;
    flush_valid = 1'b0;
    flush_lq_id = '0;
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    checks = 0;
    single_top = 0;
    load_hits = 0;
    flushed_hits = 0;
    rst_n = 1'b0;
    clear();
    repeat (2) @(posedge clk);
    rst_n = 1'b1;
    // Start the stimulus clear of the clock edge
    #2;
    for (int g = 0; g < Granules; g++) granule_pool[g] = granule_t'({$urandom, $urandom});

    // One performed part in each entry in turn, found by one store
    for (int i = 0; i < Entries; i++) begin
      for (int p = 0; p < 2; p++) begin
        int s;
        clear();
        s = $urandom_range(0, SLICES - 1);
        wrap = {Entries{1'($urandom_range(0, 1))}};
        store_valid[s] = 1'b1;
        store[s].lq_id = {wrap[0], LQ_IDX_W'($urandom_range(0, i))};
        store[s].sq_id = sq_id_t'($urandom);
        store[s].granule = granule_pool[0];
        store[s].mask = 8'h01 << $urandom_range(0, 7);
        performed[i][p] = 1'b1;
        granule[i][p] = granule_pool[0];
        mask[i][p] = store[s].mask | 8'($urandom);
        check($sformatf("entry %0d part %0d alone", i, p));
        if (i == Entries - 1) single_top++;
      end
    end
    $display("lq_order: single entries done, %0d checks", checks);

    // Random queues, wrapped or not, with stores and loads performing now
    for (int run = 0; run < RandomRuns; run++) begin
      int unsigned head;
      int unsigned density;
      clear();
      head = $urandom_range(0, Entries - 1);
      density = $urandom_range(1, 30);
      for (int i = 0; i < Entries; i++) begin
        wrap[i] = (i < head) ^ (run % 2);
        for (int p = 0; p < 2; p++) begin
          performed[i][p] = $urandom_range(0, 99) < density;
          granule[i][p] = granule_pool[$urandom_range(0, Granules-1)];
          mask[i][p] = 8'($urandom);
        end
      end
      for (int s = 0; s < SLICES; s++) begin
        int unsigned index;
        index = $urandom_range(0, Entries - 1);
        store_valid[s] = $urandom_range(0, 2) != 0;
        store[s].lq_id = {wrap[index], LQ_IDX_W'(index)};
        store[s].sq_id = sq_id_t'($urandom);
        store[s].granule = granule_pool[$urandom_range(0, Granules-1)];
        store[s].mask = 8'($urandom);
      end
      for (int l = 0; l < SLICES; l++) begin
        int unsigned index;
        index = $urandom_range(0, Entries - 1);
        load_valid[l] = $urandom_range(0, 1);
        load[l].lq_id = {wrap[index], LQ_IDX_W'(index)};
        load[l].granule = granule_pool[$urandom_range(0, Granules-1)];
        load[l].mask = 8'($urandom);
      end
      // Flush from a random point of the queue in a quarter of the runs
      if (run % 4 == 3) begin
        int unsigned point;
        point = $urandom_range(0, Entries - 1);
        flush_valid = 1'b1;
        flush_lq_id = {wrap[point], LQ_IDX_W'(point)};
      end
      check($sformatf("random run %0d", run));
    end
    $display("lq_order: %0d checks, %0d with the top entry alone, %0d load hits, %0d flushed hits",
             checks, single_top, load_hits, flushed_hits);
    if (single_top == 0 || load_hits == 0 || flushed_hits == 0)
      $fatal(1, "lq_order: a case was never reached");
    $display("TEST PASSED");
    $finish;
  end

endmodule
