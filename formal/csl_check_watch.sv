// STB2 load check rules for the top-level simulations

module csl_check_watch
  import csl_pkg::*;
#(
    parameter int unsigned Depth = 16,
    parameter int unsigned Parts = 2,
    parameter int unsigned WindowSlots = 4,
    localparam int unsigned GranuleLsb = $clog2(GRANULE_BYTES)
) (
    input logic clk_i,
    input logic rst_ni,

    // Loads in E3
    input csl_e3_t [SLICES-1:0] e3_i,
    input logic                 ssbd_i,

    // Stores held in STB2 and the window of stores that left
    input logic   [        Depth-1:0]                    entry_valid_i,
    input logic   [        Depth-1:0]                    entry_wrap_i,
    input logic   [        Parts-1:0]                    known_i         [Depth],
    input logic   [PA_W-1:GranuleLsb]                    granule_i       [Depth][Parts],
    input logic   [GRANULE_BYTES-1:0]                    mask_i          [Depth][Parts],
    input logic   [  WindowSlots-1:0]                    window_valid_i,
    input logic   [  WindowSlots-1:0][PA_W-1:GranuleLsb] window_granule_i,
    input logic   [  WindowSlots-1:0][GRANULE_BYTES-1:0] window_mask_i,
    input sq_id_t [  WindowSlots-1:0]                    window_sq_id_i,

    // Check answers
    input logic           [SLICES-1:0] check_rsp_valid_i,
    input csl_check_rsp_t [SLICES-1:0] check_rsp_i
);

  localparam int unsigned Stages = 3;
  localparam int unsigned DistanceW = SQ_ID_W + 1;

  typedef logic [DistanceW-1:0] distance_t;

  // Entries from the boundary back, 1 for the store just older than the load
  function automatic distance_t distance(sq_id_t entry, sq_id_t boundary);
    distance_t number;
    distance_t point;
    number = distance_t'(entry[SQ_IDX_W-1:0]) + (entry[SQ_ID_W-1] ? distance_t'(Depth) : '0);
    point  = distance_t'(boundary[SQ_IDX_W-1:0]) + (boundary[SQ_ID_W-1] ? distance_t'(Depth) : '0);
    return (point > number) ? point - number : point + distance_t'(2 * Depth) - number;
  endfunction

  for (genvar port = 0; port < SLICES; port++) begin : g_port
    logic load_valid;
    sq_id_t boundary;
    logic [PA_W-1:GranuleLsb] granule;
    logic [GRANULE_BYTES-1:0] load_mask;
    logic [GRANULE_BYTES-1:0] byte_ok;
    logic any_found;
    sq_id_t any_youngest;

    assign load_valid = e3_i[port].valid && (e3_i[port].uop.kind == UOP_LOAD) &&
        e3_i[port].tlb.hit && !e3_i[port].tlb.fault && !e3_i[port].uop.agu_fault;
    assign boundary = e3_i[port].uop.sq_id;
    assign granule = e3_i[port].tlb.pa[PA_W-1:GranuleLsb];
    assign load_mask = e3_i[port].uop.mask;

    // Find the youngest older store of each byte, in STB2 first and then in the window
    always_comb begin
      logic [WindowSlots-1:0] slot_hit;
      logic [Depth-1:0][Parts-1:0] entry_hit;
      distance_t [Depth-1:0] entry_distance;
      distance_t any_best;
      byte_ok = '1;
      any_found = 1'b0;
      any_youngest = '0;
      any_best = '0;
      slot_hit = '0;
      entry_hit = '0;
      entry_distance = '0;

      // Search only while E3 holds an access, because the search is long
      if (e3_i[port].valid) begin
        for (int slot = 0; slot < WindowSlots; slot++) begin
          slot_hit[slot] = window_valid_i[slot] && (window_granule_i[slot] == granule) &&
              ((window_mask_i[slot] & load_mask) != '0);
        end
        for (int entry = 0; entry < Depth; entry++) begin
          sq_id_t id;
          id = {entry_wrap_i[entry], SQ_IDX_W'(entry)};
          entry_distance[entry] = distance(id, boundary);
          for (int part = 0; part < Parts; part++) begin
            entry_hit[entry][part] = entry_valid_i[entry] && sq_entry_older(id, boundary) &&
                known_i[entry][part] && (granule_i[entry][part] == granule) &&
                ((mask_i[entry][part] & load_mask) != '0);
          end
        end

        for (int b = 0; b < GRANULE_BYTES; b++) begin
          logic found;
          sq_id_t youngest;
          distance_t best;
          found = 1'b0;
          youngest = '0;
          best = '0;
          for (int slot = 0; slot < WindowSlots; slot++) begin
            if (slot_hit[slot] && window_mask_i[slot][b]) begin
              found = 1'b1;
              youngest = window_sq_id_i[slot];
            end
          end
          for (int entry = 0; entry < Depth; entry++) begin
            for (int part = 0; part < Parts; part++) begin
              if (entry_hit[entry][part] && mask_i[entry][part][b] &&
                  (!found || (best == '0) || (entry_distance[entry] < best))) begin
                found = 1'b1;
                youngest = {entry_wrap_i[entry], SQ_IDX_W'(entry)};
                best = entry_distance[entry];
              end
            end
          end
          byte_ok[b] = !load_mask[b] || (e3_i[port].fwd.stb1[b] ?
              (found && (youngest == e3_i[port].fwd.sq_id[b])) : !found);
        end

        // Name the youngest older store over every byte, the one a waiting load names
        for (int slot = 0; slot < WindowSlots; slot++) begin
          if (slot_hit[slot]) begin
            any_found = 1'b1;
            any_youngest = window_sq_id_i[slot];
          end
        end
        for (int entry = 0; entry < Depth; entry++) begin
          for (int part = 0; part < Parts; part++) begin
            if (entry_hit[entry][part] &&
                (!any_found || (any_best == '0) || (entry_distance[entry] < any_best))) begin
              any_found = 1'b1;
              any_youngest = {entry_wrap_i[entry], SQ_IDX_W'(entry)};
              any_best = entry_distance[entry];
            end
          end
        end
      end
    end

    // Carry the reference to the cycle of the answer
    logic   [Stages-1:0] valid_q;
    logic   [Stages-1:0] ok_q;
    logic   [Stages-1:0] found_q;
    sq_id_t [Stages-1:0] youngest_q;
    logic   [Stages-1:0] skip_q;
    logic   [Stages-1:0] ssbd_q;
    lq_id_t [Stages-1:0] lq_id_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q <= '0;
      end else begin
        valid_q <= {valid_q[Stages-2:0], load_valid};
      end
    end

    always_ff @(posedge clk_i) begin
      ok_q <= {ok_q[Stages-2:0], &byte_ok};
      found_q <= {found_q[Stages-2:0], any_found};
      youngest_q <= {youngest_q[Stages-2:0], any_youngest};
      skip_q <= {skip_q[Stages-2:0], e3_i[port].uop.skip_stb1};
      ssbd_q <= {ssbd_q[Stages-2:0], ssbd_i};
      lq_id_q <= {lq_id_q[Stages-2:0], e3_i[port].uop.lq_id};
    end

    logic answer;
    logic must_wait;

    assign answer = check_rsp_valid_i[port];
    assign must_wait = found_q[Stages-1] && (skip_q[Stages-1] || ssbd_q[Stages-1]);

    // Pass only when every byte came from its youngest older store, or from the cache when
    // no older store covers it
    a_check_pass :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      answer && check_rsp_i[port].pass |->
        valid_q[Stages-1] && (lq_id_q[Stages-1] == check_rsp_i[port].lq_id) && ok_q[Stages-1] &&
        !must_wait)
    else $error("slice %0d load %h passed its STB2 check wrongly", port, check_rsp_i[port].lq_id);

    // Fail without a wait only when a byte is wrong
    a_check_fail :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      answer && !check_rsp_i[port].pass && !check_rsp_i[port].wait_store |->
        valid_q[Stages-1] && !ok_q[Stages-1])
    else $error("slice %0d load %h failed its STB2 check wrongly", port, check_rsp_i[port].lq_id);

    // Without SSBD wait only for a skip_stb1 load, on the youngest covering store
    a_check_wait :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      answer && check_rsp_i[port].wait_store && !ssbd_q[Stages-1] |->
        skip_q[Stages-1] && found_q[Stages-1] &&
        (check_rsp_i[port].wait_sq_id == youngest_q[Stages-1]))
    else
      $error(
          "slice %0d load %h waits on store %h wrongly",
          port,
          check_rsp_i[port].lq_id,
          check_rsp_i[port].wait_sq_id
      );
  end

endmodule

bind csl_stb2_check csl_check_watch #(
    .Depth      (Cfg.stb2_entries),
    .Parts      (Parts),
    .WindowSlots(WindowSlots)
) u_check_watch (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .e3_i             (e3_i),
    .ssbd_i           (ssbd_i),
    .entry_valid_i    (entry_valid_i),
    .entry_wrap_i     (entry_wrap_i),
    .known_i          (known_i),
    .granule_i        (granule_i),
    .mask_i           (mask_i),
    .window_valid_i   (window_valid_i),
    .window_granule_i (window_granule_i),
    .window_mask_i    (window_mask_i),
    .window_sq_id_i   (window_sq_id_i),
    .check_rsp_valid_i(check_rsp_valid_o),
    .check_rsp_i      (check_rsp_o)
);
