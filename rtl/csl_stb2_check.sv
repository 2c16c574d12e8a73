// STB2 load check

module csl_stb2_check
  import csl_pkg::*;
#(
    parameter csl_cfg_t Cfg = CslCfgDefault,
    parameter int unsigned Parts = 2,
    localparam int unsigned Depth = Cfg.stb2_entries,
    localparam int unsigned FindW = (Depth > 1) ? $clog2(Depth) : 1,
    localparam int unsigned GranuleLsb = $clog2(GRANULE_BYTES)
) (
    input logic clk_i,
    input logic rst_ni,

    // Loads in E3
    input csl_e3_t [SLICES-1:0] e3_i,

    // Stores held in STB2
    input logic [        Depth-1:0] entry_valid_i,
    input logic [        Depth-1:0] entry_wrap_i,
    input logic [        Parts-1:0] known_i      [Depth],
    input logic [PA_W-1:GranuleLsb] granule_i    [Depth][Parts],
    input logic [GRANULE_BYTES-1:0] mask_i       [Depth][Parts],

    // Stores that left STB2 in the previous cycle
    input logic   [COMMIT_STORES-1:0]                    window_valid_i,
    input logic   [COMMIT_STORES-1:0][PA_W-1:GranuleLsb] window_granule_i,
    input logic   [COMMIT_STORES-1:0][GRANULE_BYTES-1:0] window_mask_i,
    input sq_id_t [COMMIT_STORES-1:0]                    window_sq_id_i,

    // Recovery
    input logic   flush_valid_i,
    input lq_id_t flush_lq_id_i,

    // Result in the cycle after E3
    output logic           [SLICES-1:0] check_rsp_valid_o,
    output csl_check_rsp_t [SLICES-1:0] check_rsp_o
);

  for (genvar port = 0; port < SLICES; port++) begin : g_port
    logic load_valid;
    sq_id_t boundary;
    logic [PA_W-1:GranuleLsb] granule;
    logic [GRANULE_BYTES-1:0] mask;

    // Take loads that translated without a fault
    assign load_valid = e3_i[port].valid && (e3_i[port].uop.kind == UOP_LOAD) &&
        e3_i[port].tlb.hit && !e3_i[port].tlb.fault && !e3_i[port].uop.agu_fault;
    assign boundary = e3_i[port].uop.sq_id;
    assign granule = e3_i[port].tlb.pa[PA_W-1:GranuleLsb];
    assign mask = e3_i[port].uop.mask;

    // Compare every known store part with the load granule and bytes
    logic [Depth-1:0] older;
    logic [Depth-1:0] hit;

    always_comb begin
      for (int unsigned entry = 0; entry < Depth; entry++) begin
        // An entry with the same index but the other wrap bit is a full
        // queue older than the boundary, which sq_older would call younger.
        if (entry_wrap_i[entry] == boundary[SQ_ID_W-1]) begin
          older[entry] = entry_valid_i[entry] && (SQ_IDX_W'(entry) < boundary[SQ_IDX_W-1:0]);
        end else begin
          older[entry] = entry_valid_i[entry] && (SQ_IDX_W'(entry) >= boundary[SQ_IDX_W-1:0]);
        end
        hit[entry] = 1'b0;
        for (int unsigned part = 0; part < Parts; part++) begin
          if (known_i[entry][part] && (granule_i[entry][part] == granule) &&
              |(mask_i[entry][part] & mask)) begin
            hit[entry] = older[entry];
          end
        end
      end
    end

    // Compare the stores that left in the previous cycle. Each of them has
    // committed, so it is older than every load still in flight.
    logic [COMMIT_STORES-1:0] window_hit;

    always_comb begin
      for (int unsigned slot = 0; slot < COMMIT_STORES; slot++) begin
        window_hit[slot] = window_valid_i[slot] && (window_granule_i[slot] == granule) &&
            |(window_mask_i[slot] & mask);
      end
    end

    // Select the youngest older store once over all bytes. Every store that
    // STB2 or the window holds is invisible to the load, so this equals the
    // youngest of the per-byte choices.
    logic youngest_found;
    logic [FindW-1:0] youngest;

    csl_stb2_find #(
        .Width   (Depth),
        .Backward(1'b1)
    ) u_youngest (
        .req_i  (hit),
        .start_i(FindW'(boundary[SQ_IDX_W-1:0])),
        .found_o(youngest_found),
        .index_o(youngest)
    );

    // Decide pass or wait
    logic   wait_store;
    sq_id_t wait_sq_id;

    always_comb begin
      wait_store = youngest_found || (|window_hit);
      if (youngest_found) begin
        wait_sq_id = {entry_wrap_i[youngest], SQ_IDX_W'(youngest)};
      end else if (window_hit[COMMIT_STORES-1]) begin
        wait_sq_id = window_sq_id_i[COMMIT_STORES-1];
      end else begin
        wait_sq_id = window_sq_id_i[0];
      end
    end

    // Register the result and drop loads that a flush removes
    logic kill;

    assign kill = flush_valid_i && !lq_older(e3_i[port].uop.lq_id, flush_lq_id_i);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        check_rsp_valid_o[port] <= 1'b0;
      end else begin
        check_rsp_valid_o[port] <= load_valid && !kill;
      end
    end

    always_ff @(posedge clk_i) begin
      if (load_valid) begin
        check_rsp_o[port].lq_id <= e3_i[port].uop.lq_id;
        check_rsp_o[port].pass <= !wait_store;
        check_rsp_o[port].wait_store <= wait_store;
        check_rsp_o[port].wait_sq_id <= wait_sq_id;
      end
    end
  end

endmodule
