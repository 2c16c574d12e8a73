// First-level store buffer of one bank

module csl_stb1
  import csl_pkg::*;
#(
    parameter csl_cfg_t Cfg = CslCfgDefault,
    localparam int unsigned VaGranuleW = XLEN - 3,
    localparam int unsigned PaGranuleW = PA_W - 3
) (
    input logic clk_i,
    // The assertions also sample the reset
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Store part in E2
    input logic                            alloc_valid_i,
    input logic   [   VaGranuleW-1:0]      alloc_va_i,
    input logic   [GRANULE_BYTES-1:0]      alloc_mask_i,
    input logic   [GRANULE_BYTES-1:0][7:0] alloc_data_i,
    input sq_id_t                          alloc_sq_id_i,
    input logic                            alloc_upper_i,

    // Translation in E3 of the part allocated in the previous cycle
    input logic                  translate_ok_i,
    input logic [PaGranuleW-1:0] translate_pa_i,

    // Load part in E2
    input logic                  search_valid_i,
    input logic [VaGranuleW-1:0] search_va_i,

    // Load result in E3
    input  logic     [   PaGranuleW-1:0]      load_pa_i,
    output csl_fwd_t                          fwd_o,
    output logic     [GRANULE_BYTES-1:0][7:0] fwd_data_o,

    // Invalidation
    input logic   leave_valid_i,
    input sq_id_t leave_sq_id_i,
    input logic   flush_valid_i,
    input sq_id_t flush_sq_id_i,
    input logic   purge_all_i
);

  localparam int unsigned Entries = Cfg.stb1_entries;
  localparam int unsigned IdxW = (Entries > 1) ? $clog2(Entries) : 1;
  localparam int unsigned LineGranuleW = LINE_OFFSET_W - 3;

  typedef logic [IdxW-1:0] idx_t;
  typedef logic [Entries-1:0] row_t;

  // Entries: one allocation port, one search port, one PA write port
  row_t valid_q;
  row_t translated_q;
  logic [VaGranuleW-1:0] va_q[Entries];
  logic [PaGranuleW-1:0] pa_q[Entries];
  logic [GRANULE_BYTES-1:0] mask_q[Entries];
  logic [GRANULE_BYTES-1:0][7:0] data_q[Entries];
  sq_id_t sq_id_q[Entries];

  // older_q[i][j] is set when entry i was allocated before entry j
  row_t older_q[Entries];

  // Part allocated in the previous cycle, now in E3
  logic last_valid_q;
  idx_t last_idx_q;

  // Search result registered into E3
  logic [GRANULE_BYTES-1:0] found_q;
  idx_t [GRANULE_BYTES-1:0] found_idx_q;
  sq_id_t [GRANULE_BYTES-1:0] found_sq_id_q;
  logic [GRANULE_BYTES-1:0][7:0] found_data_q;

  // Upper part of a split store whose two parts lie in this bank, and whether its lower part left
  row_t upper_q;
  row_t lower_left_q;

  // Invalidation of a stored part by a purge or a flush
  function automatic logic killed(sq_id_t sq_id);
    return purge_all_i || (flush_valid_i && !sq_entry_older(sq_id, flush_sq_id_i));
  endfunction

  // Choose the entry: lowest free one, else the least recently allocated
  logic any_free;
  idx_t free_idx;
  idx_t victim_idx;
  idx_t alloc_idx;

  always_comb begin
    any_free = 1'b0;
    free_idx = '0;
    for (int i = Entries - 1; i >= 0; i--) begin
      if (!valid_q[i]) begin
        any_free = 1'b1;
        free_idx = idx_t'(i);
      end
    end
  end

  always_comb begin
    victim_idx = '0;
    for (int i = 0; i < Entries; i++) begin
      row_t self;
      self = row_t'(1) << i;
      if (&(older_q[i] | self)) begin
        victim_idx |= idx_t'(i);
      end
    end
  end

  assign alloc_idx = any_free ? free_idx : victim_idx;

  // Search by VA granule, newest covering entry per byte
  row_t match;
  row_t covering[GRANULE_BYTES];
  row_t newest[GRANULE_BYTES];
  logic [GRANULE_BYTES-1:0] found;
  idx_t [GRANULE_BYTES-1:0] found_idx;
  sq_id_t [GRANULE_BYTES-1:0] found_sq_id;
  logic [GRANULE_BYTES-1:0][7:0] found_data;

  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      match[i] = valid_q[i] && (va_q[i] == search_va_i);
    end
  end

  always_comb begin
    for (int b = 0; b < GRANULE_BYTES; b++) begin
      for (int i = 0; i < Entries; i++) begin
        covering[b][i] = match[i] && mask_q[i][b];
      end
      found[b] = |covering[b];
      found_idx[b] = '0;
      found_sq_id[b] = '0;
      found_data[b] = '0;
      for (int i = 0; i < Entries; i++) begin
        newest[b][i] = covering[b][i] && !(|(covering[b] & older_q[i]));
        if (newest[b][i]) begin
          found_idx[b] |= idx_t'(i);
          found_sq_id[b] |= sq_id_q[i];
          found_data[b] |= data_q[i][b];
        end
      end
    end
  end

  // Keep a byte in E3 only if its entry holds the load's PA
  row_t pa_ok;

  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      pa_ok[i] = translated_q[i] && (pa_q[i] == load_pa_i);
    end
    for (int b = 0; b < GRANULE_BYTES; b++) begin
      fwd_o.stb1[b] = found_q[b] && pa_ok[found_idx_q[b]];
    end
  end

  assign fwd_o.sq_id = found_sq_id_q;
  assign fwd_data_o  = found_data_q;

  // Let each part's entry go when that part enters the write buffer. The upper part of a split
  // store whose two parts lie in this bank outlives the first write-out of its store, which is
  // the lower part's, whether or not the lower part still has an entry here.
  row_t leaving;
  row_t leave_kill;

  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      leaving[i] = leave_valid_i && (sq_id_q[i] == leave_sq_id_i);
      leave_kill[i] = leaving[i] && (!upper_q[i] || lower_left_q[i]);
    end
  end

  // Find an entry of the allocating part. Two parts of one store in a bank lie in one line, so
  // the SQ id and the granule in the line name the part.
  row_t same_part;

  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      same_part[i] = valid_q[i] && (sq_id_q[i] == alloc_sq_id_i) &&
          (va_q[i][LineGranuleW-1:0] == alloc_va_i[LineGranuleW-1:0]);
    end
  end

  // Next state of the control bits
  logic alloc_kept;
  row_t valid_d;
  row_t translated_d;
  row_t upper_d;
  row_t lower_left_d;

  assign alloc_kept = alloc_valid_i && !killed(
      alloc_sq_id_i
  ) && !(leave_valid_i && (alloc_sq_id_i == leave_sq_id_i));

  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      if (alloc_valid_i && (alloc_idx == idx_t'(i))) begin
        valid_d[i] = alloc_kept;
        translated_d[i] = 1'b0;
        upper_d[i] = alloc_upper_i;
        lower_left_d[i] = 1'b0;
      end else begin
        valid_d[i] = valid_q[i] && !killed(sq_id_q[i]) && !leave_kill[i] &&
            !(alloc_valid_i && same_part[i]);
        translated_d[i] = translated_q[i];
        upper_d[i] = upper_q[i];
        lower_left_d[i] = lower_left_q[i] || (leaving[i] && upper_q[i]);
        if (last_valid_q && (last_idx_q == idx_t'(i))) begin
          valid_d[i] = valid_d[i] && translate_ok_i;
          translated_d[i] = translate_ok_i;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      translated_q <= '0;
      upper_q <= '0;
      lower_left_q <= '0;
      last_valid_q <= 1'b0;
      last_idx_q <= '0;
      found_q <= '0;
      for (int i = 0; i < Entries; i++) begin
        for (int j = 0; j < Entries; j++) begin
          older_q[i][j] <= i < j;
        end
      end
    end else begin
      valid_q <= valid_d;
      translated_q <= translated_d;
      upper_q <= upper_d;
      lower_left_q <= lower_left_d;
      last_valid_q <= alloc_kept;
      last_idx_q <= alloc_idx;
      found_q <= search_valid_i ? found : '0;

      // Mark the new entry newer than every other
      if (alloc_valid_i) begin
        for (int i = 0; i < Entries; i++) begin
          older_q[alloc_idx][i] <= 1'b0;
          if (idx_t'(i) != alloc_idx) begin
            older_q[i][alloc_idx] <= 1'b1;
          end
        end
      end
    end
  end

  // Write the payload
  always_ff @(posedge clk_i) begin
    if (alloc_valid_i) begin
      va_q[alloc_idx] <= alloc_va_i;
      mask_q[alloc_idx] <= alloc_mask_i;
      data_q[alloc_idx] <= alloc_data_i;
      sq_id_q[alloc_idx] <= alloc_sq_id_i;
    end
    if (last_valid_q) begin
      pa_q[last_idx_q] <= translate_pa_i;
    end
    if (search_valid_i) begin
      found_idx_q   <= found_idx;
      found_sq_id_q <= found_sq_id;
      found_data_q  <= found_data;
    end
  end

`ifndef SYNTHESIS
  // Every pair of entries is ordered one way
  function automatic logic order_ok();
    for (int i = 0; i < Entries; i++) begin
      if (older_q[i][i]) return 1'b0;
      for (int j = i + 1; j < Entries; j++) begin
        if (older_q[i][j] == older_q[j][i]) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic int unsigned victims();
    int unsigned count;
    count = 0;
    for (int i = 0; i < Entries; i++) begin
      if (&(older_q[i] | (row_t'(1) << i))) count++;
    end
    return count;
  endfunction

  initial begin
    assert (Entries >= 2)
    else $fatal(1, "STB1 needs at least two entries");
  end

  // One E2 slot a cycle: a store allocates or a load searches
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(alloc_valid_i && search_valid_i))
  else $error("allocation and search in one cycle");

  assert property (@(posedge clk_i) disable iff (!rst_ni) order_ok())
  else $error("recency matrix orders a pair both ways or neither");

  assert property (@(posedge clk_i) disable iff (!rst_ni) victims() == 1)
  else $error("no single least recently allocated entry");

  // The entry allocated in the previous cycle is the newest and still valid
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      last_valid_q |-> valid_q[last_idx_q] && (older_q[last_idx_q] == '0))
  else $error("allocated entry lost before its translation");

  // A full STB1 replaces the least recently allocated entry
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      alloc_valid_i && (&valid_q) |-> &(older_q[alloc_idx] | (row_t'(1) << alloc_idx)))
  else $error("full STB1 replaced an entry other than the oldest");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({valid_q, fwd_o.stb1}))
  else $error("unknown STB1 control state");

  // A store has at most its two parts here, and only an upper part waits for a second write-out
  function automatic logic parts_ok();
    for (int i = 0; i < Entries; i++) begin
      int unsigned same;
      same = 0;
      for (int j = 0; j < Entries; j++) begin
        if (valid_q[i] && valid_q[j] && (sq_id_q[i] == sq_id_q[j])) same++;
      end
      if (same > 2) return 1'b0;
      if (valid_q[i] && lower_left_q[i] && !upper_q[i]) return 1'b0;
    end
    return 1'b1;
  endfunction

  assert property (@(posedge clk_i) disable iff (!rst_ni) parts_ok())
  else $error("more than two entries of one store, or a lower part waiting for a write-out");
`endif

endmodule
