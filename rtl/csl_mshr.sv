// Miss status holding registers

module csl_mshr
  import csl_pkg::*;
#(
    parameter csl_cfg_t Cfg = CslCfgDefault
) (
    input logic clk_i,
    input logic rst_ni,

    // Miss requests from E3 and answers in cycle 4
    input  logic          [SLICES-1:0] miss_valid_i,
    input  csl_miss_req_t [SLICES-1:0] miss_req_i,
    output logic          [SLICES-1:0] miss_rsp_valid_o,
    output csl_miss_rsp_t [SLICES-1:0] miss_rsp_o,

    // Drain query before a READ
    output logic  read_query_valid_o,
    output line_t read_query_line_o,
    input  logic  drain_holds_line_i,

    // READ requests
    output logic                      read_valid_o,
    input  logic                      read_ready_i,
    output csl_l2_req_t               read_o,
    output logic                      read_sent_valid_o,
    output line_t                     read_sent_line_o,
    output logic        [ALIAS_W-1:0] read_sent_alias_o,

    // Fill responses
    input  logic        fill_rsp_valid_i,
    output logic        fill_rsp_ready_o,
    input  csl_l2_rsp_t fill_rsp_i,

    // Fills into the banks and wake-ups
    output logic      [SLICES-1:0] fill_valid_o,
    output csl_fill_t [SLICES-1:0] fill_o,
    input  logic      [SLICES-1:0] fill_ready_i,
    input  logic      [SLICES-1:0] fill_done_i,
    output logic      [SLICES-1:0] wake_valid_o,
    output csl_wake_t [SLICES-1:0] wake_o,
    output logic                   mshr_freed_o,

    // Bank map in force, and no miss or fill in flight
    input  csl_bank_map_e bank_map_i,
    output logic          idle_o,

    // Line query and READ block of the atomics unit
    input  line_t line_query_i,
    output logic  line_open_o,
    input  logic  read_block_valid_i,
    input  line_t read_block_line_i
);

  localparam int unsigned Entries = Cfg.mshr_entries;
  localparam int unsigned Ports = SLICES;
  localparam int unsigned Banks = SLICES;
  localparam int unsigned BankW = SLICE_W;
  localparam int unsigned RankW = $clog2(Ports + 1);
  localparam int unsigned FreeW = $clog2(Entries + 1);
  localparam int unsigned IndexW = (Entries > 1) ? $clog2(Entries) : 1;

  localparam int unsigned Span = 1 << IndexW;

  typedef logic [IndexW-1:0] index_t;

  // Count the set bits by a tree of pairwise sums
  function automatic logic [IndexW:0] count_ones(logic [Span-1:0] bits);
    logic [Span-1:0][IndexW:0] sum;
    for (int i = 0; i < Span; i++) begin
      sum[i] = (IndexW + 1)'(bits[i]);
    end
    for (int width = Span; width > 1; width = width / 2) begin
      for (int i = 0; i < width / 2; i++) begin
        sum[i] = sum[2*i] + sum[2*i+1];
      end
    end
    return sum[0];
  endfunction

  typedef enum logic [1:0] {
    MSHR_FREE  = 2'd0,
    MSHR_QUERY = 2'd1,
    MSHR_SENT  = 2'd2,
    MSHR_FILL  = 2'd3
  } mshr_state_e;

  typedef enum logic [1:0] {
    STAGE_IDLE = 2'd0,
    STAGE_SEND = 2'd1,
    STAGE_WAIT = 2'd2,
    STAGE_WAKE = 2'd3
  } stage_state_e;

  // Address banks of the map in force
  int unsigned map_count;

  assign map_count = map_banks(Cfg, bank_map_i);

  // MSHR table
  mshr_state_e [Entries-1:0] state_q;
  line_t [Entries-1:0] line_q;
  logic [Entries-1:0][ALIAS_W-1:0] alias_q;

  // READ selection
  logic select_valid_q;
  index_t select_id_q;
  line_t select_line_q;
  logic [ALIAS_W-1:0] select_alias_q;
  index_t rotate_q;
  logic [Entries-1:0] query_candidates;
  logic select_blocked;
  logic select_load;
  logic select_found;
  index_t select_next;
  logic read_fire;

  // Fill staging per bank
  stage_state_e [Banks-1:0] stage_state_q;
  index_t [Banks-1:0] stage_id_q;
  logic [Banks-1:0] stage_error_q;
  line_t [Banks-1:0] stage_line_q;
  logic [Banks-1:0][SET_W-1:0] stage_set_q;
  logic [Banks-1:0][LINE_BYTES-1:0][7:0] stage_data_q;
  logic fill_fire;
  index_t fill_id;
  logic [BankW-1:0] fill_bank;
  logic [Banks-1:0] stage_free;

  // Miss decisions
  logic active_q;
  logic [Entries-1:0] busy;
  logic [Entries-1:0] open;
  logic [Ports-1:0][Entries-1:0] entry_match;
  logic [Ports-1:0] hit_open;
  logic [Ports-1:0] hit_closed;
  index_t [Ports-1:0] hit_id;
  logic [Ports-1:0] leader;
  logic [Ports-1:0] follower;
  logic [Ports-1:0][Ports-1:0] same_line;
  logic [Ports-1:0][RankW-1:0] rank;
  logic [Ports-1:0] allocate;
  index_t [Ports-1:0] allocate_id;
  index_t [Ports-1:0] free_pick;
  logic [FreeW-1:0] free_count;
  logic [Entries-1:0][IndexW:0] free_below;
  logic [Ports-1:0][Entries-1:0] pick_entry;
  logic [Ports-1:0][Entries-1:0] entry_alloc;
  logic [Ports-1:0] miss_rsp_valid_q;
  csl_miss_rsp_t [Ports-1:0] miss_rsp_q;
  csl_miss_rsp_t [Ports-1:0] miss_rsp_d;
  logic [Banks-1:0] wake_free;
  logic freed_q;
  logic freed_late_q;

  // Classify entries. Merges close in the cycle a fill is accepted, so that the wake comes
  // after every merge answer even for a fill with the error flag.
  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      busy[i] = state_q[i] != MSHR_FREE;
      open[i] = ((state_q[i] == MSHR_QUERY) || (state_q[i] == MSHR_SENT)) &&
          !(fill_fire && (fill_id == index_t'(i)));
    end
  end

  // Pick the first free entries. Each free entry counts the free entries below
  // it in a tree, so the picks of all ports form side by side instead of one
  // priority search after another.
  always_comb begin
    free_count = FreeW'(count_ones(Span'(~busy)));
    for (int i = 0; i < Entries; i++) begin
      free_below[i] = count_ones(Span'(~busy & ((Entries'(1) << i) - Entries'(1))));
    end
    for (int p = 0; p < Ports; p++) begin
      free_pick[p] = '0;
      for (int i = 0; i < Entries; i++) begin
        pick_entry[p][i] = !busy[i] && (free_below[i] == (IndexW + 1)'(p));
        if (pick_entry[p][i]) begin
          free_pick[p] = free_pick[p] | index_t'(i);
        end
      end
    end
  end

  // Count a miss of this cycle as open, since its entry is written at the edge
  always_comb begin
    line_open_o = 1'b0;
    for (int i = 0; i < Entries; i++) begin
      line_open_o = line_open_o || (busy[i] && (line_q[i] == line_query_i));
    end
    for (int p = 0; p < Ports; p++) begin
      line_open_o = line_open_o || (miss_valid_i[p] && (miss_req_i[p].line == line_query_i));
    end
  end

  // Match requests against the table and each other
  always_comb begin
    for (int p = 0; p < Ports; p++) begin
      hit_id[p] = '0;
      for (int i = 0; i < Entries; i++) begin
        entry_match[p][i] = busy[i] && (line_q[i] == miss_req_i[p].line);
        if (entry_match[p][i]) begin
          hit_id[p] = index_t'(i);
        end
      end
      hit_open[p]   = |(entry_match[p] & open);
      hit_closed[p] = |(entry_match[p] & ~open);
      for (int q = 0; q < Ports; q++) begin
        same_line[p][q] = (q < p) && miss_valid_i[q] && (miss_req_i[q].line == miss_req_i[p].line);
      end
      follower[p] = miss_valid_i[p] && !(|entry_match[p]) && (|same_line[p]);
      leader[p]   = miss_valid_i[p] && !(|entry_match[p]) && !(|same_line[p]);
    end
  end

  // Give each leader a free entry in slot order
  always_comb begin
    for (int p = 0; p < Ports; p++) begin
      rank[p] = '0;
      for (int q = 0; q < p; q++) begin
        rank[p] = rank[p] + RankW'(leader[q]);
      end
      allocate[p] = leader[p] && (FreeW'(rank[p]) < free_count);
      allocate_id[p] = free_pick[rank[p]];
      entry_alloc[p] = {Entries{allocate[p]}} & pick_entry[rank[p]];
    end
  end

  // Form the answers
  always_comb begin
    for (int p = 0; p < Ports; p++) begin
      miss_rsp_d[p].lq_id   = miss_req_i[p].lq_id;
      miss_rsp_d[p].mshr_id = '0;
      miss_rsp_d[p].status  = MISS_FULL;
      if (hit_closed[p]) begin
        miss_rsp_d[p].status  = MISS_RETRY;
        miss_rsp_d[p].mshr_id = mshr_id_t'(hit_id[p]);
      end else if (hit_open[p]) begin
        miss_rsp_d[p].status  = MISS_MERGED;
        miss_rsp_d[p].mshr_id = mshr_id_t'(hit_id[p]);
      end else if (allocate[p]) begin
        miss_rsp_d[p].status  = MISS_ALLOCATED;
        miss_rsp_d[p].mshr_id = mshr_id_t'(allocate_id[p]);
      end else if (follower[p]) begin
        for (int q = Ports - 1; q >= 0; q--) begin
          if (same_line[p][q]) begin
            miss_rsp_d[p].status  = allocate[q] ? MISS_MERGED : MISS_FULL;
            miss_rsp_d[p].mshr_id = allocate[q] ? mshr_id_t'(allocate_id[q]) : '0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      miss_rsp_valid_q <= '0;
    end else begin
      miss_rsp_valid_q <= miss_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    miss_rsp_q <= miss_rsp_d;
  end

  assign miss_rsp_valid_o = miss_rsp_valid_q;
  assign miss_rsp_o = miss_rsp_q;

  // Select the next entry to query, round robin. An entry of the line that an AMO blocks is
  // passed over, so the READs of other lines do not wait behind it.
  always_comb begin
    query_candidates = '0;
    for (int i = 0; i < Entries; i++) begin
      query_candidates[i] = (state_q[i] == MSHR_QUERY) &&
          !(select_valid_q && (select_id_q == index_t'(i))) &&
          !(read_block_valid_i && (line_q[i] == read_block_line_i));
    end
    select_found = 1'b0;
    select_next  = '0;
    for (int i = Entries - 1; i >= 0; i--) begin
      if (query_candidates[i]) begin
        select_found = 1'b1;
        select_next  = index_t'(i);
      end
    end
    for (int i = Entries - 1; i >= 0; i--) begin
      if (query_candidates[i] && (index_t'(i) >= rotate_q)) begin
        select_next = index_t'(i);
      end
    end
  end

  // Give up a selection whose line has become blocked
  assign select_blocked = select_valid_q && read_block_valid_i &&
      (select_line_q == read_block_line_i);
  assign read_fire = read_valid_o && read_ready_i;
  assign select_load = !select_valid_q || read_fire || select_blocked;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      select_valid_q <= 1'b0;
      select_id_q <= '0;
      rotate_q <= '0;
    end else if (select_load) begin
      select_valid_q <= select_found;
      if (select_found) begin
        select_id_q <= select_next;
        rotate_q <= select_next + index_t'(1);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (select_load && select_found) begin
      select_line_q  <= line_q[select_next];
      select_alias_q <= alias_q[select_next];
    end
  end

  // Query the drain and send the READ once it holds no store to the line. The READ is
  // withdrawn when a store to the line enters the drain before the L2 port takes it.
  assign read_query_valid_o = select_valid_q;
  assign read_query_line_o = select_line_q;
  assign read_valid_o = select_valid_q && !drain_holds_line_i && !select_blocked;

  always_comb begin
    read_o = '0;
    read_o.op = L2_READ;
    read_o.line = select_line_q;
    read_o.alias_bits = select_alias_q;
    read_o.mshr_id = mshr_id_t'(select_id_q);
  end

  assign read_sent_valid_o = read_fire;
  assign read_sent_line_o = select_line_q;
  assign read_sent_alias_o = select_alias_q;

  // Accept a fill when the staging of its bank is free
  assign fill_id = index_t'(fill_rsp_i.mshr_id);
  assign fill_bank = line_home_bank(Cfg, bank_map_i, line_q[fill_id]);

  for (genvar b = 0; b < Banks; b++) begin : g_stage_free
    assign stage_free[b] = (stage_state_q[b] == STAGE_IDLE) || (stage_state_q[b] == STAGE_WAKE);
  end

  assign fill_rsp_ready_o = active_q && stage_free[fill_bank];
  assign fill_fire = fill_rsp_valid_i && fill_rsp_ready_o;

  // Stage fills, hand them to the bank and wake the loads. A fill with the error flag also goes
  // to the bank, which writes nothing but releases the write-buffer entries held for it.
  for (genvar b = 0; b < Banks; b++) begin : g_stage
    logic take;
    assign take = fill_fire && (fill_bank == BankW'(b));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        stage_state_q[b] <= STAGE_IDLE;
      end else begin
        unique case (stage_state_q[b])
          STAGE_SEND: begin
            if (fill_ready_i[b]) begin
              stage_state_q[b] <= STAGE_WAIT;
            end
          end
          STAGE_WAIT: begin
            if (fill_done_i[b]) begin
              stage_state_q[b] <= STAGE_WAKE;
            end
          end
          default: begin
            if (take) begin
              stage_state_q[b] <= STAGE_SEND;
            end else begin
              stage_state_q[b] <= STAGE_IDLE;
            end
          end
        endcase
      end
    end

    always_ff @(posedge clk_i) begin
      if (take) begin
        stage_id_q[b] <= fill_id;
        stage_error_q[b] <= fill_rsp_i.error;
        stage_line_q[b] <= line_q[fill_id];
        stage_set_q[b] <= set_of_line(line_q[fill_id], alias_q[fill_id], map_count);
        stage_data_q[b] <= fill_rsp_i.data;
      end
    end

    assign fill_valid_o[b] = stage_state_q[b] == STAGE_SEND;
    assign fill_o[b].mshr_id = mshr_id_t'(stage_id_q[b]);
    assign fill_o[b].line = stage_line_q[b];
    assign fill_o[b].set = stage_set_q[b];
    assign fill_o[b].data = stage_data_q[b];
    assign fill_o[b].error = stage_error_q[b];

    assign wake_free[b] = stage_state_q[b] == STAGE_WAKE;
    assign wake_valid_o[b] = wake_free[b];
    assign wake_o[b].mshr_id = mshr_id_t'(stage_id_q[b]);
    assign wake_o[b].error = stage_error_q[b];
  end

  // Update the table
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= '{default: MSHR_FREE};
    end else begin
      for (int p = 0; p < Ports; p++) begin
        for (int i = 0; i < Entries; i++) begin
          if (entry_alloc[p][i]) begin
            state_q[i] <= MSHR_QUERY;
          end
        end
      end
      if (read_fire) begin
        state_q[select_id_q] <= MSHR_SENT;
      end
      if (fill_fire) begin
        state_q[fill_id] <= MSHR_FILL;
      end
      for (int b = 0; b < Banks; b++) begin
        if (wake_free[b]) begin
          state_q[stage_id_q[b]] <= MSHR_FREE;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < Ports; p++) begin
      for (int i = 0; i < Entries; i++) begin
        if (entry_alloc[p][i]) begin
          line_q[i]  <= miss_req_i[p].line;
          alias_q[i] <= miss_req_i[p].alias_bits;
        end
      end
    end
  end

  // Announce a free MSHR two cycles after its wake, which is after every MISS_FULL answer
  // given while it was busy.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      freed_q <= 1'b0;
      freed_late_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
      freed_q <= |wake_free;
      freed_late_q <= freed_q;
    end
  end

  assign mshr_freed_o = freed_late_q;

  // Report every entry free and every fill stage empty
  always_comb begin
    idle_o = !(|busy);
    for (int b = 0; b < Banks; b++) begin
      if (stage_state_q[b] != STAGE_IDLE) begin
        idle_o = 1'b0;
      end
    end
  end

  // Assertions
`ifndef SYNTHESIS
  logic reset_active;

  assign reset_active = !rst_ni;

  logic [Entries-1:0] answer_pending_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      answer_pending_q <= '0;
    end else begin
      answer_pending_q <= '0;
      for (int p = 0; p < Ports; p++) begin
        if (miss_valid_i[p] && ((miss_rsp_d[p].status == MISS_ALLOCATED) ||
                                (miss_rsp_d[p].status == MISS_MERGED))) begin
          answer_pending_q[index_t'(miss_rsp_d[p].mshr_id)] <= 1'b1;
        end
      end
    end
  end

  // The tree picks equal the lowest free entries taken one after another
  index_t [Ports-1:0] serial_pick;

  always_comb begin
    logic [Entries-1:0] remaining;
    remaining = ~busy;
    for (int p = 0; p < Ports; p++) begin
      serial_pick[p] = '0;
      for (int i = Entries - 1; i >= 0; i--) begin
        if (remaining[i]) begin
          serial_pick[p] = index_t'(i);
        end
      end
      remaining[serial_pick[p]] = 1'b0;
    end
  end

  for (genvar p = 0; p < Ports; p++) begin : g_assert_pick
    a_free_pick :
    assert property (@(posedge clk_i) disable iff (reset_active)
      (FreeW'(p) < free_count) |-> (free_pick[p] == serial_pick[p]) && $onehot(
        pick_entry[p]
    ));
  end

  for (genvar i = 0; i < Entries; i++) begin : g_assert_entry
    for (genvar j = i + 1; j < Entries; j++) begin : g_pair
      a_one_mshr_per_line :
      assert property (@(posedge clk_i) disable iff (reset_active)
        !(busy[i] && busy[j] && (line_q[i] == line_q[j])));
    end
  end

  for (genvar p = 0; p < Ports; p++) begin : g_assert_port
    a_allocate_free :
    assert property (@(posedge clk_i) disable iff (reset_active)
      allocate[p] |-> !busy[allocate_id[p]]);

    for (genvar q = p + 1; q < Ports; q++) begin : g_pair
      a_ids_unique :
      assert property (@(posedge clk_i) disable iff (reset_active)
        allocate[p] && allocate[q] |-> allocate_id[p] != allocate_id[q]);
    end
  end

  for (genvar b = 0; b < Banks; b++) begin : g_assert_bank
    a_wake_after_answers :
    assert property (@(posedge clk_i) disable iff (reset_active)
      wake_valid_o[b] |-> !answer_pending_q[stage_id_q[b]]);

    a_wake_no_merge :
    assert property (@(posedge clk_i) disable iff (reset_active)
      wake_valid_o[b] |-> !open[stage_id_q[b]]);

    a_fill_stable :
    assert property (@(posedge clk_i) disable iff (reset_active)
      fill_valid_o[b] && !fill_ready_i[b] |=> fill_valid_o[b] && $stable(
        fill_o[b]
    ));

    a_fill_done_expected :
    assert property (@(posedge clk_i) disable iff (reset_active)
      fill_done_i[b] |-> stage_state_q[b] == STAGE_WAIT);
  end

  a_no_read_while_held :
  assert property (@(posedge clk_i) disable iff (reset_active)
    read_valid_o |-> read_query_valid_o && !drain_holds_line_i &&
      (read_query_line_o == read_o.line));

  a_read_stable :
  assert property (@(posedge clk_i) disable iff (reset_active)
    read_valid_o && !read_ready_i |=> (read_valid_o || drain_holds_line_i) && $stable(
      read_o
  ));

  a_no_read_of_blocked_line :
  assert property (@(posedge clk_i) disable iff (reset_active)
    read_valid_o |-> !(read_block_valid_i && (read_o.line == read_block_line_i)));

  // A block that has lasted a cycle holds no selection, so other lines can be sent
  a_blocked_line_not_selected :
  assert property (@(posedge clk_i) disable iff (reset_active) read_block_valid_i && $past(
      read_block_valid_i
  ) && (read_block_line_i == $past(
      read_block_line_i
  )) |-> !(select_valid_q && (select_line_q == read_block_line_i)));

  a_read_entry :
  assert property (@(posedge clk_i) disable iff (reset_active)
    select_valid_q |-> (state_q[select_id_q] == MSHR_QUERY) &&
      (line_q[select_id_q] == select_line_q));

  a_fill_expected :
  assert property (@(posedge clk_i) disable iff (reset_active)
    fill_rsp_valid_i |-> (int'(fill_rsp_i.mshr_id) < Entries) && (state_q[fill_id] == MSHR_SENT));

  a_fill_rsp_stable :
  assert property (@(posedge clk_i) disable iff (reset_active)
    fill_rsp_valid_i && !fill_rsp_ready_o |=> fill_rsp_valid_i && $stable(
      fill_rsp_i
  ));

`endif

endmodule
