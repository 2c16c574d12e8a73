// STB2 load check

module csl_stb2_check
  import csl_pkg::*;
#(
    parameter csl_cfg_t Cfg = CslCfgDefault,
    parameter int unsigned Parts = 2,
    parameter int unsigned WindowSlots = 2 * COMMIT_STORES,
    localparam int unsigned Depth = Cfg.stb2_entries,
    localparam int unsigned GranuleLsb = $clog2(GRANULE_BYTES)
) (
    input logic clk_i,
    input logic rst_ni,

    // Loads in E3
    input csl_e3_t [SLICES-1:0] e3_i,
    input logic                 ssbd_i,

    // Stores held in STB2
    input logic [        Depth-1:0] entry_valid_i,
    input logic [        Depth-1:0] entry_wrap_i,
    input logic [        Depth-1:0] entry_addressed_i,
    input logic [        Parts-1:0] known_i          [Depth],
    input logic [PA_W-1:GranuleLsb] granule_i        [Depth][Parts],
    input logic [GRANULE_BYTES-1:0] mask_i           [Depth][Parts],

    // Stores that left STB2 and that the cache cannot show yet, oldest first
    input logic   [WindowSlots-1:0]                    window_valid_i,
    input logic   [WindowSlots-1:0][PA_W-1:GranuleLsb] window_granule_i,
    input logic   [WindowSlots-1:0][GRANULE_BYTES-1:0] window_mask_i,
    input sq_id_t [WindowSlots-1:0]                    window_sq_id_i,

    // Recovery
    input logic   flush_valid_i,
    input lq_id_t flush_lq_id_i,

    // Data release in cycle 4
    output logic [SLICES-1:0] release_valid_o,
    output logic [SLICES-1:0] release_o,

    // Check result in cycle 6
    output logic           [SLICES-1:0] check_rsp_valid_o,
    output csl_check_rsp_t [SLICES-1:0] check_rsp_o
);

  // One lane a byte, and one for the store a load must wait on
  localparam int unsigned Lanes = GRANULE_BYTES + 1;
  localparam int unsigned HoldLane = GRANULE_BYTES;
  localparam int unsigned GroupSize = (Depth > 16) ? 16 : Depth;
  localparam int unsigned Groups = (Depth + GroupSize - 1) / GroupSize;
  localparam int unsigned GroupW = (GroupSize > 1) ? $clog2(GroupSize) : 1;
  localparam int unsigned GroupIdW = (Groups > 1) ? $clog2(Groups) : 1;

  typedef logic [GroupW-1:0] group_index_t;

  // Load fields carried down the pipeline
  typedef struct packed {
    lq_id_t                   lq_id;
    sq_id_t                   boundary;
    logic                     skip_stb1;
    logic                     ssbd;
    logic [GRANULE_BYTES-1:0] mask;
    csl_fwd_t                 fwd;
  } load_t;

  function automatic logic killed(lq_id_t lq_id, logic flush_valid, lq_id_t flush_lq_id);
    return flush_valid && !lq_entry_older(lq_id, flush_lq_id);
  endfunction

  for (genvar port = 0; port < SLICES; port++) begin : g_port
    logic load_valid;
    load_t load;
    logic [PA_W-1:GranuleLsb] granule;

    // Take loads that translated without a fault
    assign load_valid = e3_i[port].valid && (e3_i[port].uop.kind == UOP_LOAD) &&
        e3_i[port].tlb.hit && !e3_i[port].tlb.fault && !e3_i[port].uop.agu_fault;
    assign load.lq_id = e3_i[port].uop.lq_id;
    assign load.boundary = e3_i[port].uop.sq_id;
    assign load.skip_stb1 = e3_i[port].uop.skip_stb1;
    assign load.ssbd = ssbd_i;
    assign load.mask = e3_i[port].uop.mask;
    assign load.fwd = e3_i[port].fwd;
    assign granule = e3_i[port].tlb.pa[PA_W-1:GranuleLsb];

    // C1: compare every known store part with the load bytes
    logic [Depth-1:0] older;
    logic [Depth-1:0] unknown;
    logic [Lanes-1:0][Depth-1:0] lane_hit;
    logic [Lanes-1:0][WindowSlots-1:0] window_hit;

    always_comb begin
      lane_hit = '0;
      for (int unsigned entry = 0; entry < Depth; entry++) begin
        // An entry with the same index but the other wrap bit is a full
        // queue older than the boundary, which sq_older would call younger.
        if (entry_wrap_i[entry] == load.boundary[SQ_ID_W-1]) begin
          older[entry] = entry_valid_i[entry] && (SQ_IDX_W'(entry) < load.boundary[SQ_IDX_W-1:0]);
        end else begin
          older[entry] = entry_valid_i[entry] && (SQ_IDX_W'(entry) >= load.boundary[SQ_IDX_W-1:0]);
        end
        unknown[entry] = older[entry] && !entry_addressed_i[entry];
        for (int unsigned part = 0; part < Parts; part++) begin
          if (older[entry] && known_i[entry][part] && (granule_i[entry][part] == granule)) begin
            for (int unsigned byte_index = 0; byte_index < GRANULE_BYTES; byte_index++) begin
              if (mask_i[entry][part][byte_index] && load.mask[byte_index]) begin
                lane_hit[byte_index][entry] = 1'b1;
              end
            end
          end
        end
      end
    end

    // Gather the covering stores, and under SSBD the unknown ones, per entry
    logic [Depth-1:0] covering;
    logic [Lanes-1:0][Depth-1:0] lane_request;

    always_comb begin
      for (int unsigned entry = 0; entry < Depth; entry++) begin
        covering[entry] = 1'b0;
        for (int unsigned byte_index = 0; byte_index < GRANULE_BYTES; byte_index++) begin
          covering[entry] = covering[entry] || lane_hit[byte_index][entry];
        end
      end
      lane_request = lane_hit;
      lane_request[HoldLane] = covering | (load.ssbd ? unknown : '0);
    end

    // Compare the stores in the window. Each of them has committed, so it is
    // older than every load still in flight.
    always_comb begin
      window_hit = '0;
      for (int unsigned slot = 0; slot < WindowSlots; slot++) begin
        if (window_valid_i[slot] && (window_granule_i[slot] == granule)) begin
          for (int unsigned byte_index = 0; byte_index < GRANULE_BYTES; byte_index++) begin
            window_hit[byte_index][slot] = window_mask_i[slot][byte_index] && load.mask[byte_index];
          end
        end
        for (int unsigned byte_index = 0; byte_index < GRANULE_BYTES; byte_index++) begin
          window_hit[HoldLane][slot] = window_hit[HoldLane][slot] || window_hit[byte_index][slot];
        end
      end
    end

    // Decide the release of the data slot
    logic covered;
    logic any_unknown;
    logic any_stb1;
    logic release_now;

    assign covered = (|covering) || (|window_hit[HoldLane]);
    assign any_unknown = |unknown;
    assign any_stb1 = |(load.fwd.stb1 & load.mask);

    // Keep STB1 bytes back under SSBD, because STB1 does not compare ages
    assign release_now = load.ssbd ? (!covered && !any_unknown && !any_stb1) :
        (!covered || any_stb1);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        release_valid_o[port] <= 1'b0;
        release_o[port] <= 1'b0;
      end else begin
        release_valid_o[port] <= load_valid;
        release_o[port] <= release_now;
      end
    end

    // Register the compare results into C2
    logic c2_valid_q;
    load_t c2_load_q;
    logic [Lanes-1:0][Depth-1:0] c2_request_q;
    logic [Lanes-1:0][WindowSlots-1:0] c2_window_q;
    sq_id_t [WindowSlots-1:0] c2_window_sq_id_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        c2_valid_q <= 1'b0;
      end else begin
        c2_valid_q <= load_valid && !killed(load.lq_id, flush_valid_i, flush_lq_id_i);
      end
    end

    always_ff @(posedge clk_i) begin
      if (load_valid) begin
        c2_load_q <= load;
        c2_request_q <= lane_request;
        c2_window_q <= window_hit;
        c2_window_sq_id_q <= window_sq_id_i;
      end
    end

    // C2: find the youngest request of each lane within each group
    logic [Lanes-1:0][Groups-1:0] group_below;
    logic [Lanes-1:0][Groups-1:0] group_any;
    group_index_t [Lanes-1:0][Groups-1:0] group_last_below;
    group_index_t [Lanes-1:0][Groups-1:0] group_last_any;

    always_comb begin
      group_below = '0;
      group_any = '0;
      group_last_below = '0;
      group_last_any = '0;
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        for (int unsigned group = 0; group < Groups; group++) begin
          for (int unsigned member = 0; member < GroupSize; member++) begin
            int unsigned entry;
            entry = group * GroupSize + member;
            if ((entry < Depth) && c2_request_q[lane][entry]) begin
              group_any[lane][group] = 1'b1;
              group_last_any[lane][group] = GroupW'(member);
              if (SQ_IDX_W'(entry) < c2_load_q.boundary[SQ_IDX_W-1:0]) begin
                group_below[lane][group] = 1'b1;
                group_last_below[lane][group] = GroupW'(member);
              end
            end
          end
        end
      end
    end

    logic c3_valid_q;
    load_t c3_load_q;
    logic [Lanes-1:0][Groups-1:0] c3_below_q;
    logic [Lanes-1:0][Groups-1:0] c3_any_q;
    group_index_t [Lanes-1:0][Groups-1:0] c3_last_below_q;
    group_index_t [Lanes-1:0][Groups-1:0] c3_last_any_q;
    logic [Lanes-1:0][WindowSlots-1:0] c3_window_q;
    sq_id_t [WindowSlots-1:0] c3_window_sq_id_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        c3_valid_q <= 1'b0;
      end else begin
        c3_valid_q <= c2_valid_q && !killed(c2_load_q.lq_id, flush_valid_i, flush_lq_id_i);
      end
    end

    always_ff @(posedge clk_i) begin
      if (c2_valid_q) begin
        c3_load_q <= c2_load_q;
        c3_below_q <= group_below;
        c3_any_q <= group_any;
        c3_last_below_q <= group_last_below;
        c3_last_any_q <= group_last_any;
        c3_window_q <= c2_window_q;
        c3_window_sq_id_q <= c2_window_sq_id_q;
      end
    end

    // C3: pick the youngest group of each lane and form the store id
    logic   [Lanes-1:0] lane_found;
    sq_id_t [Lanes-1:0] lane_store;

    always_comb begin
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        logic [GroupIdW-1:0] group_pick;
        logic below;
        logic [SQ_IDX_W-1:0] index;
        group_pick = '0;
        below = |c3_below_q[lane];
        for (int unsigned group = 0; group < Groups; group++) begin
          if (below ? c3_below_q[lane][group] : c3_any_q[lane][group]) begin
            group_pick = GroupIdW'(group);
          end
        end
        index = SQ_IDX_W'(32'(group_pick) * GroupSize) + SQ_IDX_W'(below ?
            c3_last_below_q[lane][group_pick] : c3_last_any_q[lane][group_pick]);
        lane_found[lane] = |c3_any_q[lane];

        // Older entries at or above the boundary index lie one wrap back
        lane_store[lane] = {
          below ? c3_load_q.boundary[SQ_ID_W-1] : !c3_load_q.boundary[SQ_ID_W-1], index
        };

        // Fall back on the youngest window store
        if (!lane_found[lane]) begin
          for (int unsigned slot = 0; slot < WindowSlots; slot++) begin
            if (c3_window_q[lane][slot]) begin
              lane_found[lane] = 1'b1;
              lane_store[lane] = c3_window_sq_id_q[slot];
            end
          end
        end
      end
    end

    logic c4_valid_q;
    // The boundary is not needed in C4
    /* verilator lint_off UNUSEDSIGNAL */
    load_t c4_load_q;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [Lanes-1:0] c4_found_q;
    sq_id_t [Lanes-1:0] c4_store_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        c4_valid_q <= 1'b0;
      end else begin
        c4_valid_q <= c3_valid_q && !killed(c3_load_q.lq_id, flush_valid_i, flush_lq_id_i);
      end
    end

    always_ff @(posedge clk_i) begin
      if (c3_valid_q) begin
        c4_load_q  <= c3_load_q;
        c4_found_q <= lane_found;
        c4_store_q <= lane_store;
      end
    end

    // C4: decide per byte and for the load
    logic [GRANULE_BYTES-1:0] byte_pass;
    logic pass_bytes;
    logic hold;

    always_comb begin
      for (int unsigned byte_index = 0; byte_index < GRANULE_BYTES; byte_index++) begin
        if (!c4_load_q.mask[byte_index]) begin
          byte_pass[byte_index] = 1'b1;
        end else if (c4_load_q.fwd.stb1[byte_index]) begin
          byte_pass[byte_index] = c4_found_q[byte_index] &&
              (c4_store_q[byte_index] == c4_load_q.fwd.sq_id[byte_index]);
        end else begin
          byte_pass[byte_index] = !c4_found_q[byte_index];
        end
      end
    end

    assign pass_bytes = &byte_pass;
    assign hold = c4_found_q[HoldLane] && (c4_load_q.skip_stb1 || c4_load_q.ssbd);

    assign check_rsp_valid_o[port] = c4_valid_q;

    always_comb begin
      check_rsp_o[port].lq_id = c4_load_q.lq_id;
      check_rsp_o[port].wait_sq_id = c4_store_q[HoldLane];
      if (c4_load_q.skip_stb1) begin
        check_rsp_o[port].pass = !hold;
        check_rsp_o[port].wait_store = hold;
      end else if (!pass_bytes) begin
        check_rsp_o[port].pass = 1'b0;
        check_rsp_o[port].wait_store = 1'b0;
      end else begin
        check_rsp_o[port].pass = !hold;
        check_rsp_o[port].wait_store = hold;
      end
    end

    // Assertions

`ifndef SYNTHESIS
    // A load issued with skip_stb1 takes no byte from STB1 and never fails
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        load_valid && load.skip_stb1 |-> (load.fwd.stb1 & load.mask) == '0);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        check_rsp_valid_o[port] && c4_load_q.skip_stb1 |->
        check_rsp_o[port].pass || check_rsp_o[port].wait_store);

    // A wait names a store that covers a byte, or under SSBD any older store
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        check_rsp_valid_o[port] && check_rsp_o[port].wait_store |-> c4_found_q[HoldLane]);

    // Every byte lane hit is also a hit of the wait lane
    for (genvar byte_index = 0; byte_index < GRANULE_BYTES; byte_index++) begin : g_lane_assert
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          load_valid |-> (lane_request[byte_index] & ~lane_request[HoldLane]) == '0);
    end
`endif
  end

endmodule
