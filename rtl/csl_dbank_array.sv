// Bank arrays and replacement state

module csl_dbank_array
  import csl_pkg::*;
#(
    parameter int unsigned Bank = 0,
    localparam int unsigned Halves = 2,
    localparam int unsigned HalfBytes = LINE_BYTES / Halves,
    localparam int unsigned Granules = LINE_BYTES / GRANULE_BYTES
) (
    input logic clk_i,
    // The assertions also sample the reset
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Access of the operation in E2
    input logic [SET_W-1:0] set_i,
    input logic load_read_i,
    input logic load_half_i,
    input logic tag_read_i,
    input logic wb_read_i,
    input logic wb_write_i,
    input logic wb_ok_i,
    input logic [LINE_BYTES-1:0] wb_mask_i,
    input logic [LINE_BYTES-1:0][7:0] wb_data_i,
    input logic fill_write_i,
    input logic fill_error_i,
    input logic [TAG_W-1:0] fill_tag_i,
    input logic [LINE_BYTES-1:0][7:0] fill_data_i,

    // Tag compare and granule of the operation in E3
    input  logic [           SET_W-1:0]      e3_set_i,
    input  logic [           TAG_W-1:0]      compare_tag_i,
    input  logic [$clog2(Granules)-1:0]      granule_i,
    output logic                             tag_hit_o,
    output logic [           WAY_W-1:0]      hit_way_o,
    output logic [   GRANULE_BYTES-1:0][7:0] granule_o,

    // Replacement events of E3
    input logic touch_i,
    input logic probe_i,
    input logic look_ok_i,
    input logic clear_i,

    // Partner bank of a replicated pair
    input  logic      pair_active_i,
    input  csl_pair_t pair_i,
    output csl_pair_t pair_o
);

  localparam int unsigned Sets = 1 << SET_W;
  localparam int unsigned HalfW = HalfBytes * 8;
  localparam int unsigned TagRowW = WAYS * TAG_W;
  localparam int unsigned PlruW = WAYS - 1;
  localparam int unsigned GranuleW = $clog2(Granules);
  localparam logic Upper = (Bank % 2) == 1;

  typedef logic [TAG_W-1:0] tag_t;
  typedef logic [HalfBytes-1:0][7:0] half_t;

  // Tree pseudo-LRU over four ways
  function automatic logic [WAY_W-1:0] plru_victim(logic [PlruW-1:0] bits);
    return bits[0] ? {1'b1, bits[2]} : {1'b0, bits[1]};
  endfunction

  function automatic logic [PlruW-1:0] plru_touch(logic [PlruW-1:0] bits, logic [WAY_W-1:0] way);
    logic [PlruW-1:0] next;
    next = bits;
    next[0] = !way[1];
    if (way[1]) begin
      next[2] = !way[0];
    end else begin
      next[1] = !way[0];
    end
    return next;
  endfunction

  // Valid bits and pseudo-LRU state
  logic [Sets-1:0][WAYS-1:0] valid_q;
  logic [Sets-1:0][WAYS-1:0] valid_d;
  logic [Sets-1:0][PlruW-1:0] plru_q;
  logic [Sets-1:0][PlruW-1:0] plru_d;

  // Macro ports
  logic tag_req;
  logic tag_we;
  tag_t [WAYS-1:0] tag_rdata;
  tag_t [WAYS-1:0] tag_wdata;
  logic [WAYS-1:0][Halves-1:0] data_req;
  logic [WAYS-1:0][Halves-1:0] data_we;
  half_t [WAYS-1:0][Halves-1:0] data_rdata;
  half_t [WAYS-1:0][Halves-1:0] data_wdata;

  // Compare and select
  logic [WAYS-1:0] tag_match;
  logic [WAY_W-1:0] victim;
  logic [WAY_W-1:0] fill_way;
  logic fill_install;
  logic rmw_write;

  // Compare the tag row read in E2
  always_comb begin
    hit_way_o = '0;
    for (int w = WAYS - 1; w >= 0; w--) begin
      tag_match[w] = valid_q[e3_set_i][w] && (tag_rdata[w] == compare_tag_i);
      if (tag_match[w]) begin
        hit_way_o = WAY_W'(w);
      end
    end
  end
  assign tag_hit_o = |tag_match;

  // Choose the fill victim, a present copy first, then an invalid way. The fill's own compare
  // takes the registered line tag of its read, so the translation of a µop never reaches the
  // replacement update of the fill write.
  logic [WAYS-1:0] fill_match;

  always_comb begin
    victim = plru_victim(plru_q[e3_set_i]);
    for (int w = WAYS - 1; w >= 0; w--) begin
      fill_match[w] = valid_q[e3_set_i][w] && (tag_rdata[w] == fill_tag_i);
      if (!valid_q[e3_set_i][w]) begin
        victim = WAY_W'(w);
      end
    end
    for (int w = WAYS - 1; w >= 0; w--) begin
      if (fill_match[w]) begin
        victim = WAY_W'(w);
      end
    end
  end

  // The lower bank of a replicated pair chooses the victim for both
  assign fill_way = (pair_active_i && Upper) ? pair_i.victim : victim;
  assign fill_install = fill_write_i && !fill_error_i;
  assign rmw_write = wb_write_i && wb_ok_i && tag_hit_o;

  // Drive the macros
  always_comb begin
    tag_req = load_read_i || tag_read_i || wb_read_i || fill_install;
    tag_we = fill_install;
    tag_wdata = tag_rdata;
    tag_wdata[fill_way] = fill_tag_i;
    data_req = '0;
    data_we = '0;
    if (load_read_i) begin
      for (int w = 0; w < WAYS; w++) begin
        data_req[w][load_half_i] = 1'b1;
      end
    end
    if (wb_read_i) begin
      data_req = '1;
    end
    if (fill_install) begin
      data_req[fill_way] = '1;
      data_we[fill_way]  = '1;
    end
    for (int h = 0; h < Halves; h++) begin
      if (rmw_write && (|wb_mask_i[h*HalfBytes+:HalfBytes])) begin
        data_req[hit_way_o][h] = 1'b1;
        data_we[hit_way_o][h]  = 1'b1;
      end
    end
  end

  // Write fill halves, or merge entry bytes over the halves just read
  always_comb begin
    for (int w = 0; w < WAYS; w++) begin
      for (int h = 0; h < Halves; h++) begin
        for (int b = 0; b < HalfBytes; b++) begin
          if (fill_write_i) begin
            data_wdata[w][h][b] = fill_data_i[h*HalfBytes+b];
          end else if (wb_mask_i[h*HalfBytes+b]) begin
            data_wdata[w][h][b] = wb_data_i[h*HalfBytes+b];
          end else begin
            data_wdata[w][h][b] = data_rdata[w][h][b];
          end
        end
      end
    end
  end

  csl_ram_sp #(
      .Depth(Sets),
      .Width(TagRowW)
  ) u_tag_ram (
      .clk_i  (clk_i),
      .req_i  (tag_req),
      .we_i   (tag_we),
      .addr_i (set_i),
      .wdata_i(tag_wdata),
      .rdata_o(tag_rdata)
  );

  for (genvar way = 0; way < WAYS; way++) begin : g_way
    for (genvar half = 0; half < Halves; half++) begin : g_half
      csl_ram_sp #(
          .Depth(Sets),
          .Width(HalfW)
      ) u_data_ram (
          .clk_i  (clk_i),
          .req_i  (data_req[way][half]),
          .we_i   (data_we[way][half]),
          .addr_i (set_i),
          .wdata_i(data_wdata[way][half]),
          .rdata_o(data_rdata[way][half])
      );
    end
  end

  // Select the granule of the way that hit
  assign granule_o = data_rdata[hit_way_o][granule_i[GranuleW-1]][granule_i[GranuleW-2:0]*
      GRANULE_BYTES+:GRANULE_BYTES];

  // Apply the pseudo-LRU touch of a load hit one cycle after E3, so that the tag compare does
  // not reach the replacement state of every set. Both banks of a pair exchange the registered
  // touch, so they still apply the same touches in the same cycle.
  logic touch_q;
  logic [SET_W-1:0] touch_set_q;
  logic [WAY_W-1:0] touch_way_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      touch_q <= 1'b0;
    end else begin
      touch_q <= touch_i && tag_hit_o && !clear_i;
    end
  end

  always_ff @(posedge clk_i) begin
    touch_set_q <= e3_set_i;
    touch_way_q <= hit_way_o;
  end

  // Touch the way a fill wrote one cycle later too, ahead of the load touches of that cycle
  logic fill_touch_q;
  logic [SET_W-1:0] fill_set_q;
  logic [WAY_W-1:0] fill_way_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_touch_q <= 1'b0;
    end else begin
      fill_touch_q <= fill_install && !clear_i;
    end
  end

  always_ff @(posedge clk_i) begin
    fill_set_q <= set_i;
    fill_way_q <= fill_way;
  end

  // Share replacement events with the partner bank. The slot flags come from the arbiter.
  assign pair_o.fill_ok = 1'b0;
  assign pair_o.probe_ok = 1'b0;
  assign pair_o.sq_ok = 1'b0;
  assign pair_o.victim = victim;
  assign pair_o.touch = touch_q;
  assign pair_o.touch_set = touch_set_q;
  assign pair_o.touch_way = touch_way_q;
  assign pair_o.inval = tag_hit_o && (probe_i || look_ok_i);
  assign pair_o.inval_set = e3_set_i;
  assign pair_o.inval_way = hit_way_o;

  // Update valid bits and pseudo-LRU. Both banks of a pair apply the touches of the lower bank
  // first, so they keep one replacement state. A bank fence clears both, because the upper bank
  // of a variant B pair sits idle under the fenced map while the lower bank goes on.
  always_comb begin
    logic partner_touch;
    logic partner_inval;
    partner_touch = pair_active_i && pair_i.touch;
    partner_inval = pair_active_i && pair_i.inval;
    valid_d = valid_q;
    plru_d = plru_q;
    if (fill_install) begin
      valid_d[set_i][fill_way] = 1'b1;
    end
    if (fill_touch_q) begin
      plru_d[fill_set_q] = plru_touch(plru_q[fill_set_q], fill_way_q);
    end
    if (Upper && partner_touch) begin
      plru_d[pair_i.touch_set] = plru_touch(plru_d[pair_i.touch_set], pair_i.touch_way);
    end
    if (pair_o.touch) begin
      plru_d[pair_o.touch_set] = plru_touch(plru_d[pair_o.touch_set], pair_o.touch_way);
    end
    if (!Upper && partner_touch) begin
      plru_d[pair_i.touch_set] = plru_touch(plru_d[pair_i.touch_set], pair_i.touch_way);
    end
    if (pair_o.inval) begin
      valid_d[pair_o.inval_set][pair_o.inval_way] = 1'b0;
    end
    if (partner_inval) begin
      valid_d[pair_i.inval_set][pair_i.inval_way] = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      plru_q  <= '0;
    end else begin
      valid_q <= clear_i ? '0 : valid_d;
      plru_q  <= clear_i ? '0 : plru_d;
    end
  end

  // Slot flags of the partner belong to the arbiter
  logic unused_slot_flags;
  assign unused_slot_flags = pair_i.fill_ok ^ pair_i.probe_ok ^ pair_i.sq_ok;

`ifndef SYNTHESIS
  // Keep a copy of the tag rows for the alias checks of the bank
  tag_t [Sets-1:0][WAYS-1:0] shadow_tag_q;
  always_ff @(posedge clk_i) begin
    if (tag_we) begin
      shadow_tag_q[set_i] <= tag_wdata;
    end
  end

  // The fill's write slot follows its read of the same set in E3
  assert property (@(posedge clk_i) disable iff (!rst_ni) fill_write_i |-> e3_set_i == set_i)
  else $error("fill write without its read in E3");

  // One operation a slot reaches the macros
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {load_read_i, tag_read_i, wb_read_i, wb_write_i, fill_write_i}
  ))
  else $error("two array operations in one slot");

  // Write-buffer writes only into the way that hit
  assert property (@(posedge clk_i) disable iff (!rst_ni) rmw_write |-> $onehot(tag_match))
  else $error("write-buffer update hit more than one way");

  // Pair state: the partner's victim matches, and no invalidation meets a fill write. A
  // registered touch can meet it, and both banks then apply the fill before the touches.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pair_active_i && fill_install |-> victim == pair_i.victim)
  else $error("pair banks chose different victims");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pair_active_i && fill_write_i |-> !pair_i.inval)
  else $error("partner invalidation in a fill write slot");
`endif

endmodule
