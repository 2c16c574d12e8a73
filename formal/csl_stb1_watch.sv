// STB1 forwarding checks for the top-level simulations

module csl_stb1_watch
  import csl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Store parts taken in E2 and their translation one cycle later
    input logic                       alloc_valid_i,
    input logic   [         XLEN-1:3] alloc_va_i,
    input logic   [GRANULE_BYTES-1:0] alloc_mask_i,
    input sq_id_t                     alloc_sq_id_i,
    input logic                       alloc_upper_i,
    input logic                       translate_ok_i,
    input logic   [         PA_W-1:3] translate_pa_i,

    // Search in E2 and its bytes in E3
    input logic                search_valid_i,
    input logic     [XLEN-1:3] search_va_i,
    input logic     [PA_W-1:3] load_pa_i,
    input csl_fwd_t            fwd_i
);

  localparam int unsigned Ids = 1 << SQ_ID_W;

  // Record every store part by SQ id and upper mark
  logic [Ids-1:0][1:0] known_q;
  logic [Ids-1:0][1:0] translated_q;
  logic [Ids-1:0][1:0][XLEN-1:3] va_q;
  logic [Ids-1:0][1:0][PA_W-1:3] pa_q;
  logic [Ids-1:0][1:0][GRANULE_BYTES-1:0] mask_q;
  logic last_q;
  sq_id_t last_id_q;
  logic last_upper_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      known_q <= '0;
      translated_q <= '0;
      last_q <= 1'b0;
    end else begin
      last_q <= alloc_valid_i;
      if (last_q) begin
        translated_q[last_id_q][last_upper_q] <= translate_ok_i;
      end
      if (alloc_valid_i) begin
        known_q[alloc_sq_id_i][alloc_upper_i] <= 1'b1;
        translated_q[alloc_sq_id_i][alloc_upper_i] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc_valid_i) begin
      last_id_q <= alloc_sq_id_i;
      last_upper_q <= alloc_upper_i;
      va_q[alloc_sq_id_i][alloc_upper_i] <= alloc_va_i;
      mask_q[alloc_sq_id_i][alloc_upper_i] <= alloc_mask_i;
    end
    if (last_q && !(alloc_valid_i && (alloc_sq_id_i == last_id_q) &&
                    (alloc_upper_i == last_upper_q))) begin
      pa_q[last_id_q][last_upper_q] <= translate_pa_i;
    end
  end

  // Carry the searched granule to the answer
  logic [XLEN-1:3] search_va_q;

  always_ff @(posedge clk_i) begin
    if (search_valid_i) begin
      search_va_q <= search_va_i;
    end
  end

  // Find a translated part of the named store that covers the byte at the load's PA
  logic [GRANULE_BYTES-1:0] covered;

  always_comb begin
    for (int b = 0; b < GRANULE_BYTES; b++) begin
      covered[b] = 1'b0;
      for (int u = 0; u < 2; u++) begin
        if (known_q[fwd_i.sq_id[b]][u] && translated_q[fwd_i.sq_id[b]][u] &&
            (va_q[fwd_i.sq_id[b]][u] == search_va_q) && mask_q[fwd_i.sq_id[b]][u][b] &&
            (pa_q[fwd_i.sq_id[b]][u] == load_pa_i)) begin
          covered[b] = 1'b1;
        end
      end
    end
  end

  // Forward a byte only from a translated store part that covers it at the load's PA
  for (genvar b = 0; b < GRANULE_BYTES; b++) begin : g_byte
    a_stb1_covers :
    assert property (@(posedge clk_i) disable iff (!rst_ni) fwd_i.stb1[b] |-> covered[b])
    else
      $error("STB1 byte %0d forwarded from store %0d, which does not cover it", b, fwd_i.sq_id[b]);
  end

endmodule

bind csl_stb1 csl_stb1_watch u_stb1_watch (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .alloc_valid_i (alloc_valid_i),
    .alloc_va_i    (alloc_va_i),
    .alloc_mask_i  (alloc_mask_i),
    .alloc_sq_id_i (alloc_sq_id_i),
    .alloc_upper_i (alloc_upper_i),
    .translate_ok_i(translate_ok_i),
    .translate_pa_i(translate_pa_i),
    .search_valid_i(search_valid_i),
    .search_va_i   (search_va_i),
    .load_pa_i     (load_pa_i),
    .fwd_i         (fwd_o)
);
