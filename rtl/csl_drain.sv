// Write-through store drain

module csl_drain
  import csl_pkg::*;
#(
    parameter csl_cfg_t Cfg = CslCfgDefault
) (
    input logic clk_i,
    input logic rst_ni,

    // Committed stores, slot 0 older
    input  logic              [COMMIT_STORES-1:0] store_valid_i,
    input  csl_store_commit_t [COMMIT_STORES-1:0] store_i,
    output logic                                  store_ready_o,
    input  sq_id_t                                stb2_head_i,

    // Ordering mode, the barrier of a fence, release or AMO, and the switch sequence
    input  logic   tso_i,
    input  logic   barrier_i,
    input  logic   switch_arm_i,
    input  logic   switch_track_i,
    input  sq_id_t switch_point_i,
    input  logic   switch_barrier_i,
    output logic   switch_acked_o,

    // Line query from the miss path
    input  logic  query_valid_i,
    input  line_t query_line_i,
    output logic  query_hit_o,

    // WRITE requests and acknowledgements
    output logic        write_valid_o,
    input  logic        write_ready_i,
    output csl_l2_req_t write_o,
    input  logic        write_ack_i,
    output logic        acked_o
);

  localparam int unsigned Depth = Cfg.drain_entries;
  localparam int unsigned IndexW = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int unsigned CountW = $clog2(Depth + 1);
  localparam int unsigned PressureLevel = (Depth * 3) >> 2;
  localparam int unsigned Timeout = Cfg.drain_timeout;
  localparam int unsigned IdleW = $clog2(Timeout + 1);
  localparam int unsigned OutstandingW = 8;
  localparam int unsigned GranuleW = LINE_OFFSET_W - $clog2(GRANULE_BYTES);
  localparam int unsigned Slots = COMMIT_STORES;

  typedef logic [IndexW-1:0] index_t;
  typedef logic [CountW-1:0] count_t;

  function automatic index_t next_index(index_t index);
    return (index == index_t'(Depth - 1)) ? '0 : index + index_t'(1);
  endfunction

  function automatic index_t prev_index(index_t index);
    return (index == '0) ? index_t'(Depth - 1) : index - index_t'(1);
  endfunction

  // Entry state
  logic [Depth-1:0] valid_q;
  logic [Depth-1:0] valid_d;
  logic [Depth-1:0] closed_q;
  logic [Depth-1:0] closed_d;
  logic [Depth-1:0] barrier_q;
  logic [Depth-1:0] barrier_d;
  line_t [Depth-1:0] line_q;
  logic [Depth-1:0][LINE_BYTES-1:0] mask_q;
  logic [Depth-1:0][LINE_BYTES-1:0][7:0] data_q;
  index_t head_q;
  index_t tail_q;
  count_t count_q;
  count_t count_d;

  // Control state
  logic active_q;
  logic lock_q;
  logic [IdleW-1:0] idle_q;
  logic [OutstandingW-1:0] outstanding_q;
  logic [Depth-1:0] held_q;
  logic [Depth-1:0] held_d;
  logic [OutstandingW-1:0] held_writes_q;
  logic [Slots-1:0] store_older;

  // Split store with a part still in STB2
  logic recent_valid_q;
  index_t recent_index_q;
  sq_id_t recent_sq_id_q;
  logic part_pending;
  logic joining;
  logic head_waits;
  logic join_blocks_tso;
  logic [Slots-1:0] recent_slot;
  logic [Slots-1:0] line_end;

  // Store decode
  line_t [Slots-1:0] store_line;
  logic [Slots-1:0][GranuleW-1:0] store_granule;
  logic [Slots-1:0][Depth-1:0] open_match;
  logic [Depth-1:0] youngest_onehot;
  index_t youngest;
  logic accept;
  logic same_line;
  logic [Slots-1:0][Depth-1:0] merge_vector;
  logic [Slots-1:0] merge;
  logic [Slots-1:0] allocate;
  index_t [Slots-1:0] merge_index;
  index_t [Slots-1:0] target;
  logic [Slots-1:0] write_slot;

  // Write side
  logic write_fire;
  logic write_want;
  logic head_due;
  logic timeout;
  logic barrier_pending;
  logic outstanding_full;
  logic [Depth-1:0] query_match;

  // Decode stores
  for (genvar s = 0; s < Slots; s++) begin : g_decode
    assign store_line[s] = store_i[s].pa[PA_W-1:LINE_OFFSET_W];
    assign store_granule[s] = store_i[s].pa[LINE_OFFSET_W-1:$clog2(GRANULE_BYTES)];
    assign line_end[s] = &store_granule[s];

    // Find the open entry of the line
    for (genvar i = 0; i < Depth; i++) begin : g_match
      assign open_match[s][i] = valid_q[i] && !closed_q[i] && (line_q[i] == store_line[s]) &&
          !(head_due && (index_t'(i) == head_q));
    end
  end

  assign youngest = prev_index(tail_q);

  always_comb begin
    youngest_onehot = '0;
    youngest_onehot[youngest] = (count_q != '0);
  end

  assign store_ready_o = active_q && (count_q <= count_t'(Depth - 2));
  assign accept = store_ready_o && (|store_valid_i);
  assign same_line = store_line[0] == store_line[1];

  // Keep the entry of a first part from the L2 while the STB2 head still names its store, and
  // let the second part join it. Parts that share a bank leave STB2 in different cycles, and a
  // store inside one line must still reach the L2 in one WRITE.
  assign part_pending = recent_valid_q && (stb2_head_i == recent_sq_id_q);
  assign joining = part_pending && store_valid_i[0] && (store_i[0].sq_id == recent_sq_id_q) &&
      (store_line[0] == line_q[recent_index_q]);
  assign head_waits = part_pending && (head_q == recent_index_q);

  // Under TSO a store of the joining part's line opens a new entry unless the joined entry is
  // the youngest. The first part may have merged under RVWMO ahead of an entry that holds an
  // older store of another line, and that store must reach the L2 first.
  assign join_blocks_tso = joining && tso_i && (recent_index_q != youngest);

  // Choose merge targets and allocations
  always_comb begin
    merge_vector = '0;

    if (joining) begin
      merge_vector[0] = '0;
      merge_vector[0][recent_index_q] = 1'b1;
    end else if (switch_barrier_i || barrier_i) begin
      merge_vector[0] = '0;
    end else if (tso_i) begin
      merge_vector[0] = open_match[0] & youngest_onehot;
    end else begin
      merge_vector[0] = open_match[0];
    end

    // A store in slot 1 sees the effect of slot 0 first
    if (switch_barrier_i || barrier_i) begin
      merge_vector[1] = '0;
    end else if (store_valid_i[0] && store_i[0].barrier) begin
      merge_vector[1] = '0;
    end else if (store_valid_i[0] && tso_i) begin
      merge_vector[1] = '0;
    end else if (tso_i) begin
      merge_vector[1] = open_match[1] & youngest_onehot;
    end else begin
      merge_vector[1] = open_match[1];
    end

    for (int s = 0; s < Slots; s++) begin
      merge_index[s] = '0;
      for (int i = 0; i < Depth; i++) begin
        if (merge_vector[s][i]) begin
          merge_index[s] = index_t'(i);
        end
      end
      merge[s] = |merge_vector[s];
    end

    allocate[0] = store_valid_i[0] && !merge[0];
    target[0]   = allocate[0] ? tail_q : merge_index[0];

    if (store_valid_i[0] && !store_i[0].barrier && same_line && !join_blocks_tso &&
        !(joining && (closed_q[recent_index_q] || switch_barrier_i || barrier_i))) begin
      allocate[1] = 1'b0;
      target[1]   = target[0];
    end else begin
      allocate[1] = store_valid_i[1] && !merge[1];
      if (allocate[1]) begin
        target[1] = allocate[0] ? next_index(tail_q) : tail_q;
      end else begin
        target[1] = merge_index[1];
      end
    end

    write_slot = accept ? store_valid_i : '0;
  end

  // Write triggers
  for (genvar i = 0; i < Depth; i++) begin : g_query
    assign query_match[i] = valid_q[i] && (line_q[i] == query_line_i);
  end

  assign query_hit_o = query_valid_i && (|query_match);
  assign barrier_pending = |(barrier_q & valid_q);
  assign timeout = idle_q == IdleW'(Timeout);
  assign outstanding_full = &outstanding_q;
  assign write_want = (count_q == count_t'(Depth)) || (count_q >= count_t'(PressureLevel)) ||
      barrier_pending || query_hit_o || timeout;

  // Close the head to new stores once its WRITE is due, even while 255 WRITEs wait for their
  // acknowledgements. A first part merged into it then would leave the head waiting with the
  // drain too full to take the second part.
  assign head_due = (count_q != '0) && (lock_q || write_want);
  assign write_valid_o = head_due && !head_waits && (lock_q || !outstanding_full);
  assign write_fire = write_valid_o && write_ready_i;

  always_comb begin
    write_o = '0;
    write_o.op = L2_WRITE;
    write_o.line = line_q[head_q];
    write_o.data = data_q[head_q];
    write_o.mask = mask_q[head_q];
  end

  assign acked_o = (count_q == '0) && (outstanding_q == '0);
  assign switch_acked_o = !(|(held_q & valid_q)) && (held_writes_q == '0) && !switch_arm_i;

  // Hold the entries of stores older than the switch point until their WRITEs are acknowledged
  for (genvar s = 0; s < Slots; s++) begin : g_older
    assign store_older[s] = switch_arm_i || (switch_track_i && sq_entry_older(
        store_i[s].sq_id, switch_point_i
    ));
  end

  always_comb begin
    held_d = held_q;
    if (switch_arm_i) begin
      held_d = valid_q;
    end
    if (write_fire) begin
      held_d[head_q] = 1'b0;
    end
    for (int s = 0; s < Slots; s++) begin
      if (write_slot[s]) begin
        if (allocate[s]) begin
          held_d[target[s]] = store_older[s];
        end else if (store_older[s]) begin
          held_d[target[s]] = 1'b1;
        end
      end
    end
  end

  // Next entry flags. A closed entry takes no more stores. A new entry closes the older
  // entries of its line and a barrier closes every entry, which leaves at most one open entry
  // a line.
  always_comb begin
    valid_d   = valid_q;
    closed_d  = closed_q;
    barrier_d = barrier_q;
    count_d   = count_q;

    if (write_fire) begin
      valid_d[head_q]   = 1'b0;
      barrier_d[head_q] = 1'b0;
    end

    // Place a switch or fence barrier after the entries held before this cycle
    if ((switch_barrier_i || barrier_i) && (count_q != '0)) begin
      closed_d = '1;
      barrier_d[youngest] = !(write_fire && (youngest == head_q));
    end

    // Apply slot 0, then slot 1
    for (int s = 0; s < Slots; s++) begin
      if (write_slot[s]) begin
        if (allocate[s]) begin
          for (int i = 0; i < Depth; i++) begin
            if (valid_q[i] && (line_q[i] == store_line[s])) begin
              closed_d[i] = 1'b1;
            end
          end
          valid_d[target[s]]   = 1'b1;
          closed_d[target[s]]  = 1'b0;
          barrier_d[target[s]] = 1'b0;
        end

        // Place the barrier after every entry held so far
        if (store_i[s].barrier) begin
          closed_d = '1;
          if (allocate[s]) begin
            barrier_d[target[s]] = 1'b1;
          end else if (s == 1 && allocate[0]) begin
            barrier_d[tail_q] = 1'b1;
          end else begin
            barrier_d[youngest] = 1'b1;
          end
        end
      end
    end

    count_d = count_q - count_t'(write_fire) + count_t'(write_slot[0] && allocate[0]) +
        count_t'(write_slot[1] && allocate[1]);
  end

  // Entry flags and pointers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      closed_q <= '0;
      barrier_q <= '0;
      head_q <= '0;
      tail_q <= '0;
      count_q <= '0;
    end else begin
      valid_q   <= valid_d;
      closed_q  <= closed_d;
      barrier_q <= barrier_d;
      count_q   <= count_d;
      if (write_fire) begin
        head_q <= next_index(head_q);
      end
      if (accept) begin
        case ({
          allocate[1], allocate[0]
        })
          2'b01, 2'b10: tail_q <= next_index(tail_q);
          2'b11: tail_q <= next_index(next_index(tail_q));
          default: tail_q <= tail_q;
        endcase
      end
    end
  end

  // Entry lines, masks and data
  always_ff @(posedge clk_i) begin
    for (int s = 0; s < Slots; s++) begin
      if (write_slot[s]) begin
        if (allocate[s]) begin
          line_q[target[s]] <= store_line[s];
          mask_q[target[s]] <= '0;
        end
      end
    end
    for (int s = 0; s < Slots; s++) begin
      if (write_slot[s]) begin
        for (int b = 0; b < GRANULE_BYTES; b++) begin
          if (store_i[s].mask[b]) begin
            mask_q[target[s]][store_granule[s]*GRANULE_BYTES+b] <= 1'b1;
            data_q[target[s]][store_granule[s]*GRANULE_BYTES+b] <= store_i[s].data[b];
          end
        end
      end
    end
  end

  // Remember the entry of the youngest store taken, unless the store ends its line. A second
  // part after a store that ends its line lies in the next line and is written on its own, so
  // the entry need not wait for it.
  assign recent_slot[1] = write_slot[1];
  assign recent_slot[0] = write_slot[0] && !write_slot[1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      recent_valid_q <= 1'b0;
      recent_index_q <= '0;
      recent_sq_id_q <= '0;
    end else if (|recent_slot) begin
      recent_valid_q <= recent_slot[1] ? !line_end[1] : !line_end[0];
      recent_index_q <= recent_slot[1] ? target[1] : target[0];
      recent_sq_id_q <= recent_slot[1] ? store_i[1].sq_id : store_i[0].sq_id;
    end else if (!part_pending) begin
      recent_valid_q <= 1'b0;
    end
  end

  // Write control
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      lock_q <= 1'b0;
      idle_q <= '0;
      outstanding_q <= '0;
      held_q <= '0;
      held_writes_q <= '0;
    end else begin
      active_q <= 1'b1;
      lock_q   <= write_valid_o && !write_ready_i;

      if (accept) begin
        idle_q <= '0;
      end else if (!timeout) begin
        idle_q <= idle_q + IdleW'(1);
      end

      // Held WRITEs are the oldest outstanding ones, so acknowledgements count them down first
      held_q <= held_d;
      if (switch_arm_i) begin
        held_writes_q <= outstanding_q + OutstandingW'(write_fire) - OutstandingW'(write_ack_i);
      end else begin
        held_writes_q <= held_writes_q + OutstandingW'(write_fire && held_q[head_q]) -
            OutstandingW'(write_ack_i && (held_writes_q != '0));
      end

      case ({
        write_fire, write_ack_i
      })
        2'b10:   outstanding_q <= outstanding_q + OutstandingW'(1);
        2'b01:   outstanding_q <= outstanding_q - OutstandingW'(1);
        default: outstanding_q <= outstanding_q;
      endcase
    end
  end

  // Assertions
`ifndef SYNTHESIS
  logic reset_active;

  assign reset_active = !rst_ni;

  logic [31:0] alloc_seq_q;
  logic [31:0] send_seq_q;
  logic [Depth-1:0][31:0] entry_seq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_seq_q <= '0;
      send_seq_q  <= '0;
    end else begin
      if (write_fire) begin
        send_seq_q <= send_seq_q + 32'd1;
      end
      if (write_slot[0] && allocate[0] && write_slot[1] && allocate[1]) begin
        alloc_seq_q <= alloc_seq_q + 32'd2;
      end else if ((write_slot[0] && allocate[0]) || (write_slot[1] && allocate[1])) begin
        alloc_seq_q <= alloc_seq_q + 32'd1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (write_slot[0] && allocate[0]) begin
      entry_seq_q[target[0]] <= alloc_seq_q;
    end
    if (write_slot[1] && allocate[1]) begin
      entry_seq_q[target[1]] <= alloc_seq_q + 32'(write_slot[0] && allocate[0]);
    end
  end

  a_occupancy :
  assert property (@(posedge clk_i) disable iff (reset_active)
    (count_q <= count_t'(Depth)) && ($countones(
      valid_q
  ) == int'(count_q)));

  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (reset_active)
    accept |-> (int'(count_q) + int'(write_slot[0] && allocate[0]) +
      int'(write_slot[1] && allocate[1]) <= int'(Depth)));

  a_in_order_send :
  assert property (@(posedge clk_i) disable iff (reset_active)
    write_fire |-> valid_q[head_q] && (entry_seq_q[head_q] == send_seq_q));

  a_write_stable :
  assert property (@(posedge clk_i) disable iff (reset_active)
    write_valid_o && !write_ready_i |=> write_valid_o && $stable(
      write_o
  ));

  a_ack_not_negative :
  assert property (@(posedge clk_i) disable iff (reset_active)
    write_ack_i |-> (outstanding_q != '0));

  a_merge_one_entry :
  assert property (@(posedge clk_i) disable iff (reset_active) $onehot0(
      open_match[0]
  ) && $onehot0(
      open_match[1]
  ));

  // The second part of a split store joins its first part's entry, which an
  // RVWMO merge may have placed before the youngest, also after a switch to TSO
  a_merge_tso_youngest :
  assert property (@(posedge clk_i) disable iff (reset_active)
    tso_i && write_slot[0] && !allocate[0] && !joining |-> merge_index[0] == youngest);

  // A store in slot 1 merges under TSO only into the youngest entry or the one slot 0 opens
  a_merge_tso_slot1 :
  assert property (@(posedge clk_i) disable iff (reset_active)
    tso_i && write_slot[1] && !allocate[1] |-> allocate[0] || (target[1] == youngest));

  a_merge_open :
  assert property (@(posedge clk_i) disable iff (reset_active)
    write_slot[0] && !allocate[0] && !joining |-> !closed_q[target[0]] && valid_q[target[0]]);

  a_merge_not_sending :
  assert property (@(posedge clk_i) disable iff (reset_active)
    (write_slot[0] && !allocate[0] && write_valid_o) |-> target[0] != head_q);

  a_merge_not_due :
  assert property (@(posedge clk_i) disable iff (reset_active)
    (write_slot[0] && !allocate[0] && !joining && head_due) |-> target[0] != head_q);

  // A head that waits for a part leaves room for it
  a_waiting_head_room :
  assert property (@(posedge clk_i) disable iff (reset_active)
    head_waits |-> count_q <= count_t'(Depth - 2));

  a_held_writes :
  assert property (@(posedge clk_i) disable iff (reset_active) held_writes_q <= outstanding_q);

  // Held entries are the oldest ones
  for (genvar i = 0; i < Depth; i++) begin : g_held_check
    a_held_prefix :
    assert property (@(posedge clk_i) disable iff (reset_active)
      valid_q[i] && held_q[i] && (index_t'(i) != head_q) |-> held_q[prev_index(
        index_t'(i)
    )] && valid_q[prev_index(
        index_t'(i)
    )]);
  end

  a_switch_no_merge :
  assert property (@(posedge clk_i) disable iff (reset_active)
    switch_barrier_i |-> !(write_slot[0] && !allocate[0] && !joining) &&
      !(write_slot[1] && !allocate[1] && !allocate[0]));

  a_query_hit_in_order :
  assert property (@(posedge clk_i) disable iff (reset_active)
    query_hit_o |-> write_valid_o || outstanding_full || head_waits);

  // Keep the parts of one store in one allocation of one entry when they share a line
  logic first_part_valid_q;
  sq_id_t first_part_sq_id_q;
  line_t first_part_line_q;
  index_t first_part_index_q;
  logic [31:0] first_part_seq_q;
  logic second_part;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_part_valid_q <= 1'b0;
    end else if (|write_slot) begin
      first_part_valid_q <= 1'b1;
      first_part_sq_id_q <= write_slot[1] ? store_i[1].sq_id : store_i[0].sq_id;
      first_part_line_q  <= write_slot[1] ? store_line[1] : store_line[0];
      first_part_index_q <= write_slot[1] ? target[1] : target[0];
      if (write_slot[1] && allocate[1]) begin
        first_part_seq_q <= alloc_seq_q + 32'(write_slot[0] && allocate[0]);
      end else if (write_slot[1] && write_slot[0] && allocate[0] && (target[1] == target[0])) begin
        first_part_seq_q <= alloc_seq_q;
      end else if (!write_slot[1] && allocate[0]) begin
        first_part_seq_q <= alloc_seq_q;
      end else begin
        first_part_seq_q <= entry_seq_q[write_slot[1]?target[1] : target[0]];
      end
    end
  end

  assign second_part = first_part_valid_q && write_slot[0] &&
      (store_i[0].sq_id == first_part_sq_id_q) && (store_line[0] == first_part_line_q);

  a_split_one_entry :
  assert property (@(posedge clk_i) disable iff (reset_active)
    second_part |-> !allocate[0] && (target[0] == first_part_index_q) &&
      valid_q[first_part_index_q] && (entry_seq_q[first_part_index_q] == first_part_seq_q));

  a_split_unsent :
  assert property (@(posedge clk_i) disable iff (reset_active)
    write_fire && part_pending |-> (head_q != recent_index_q));

`endif

  // Refuse a drain too small to take a split store. The first part can merge into the head
  // entry while an older store in slot 0 opens an entry. The head then waits for the second
  // part, which enters only while Depth - 2 entries are held, so the pressure level must
  // close the head ahead of it.
  if (PressureLevel + 2 > Depth) begin : g_depth_check
    $fatal(1, "csl_drain: %0d entries cannot take a split store, at least 5 are needed", Depth);
  end

endmodule
