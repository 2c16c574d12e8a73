// MSHR testbench

`timescale 1ns / 1ps

module tb_csl_mshr;
  import csl_pkg::*;

  localparam csl_cfg_t Cfg = CslCfgA;
  localparam int Entries = 16;
  localparam int Ports = SLICES;
  localparam int Banks = SLICES;
  localparam int HoldSlots = 8;
  localparam int WakeBound = 3;
  localparam int FreedBound = 4;
  localparam int ReadBound = 1000;

  typedef enum {
    PHASE_FREE,
    PHASE_QUERY,
    PHASE_SENT,
    PHASE_CLOSED,
    PHASE_DONE
  } phase_e;

  typedef enum {
    EXPECT_NONE,
    EXPECT_RETRY,
    EXPECT_MERGED,
    EXPECT_NEW
  } expect_e;

  typedef struct {
    int id;
    longint due;
    bit error;
    logic [LINE_BYTES-1:0][7:0] data;
  } fill_t;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  logic [Ports-1:0] miss_valid;
  csl_miss_req_t [Ports-1:0] miss_req;
  logic [Ports-1:0] miss_rsp_valid;
  csl_miss_rsp_t [Ports-1:0] miss_rsp;
  logic read_query_valid;
  line_t read_query_line;
  logic drain_holds_line;
  logic read_valid;
  logic read_ready;
  csl_l2_req_t read;
  logic read_sent_valid;
  line_t read_sent_line;
  logic [ALIAS_W-1:0] read_sent_alias;
  logic fill_rsp_valid;
  logic fill_rsp_ready;
  csl_l2_rsp_t fill_rsp;
  logic [Banks-1:0] fill_valid;
  csl_fill_t [Banks-1:0] fill;
  logic [Banks-1:0] fill_ready;
  logic [Banks-1:0] fill_done;
  logic [Banks-1:0] wake_valid;
  csl_wake_t [Banks-1:0] wake;
  logic mshr_freed;
  line_t amo_query_line;
  logic amo_line_open;
  logic block_valid;
  line_t block_line;

  csl_mshr #(
      .Cfg(Cfg)
  ) dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .miss_valid_i      (miss_valid),
      .miss_req_i        (miss_req),
      .miss_rsp_valid_o  (miss_rsp_valid),
      .miss_rsp_o        (miss_rsp),
      .read_query_valid_o(read_query_valid),
      .read_query_line_o (read_query_line),
      .drain_holds_line_i(drain_holds_line),
      .read_valid_o      (read_valid),
      .read_ready_i      (read_ready),
      .read_o            (read),
      .read_sent_valid_o (read_sent_valid),
      .read_sent_line_o  (read_sent_line),
      .read_sent_alias_o (read_sent_alias),
      .fill_rsp_valid_i  (fill_rsp_valid),
      .fill_rsp_ready_o  (fill_rsp_ready),
      .fill_rsp_i        (fill_rsp),
      .fill_valid_o      (fill_valid),
      .fill_o            (fill),
      .fill_ready_i      (fill_ready),
      .fill_done_i       (fill_done),
      .wake_valid_o      (wake_valid),
      .wake_o            (wake),
      .mshr_freed_o      (mshr_freed),
      .bank_map_i        (MAP_FULL),
      .idle_o            (),
      .line_query_i      (amo_query_line),
      .line_open_o       (amo_line_open),
      .read_block_valid_i(block_valid),
      .read_block_line_i (block_line)
  );

  always #5 clk = ~clk;

  // Drain model: lines with stores not yet written
  logic [HoldSlots-1:0] hold_valid = '0;
  line_t [HoldSlots-1:0] hold_line = '0;
  longint hold_release[HoldSlots];
  bit manual_hold;
  line_t manual_line;
  longint manual_release;

  always_comb begin
    drain_holds_line = 1'b0;
    for (int i = 0; i < HoldSlots; i++) begin
      if (read_query_valid && hold_valid[i] && hold_line[i] == read_query_line) begin
        drain_holds_line = 1'b1;
      end
    end
  end

  // Reference MSHR state
  phase_e phase[Entries];
  line_t entry_line[Entries];
  logic [ALIAS_W-1:0] entry_alias[Entries];
  bit entry_error[Entries];
  logic [LINE_BYTES-1:0][7:0] entry_data[Entries];
  longint last_answer[Entries];
  longint done_cycle[Entries];
  longint alloc_cycle[Entries];

  // Answers expected in the next cycle
  line_t miss_req_line[Ports];
  logic [ALIAS_W-1:0] miss_req_alias[Ports];
  expect_e expect_kind[Ports];
  int expect_id[Ports];
  int expect_group[Ports];
  lq_id_t expect_lq[Ports];
  int expect_groups;
  int expect_free;

  // L2 and bank models
  fill_t l2_pending[$];
  fill_t fill_current;
  bit fill_current_valid;
  bit bank_busy[Banks];
  longint bank_done_at[Banks];
  bit stage_busy[Banks];
  longint full_answer[$];
  longint full_deadline[$];
  longint last_wake;

  // Controls
  int read_ready_percent;
  int bank_ready_percent;
  int error_percent;
  int latency_min;
  int latency_max;
  int hold_percent;
  int block_percent;
  bit l2_enable;

  // Atomics model: an AMO asks whether its line is open, then blocks its READs for a while
  bit block_wanted;
  bit block_start;
  longint block_end;

  // Statistics
  longint cycle;
  bit trace;
  int count_allocated;
  int count_merged_same;
  int count_merged_later;
  int count_full;
  int count_retry;
  int count_held_reads;
  int count_fill_stalls;
  int count_errors;
  int count_error_fills_handed;
  int count_wakes;
  int count_blocks;
  int count_reads_past_block;

  function automatic void fail(string what);
    $display("FAIL cycle %0d: %s", cycle, what);
    $fatal(1, "mshr testbench mismatch");
  endfunction

  function automatic int bank_of_line(line_t line);
    return int'(line[1:0]);
  endfunction

  function automatic int find_line(line_t line);
    for (int i = 0; i < Entries; i++) begin
      if (phase[i] != PHASE_FREE && entry_line[i] == line) begin
        return i;
      end
    end
    return -1;
  endfunction

  function automatic int free_entries();
    int n = 0;
    for (int i = 0; i < Entries; i++) begin
      n += int'(phase[i] == PHASE_FREE);
    end
    return n;
  endfunction

  function automatic bit line_held(line_t line);
    for (int i = 0; i < HoldSlots; i++) begin
      if (hold_valid[i] && hold_line[i] == line) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic void model_reset();
    for (int i = 0; i < Entries; i++) begin
      phase[i] = PHASE_FREE;
      last_answer[i] = -1;
    end
    for (int p = 0; p < Ports; p++) begin
      expect_kind[p] = EXPECT_NONE;
    end
    for (int b = 0; b < Banks; b++) begin
      bank_busy[b]  = 1'b0;
      stage_busy[b] = 1'b0;
    end
    l2_pending.delete();
    fill_current_valid = 1'b0;
    full_answer.delete();
    full_deadline.delete();
    last_wake = -10;
  endfunction

  // Check the answers to the requests of the previous cycle
  function automatic void check_answers();
    int allocated_groups = 0;
    int group_id[Ports];
    bit group_full[Ports];
    bit group_seen[Ports];
    for (int g = 0; g < Ports; g++) begin
      group_id[g]   = -1;
      group_full[g] = 1'b0;
      group_seen[g] = 1'b0;
    end
    for (int p = 0; p < Ports; p++) begin
      if (miss_rsp_valid[p] !== (expect_kind[p] != EXPECT_NONE)) begin
        fail($sformatf("port %0d answer valid %b unexpected", p, miss_rsp_valid[p]));
      end
      if (expect_kind[p] == EXPECT_NONE) begin
        continue;
      end
      if (miss_rsp[p].lq_id != expect_lq[p]) begin
        fail($sformatf(
             "port %0d answer for LQ id %0d, expected %0d", p, miss_rsp[p].lq_id, expect_lq[p]));
      end
      case (expect_kind[p])
        EXPECT_RETRY: begin
          if (miss_rsp[p].status != MISS_RETRY) begin
            fail($sformatf("port %0d: %s, expected MISS_RETRY", p, miss_rsp[p].status.name()));
          end
          count_retry++;
        end
        EXPECT_MERGED: begin
          if (miss_rsp[p].status != MISS_MERGED || int'(miss_rsp[p].mshr_id) != expect_id[p]) begin
            fail($sformatf(
                 "port %0d: %s %0d, expected MISS_MERGED %0d",
                 p,
                 miss_rsp[p].status.name(),
                 miss_rsp[p].mshr_id,
                 expect_id[p]
                 ));
          end
          last_answer[expect_id[p]] = cycle;
          count_merged_later++;
        end
        default: begin
          int g = expect_group[p];
          group_seen[g] = 1'b1;
          if (miss_rsp[p].status == MISS_FULL) begin
            group_full[g] = 1'b1;
            full_answer.push_back(cycle);
            full_deadline.push_back((last_wake == cycle - 1) ? last_wake + FreedBound : -1);
            count_full++;
          end else if (miss_rsp[p].status == MISS_ALLOCATED) begin
            int id = int'(miss_rsp[p].mshr_id);
            if (group_id[g] != -1) begin
              fail($sformatf("port %0d: second allocation for one line", p));
            end
            if (phase[id] != PHASE_FREE) begin
              fail($sformatf("port %0d: allocated MSHR %0d is busy", p, id));
            end
            group_id[g] = id;
            allocated_groups++;
            phase[id] = PHASE_QUERY;
            entry_line[id] = miss_req_line[p];
            entry_alias[id] = miss_req_alias[p];
            last_answer[id] = cycle;
            alloc_cycle[id] = cycle;
            count_allocated++;
          end else if (miss_rsp[p].status != MISS_MERGED) begin
            fail($sformatf("port %0d: %s for a new line", p, miss_rsp[p].status.name()));
          end
        end
      endcase
    end

    // Every other request to a new line merges into the one allocation
    for (int p = 0; p < Ports; p++) begin
      if (expect_kind[p] == EXPECT_NEW) begin
        int g = expect_group[p];
        if (group_full[g] && miss_rsp[p].status != MISS_FULL) begin
          fail($sformatf("port %0d: line refused on one port and taken on another", p));
        end
        if (!group_full[g] && group_id[g] == -1) begin
          fail($sformatf("port %0d: no port allocated the line", p));
        end
        if (miss_rsp[p].status == MISS_MERGED) begin
          if (int'(miss_rsp[p].mshr_id) != group_id[g]) begin
            fail(
                $sformatf(
                "port %0d: merged into %0d, line allocated %0d", p, miss_rsp[p].mshr_id, group_id[g]
                ));
          end
          count_merged_same++;
        end
      end
    end
    if (allocated_groups != ((expect_groups < expect_free) ? expect_groups : expect_free)) begin
      fail($sformatf(
           "%0d lines allocated, %0d new lines and %0d free MSHRs",
           allocated_groups,
           expect_groups,
           expect_free
           ));
    end
  endfunction

  // Work out the answers to this cycle's requests
  function automatic void expect_requests();
    line_t group_line[Ports];
    expect_groups = 0;
    expect_free   = free_entries();
    for (int p = 0; p < Ports; p++) begin
      int id;
      expect_kind[p] = EXPECT_NONE;
      if (!miss_valid[p]) begin
        continue;
      end
      expect_lq[p] = miss_req[p].lq_id;
      miss_req_line[p] = miss_req[p].line;
      miss_req_alias[p] = miss_req[p].alias_bits;
      id = find_line(miss_req[p].line);
      if (id >= 0) begin
        expect_id[p] = id;
        expect_kind[p] = (phase[id] == PHASE_QUERY || phase[id] == PHASE_SENT) ? EXPECT_MERGED :
            EXPECT_RETRY;
      end else begin
        int g = -1;
        for (int k = 0; k < expect_groups; k++) begin
          if (group_line[k] == miss_req[p].line) begin
            g = k;
          end
        end
        if (g < 0) begin
          g = expect_groups++;
          group_line[g] = miss_req[p].line;
        end
        expect_kind[p]  = EXPECT_NEW;
        expect_group[p] = g;
      end
    end
  endfunction

  // Check every cycle and advance the reference
  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      if (fill_rsp_ready || (miss_rsp_valid != '0)) begin
        fail("ready or answer in reset");
      end
      model_reset();
    end else begin
      bit read_fire;
      bit fill_fire;

      // Print answers and READs with +trace
      if (trace) begin
        for (int p = 0; p < Ports; p++) begin
          if (miss_rsp_valid[p]) begin
            $display("  cycle %0d port %0d %s %0d", cycle, p, miss_rsp[p].status.name(),
                     miss_rsp[p].mshr_id);
          end
        end
        if (read_valid && read_ready) begin
          $display("  cycle %0d READ MSHR %0d line %h", cycle, read.mshr_id, read.line);
        end
      end

      check_answers();

      // READ accepted by the L2
      read_fire = read_valid && read_ready;
      if (read_sent_valid !== read_fire || (read_fire && (read_sent_line != read.line ||
                                                          read_sent_alias != read.alias_bits))) begin
        fail("read_sent does not match the accepted READ");
      end
      if (read_valid && line_held(read.line)) begin
        fail($sformatf("READ of line %h while the drain holds it", read.line));
      end
      if (read_query_valid && line_held(read_query_line) && !read_valid) begin
        count_held_reads++;
      end
      if (read_valid && block_valid && read.line == block_line) begin
        fail($sformatf("READ of line %h while an AMO blocks it", read.line));
      end
      if (read_fire && block_valid) begin
        count_reads_past_block++;
      end
      if (block_wanted && !block_valid && !block_start && !amo_line_open) begin
        block_start = 1'b1;
      end
      if (read_fire) begin
        automatic int id = int'(read.mshr_id);
        fill_t f;
        if (read.op != L2_READ || phase[id] != PHASE_QUERY || entry_line[id] != read.line ||
            entry_alias[id] != read.alias_bits) begin
          fail($sformatf(
               "READ for MSHR %0d line %h does not match an MSHR waiting to send", id, read.line));
        end
        phase[id] = PHASE_SENT;
        f.id = id;
        f.due = cycle + longint'($urandom_range(latency_max, latency_min));
        f.error = $urandom_range(99, 0) < error_percent;
        for (int b = 0; b < LINE_BYTES; b++) begin
          f.data[b] = 8'($urandom);
        end
        entry_error[id] = f.error;
        entry_data[id]  = f.data;
        l2_pending.push_back(f);
      end

      // Fill response into the staging of its bank
      for (int b = 0; b < Banks; b++) begin
        if (wake_valid[b]) begin
          stage_busy[b] = 1'b0;
        end
      end
      if (fill_rsp_valid) begin
        automatic int bank = bank_of_line(entry_line[fill_current.id]);
        if (stage_busy[bank] && fill_rsp_ready) begin
          fail($sformatf("fill accepted while the staging of bank %0d is busy", bank));
        end
        if (!stage_busy[bank] && !fill_rsp_ready) begin
          fail($sformatf("fill refused with the staging of bank %0d free", bank));
        end
        if (!fill_rsp_ready) begin
          count_fill_stalls++;
        end
      end
      fill_fire = fill_rsp_valid && fill_rsp_ready;
      if (fill_fire) begin
        automatic int id = fill_current.id;
        phase[id] = PHASE_CLOSED;
        stage_busy[bank_of_line(entry_line[id])] = 1'b1;
        done_cycle[id] = -1;
        fill_current_valid = 1'b0;
        count_errors += int'(entry_error[id]);
      end

      // Fill handed to a bank
      for (int b = 0; b < Banks; b++) begin
        if (fill_valid[b] && fill_ready[b]) begin
          automatic int id = int'(fill[b].mshr_id);
          if (phase[id] != PHASE_CLOSED || done_cycle[id] != -1) begin
            fail($sformatf("bank %0d fill for MSHR %0d not expected", b, id));
          end
          if (fill[b].error != entry_error[id]) begin
            fail($sformatf(
                 "bank %0d fill for MSHR %0d has error flag %0d, expected %0d",
                 b,
                 id,
                 fill[b].error,
                 entry_error[id]
                 ));
          end
          count_error_fills_handed += int'(entry_error[id]);
          if (bank_of_line(
                  entry_line[id]
              ) != b || fill[b].line != entry_line[id] || fill[b].set !=
                  {entry_alias[id], entry_line[id][5:2]} || fill[b].data != entry_data[id]) begin
            fail($sformatf("bank %0d fill for MSHR %0d has wrong bank, line, set or data", b, id));
          end
          bank_busy[b] = 1'b1;
          bank_done_at[b] = cycle + 1 + longint'($urandom_range(3, 0));
        end
        if (fill_done[b]) begin
          for (int i = 0; i < Entries; i++) begin
            if (phase[i] == PHASE_CLOSED && done_cycle[i] == -1 && bank_of_line(
                    entry_line[i]
                ) == b) begin
              done_cycle[i] = cycle;
              phase[i] = PHASE_DONE;
            end
          end
          bank_busy[b] = 1'b0;
        end
      end

      expect_requests();

      // Wake-ups free the MSHR at the end of the cycle
      for (int b = 0; b < Banks; b++) begin
        if (wake_valid[b]) begin
          automatic int id = int'(wake[b].mshr_id);
          bit ready_to_wake;
          ready_to_wake = phase[id] == PHASE_DONE;
          if (!ready_to_wake || wake[b].error != entry_error[id]) begin
            fail($sformatf("bank %0d wakes MSHR %0d before its fill is done", b, id));
          end
          if (bank_of_line(entry_line[id]) != b) begin
            fail($sformatf("MSHR %0d woken on bank %0d", id, b));
          end
          if (last_answer[id] >= cycle) begin
            fail($sformatf("MSHR %0d woken in the cycle of an answer naming it", id));
          end
          if (cycle - done_cycle[id] > WakeBound) begin
            fail($sformatf("MSHR %0d woken %0d cycles after its fill", id, cycle - done_cycle[id]));
          end
          phase[id] = PHASE_FREE;
          last_wake = cycle;
          count_wakes++;
          foreach (full_answer[i]) begin
            if (full_deadline[i] == -1) begin
              full_deadline[i] = cycle + FreedBound;
            end
          end
        end
      end
      for (int i = 0; i < Entries; i++) begin
        if (phase[i] == PHASE_DONE && cycle - done_cycle[i] > WakeBound) begin
          fail($sformatf("MSHR %0d not woken after its fill", i));
        end
        if (phase[i] == PHASE_QUERY && cycle - alloc_cycle[i] > ReadBound) begin
          fail($sformatf("MSHR %0d never sent its READ", i));
        end
      end

      // A refused load hears of every MSHR freed after its request
      if (mshr_freed) begin
        if (cycle - last_wake > FreedBound) begin
          fail("mshr_freed_o without a recent wake");
        end
        while (full_answer.size() != 0 && full_answer[0] < cycle) begin
          void'(full_answer.pop_front());
          void'(full_deadline.pop_front());
        end
      end
      foreach (full_deadline[i]) begin
        if (full_deadline[i] != -1 && cycle > full_deadline[i]) begin
          fail("MISS_FULL answer never followed by mshr_freed_o");
        end
      end
    end
  end

  // L2 side: READ ready and fill responses in any order
  always @(negedge clk) begin
    read_ready <= rst_n && ($urandom_range(99, 0) < read_ready_percent);
    if (!fill_current_valid && l2_enable) begin
      automatic int due[$];
      foreach (l2_pending[i]) begin
        if (l2_pending[i].due <= cycle) begin
          due.push_back(i);
        end
      end
      if (due.size() != 0) begin
        automatic int pick = due[$urandom_range(due.size()-1, 0)];
        fill_current = l2_pending[pick];
        fill_current_valid = 1'b1;
        l2_pending.delete(pick);
      end
    end
    fill_rsp_valid <= rst_n && fill_current_valid;
    fill_rsp.op <= L2_FILL;
    fill_rsp.mshr_id <= mshr_id_t'(fill_current.id);
    fill_rsp.line <= '0;
    fill_rsp.alias_bits <= '0;
    fill_rsp.data <= fill_current.data;
    fill_rsp.error <= fill_current.error;
  end

  // Banks: take a fill, report it written a few cycles later
  for (genvar b = 0; b < Banks; b++) begin : g_bank
    always @(negedge clk) begin
      fill_ready[b] <= rst_n && !bank_busy[b] && ($urandom_range(99, 0) < bank_ready_percent);
      fill_done[b]  <= rst_n && bank_busy[b] && (bank_done_at[b] <= cycle);
    end
  end

  // Drain: stores arrive on lines and leave some cycles after a query
  always @(negedge clk) begin
    for (int i = 0; i < HoldSlots; i++) begin
      if (i == 0 && manual_hold) begin
        hold_valid[i] <= 1'b1;
        hold_line[i]  <= manual_line;
        hold_release[i] = manual_release;
        manual_hold = 1'b0;
      end else if (hold_valid[i] && hold_release[i] >= 0 && hold_release[i] <= cycle) begin
        hold_valid[i] <= 1'b0;
      end else if (hold_valid[i] && hold_release[i] < 0 && read_query_valid &&
                   read_query_line == hold_line[i]) begin
        hold_release[i] = cycle + longint'($urandom_range(15, 1));
      end else if (!hold_valid[i] && $urandom_range(999, 0) < hold_percent) begin
        hold_valid[i] <= 1'b1;
        hold_line[i]  <= pool_line($urandom_range(pool_size - 1, 0));
        hold_release[i] = ($urandom_range(3, 0) == 0) ? cycle + 40 : -1;
      end
    end
  end

  // Atomics: start a block once no MSHR is open for the line, as the AMO does before its
  // invalidation, and end it some cycles later
  always @(negedge clk) begin
    if (!rst_n) begin
      block_valid <= 1'b0;
      block_wanted = 1'b0;
      block_start  = 1'b0;
    end else if (block_start) begin
      block_valid <= 1'b1;
      block_line  <= amo_query_line;
      block_end = cycle + longint'($urandom_range(80, 10));
      block_start = 1'b0;
      block_wanted = 1'b0;
      count_blocks++;
    end else if (block_valid && cycle >= block_end) begin
      block_valid <= 1'b0;
    end else if (!block_valid && !block_wanted && $urandom_range(999, 0) < block_percent) begin
      block_wanted = 1'b1;
      amo_query_line <= pool_line($urandom_range(pool_size - 1, 0));
    end
  end

  // Request stimulus
  int pool_size;
  line_t pool_base;

  function automatic line_t pool_line(int index);
    return pool_base + line_t'(index * 5);
  endfunction

  function automatic csl_miss_req_t make_miss(line_t line);
    csl_miss_req_t m;
    m.lq_id = lq_id_t'($urandom);
    m.line = line;
    m.alias_bits = line[13:12];
    return m;
  endfunction

  task automatic idle_requests();
    miss_valid <= '0;
  endtask

  task automatic request(logic [Ports-1:0] valid, line_t l0, line_t l1, line_t l2, line_t l3);
    @(negedge clk);
    miss_valid  <= valid;
    miss_req[0] <= make_miss(l0);
    miss_req[1] <= make_miss(l1);
    miss_req[2] <= make_miss(l2);
    miss_req[3] <= make_miss(l3);
    @(negedge clk);
    miss_valid <= '0;
  endtask

  task automatic expect_status(int port, miss_status_e status, string what);
    @(posedge clk);
    if (miss_rsp[port].status != status) begin
      fail($sformatf(
           "%s: port %0d got %s, expected %s",
           what,
           port,
           miss_rsp[port].status.name(),
           status.name()
           ));
    end
  endtask

  task automatic settle(int limit);
    int waited = 0;
    l2_enable = 1'b1;
    read_ready_percent = 100;
    bank_ready_percent = 100;
    hold_percent = 0;
    block_percent = 0;
    wait_cycles(3);
    while (free_entries() != Entries || l2_pending.size() != 0 || fill_current_valid) begin
      @(negedge clk);
      if (++waited > limit) begin
        fail("MSHRs did not drain");
      end
    end
    wait_cycles(4);
  endtask

  task automatic wait_cycles(int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic reset_dut(int cycles);
    @(negedge clk);
    rst_n <= 1'b0;
    idle_requests();
    repeat (cycles) @(negedge clk);
    rst_n <= 1'b1;
  endtask

  function automatic void defaults();
    read_ready_percent = 100;
    bank_ready_percent = 100;
    error_percent = 0;
    latency_min = 4;
    latency_max = 12;
    hold_percent = 0;
    block_percent = 0;
    l2_enable = 1'b1;
  endfunction

  // Directed: merges in one cycle and later
  task automatic test_merge();
    line_t a = 50'h1000;
    line_t b = 50'h2001;
    $display("test merge: four ports on one line");
    defaults();
    l2_enable = 1'b0;
    request(4'b1111, a, a, a, a);
    @(negedge clk);
    $display("test merge: two pairs in one cycle, then a later merge");
    request(4'b1111, b, b, b + 4, b + 4);
    request(4'b0001, a, '0, '0, '0);
    expect_status(0, MISS_MERGED, "later merge");
    settle(300);
  endtask

  // Directed: every MSHR busy
  task automatic test_full();
    $display("test full: 16 lines with the L2 stalled, then four more");
    defaults();
    read_ready_percent = 0;
    for (int i = 0; i < Entries; i += Ports) begin
      request(4'b1111, 50'h3000 + line_t'(i), 50'h3001 + line_t'(i), 50'h3002 + line_t'(i),
              50'h3003 + line_t'(i));
    end
    request(4'b1111, 50'h4000, 50'h4001, 50'h3000, 50'h4000);
    expect_status(0, MISS_FULL, "full");
    if (miss_rsp[2].status != MISS_MERGED) begin
      fail("open MSHR refused a merge while full");
    end
    wait_cycles(20);
    settle(600);
  endtask

  // Directed: a held line delays its READ
  task automatic test_held();
    line_t a = 50'h5004;
    int waited = 0;
    $display("test held: READ waits for the drain");
    defaults();
    manual_line = a;
    manual_release = cycle + 62;
    manual_hold = 1'b1;
    @(negedge clk);
    request(4'b0100, '0, '0, a, '0);
    while (find_line(
        a
    ) < 0 || phase[find_line(
        a
    )] == PHASE_QUERY) begin
      @(negedge clk);
      waited++;
    end
    $display("  READ sent %0d cycles after the miss", waited);
    if (waited < 50) begin
      fail("READ did not wait for the drain");
    end
    settle(300);
  endtask

  // Directed: two fills for one bank against a slow bank
  task automatic test_fill_backpressure();
    $display("test fill backpressure: two fills for bank 1");
    defaults();
    bank_ready_percent = 0;
    latency_min = 2;
    latency_max = 2;
    request(4'b0011, 50'h6001, 50'h6005, '0, '0);
    wait_cycles(30);
    if (count_fill_stalls == 0) begin
      fail("second fill was never held back");
    end
    settle(300);
  endtask

  // Directed: a fill with the error flag
  task automatic test_error();
    $display("test error: fill with the error flag");
    defaults();
    error_percent = 100;
    request(4'b1001, 50'h7002, '0, '0, 50'h7002);
    settle(300);
    if (count_errors == 0) begin
      fail("no error fill seen");
    end
    $display("  %0d error fills handed to their bank", count_error_fills_handed);
    if (count_error_fills_handed != count_errors) begin
      fail("an error fill did not reach its bank, so stores held for it would never be released");
    end
  endtask

  // Directed: misses on one line every cycle around its fill
  task automatic test_wake_order();
    line_t a = 50'h8003;
    $display("test wake order: a miss every cycle while the fill arrives");
    defaults();
    latency_min = 6;
    latency_max = 6;
    @(negedge clk);
    for (int n = 0; n < 40; n++) begin
      miss_valid  <= 4'b1000;
      miss_req[3] <= make_miss(a);
      @(negedge clk);
    end
    idle_requests();
    settle(300);
  endtask

  // Directed: READs of other lines pass a READ that an AMO blocks
  task automatic test_amo_block();
    line_t a = 50'h9002;
    line_t b = 50'h9006;
    int waited = 0;
    $display("test AMO block: a READ of another line passes the blocked one");
    defaults();
    wait_cycles(2);
    amo_query_line <= a;
    block_wanted = 1'b1;
    while (!block_valid) begin
      @(negedge clk);
    end
    block_end = cycle + 1000;
    request(4'b0001, a, '0, '0, '0);
    request(4'b0010, '0, b, '0, '0);
    while (find_line(
        b
    ) < 0 || phase[find_line(
        b
    )] == PHASE_QUERY) begin
      @(negedge clk);
      if (++waited > 8) begin
        fail("READ of another line waited behind the blocked line");
      end
    end
    $display("  other line sent %0d cycles after its miss", waited);
    if (find_line(a) < 0 || phase[find_line(a)] != PHASE_QUERY) begin
      fail("blocked line left its MSHR");
    end
    block_end = cycle + 30;
    while (block_valid) begin
      @(negedge clk);
    end
    waited = 0;
    while (phase[find_line(
        a
    )] == PHASE_QUERY) begin
      @(negedge clk);
      if (++waited > 8) begin
        fail("READ of the blocked line not sent after the block ended");
      end
    end
    settle(300);
  endtask

  // Random traffic
  task automatic random_phase(string name, int cycles, int miss_percent, int lines);
    $display("test random %s: %0d cycles", name, cycles);
    pool_size = lines;
    for (int n = 0; n < cycles; n++) begin
      @(negedge clk);
      for (int p = 0; p < Ports; p++) begin
        miss_valid[p] <= $urandom_range(99, 0) < miss_percent;
        miss_req[p]   <= make_miss(pool_line($urandom_range(lines - 1, 0)));
      end
    end
    idle_requests();
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    trace = $test$plusargs("trace");
    $display("mshr testbench, seed %0d", seed);
    cycle = 0;
    pool_size = 8;
    pool_base = 50'h10000;
    manual_hold = 1'b0;
    amo_query_line = '0;
    miss_req = '0;
    fill_current_valid = 1'b0;
    defaults();
    idle_requests();
    #1 rst_n = 1'b0;
    reset_dut(4);
    wait_cycles(2);

    test_merge();
    test_full();
    test_held();
    test_fill_backpressure();
    test_error();
    test_wake_order();
    test_amo_block();

    defaults();
    error_percent = 5;
    latency_max = 40;
    hold_percent = 20;
    block_percent = 20;
    read_ready_percent = 70;
    bank_ready_percent = 60;
    random_phase("busy", 5000, 30, 24);
    random_phase("few lines", 3000, 40, 6);
    read_ready_percent = 20;
    latency_max = 80;
    random_phase("full", 4000, 40, 60);
    settle(3000);

    $display("test reset: in mid-traffic, miss in the first cycle after");
    defaults();
    error_percent = 5;
    hold_percent  = 20;
    random_phase("before reset", 300, 40, 24);
    reset_dut(3);
    miss_valid  <= 4'b0001;
    miss_req[0] <= make_miss(pool_line(1));
    random_phase("after reset", 3000, 30, 24);
    settle(3000);

    $display("allocated %0d, merged in one cycle %0d, merged later %0d, full %0d, retry %0d",
             count_allocated, count_merged_same, count_merged_later, count_full, count_retry);
    $display("held READs %0d, fill stalls %0d, error fills %0d, wakes %0d", count_held_reads,
             count_fill_stalls, count_errors, count_wakes);
    $display("AMO blocks %0d, READs sent while a block held %0d", count_blocks,
             count_reads_past_block);
    if (count_merged_same == 0 || count_merged_later == 0 || count_full == 0 ||
        count_retry == 0 || count_held_reads == 0 || count_fill_stalls == 0 ||
        count_blocks == 0 || count_reads_past_block == 0) begin
      fail("a case was never exercised");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
