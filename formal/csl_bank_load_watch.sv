// Bank load data checks for the top-level simulations

module csl_bank_load_watch
  import csl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Store parts written into STB1 in E2
    input logic     alloc_i,
    input csl_uop_t e2_uop_i,

    // Load record in E3 and its data in E4
    input csl_e3_t e3_i,
    input csl_e4_t e4_i
);

  localparam int unsigned Ids = 1 << SQ_ID_W;

  typedef logic [XLEN-1:3] granule_t;
  typedef logic [GRANULE_BYTES-1:0][7:0] bytes_t;

  // Keep the granule and data of every store part that STB1 took
  logic [Ids-1:0][1:0] held_q;
  granule_t [Ids-1:0][1:0] granule_q;
  bytes_t [Ids-1:0][1:0] data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else if (alloc_i) begin
      held_q[e2_uop_i.sq_id][e2_uop_i.part] <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc_i) begin
      granule_q[e2_uop_i.sq_id][e2_uop_i.part] <= e2_uop_i.va[XLEN-1:3];
      data_q[e2_uop_i.sq_id][e2_uop_i.part] <= e2_uop_i.data;
    end
  end

  // Carry the STB1 sources of each load to its data
  csl_fwd_t fwd_q;
  logic load_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_q <= 1'b0;
    end else begin
      load_q <= e3_i.valid && (e3_i.uop.kind == UOP_LOAD);
    end
  end

  always_ff @(posedge clk_i) begin
    fwd_q <= e3_i.fwd;
  end

  // Match each forwarded byte against a part of the store that STB1 names
  logic [GRANULE_BYTES-1:0] matched;

  always_comb begin
    for (int b = 0; b < GRANULE_BYTES; b++) begin
      matched[b] = 1'b0;
      for (int part = 0; part < 2; part++) begin
        if (held_q[fwd_q.sq_id[b]][part] &&
            (granule_q[fwd_q.sq_id[b]][part] == e4_i.uop.va[XLEN-1:3]) &&
            (data_q[fwd_q.sq_id[b]][part][b] == e4_i.raw[b])) begin
          matched[b] = 1'b1;
        end
      end
    end
  end

  // Return an STB1 byte exactly where the record names it, with its store's data
  for (genvar b = 0; b < GRANULE_BYTES; b++) begin : g_byte
    a_bank_stb1_byte :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        e4_i.valid && load_q && fwd_q.stb1[b] |-> matched[b])
    else $error("load byte %0d differs from the STB1 store it names", b);
  end

endmodule

bind csl_dbank csl_bank_load_watch u_bank_load_watch (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .alloc_i (stb1_alloc),
    .e2_uop_i(e2_uop_q),
    .e3_i    (e3_o),
    .e4_i    (e4_o)
);
