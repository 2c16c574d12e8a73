// STB2 tail and dispatch readiness

module csl_stb2_tail
  import csl_pkg::*;
#(
    parameter csl_cfg_t Cfg = CslCfgDefault,
    localparam int unsigned Depth = Cfg.stb2_entries,
    localparam int unsigned CountW = SQ_ID_W + 1
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                               dispatch_valid_i,
    input  csl_dispatch_t                      dispatch_i,
    output logic                               dispatch_ready_o,
    output sq_id_t        [DISPATCH_WIDTH-1:0] dispatch_sq_id_o,
    output logic          [DISPATCH_WIDTH-1:0] slot_store_o,

    input logic   flush_valid_i,
    input sq_id_t flush_sq_id_i,

    // Head, and the commit point after this cycle's commits
    input sq_id_t head_i,
    input sq_id_t commit_next_i,

    output sq_id_t tail_o
);

  function automatic sq_id_t sq_add(sq_id_t id, logic [2:0] count);
    logic [SQ_IDX_W:0] sum;
    sum = {1'b0, id[SQ_IDX_W-1:0]} + {{(SQ_IDX_W - 2) {1'b0}}, count};
    if (sum >= (SQ_IDX_W + 1)'(Depth)) begin
      return {~id[SQ_ID_W-1], SQ_IDX_W'(sum - (SQ_IDX_W + 1)'(Depth))};
    end
    return {id[SQ_ID_W-1], sum[SQ_IDX_W-1:0]};
  endfunction

  function automatic logic [CountW-1:0] sq_distance(sq_id_t from, sq_id_t to);
    logic [CountW-1:0] span;
    span = CountW'(to[SQ_IDX_W-1:0]) - CountW'(from[SQ_IDX_W-1:0]);
    if (from[SQ_ID_W-1] != to[SQ_ID_W-1]) span = span + CountW'(Depth);
    return span;
  endfunction

  sq_id_t [DISPATCH_WIDTH-1:0] tail_ahead_q;
  sq_id_t [DISPATCH_WIDTH-1:0] tail_ahead_d;
  logic dispatch_ready_q;
  logic dispatch_ready_d;
  logic [2:0] alloc_count;

  assign tail_o = tail_ahead_q[0];
  assign dispatch_ready_o = dispatch_ready_q;

  // Pick each slot's id from the registered tail+0 to tail+3 by the number of
  // stores ahead of it, which keeps the port path to a short count and a 4:1
  // multiplexer. The ids must be given in the cycle of the transfer.
  always_comb begin
    alloc_count = '0;
    for (int unsigned slot = 0; slot < DISPATCH_WIDTH; slot++) begin
      slot_store_o[slot] = dispatch_i.slot[slot].valid &&
          ((dispatch_i.slot[slot].op == MEM_STORE) || (dispatch_i.slot[slot].op == MEM_SC));
      dispatch_sq_id_o[slot] = tail_ahead_q[alloc_count[1:0]];
      if (slot_store_o[slot]) alloc_count = alloc_count + 3'd1;
    end
  end

  // Extend the registered tail+0 to tail+3 up to tail+7
  sq_id_t [2*DISPATCH_WIDTH-1:0] tail_step;

  always_comb begin
    for (int unsigned step = 0; step < 2 * DISPATCH_WIDTH; step++) begin
      if (step < DISPATCH_WIDTH) begin
        tail_step[step] = tail_ahead_q[step];
      end else begin
        tail_step[step] = sq_add(tail_ahead_q[DISPATCH_WIDTH-1], 3'(step - DISPATCH_WIDTH + 1));
      end
    end
  end

  // Judge the room behind each possible new tail against the current head.
  // Entries freed by this cycle's write-out count from the next cycle on,
  // which keeps the write-out off the ready path.
  logic [DISPATCH_WIDTH:0] room_after;

  always_comb begin
    for (int unsigned count = 0; count <= DISPATCH_WIDTH; count++) begin
      room_after[count] = sq_distance(head_i, tail_step[count]) <= CountW'(Depth - DISPATCH_WIDTH);
    end
  end

  // Move the tail for the accepted group or back to the flush point. The
  // flush point is clamped between the commit point and the tail. The ids
  // and the room are formed for each of the three points, and the clamp only
  // chooses, because the commit point comes late from the commit port.
  localparam int unsigned Points = 3;
  localparam int unsigned AtFlush = 0;
  localparam int unsigned AtCommit = 1;
  localparam int unsigned AtTail = 2;

  logic flush_before_commit;
  logic flush_after_tail;
  sq_id_t [Points-1:0] point;
  sq_id_t [Points-1:0][DISPATCH_WIDTH-1:0] point_ahead;
  logic [Points-1:0] point_room;
  logic [1:0] point_pick;

  always_comb begin
    point[AtFlush]  = flush_sq_id_i;
    point[AtCommit] = commit_next_i;
    point[AtTail]   = tail_o;
    for (int unsigned choice = 0; choice < Points; choice++) begin
      for (int unsigned step = 0; step < DISPATCH_WIDTH; step++) begin
        point_ahead[choice][step] = sq_add(point[choice], 3'(step));
      end
      point_room[choice] = sq_distance(head_i, point[choice]) <= CountW'(Depth - DISPATCH_WIDTH);
    end

    flush_before_commit = sq_older(flush_sq_id_i, commit_next_i);
    flush_after_tail = sq_older(tail_o, flush_sq_id_i);
    if (flush_before_commit) begin
      point_pick = 2'(AtCommit);
    end else if (flush_after_tail) begin
      point_pick = 2'(AtTail);
    end else begin
      point_pick = 2'(AtFlush);
    end

    if (flush_valid_i) begin
      tail_ahead_d = point_ahead[point_pick];
      dispatch_ready_d = point_room[point_pick];
    end else if (dispatch_valid_i) begin
      for (int unsigned step = 0; step < DISPATCH_WIDTH; step++) begin
        tail_ahead_d[step] = tail_step[32'(alloc_count)+step];
      end
      dispatch_ready_d = room_after[alloc_count];
    end else begin
      tail_ahead_d = tail_ahead_q;
      dispatch_ready_d = room_after[0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned step = 0; step < DISPATCH_WIDTH; step++) begin
        tail_ahead_q[step] <= sq_id_t'(step);
      end
      dispatch_ready_q <= 1'b0;
    end else begin
      tail_ahead_q <= tail_ahead_d;
      dispatch_ready_q <= dispatch_ready_d;
    end
  end

  // Assertions

`ifndef SYNTHESIS
  // The registered ids ahead of the tail follow it
  for (genvar step = 1; step < DISPATCH_WIDTH; step++) begin : g_ahead_assert
    assert property (@(posedge clk_i) disable iff (!rst_ni) tail_ahead_q[step] == sq_add(
        tail_o, 3'(step)
    ));
  end

  // Dispatch only when ready and never in a flush cycle
  assert property (@(posedge clk_i) disable iff (!rst_ni) dispatch_valid_i |-> dispatch_ready_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(dispatch_valid_i && flush_valid_i));

  // Flush to a point between the committed stores and the tail
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      flush_valid_i |-> !flush_before_commit && !flush_after_tail);

  initial begin
    assert (Depth >= 2 * DISPATCH_WIDTH);
  end
`endif

endmodule
