// Store drain checks for the top-level simulations

module csl_store_watch
  import csl_pkg::*;
#(
    parameter int unsigned Slot = 0
) (
    input logic clk_i,
    input logic rst_ni,

    // Stores leaving STB2 into the drain
    input logic              [COMMIT_STORES-1:0] store_valid_i,
    input csl_store_commit_t [COMMIT_STORES-1:0] store_i,
    input logic                                  store_ready_i,
    input logic                                  stb2_drained_i,

    // Drain WRITEs into the L2 port
    input logic                        write_valid_i,
    input logic                        write_ready_i,
    input line_t                       write_line_i,
    input logic  [LINE_BYTES-1:0]      write_mask_i,
    input logic  [LINE_BYTES-1:0][7:0] write_data_i,
    input logic                        acked_i
);

  localparam int unsigned GranuleShift = $clog2(GRANULE_BYTES);
  localparam int unsigned CountW = 16;

  // Watch the lowest byte of the first store that reaches an empty drain in the given slot.
  // A watch starts only when the drain is empty, because an older entry may hold the same
  // byte and be written on its own after the watched store opens an entry of its own.
  logic watch_valid_q;
  logic landed;
  line_t watch_line_q;
  logic [LINE_OFFSET_W-1:0] watch_offset_q;
  logic [7:0] expect_q;
  logic expect_known_q;
  logic [7:0] memory_q;
  logic memory_known_q;
  logic [CountW-1:0] stores_q;
  logic [CountW-1:0] writes_q;

  logic [COMMIT_STORES-1:0] take;
  logic [COMMIT_STORES-1:0] covers;
  logic [GRANULE_BYTES-1:0] first_mask;
  logic [GranuleShift-1:0] first_byte;
  logic write_fire;
  logic write_covers;
  logic watch_active;
  line_t watch_line;
  logic [LINE_OFFSET_W-1:0] watch_offset;

  always_comb begin
    take = store_valid_i & {COMMIT_STORES{store_ready_i}};
    first_mask = store_i[Slot].mask;
    first_byte = '0;
    for (int b = GRANULE_BYTES - 1; b >= 0; b--) begin
      if (first_mask[b]) first_byte = GranuleShift'(b);
    end
    watch_active = watch_valid_q || (take[Slot] && (first_mask != '0) && acked_i);
    watch_line = watch_valid_q ? watch_line_q : store_i[Slot].pa[PA_W-1:LINE_OFFSET_W];
    watch_offset = watch_valid_q ? watch_offset_q :
        {store_i[Slot].pa[LINE_OFFSET_W-1:GranuleShift], first_byte};
    for (int s = 0; s < COMMIT_STORES; s++) begin
      covers[s] = take[s] && watch_active &&
          (store_i[s].pa[PA_W-1:LINE_OFFSET_W] == watch_line) &&
          (store_i[s].pa[LINE_OFFSET_W-1:GranuleShift] ==
           watch_offset[LINE_OFFSET_W-1:GranuleShift]) &&
          store_i[s].mask[watch_offset[GranuleShift-1:0]];
    end
  end

  assign landed = acked_i && stb2_drained_i && expect_known_q;
  assign write_fire = write_valid_i && write_ready_i;
  assign write_covers = write_fire && watch_valid_q && (write_line_i == watch_line_q) &&
      write_mask_i[watch_offset_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watch_valid_q <= 1'b0;
      watch_line_q <= '0;
      watch_offset_q <= '0;
      expect_q <= '0;
      expect_known_q <= 1'b0;
      memory_q <= '0;
      memory_known_q <= 1'b0;
      stores_q <= '0;
      writes_q <= '0;
    end else if (landed) begin
      watch_valid_q <= 1'b0;
      expect_known_q <= 1'b0;
      memory_known_q <= 1'b0;
      stores_q <= '0;
      writes_q <= '0;
    end else begin
      if (watch_active) begin
        watch_valid_q  <= 1'b1;
        watch_line_q   <= watch_line;
        watch_offset_q <= watch_offset;
      end
      if (|covers) begin
        expect_q <= covers[1] ? store_i[1].data[watch_offset[GranuleShift-1:0]] :
            store_i[0].data[watch_offset[GranuleShift-1:0]];
        expect_known_q <= 1'b1;
        stores_q <= stores_q + CountW'(covers[0]) + CountW'(covers[1]);
      end
      if (write_covers) begin
        memory_q <= write_data_i[watch_offset_q];
        memory_known_q <= 1'b1;
        writes_q <= writes_q + CountW'(1);
      end
    end
  end

  // Carry each store of the byte in at most one WRITE
  a_watch_no_duplicate :
  assert property (@(posedge clk_i) disable iff (!rst_ni) writes_q <= stores_q);

  // Hold the youngest store of the byte once the drain and STB2 have nothing left, then
  // watch another byte
  a_watch_landed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    landed |-> memory_known_q && (memory_q == expect_q));

endmodule

bind csl_lsu csl_store_watch #(
    .Slot(0)
) u_store_watch_slot0 (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .store_valid_i (drain_valid),
    .store_i       (drain_store),
    .store_ready_i (drain_ready),
    .stb2_drained_i(!(|(u_stb2.valid_q & u_stb2.committed_q))),
    .write_valid_i (u_drain.write_valid_o),
    .write_ready_i (u_drain.write_ready_i),
    .write_line_i  (u_drain.write_o.line),
    .write_mask_i  (u_drain.write_o.mask),
    .write_data_i  (u_drain.write_o.data),
    .acked_i       (drain_acked)
);

bind csl_lsu csl_store_watch #(
    .Slot(1)
) u_store_watch_slot1 (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .store_valid_i (drain_valid),
    .store_i       (drain_store),
    .store_ready_i (drain_ready),
    .stb2_drained_i(!(|(u_stb2.valid_q & u_stb2.committed_q))),
    .write_valid_i (u_drain.write_valid_o),
    .write_ready_i (u_drain.write_ready_i),
    .write_line_i  (u_drain.write_o.line),
    .write_mask_i  (u_drain.write_o.mask),
    .write_data_i  (u_drain.write_o.data),
    .acked_i       (drain_acked)
);
