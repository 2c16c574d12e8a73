// Store order checks for the top-level simulations

module csl_order_watch
  import csl_pkg::*;
#(
    parameter int unsigned Depth   = 8,
    parameter int unsigned Entries = 16
) (
    input logic clk_i,
    input logic rst_ni,

    // Stores leaving STB2 into the drain
    input logic              [COMMIT_STORES-1:0] store_valid_i,
    input csl_store_commit_t [COMMIT_STORES-1:0] store_i,
    input logic                                  store_ready_i,
    input logic                                  empty_i,
    input logic              [      Entries-1:0] committed_i,
    input logic                                  tso_i,
    input logic                                  amo_active_i,

    // WRITEs at the watched port
    input logic                             write_valid_i,
    input logic                             write_ready_i,
    input l2_req_op_e                       write_op_i,
    input line_t                            write_line_i,
    input logic       [LINE_BYTES-1:0]      write_mask_i,
    input logic       [LINE_BYTES-1:0][7:0] write_data_i
);

  localparam int unsigned GranuleShift = $clog2(GRANULE_BYTES);
  localparam int unsigned IndexW = $clog2(Depth + 1);

  typedef logic [IndexW-1:0] index_t;

  // The first store A that reaches an empty drain in slot 0 opens a watch of its lowest byte
  // (the first byte). The first later part of another store that does not cover the first byte
  // names the second byte. Every store that can write either byte then entered the drain after
  // A, so a WRITE of the first byte must carry one of the recorded values, never one older
  // than the last it carried, and a WRITE of the second byte must come after the first byte is
  // written when the pair is ordered.
  logic watch_valid_q;
  line_t first_line_q;
  logic [LINE_OFFSET_W-1:0] first_offset_q;
  sq_id_t first_id_q;
  logic [Depth-1:0][7:0] values_q;
  index_t count_q;
  logic full_q;
  logic written_q;
  logic second_valid_q;
  logic second_done_q;
  line_t second_line_q;
  logic [LINE_OFFSET_W-1:0] second_offset_q;
  logic ordered_q;
  logic dropped_q;

  logic [COMMIT_STORES-1:0] take;
  logic open;
  logic landed;
  logic write_fire;
  logic write_first;
  logic write_second;
  logic [7:0] write_value;
  logic match_found;
  index_t match_index;
  logic [LINE_OFFSET_W-1:0] open_offset;
  logic [COMMIT_STORES-1:0] covers_first;
  logic [COMMIT_STORES-1:0][7:0] first_value;
  logic [COMMIT_STORES-1:0][LINE_OFFSET_W-1:0] lowest_offset;

  function automatic logic [LINE_OFFSET_W-1:0] lowest(csl_store_commit_t store);
    logic [GranuleShift-1:0] byte_index;
    byte_index = '0;
    for (int b = GRANULE_BYTES - 1; b >= 0; b--) begin
      if (store.mask[b]) byte_index = GranuleShift'(b);
    end
    return {store.pa[LINE_OFFSET_W-1:GranuleShift], byte_index};
  endfunction

  function automatic logic covers(csl_store_commit_t store, line_t line,
                                  logic [LINE_OFFSET_W-1:0] offset);
    return (store.pa[PA_W-1:LINE_OFFSET_W] == line) &&
        (store.pa[LINE_OFFSET_W-1:GranuleShift] == offset[LINE_OFFSET_W-1:GranuleShift]) &&
        store.mask[offset[GranuleShift-1:0]];
  endfunction

  // Decode the stores of this cycle
  always_comb begin
    take = store_valid_i & {COMMIT_STORES{store_ready_i}};
    open = !watch_valid_q && take[0] && (store_i[0].mask != '0) && empty_i && !amo_active_i;
    open_offset = lowest(store_i[0]);
    for (int s = 0; s < COMMIT_STORES; s++) begin
      lowest_offset[s] = lowest(store_i[s]);
      covers_first[s] = take[s] &&
          (open ? covers(store_i[s], store_i[0].pa[PA_W-1:LINE_OFFSET_W], open_offset) :
           watch_valid_q && covers(store_i[s], first_line_q, first_offset_q));
      first_value[s] = open ? store_i[s].data[open_offset[GranuleShift-1:0]] :
          store_i[s].data[first_offset_q[GranuleShift-1:0]];
    end
  end

  // Match a WRITE of the first byte against the values from the last one written on
  assign write_fire = write_valid_i && write_ready_i && (write_op_i == L2_WRITE);
  assign write_first = write_fire && watch_valid_q && !dropped_q &&
      (write_line_i == first_line_q) && write_mask_i[first_offset_q];
  assign write_second = write_fire && watch_valid_q && !dropped_q && second_valid_q &&
      (write_line_i == second_line_q) && write_mask_i[second_offset_q];
  assign write_value = write_data_i[first_offset_q];

  always_comb begin
    match_found = 1'b0;
    match_index = '0;
    for (int j = Depth - 1; j >= 0; j--) begin
      if ((index_t'(j) < count_q) && (values_q[j] == write_value)) begin
        match_found = 1'b1;
        match_index = index_t'(j);
      end
    end
  end

  assign landed = watch_valid_q && empty_i && !(|take);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watch_valid_q <= 1'b0;
      first_line_q <= '0;
      first_offset_q <= '0;
      first_id_q <= '0;
      values_q <= '0;
      count_q <= '0;
      full_q <= 1'b0;
      written_q <= 1'b0;
      second_valid_q <= 1'b0;
      second_done_q <= 1'b0;
      second_line_q <= '0;
      second_offset_q <= '0;
      ordered_q <= 1'b0;
      dropped_q <= 1'b0;
    end else if (landed) begin
      watch_valid_q <= 1'b0;
      count_q <= '0;
      full_q <= 1'b0;
      written_q <= 1'b0;
      second_valid_q <= 1'b0;
      second_done_q <= 1'b0;
      ordered_q <= 1'b0;
      dropped_q <= 1'b0;
    end else begin
      // Open a watch on the store in slot 0
      if (open) begin
        watch_valid_q  <= 1'b1;
        first_line_q   <= store_i[0].pa[PA_W-1:LINE_OFFSET_W];
        first_offset_q <= open_offset;
        first_id_q     <= store_i[0].sq_id;
      end

      // Drop the values older than the one written, then record the stores to the first byte
      begin : record
        logic [Depth-1:0][7:0] values;
        index_t count;
        index_t shift;
        shift  = (write_first && match_found) ? match_index : '0;
        values = values_q;
        count  = open ? '0 : count_q - shift;
        for (int j = 0; j < Depth; j++) begin
          if (index_t'(j) + shift < index_t'(Depth)) values[j] = values_q[index_t'(j)+shift];
        end
        for (int s = 0; s < COMMIT_STORES; s++) begin
          if (covers_first[s]) begin
            if (count < index_t'(Depth)) begin
              values[count] = first_value[s];
              count = count + index_t'(1);
            end else begin
              full_q <= 1'b1;
            end
          end
        end
        values_q <= values;
        count_q  <= count;
      end

      // Name the second byte at the first later part of another store that misses the first byte
      begin : name_second
        logic named;
        named = second_done_q;
        for (int s = 0; s < COMMIT_STORES; s++) begin
          if (!named && take[s] && (watch_valid_q || (open && s > 0)) && !covers_first[s]) begin
            named = 1'b1;
            if (store_i[s].sq_id != (open ? store_i[0].sq_id : first_id_q) &&
                (store_i[s].mask != '0)) begin
              second_valid_q <= 1'b1;
              second_line_q <= store_i[s].pa[PA_W-1:LINE_OFFSET_W];
              second_offset_q <= lowest_offset[s];
              ordered_q <= tso_i || (store_i[s].pa[PA_W-1:LINE_OFFSET_W] ==
                                     (open ? store_i[0].pa[PA_W-1:LINE_OFFSET_W] : first_line_q));
            end
          end
        end
        second_done_q <= named;
      end

      // Follow the WRITEs of the first byte
      if (write_first) begin
        written_q <= 1'b1;
      end

      // Stop checking when an AMO reaches the L2, because its WRITE is not a drained store
      if (watch_valid_q && amo_active_i) begin
        dropped_q <= 1'b1;
      end
    end
  end

  // Take only committed stores into the drain
  for (genvar s = 0; s < COMMIT_STORES; s++) begin : g_slot
    a_order_committed :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      take[s] |-> committed_i[store_i[s].sq_id[SQ_IDX_W-1:0]])
    else $error("store %h left STB2 in slot %0d before its commit", store_i[s].sq_id, s);
  end

  // Never write the first byte with a value no store in the drain holds, or with an older one
  a_order_byte :
  assert property (@(posedge clk_i) disable iff (!rst_ni) write_first && !full_q |-> match_found)
  else
    $error(
        "WRITE of line %h byte %0d carries %h, no store at or after the last one written",
        first_line_q,
        first_offset_q,
        write_value
    );

  // Never write the second byte before the first when the pair is ordered
  a_order_pair :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    write_second && ordered_q |-> written_q || write_first)
  else
    $error(
        "WRITE of line %h byte %0d before line %h byte %0d",
        second_line_q,
        second_offset_q,
        first_line_q,
        first_offset_q
    );

endmodule

bind csl_lsu csl_order_watch #(
    .Entries(Cfg.stb2_entries)
) u_order_watch_drain (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .store_valid_i(drain_valid),
    .store_i      (drain_store),
    .store_ready_i(drain_ready),
    .empty_i      (u_drain.count_q == '0),
    .committed_i  (u_stb2.valid_q & u_stb2.committed_q),
    .tso_i        (tso_mode),
    .amo_active_i (1'b0),
    .write_valid_i(u_drain.write_valid_o),
    .write_ready_i(u_drain.write_ready_i),
    .write_op_i   (u_drain.write_o.op),
    .write_line_i (u_drain.write_o.line),
    .write_mask_i (u_drain.write_o.mask),
    .write_data_i (u_drain.write_o.data)
);

bind csl_lsu csl_order_watch #(
    .Entries(Cfg.stb2_entries)
) u_order_watch_l2 (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .store_valid_i(drain_valid),
    .store_i      (drain_store),
    .store_ready_i(drain_ready),
    .empty_i      ((u_drain.count_q == '0) && !l2_req_valid_o),
    .committed_i  (u_stb2.valid_q & u_stb2.committed_q),
    .tso_i        (tso_mode),
    .amo_active_i (amo_l2_req_valid),
    .write_valid_i(l2_req_valid_o),
    .write_ready_i(l2_req_ready_i),
    .write_op_i   (l2_req_o.op),
    .write_line_i (l2_req_o.line),
    .write_mask_i (l2_req_o.mask),
    .write_data_i (l2_req_o.data)
);
