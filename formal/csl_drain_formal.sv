// Store drain proof harness

module csl_drain_formal
  import csl_pkg::*;
#(
    parameter bit Tso = 1'b0,
    parameter bit SameLine = 1'b1,
    parameter int unsigned LineBits = 1,
    parameter bit SplitInLine = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,

    // Committed stores
    input logic              [COMMIT_STORES-1:0] store_valid_i,
    input csl_store_commit_t [COMMIT_STORES-1:0] store_i,

    // Miss path and L2
    input logic  query_valid_i,
    input line_t query_line_i,
    input logic  write_ready_i,
    input logic  write_ack_i,

    // Watched bytes and the choice of the two watched stores
    input line_t                     first_line_i,
    input logic  [LINE_OFFSET_W-1:0] first_offset_i,
    input line_t                     second_line_i,
    input logic  [LINE_OFFSET_W-1:0] second_offset_i,
    input logic  [COMMIT_STORES-1:0] pick_first_i,
    input logic  [COMMIT_STORES-1:0] pick_second_i,

    // First parts of split stores, fence barriers and mode switches
    input logic [COMMIT_STORES-1:0] first_part_i,
    input logic                     barrier_i,
    input logic                     mode_write_i,
    input logic                     mode_tso_i,
    input logic [              3:0] point_ahead_i
);

  localparam int unsigned Slots = COMMIT_STORES;
  localparam int unsigned GranuleShift = $clog2(GRANULE_BYTES);
  localparam int unsigned WatchW = 3;
  localparam csl_cfg_t Cfg = CslCfgFormal;

  // Age of a store against a watched store
  typedef enum logic [1:0] {
    AGE_OLDER   = 2'd0,
    AGE_WATCHED = 2'd1,
    AGE_YOUNGER = 2'd2
  } age_e;

  logic store_ready;
  logic write_valid;
  csl_l2_req_t write;
  logic query_hit;
  logic acked;
  sq_id_t head_id_q;
  logic tso;
  logic switch_arm;
  logic switch_track;
  sq_id_t switch_point;
  logic switch_barrier;
  logic switch_acked;

  function automatic sq_id_t sq_advance(sq_id_t id, logic [3:0] count);
    sq_id_t next;
    next = id;
    for (int step = 0; step < 8; step++) begin
      if (step < int'(count)) begin
        next = sq_inc(next, Cfg.stb2_entries);
      end
    end
    return next;
  endfunction

  // Switch sequence of the mode register
  csl_switch_env #(
      .ResetTso(Tso)
  ) u_switch (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .write_i      (mode_write_i),
      .write_tso_i  (mode_tso_i),
      .flush_valid_i(1'b0),
      .flush_sq_id_i('0),
      .head_i       (head_id_q),
      .tail_i       (sq_advance(head_id_q, point_ahead_i)),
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
      .store_valid_i   (store_valid_i),
      .store_i         (store_i),
      .store_ready_o   (store_ready),
      .stb2_head_i     (head_id_q),
      .tso_i           (tso),
      .barrier_i       (barrier_i),
      .switch_arm_i    (switch_arm),
      .switch_track_i  (switch_track),
      .switch_point_i  (switch_point),
      .switch_barrier_i(switch_barrier),
      .switch_acked_o  (switch_acked),
      .query_valid_i   (query_valid_i),
      .query_line_i    (query_line_i),
      .query_hit_o     (query_hit),
      .write_valid_o   (write_valid),
      .write_ready_i   (write_ready_i),
      .write_o         (write),
      .write_ack_i     (write_ack_i),
      .acked_o         (acked)
  );

  // Start from reset
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  // Hold the watched bytes
  line_t first_line_q;
  logic [LINE_OFFSET_W-1:0] first_offset_q;
  line_t second_line_q;
  logic [LINE_OFFSET_W-1:0] second_offset_q;

  always_ff @(posedge clk_i) begin
    first_line_q <= first_line_i;
    first_offset_q <= LINE_OFFSET_W'(first_offset_i[WatchW-1:0]);
    second_line_q <= second_line_i;
    second_offset_q <= LINE_OFFSET_W'(second_offset_i[WatchW-1:0]);
  end

  // Decode stores against the watched bytes
  logic [Slots-1:0] fire;
  logic [Slots-1:0] covers_first;
  logic [Slots-1:0] covers_second;
  logic [Slots-1:0] is_first;
  logic [Slots-1:0] is_second;
  age_e [Slots-1:0] first_age;
  age_e [Slots-1:0] second_age;
  logic first_taken_q;
  logic second_taken_q;
  logic fenced_q;
  logic tso_ordered_q;

  function automatic logic covers(csl_store_commit_t store, line_t line,
                                  logic [LINE_OFFSET_W-1:0] offset);
    return (store.pa[PA_W-1:LINE_OFFSET_W] == line) &&
        (store.pa[LINE_OFFSET_W-1:GranuleShift] == offset[LINE_OFFSET_W-1:GranuleShift]) &&
        store.mask[offset[GranuleShift-1:0]];
  endfunction

  always_comb begin
    for (int s = 0; s < Slots; s++) begin
      fire[s] = store_valid_i[s] && store_ready;
      covers_first[s] = covers(store_i[s], first_line_i, first_offset_i);
      covers_second[s] = covers(store_i[s], second_line_i, second_offset_i);
    end

    // Take the first watched store at the lowest picked slot
    is_first = '0;
    if (!first_taken_q) begin
      if (fire[0] && pick_first_i[0] && covers_first[0]) begin
        is_first[0] = 1'b1;
      end else if (fire[1] && pick_first_i[1] && covers_first[1]) begin
        is_first[1] = 1'b1;
      end
    end

    // Take the second watched store strictly after the first
    is_second = '0;
    if (!second_taken_q) begin
      if (first_taken_q && fire[0] && pick_second_i[0] && covers_second[0]) begin
        is_second[0] = 1'b1;
      end else if ((first_taken_q || is_first[0]) && fire[1] && pick_second_i[1] &&
                   covers_second[1]) begin
        is_second[1] = 1'b1;
      end
    end

    // Give every store its age against both watched stores
    first_age[0] = first_taken_q ? AGE_YOUNGER : (is_first[0] ? AGE_WATCHED : AGE_OLDER);
    first_age[1] = (first_taken_q || is_first[0]) ? AGE_YOUNGER :
        (is_first[1] ? AGE_WATCHED : AGE_OLDER);
    second_age[0] = second_taken_q ? AGE_YOUNGER : (is_second[0] ? AGE_WATCHED : AGE_OLDER);
    second_age[1] = (second_taken_q || is_second[0]) ? AGE_YOUNGER :
        (is_second[1] ? AGE_WATCHED : AGE_OLDER);
  end

  // Follow the STB2 head through whole stores and split parts
  logic half_q;
  logic [PA_W-1:GranuleShift] half_granule_q;
  logic [Slots-1:0] second_part;
  logic [Slots-1:0][PA_W-1:GranuleShift] next_granule;
  sq_id_t [Slots-1:0] expect_id;

  always_comb begin
    second_part[0] = half_q;
    expect_id[0] = head_id_q;
    next_granule[0] = half_granule_q;
    second_part[1] = first_part_i[0] && !half_q;
    expect_id[1] = second_part[1] ? head_id_q : sq_inc(head_id_q, Cfg.stb2_entries);
    next_granule[1] = store_i[0].pa[PA_W-1:GranuleShift] + 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_id_q <= '0;
      half_q <= 1'b0;
      half_granule_q <= '0;
    end else if (fire[0]) begin
      if (fire[1]) begin
        head_id_q <= (first_part_i[1] && !second_part[1]) ? expect_id[1] : sq_inc(
            expect_id[1], Cfg.stb2_entries
        );
        half_q <= first_part_i[1] && !second_part[1];
        half_granule_q <= store_i[1].pa[PA_W-1:GranuleShift] + 1'b1;
      end else begin
        head_id_q <= (first_part_i[0] && !half_q) ? head_id_q : sq_inc(head_id_q, Cfg.stb2_entries);
        half_q <= first_part_i[0] && !half_q;
        half_granule_q <= store_i[0].pa[PA_W-1:GranuleShift] + 1'b1;
      end
    end
  end

  // Track the watched stores, a barrier between them and TSO at the second
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_taken_q <= 1'b0;
      second_taken_q <= 1'b0;
      fenced_q <= 1'b0;
      tso_ordered_q <= 1'b0;
    end else begin
      if (|is_first) begin
        first_taken_q <= 1'b1;
      end
      if (|is_second) begin
        second_taken_q <= 1'b1;
      end

      // A barrier sits after the stores of earlier cycles only. The second part of a split
      // store joins its first part ahead of a barrier placed between them, and one whose first
      // part arrived under RVWMO joins it under TSO, so neither orders such a part.
      if ((barrier_i || switch_barrier) && first_taken_q && !second_taken_q && !half_q) begin
        fenced_q <= 1'b1;
      end
      if ((is_second & ~second_part) != '0 && tso) begin
        tso_ordered_q <= 1'b1;
      end
    end
  end

  // Expected final byte values, the age of the youngest store to each byte
  age_e first_expect_q;
  age_e second_expect_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_expect_q  <= AGE_OLDER;
      second_expect_q <= AGE_OLDER;
    end else begin
      for (int s = 0; s < Slots; s++) begin
        if (fire[s] && covers_first[s]) begin
          first_expect_q <= first_age[s];
        end
        if (fire[s] && covers_second[s]) begin
          second_expect_q <= second_age[s];
        end
      end
    end
  end

  // L2 model of the two watched bytes and the WRITEs owed an ack
  logic write_fire;
  logic write_first;
  logic write_second;
  age_e write_first_age;
  age_e write_second_age;
  age_e first_memory_q;
  age_e second_memory_q;
  logic first_written_q;
  logic [7:0] owed_q;

  assign write_fire = write_valid && write_ready_i;
  assign write_first = write_fire && (write.line == first_line_q) && write.mask[first_offset_q];
  assign write_second = write_fire && (write.line == second_line_q) && write.mask[second_offset_q];
  assign write_first_age = age_e'(write.data[first_offset_q][1:0]);
  assign write_second_age = age_e'(write.data[second_offset_q][3:2]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_memory_q <= AGE_OLDER;
      second_memory_q <= AGE_OLDER;
      first_written_q <= 1'b0;
      owed_q <= '0;
    end else begin
      if (write_first) begin
        first_memory_q <= write_first_age;
        if (write_first_age == AGE_WATCHED) begin
          first_written_q <= 1'b1;
        end
      end
      if (write_second) begin
        second_memory_q <= write_second_age;
      end
      owed_q <= owed_q + 8'(write_fire) - 8'(write_ack_i);
    end
  end

  // Environment
  logic ordered;

  assign ordered = SameLine || fenced_q || tso_ordered_q;

  // Reset once at the start
  assume property (@(posedge clk_i) started_q || !rst_ni);
  assume property (@(posedge clk_i) !started_q || rst_ni);

  // Keep the watched bytes fixed
  assume property (@(posedge clk_i) !started_q || (first_line_i == first_line_q));
  assume property (@(posedge clk_i) !started_q || (first_offset_i == first_offset_q));
  assume property (@(posedge clk_i) !started_q || (second_line_i == second_line_q));
  assume property (@(posedge clk_i) !started_q || (second_offset_i == second_offset_q));
  assume property (@(posedge clk_i) !SameLine || (second_line_i == first_line_i));

  // Watch bytes of the first granule and use 2 ** LineBits lines to keep the solver small.
  // Stores still write every granule.
  assume property (@(posedge clk_i) first_offset_i[LINE_OFFSET_W-1:WatchW] == '0);
  assume property (@(posedge clk_i) second_offset_i[LINE_OFFSET_W-1:WatchW] == '0);
  for (genvar s = 0; s < Slots; s++) begin : g_line
    assume property (@(posedge clk_i) store_i[s].pa[PA_W-1:LINE_OFFSET_W+LineBits] == '0);
  end
  assume property (@(posedge clk_i) query_line_i[LINE_W-1:LineBits] == '0);

  // Present stores in program order, slot 0 first, with the SQ ids of STB2. The second
  // part of a split store follows its first part, at the next granule.
  assume property (@(posedge clk_i) !store_valid_i[1] || store_valid_i[0]);
  for (genvar s = 0; s < Slots; s++) begin : g_order
    assume property (@(posedge clk_i) !store_valid_i[s] || (store_i[s].sq_id == expect_id[s]));
    assume property (@(posedge clk_i) !store_valid_i[s] || !second_part[s] ||
        (store_i[s].pa[PA_W-1:GranuleShift] == next_granule[s]));
    assume property (@(posedge clk_i) !store_valid_i[s] || !second_part[s] || !first_part_i[s]);
    assume property (@(posedge clk_i) !store_valid_i[s] || !store_i[s].barrier);
  end

  // Keep both parts of a split store in one line, when asked to
  if (SplitInLine) begin : g_in_line
    for (genvar s = 0; s < Slots; s++) begin : g_slot
      assume property (@(posedge clk_i) !store_valid_i[s] || !first_part_i[s] || second_part[s] ||
          (store_i[s].pa[LINE_OFFSET_W-1:GranuleShift] != '1));
    end
  end

  // Place a fence barrier only between whole stores
  assume property (@(posedge clk_i) !barrier_i || !half_q);
  assume property (@(posedge clk_i) point_ahead_i <= 4'(Cfg.stb2_entries));

  // Carry the ages in the data, bits 1:0 against the first store and bits 3:2
  // against the second. The drain never reads the data, so the tags lose no
  // generality.
  for (genvar s = 0; s < Slots; s++) begin : g_tag
    for (genvar b = 0; b < GRANULE_BYTES; b++) begin : g_byte
      assume property (@(posedge clk_i) store_i[s].data[b] == {4'd0, second_age[s], first_age[s]});
    end
  end

  // Acknowledge only WRITEs the L2 took, and never more than 255 outstanding
  assume property (@(posedge clk_i) !write_ack_i || (owed_q != 8'd0));
  assume property (@(posedge clk_i) !write_fire || (owed_q != 8'hff) || write_ack_i);

  // Properties
`ifdef FORMAL
`ifdef CHECK_PROGRESS
  // Take stores or offer a WRITE while the second part of a split store waits
  p_split_progress :
  assert property (@(posedge clk_i) !rst_ni || !half_q || store_ready || write_valid);
`else
  // Carry the watched store in exactly one WRITE
  p_once :
  assert property (@(posedge clk_i) !rst_ni || !(write_first && first_written_q &&
      (write_first_age == AGE_WATCHED)));

  // Never overwrite a byte with an older store
  p_byte_order :
  assert property (@(posedge clk_i) !rst_ni || !write_first || (write_first_age >= first_memory_q));

  // Never show the second store before the first
  p_pair_order :
  assert property (@(posedge clk_i) !rst_ni || !ordered || !((second_memory_q != AGE_OLDER) &&
      (first_memory_q == AGE_OLDER) && first_taken_q));

  // Hold the youngest store of each byte once the drain reports it acknowledged
  p_landed :
  assert property (@(posedge clk_i) !rst_ni || !acked || ((first_memory_q == first_expect_q) &&
      (second_memory_q == second_expect_q)));
`endif
`ifdef CHECK_COVER
  // Reach the second store written after the first, and a younger store landing
  c_pair_written :
  cover property (@(posedge clk_i) rst_ni && ordered && (second_memory_q != AGE_OLDER) &&
      (first_memory_q == AGE_WATCHED));

  c_younger_landed :
  cover property (@(posedge clk_i) rst_ni && acked && first_written_q &&
      (first_expect_q == AGE_YOUNGER) && (first_memory_q == AGE_YOUNGER));
`endif
`else
  p_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    write_first && (write_first_age == AGE_WATCHED) |-> !first_written_q);

  p_byte_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    write_first |-> write_first_age >= first_memory_q);

  p_pair_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ordered && first_taken_q && (second_memory_q != AGE_OLDER) |-> first_memory_q != AGE_OLDER);

  p_landed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    acked |-> (first_memory_q == first_expect_q) && (second_memory_q == second_expect_q));

  p_split_progress :
  assert property (@(posedge clk_i) disable iff (!rst_ni) half_q |-> store_ready || write_valid);
`endif

endmodule
