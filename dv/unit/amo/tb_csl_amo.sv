// Atomics unit testbench

`timescale 1ns / 1ps

module tb_csl_amo;
  import csl_pkg::*;

  localparam csl_cfg_t Cfg = CslCfgA;
  localparam int Slices = SLICES;
  localparam int Records = 8;
  localparam int AliasCount = 4;
  localparam int Watchdog = 3000;
  localparam int LineCount = 4;

  // Program µop and its scenario
  typedef struct {
    mem_op_e   op;
    mem_size_e size;
    bit        aq;
    bit        rl;
    amo_op_e   amo_op;
    bit [3:0]  pred;
    bit [3:0]  succ;
    va_t       va;
    pa_t       pa;
    bit [63:0] data;
    bit        split;
    bit        tlb_miss;
    bit        fault;
  } prog_t;

  // µop in flight, in program order
  typedef struct {
    int        prog;
    bit        wrong;
    prog_t     p;
    rob_id_t   rob;
    lq_id_t    lq;
    sq_id_t    sq;
    longint    issue_at;
    bit        issued;
    bit        e4_due;
    bit        unit_due;
    longint    unit_at;
    bit        unit_sent;
    bit        retry_issue;
    longint    ok_cycle;
    bit [63:0] ok_data;
    bit        go_sent;
    longint    go_cycle;
    longint    go_at;
    bit        completed;
    bit        barrier_seen;
    int        invals;
    bit        amo_sent;
    bit        write_sent;
    bit        done_seen;
    bit        sc_result;
    bit        rsp_seen;
  } flight_t;

  // Store of the STB2 model
  typedef struct {
    sq_id_t sq;
    bit     sc;
    bit     committed;
    bit     left;
    bit     acked;
    longint leave_at;
    longint ack_at;
  } store_t;

  // Interface signals
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic dispatch_valid;
  csl_dispatch_t dispatch;
  lq_id_t [DISPATCH_WIDTH-1:0] dispatch_lq_id;
  sq_id_t [DISPATCH_WIDTH-1:0] dispatch_sq_id;
  logic dispatch_ready;
  csl_e3_t [Slices-1:0] e3;
  csl_e4_t [Slices-1:0] e4;
  logic [Slices-1:0] load_ok;
  logic walk_done_valid;
  walk_id_t walk_done_id;
  csl_complete_slot_t [Slices-1:0] load_complete;
  logic [Slices-1:0] load_complete_taken;
  csl_complete_slot_t [Slices-1:0] store_complete;
  logic [Slices-1:0] store_complete_taken;
  logic [Slices-1:0] e3_amo;
  logic [Slices-1:0] issue_store;
  lq_id_t [Slices-1:0] issue_lq_id;
  sq_id_t [Slices-1:0] issue_sq_id;
  logic [Slices-1:0] issue_atomic;
  logic go;
  rob_id_t go_rob_id;
  logic flush_valid;
  csl_flush_t flush;
  sq_id_t visible_sq_id;
  logic drain_acked;
  logic write_ack;
  logic write_ack_taken;
  logic barrier_valid;
  logic barrier_ready;
  line_t mshr_query_line;
  logic mshr_line_open;
  logic read_block_valid;
  line_t read_block_line;
  logic probe_ack;
  line_t probe_ack_line;
  logic ack_hold;
  line_t ack_hold_line;
  logic [Slices-1:0] fill_seen;
  logic [Slices-1:0][SET_W-1:0] fill_set;
  logic inval_valid;
  logic inval_ready;
  csl_probe_t inval;
  logic inval_done;
  logic snoop_valid;
  line_t snoop_line;
  logic order_hold_valid;
  lq_id_t order_hold_lq_id;
  logic l2_req_valid;
  logic l2_req_ready;
  csl_l2_req_t l2_req;
  logic amo_rsp_valid;
  csl_l2_rsp_t amo_rsp;
  logic sc_done_valid;
  sq_id_t sc_done_sq_id;
  logic sc_done_success;
  logic redispatch_valid;
  logic redispatch_ready;
  csl_redispatch_t redispatch;
  logic complete_valid;
  logic complete_ready;
  csl_complete_slot_t complete;

  // The issue ports carry identifiers only, never an accepted µop that goes on to E3, so no
  // issued AMO is lost to a flush here
  localparam logic [Slices-1:0] IssueReady = '0;

  csl_amo #(
      .Cfg(Cfg)
  ) dut (
      .clk_i                 (clk),
      .rst_ni                (rst_n),
      .dispatch_valid_i      (dispatch_valid && dispatch_ready),
      .dispatch_i            (dispatch),
      .dispatch_lq_id_i      (dispatch_lq_id),
      .dispatch_sq_id_i      (dispatch_sq_id),
      .dispatch_ready_o      (dispatch_ready),
      .e3_i                  (e3),
      .e4_i                  (e4),
      .load_ok_i             (load_ok),
      .walk_done_valid_i     (walk_done_valid),
      .walk_done_id_i        (walk_done_id),
      .load_complete_i       (load_complete),
      .load_complete_taken_o (load_complete_taken),
      .store_complete_i      (store_complete),
      .store_complete_taken_o(store_complete_taken),
      .e3_amo_o              (e3_amo),
      .issue_store_i         (issue_store),
      .issue_ready_i         (IssueReady),
      .issue_lq_id_i         (issue_lq_id),
      .issue_sq_id_i         (issue_sq_id),
      .issue_atomic_o        (issue_atomic),
      .go_i                  (go),
      .go_rob_id_i           (go_rob_id),
      .flush_valid_i         (flush_valid),
      .flush_i               (flush),
      .visible_sq_id_i       (visible_sq_id),
      .drain_acked_i         (drain_acked),
      .write_ack_i           (write_ack),
      .write_ack_taken_o     (write_ack_taken),
      .barrier_valid_o       (barrier_valid),
      .barrier_ready_i       (barrier_ready),
      .mshr_query_line_o     (mshr_query_line),
      .mshr_line_open_i      (mshr_line_open),
      .read_block_valid_o    (read_block_valid),
      .read_block_line_o     (read_block_line),
      .probe_ack_i           (probe_ack),
      .probe_ack_line_i      (probe_ack_line),
      .ack_hold_o            (ack_hold),
      .ack_hold_line_o       (ack_hold_line),
      .fill_seen_i           (fill_seen),
      .fill_set_i            (fill_set),
      .inval_valid_o         (inval_valid),
      .inval_ready_i         (inval_ready),
      .inval_o               (inval),
      .inval_done_i          (inval_done),
      .snoop_valid_o         (snoop_valid),
      .snoop_line_o          (snoop_line),
      .order_hold_valid_o    (order_hold_valid),
      .order_hold_lq_id_o    (order_hold_lq_id),
      .l2_req_valid_o        (l2_req_valid),
      .l2_req_ready_i        (l2_req_ready),
      .l2_req_o              (l2_req),
      .amo_rsp_valid_i       (amo_rsp_valid),
      .amo_rsp_i             (amo_rsp),
      .sc_done_valid_o       (sc_done_valid),
      .sc_done_sq_id_o       (sc_done_sq_id),
      .sc_done_success_o     (sc_done_success),
      .redispatch_valid_o    (redispatch_valid),
      .redispatch_ready_i    (redispatch_ready),
      .redispatch_o          (redispatch),
      .redispatch_taken_i    (redispatch_valid && redispatch_ready),
      .port_redispatch_i     (redispatch),
      .complete_valid_o      (complete_valid),
      .complete_ready_i      (complete_ready),
      .complete_o            (complete),
      .bank_map_i            (MAP_FULL)
  );

  always #5 clk = ~clk;

  // Program and core state
  prog_t program_q[$];
  flight_t fl[$];
  store_t stores[$];
  int next_prog;
  lq_id_t next_lq;
  sq_id_t next_sq;
  rob_id_t next_rob;
  longint cycle;
  longint last_progress;
  int seed;
  int phase;
  int program_length;

  // Pending dispatch group
  int group_count;
  flight_t group[DISPATCH_WIDTH];

  // Memory and environment models
  bit [63:0] memory[pa_t];
  line_t lines[LineCount];
  bit line_open[line_t];
  longint line_close_at[line_t];
  bit line_open_prev;
  longint amo_rsp_at;
  bit amo_rsp_pending;
  bit amo_rsp_error;
  bit [63:0] amo_old;
  pa_t amo_pa;
  mem_size_e amo_size;
  longint write_ack_at[$];
  longint inval_done_at;
  bit inval_busy;
  longint walk_at[$];
  walk_id_t walk_ids[$];
  bit block_seen;

  // Reservation as the specification keeps it
  bit resv_valid;
  line_t resv_line;
  logic [SLICE_W-1:0] resv_bank;
  logic [SET_W-1:0] resv_set;
  longint resv_go;
  longint resv_done;

  // Probe acknowledgements and fills, for the reservation windows
  longint probe_log_cycle[$];
  line_t probe_log_line[$];
  longint fill_log_cycle[$];
  int fill_log_where[$];

  // Flush decided in one cycle and driven in the next
  rob_id_t flush_rob;
  int flush_restart;
  sq_id_t stb2_tail;
  int stale_quiet;

  // Kept fence records after a flush
  rob_id_t stale_rob[$];

  // Counters
  int n_complete[7];
  int n_sc_success;
  int n_sc_fail;
  int n_exceptions;
  int n_redispatch;
  int n_flushes;
  int n_ties;
  int n_amo;
  int n_order_checks;
  int n_issue_matches;
  int errors;

  function automatic void fail(string what);
    $display("FAIL cycle %0d: %s", cycle, what);
    for (int e = 0; e < Records; e++) begin
      $display("  record %0d in %0d live %0d op %s rob %0d lq %h sq %h", e,
               dut.u_queue.in_queue[e], dut.u_queue.record_q[e].live,
               dut.u_queue.record_q[e].op.name(), dut.u_queue.record_q[e].rob_id,
               dut.u_queue.record_q[e].lq_id, dut.u_queue.record_q[e].sq_id);
    end
    foreach (fl[i])
    $display(
        "  flight %0d %s rob %0d lq %h sq %h wrong %0d",
        i,
        fl[i].p.op.name(),
        fl[i].rob,
        fl[i].lq,
        fl[i].sq,
        fl[i].wrong
    );
    errors++;
    if (errors > 5) $fatal(1, "atomics testbench mismatch");
  endfunction

  function automatic prog_t blank_prog();
    prog_t p;
    p.op = MEM_LOAD;
    p.size = SIZE_W;
    p.aq = 1'b0;
    p.rl = 1'b0;
    p.amo_op = AMO_SWAP;
    p.pred = '0;
    p.succ = '0;
    p.va = '0;
    p.pa = '0;
    p.data = '0;
    p.split = 1'b0;
    p.tlb_miss = 1'b0;
    p.fault = 1'b0;
    return p;
  endfunction

  function automatic flight_t blank_flight();
    flight_t f;
    f.prog = 0;
    f.wrong = 1'b0;
    f.p = blank_prog();
    f.rob = '0;
    f.lq = '0;
    f.sq = '0;
    f.issue_at = 0;
    f.issued = 1'b0;
    f.e4_due = 1'b0;
    f.unit_due = 1'b0;
    f.unit_at = 0;
    f.unit_sent = 1'b0;
    f.retry_issue = 1'b0;
    f.ok_cycle = -1;
    f.ok_data = '0;
    f.go_sent = 1'b0;
    f.go_cycle = -1;
    f.go_at = 0;
    f.completed = 1'b0;
    f.barrier_seen = 1'b0;
    f.invals = 0;
    f.amo_sent = 1'b0;
    f.write_sent = 1'b0;
    f.done_seen = 1'b0;
    f.sc_result = 1'b0;
    f.rsp_seen = 1'b0;
    return f;
  endfunction

  function automatic bit [63:0] mem_read(pa_t pa);
    pa_t key = {pa[PA_W-1:3], 3'b000};
    if (!memory.exists(key)) begin
      memory[key] = {pa[31:0] ^ 32'h5a5a_1234, pa[31:0] * 32'd2654435761};
    end
    return memory[key];
  endfunction

  function automatic void mem_write(pa_t pa, bit [7:0] mask, bit [63:0] data);
    pa_t key = {pa[PA_W-1:3], 3'b000};
    bit [63:0] word = mem_read(pa);
    for (int b = 0; b < 8; b++) begin
      if (mask[b]) word[b*8+:8] = data[b*8+:8];
    end
    memory[key] = word;
  endfunction

  function automatic bit [63:0] sext(bit [63:0] raw, mem_size_e size);
    return (size == SIZE_W) ? {{32{raw[31]}}, raw[31:0]} : raw;
  endfunction

  // Result of an AMO on the old and operand values
  function automatic bit [63:0] amo_apply(amo_op_e op, mem_size_e size, bit [63:0] old,
                                          bit [63:0] operand);
    bit [63:0] a = sext(old, size);
    bit [63:0] b = sext(operand, size);
    bit [63:0] r;
    case (op)
      AMO_SWAP: r = b;
      AMO_ADD:  r = a + b;
      AMO_XOR:  r = a ^ b;
      AMO_AND:  r = a & b;
      AMO_OR:   r = a | b;
      AMO_MIN:  r = ($signed(a) < $signed(b)) ? a : b;
      AMO_MAX:  r = ($signed(a) > $signed(b)) ? a : b;
      AMO_MINU: r = (size == SIZE_W) ? ((a[31:0] < b[31:0]) ? a : b) : ((a < b) ? a : b);
      default:  r = (size == SIZE_W) ? ((a[31:0] > b[31:0]) ? a : b) : ((a > b) ? a : b);
    endcase
    return r;
  endfunction

  function automatic bit is_atomic(mem_op_e op);
    return op inside {MEM_LR, MEM_SC, MEM_AMO, MEM_FENCE, MEM_FENCE_TSO};
  endfunction

  function automatic bit lq_op(mem_op_e op);
    return op inside {MEM_LOAD, MEM_LR, MEM_AMO};
  endfunction

  function automatic bit sq_op(mem_op_e op);
    return op inside {MEM_STORE, MEM_SC};
  endfunction

  function automatic bit holds_order(prog_t p);
    return (p.op inside {MEM_FENCE, MEM_FENCE_TSO, MEM_AMO}) ||
        ((p.op inside {MEM_LR, MEM_SC}) && p.aq);
  endfunction

  function automatic bit misaligned(prog_t p);
    return p.split || ((p.size == SIZE_D) ? (p.va[2:0] != 0) : (p.va[1:0] != 0));
  endfunction

  function automatic bit write_then_read(prog_t p);
    return (p.op == MEM_FENCE) && (p.pred[FENCE_W] || p.pred[FENCE_O]) &&
        (p.succ[FENCE_R] || p.succ[FENCE_I]);
  endfunction

  function automatic int find_rob(rob_id_t rob);
    foreach (fl[i]) if (fl[i].rob == rob) return i;
    return -1;
  endfunction

  // Random program of loads, stores, atomics and fences
  function automatic prog_t random_uop();
    prog_t p;
    int kind = $urandom_range(99);
    int line_pick = $urandom_range(LineCount - 1);
    p = blank_prog();
    if (kind < 25) p.op = MEM_LOAD;
    else if (kind < 45) p.op = MEM_STORE;
    else if (kind < 58) p.op = MEM_LR;
    else if (kind < 70) p.op = MEM_SC;
    else if (kind < 84) p.op = MEM_AMO;
    else if (kind < 95) p.op = MEM_FENCE;
    else p.op = MEM_FENCE_TSO;
    p.size = $urandom_range(1) ? SIZE_D : SIZE_W;
    p.aq = ($urandom_range(3) == 0);
    p.rl = ($urandom_range(3) == 0);
    p.amo_op = amo_op_e'($urandom_range(8));
    p.pred = 4'($urandom_range(15));
    p.succ = 4'($urandom_range(15));
    p.pa = {lines[line_pick], 6'($urandom_range(63))};
    p.pa[2:0] = 3'b000;
    if (p.size == SIZE_W && $urandom_range(1)) p.pa[2] = 1'b1;
    p.va = {8'h00, p.pa};
    p.va[13:12] = 2'($urandom_range(3));
    p.data = {$urandom, $urandom};
    // Misaligned, split, missing and faulting cases
    if ($urandom_range(19) == 0 && p.op inside {MEM_LR, MEM_SC, MEM_AMO}) begin
      if ($urandom_range(1)) begin
        p.va[2:0] = (p.size == SIZE_D) ? 3'd4 : 3'd2;
      end else begin
        p.size = SIZE_D;
        p.va[2:0] = 3'd6;
        p.split = 1'b1;
      end
    end
    if (p.op inside {MEM_LR, MEM_SC, MEM_AMO}) begin
      p.tlb_miss = ($urandom_range(9) == 0);
      p.fault = ($urandom_range(24) == 0);
    end
    return p;
  endfunction

  // Build the next dispatch group, wrong-path blocks included
  function automatic void build_group();
    int want = $urandom_range(1, DISPATCH_WIDTH);
    bit wrong = ($urandom_range(11) == 0) && (phase == 0);
    group_count = 0;
    for (int k = 0; k < want; k++) begin
      flight_t f;
      if (!wrong && next_prog >= program_q.size()) break;
      f = blank_flight();
      f.wrong = wrong;
      if (wrong) begin
        f.prog = -1;
        f.p = random_uop();
        if (k == 0 && $urandom_range(1)) f.p.op = MEM_FENCE;
        f.p.fault   = 1'b0;
        f.p.split   = 1'b0;
        f.p.pa[2:0] = 3'b000;
        f.p.va[2:0] = 3'b000;
      end else begin
        f.prog = next_prog;
        f.p = program_q[next_prog];
        next_prog++;
      end
      f.rob = next_rob;
      next_rob = rob_id_t'(next_rob + 1);
      if (lq_op(f.p.op)) begin
        f.lq = next_lq;
        f.sq = next_sq;
        next_lq = lq_inc(next_lq, Cfg.lq_entries);
      end else if (sq_op(f.p.op)) begin
        f.lq = next_lq;
        f.sq = next_sq;
        next_sq = sq_inc(next_sq, Cfg.stb2_entries);
      end else begin
        f.lq = next_lq;
        f.sq = next_sq;
      end
      f.issue_at = cycle + $urandom_range(1, 30);
      f.ok_cycle = -1;
      f.go_cycle = -1;
      group[group_count] = f;
      group_count++;
    end
  endfunction

  // Remove the µop with the given ROB id and every younger one
  function automatic void do_flush(rob_id_t rob, int restart);
    int keep = find_rob(rob);
    lq_id_t lq;
    sq_id_t sq;
    if (keep < 0) begin
      fail("flush of a µop that is not in flight");
      return;
    end
    lq = fl[keep].lq;
    sq = fl[keep].sq;
    // A removed fence with the flush identifiers stays as a kept record
    for (int i = keep; i < fl.size(); i++) begin
      if ((fl[i].p.op inside {MEM_FENCE, MEM_FENCE_TSO}) && fl[i].lq == lq && fl[i].sq == sq) begin
        stale_rob.push_back(fl[i].rob);
        n_ties++;
      end
    end
    while (fl.size() > keep) void'(fl.pop_back());
    while (stores.size() > 0 && !stores[$].committed && !sq_older(
        stores[$].sq, sq
    )) begin
      void'(stores.pop_back());
    end
    next_lq = lq;
    next_sq = sq;
    stb2_tail = sq;
    next_rob = rob;
    next_prog = restart;
    group_count = 0;
    n_flushes++;
  endfunction

  // Decide a flush from the µop at index i, driven in the next cycle
  function automatic void plan_flush(int i, int restart);
    next_flush = 1'b1;
    next_flush_ids.lq_id = fl[i].lq;
    next_flush_ids.sq_id = fl[i].sq;
    flush_rob = fl[i].rob;
    flush_restart = restart;
  endfunction

  // A probe or fill that breaks a reservation within a window of cycles
  function automatic bit killed_between(line_t line, logic [SLICE_W-1:0] bank,
                                        logic [SET_W-1:0] set, longint first, longint last);
    foreach (probe_log_cycle[i]) begin
      if (probe_log_line[i] == line && probe_log_cycle[i] >= first && probe_log_cycle[i] <= last) begin
        return 1'b1;
      end
    end
    foreach (fill_log_cycle[i]) begin
      if (fill_log_where[i] == {bank, set} && fill_log_cycle[i] >= first &&
          fill_log_cycle[i] <= last) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic bit probed_between(line_t line, longint first, longint last);
    foreach (probe_log_cycle[i]) begin
      if (probe_log_line[i] == line && probe_log_cycle[i] >= first && probe_log_cycle[i] <= last) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Expected bound of the squash hook
  function automatic bit expected_hold(output lq_id_t bound);
    // A successful SC holds younger loads until it completes
    if (fl.size() > 0 && fl[0].p.op == MEM_SC && fl[0].sc_result && !fl[0].completed) begin
      bound = fl[0].lq;
      return 1'b1;
    end
    foreach (fl[i]) begin
      if (holds_order(fl[i].p) && !fl[i].completed) begin
        bound = (fl[i].p.op inside {MEM_LR, MEM_AMO}) ? lq_inc(fl[i].lq, Cfg.lq_entries) : fl[i].lq;
        return 1'b1;
      end
    end
    bound = '0;
    return 1'b0;
  endfunction

  function automatic bit older_stores_acked(sq_id_t boundary);
    foreach (stores[i]) begin
      if (sq_older(stores[i].sq, boundary) && !stores[i].acked) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Environment state between the edges
  logic next_go;
  rob_id_t next_go_rob;
  logic next_flush;
  csl_flush_t next_flush_ids;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("amo: seed %0d", seed);
    for (int i = 0; i < LineCount; i++) lines[i] = line_t'({$urandom, $urandom}) | line_t'(i);

    // Directed program first, then a random one
    program_length = 0;
    begin
      prog_t p;
      // LR then SC to the same line, FENCE rw,rw, AMO add on another line
      p = blank_prog();
      p.op = MEM_STORE;
      program_q.push_back(p);
      p.op   = MEM_LR;
      p.size = SIZE_W;
      p.pa   = {lines[0], 6'h10};
      p.va   = {8'h00, p.pa};
      program_q.push_back(p);
      p.op   = MEM_SC;
      p.data = 64'h0000_0000_1234_5678;
      program_q.push_back(p);
      p = blank_prog();
      p.op = MEM_FENCE;
      p.pred = 4'b0011;
      p.succ = 4'b0011;
      program_q.push_back(p);
      p.op = MEM_AMO;
      p.size = SIZE_D;
      p.amo_op = AMO_ADD;
      p.pa = {lines[1], 6'h08};
      p.va = {8'h00, p.pa};
      p.data = 64'd5;
      program_q.push_back(p);
      // SC without a reservation fails
      p.op   = MEM_SC;
      p.size = SIZE_W;
      p.pa   = {lines[2], 6'h04};
      p.va   = {8'h00, p.pa};
      program_q.push_back(p);
    end
    // Random µops, with LR and SC pairs on one address as in a retry loop
    for (int i = 0; i < 600; i++) begin
      prog_t p;
      p = random_uop();
      program_q.push_back(p);
      if (p.op == MEM_LR && !misaligned(p) && !p.fault && $urandom_range(1)) begin
        p.op   = MEM_SC;
        p.data = {$urandom, $urandom};
        p.aq   = ($urandom_range(3) == 0);
        p.rl   = ($urandom_range(3) == 0);
        program_q.push_back(p);
      end
    end
    $display("amo: %0d µops in the program", program_q.size());

    // Reset
    dispatch_valid = 1'b0;
    dispatch = '0;
    dispatch_lq_id = '0;
    dispatch_sq_id = '0;
    e3 = '0;
    e4 = '0;
    load_ok = '0;
    walk_done_valid = 1'b0;
    walk_done_id = '0;
    load_complete = '0;
    store_complete = '0;
    go = 1'b0;
    go_rob_id = '0;
    flush_valid = 1'b0;
    flush = '0;
    visible_sq_id = '0;
    drain_acked = 1'b1;
    write_ack = 1'b0;
    barrier_ready = 1'b0;
    mshr_line_open = 1'b0;
    probe_ack = 1'b0;
    probe_ack_line = '0;
    fill_seen = '0;
    fill_set = '0;
    inval_ready = 1'b0;
    inval_done = 1'b0;
    l2_req_ready = 1'b0;
    amo_rsp_valid = 1'b0;
    amo_rsp = '0;
    redispatch_ready = 1'b0;
    complete_ready = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    resv_go = -1;
    resv_done = -1;
    next_go = 1'b0;
    next_flush = 1'b0;

    forever begin
      @(negedge clk);
      cycle++;
      check_and_update();
      if (next_prog >= program_q.size() && fl.size() == 0 && group_count == 0) break;
      if (cycle - last_progress > Watchdog) begin
        $display("FAIL cycle %0d: no progress for %0d cycles, %0d in flight, head op %s", cycle,
                 Watchdog, fl.size(), fl.size() ? fl[0].p.op.name() : "none");
        $fatal(1, "atomics testbench watchdog");
      end
      @(posedge clk);
      #1 drive_inputs();
    end

    $display("amo: completions fence %0d fence.tso %0d lr %0d sc %0d amo %0d",
             n_complete[MEM_FENCE], n_complete[MEM_FENCE_TSO], n_complete[MEM_LR],
             n_complete[MEM_SC], n_complete[MEM_AMO]);
    $display("amo: sc success %0d fail %0d, exceptions %0d, redispatches %0d", n_sc_success,
             n_sc_fail, n_exceptions, n_redispatch);
    $display("amo: flushes %0d, kept fences %0d, squash bound checks %0d, issue matches %0d",
             n_flushes, n_ties, n_order_checks, n_issue_matches);
    if (errors != 0) $fatal(1, "atomics testbench found %0d errors", errors);
    if (n_sc_success == 0 || n_sc_fail == 0 || n_complete[MEM_AMO] == 0 || n_ties == 0 ||
        n_redispatch == 0 || n_exceptions == 0 || n_issue_matches == 0) begin
      $fatal(1, "atomics testbench missed a case it must reach");
    end
    $display("TEST PASSED");
    $finish;
  end

  // Sample outputs, check them against the model and advance the model
  task automatic check_and_update();
    lq_id_t bound;
    bit hold;
    int flush_from = fl.size();

    if (flush_valid) begin
      flush_from = find_rob(flush_rob);
      if (flush_from < 0) flush_from = fl.size();
    end

    // Issue match: a store with the identifiers of an SC or AMO in flight
    for (int b = 0; b < Slices; b++) begin
      bit expected = 1'b0;
      foreach (fl[i]) begin
        // A record leaves at its completion, except one that completes with an exception
        if (fl[i].p.op inside {MEM_SC, MEM_AMO} && fl[i].lq == issue_lq_id[b] &&
            fl[i].sq == issue_sq_id[b] &&
            (!fl[i].completed || misaligned(
                fl[i].p
            ) || fl[i].p.fault)) begin
          expected = issue_store[b];
        end
      end
      if (issue_atomic[b] != expected) begin
        fail($sformatf("issue match on slice %0d is %0b, expected %0b", b, issue_atomic[b], expected
             ));
      end
      if (expected) n_issue_matches++;
    end

    // Squash hook against the program order, unless a kept fence makes the bound open
    hold = expected_hold(bound);
    if (stale_quiet > 0) stale_quiet--;
    if (stale_rob.size() == 0 && stale_quiet == 0) begin
      n_order_checks++;
      if (order_hold_valid != hold || (hold && order_hold_lq_id != bound)) begin
        fail($sformatf(
             "squash bound %0d/%0h, expected %0d/%0h",
             order_hold_valid,
             order_hold_lq_id,
             hold,
             bound
             ));
      end
    end

    // Dispatch
    if (dispatch_valid && dispatch_ready) begin
      for (int k = 0; k < group_count; k++) begin
        foreach (stale_rob[i]) begin
          if (stale_rob[i] == group[k].rob) begin
            stale_rob.delete(i);
            break;
          end
        end
        fl.push_back(group[k]);
        if (sq_op(group[k].p.op)) begin
          store_t st = '{default: '0};
          st.sq = group[k].sq;
          st.sc = group[k].p.op == MEM_SC;
          stores.push_back(st);
          stb2_tail = sq_inc(group[k].sq, Cfg.stb2_entries);
        end
      end
      group_count   = 0;
      last_progress = cycle;
    end

    // Claims of completions and E3 results
    for (int k = 0; k < Slices; k++) begin
      if (load_complete[k].valid && !load_complete_taken[k]) begin
        int i = find_rob(load_complete[k].rob_id);
        fail($sformatf(
             "LR completion of ROB id %0d (index %0d of %0d, wrong %0d) not taken",
             load_complete[k].rob_id,
             i,
             fl.size(),
             (i >= 0) ? fl[i].wrong : 0
             ));
      end
      if (store_complete[k].valid && !store_complete_taken[k]) fail("SC completion not taken");
      if (e3[k].valid) begin
        int i = -1;
        foreach (fl[j]) begin
          if (fl[j].lq == e3[k].uop.lq_id && fl[j].sq == e3[k].uop.sq_id &&
              fl[j].p.op == MEM_AMO && e3[k].uop.kind == UOP_STORE) begin
            i = j;
          end
        end
        if (e3_amo[k] != (i >= 0)) fail("AMO claim of an E3 result");
      end else if (e3_amo[k]) fail("AMO claim without E3");
    end

    // Redispatch requests come only from a started LR or AMO at the head
    if (redispatch_valid && !flush_valid) begin
      int i = find_rob(redispatch.rob_id);
      if (i != 0 || !fl[0].go_sent) fail("redispatch names no started head");
      else if (fl[0].p.op == MEM_AMO && !fl[0].p.tlb_miss) fail("AMO redispatch without a miss");
      else if (fl[0].p.op == MEM_LR && fl[0].ok_cycle >= 0 && !probed_between(
              fl[0].p.pa[PA_W-1:6], fl[0].ok_cycle, cycle
          )) begin
        fail("LR redispatch although its line was not probed after the read");
      end else if (!(fl[0].p.op inside {MEM_LR, MEM_AMO})) fail("redispatch of a fence or SC");
    end

    // Barrier
    if (barrier_valid && barrier_ready) begin
      if (fl.size() == 0 || !fl[0].go_sent) fail("barrier without a started head");
      else begin
        if (!(fl[0].p.op inside {MEM_FENCE, MEM_FENCE_TSO, MEM_AMO}) && !fl[0].p.rl) begin
          fail("barrier from a µop that needs none");
        end
        if (fl[0].barrier_seen) fail("second barrier");
        foreach (stores[i]) begin
          if (sq_older(stores[i].sq, fl[0].sq) && !stores[i].left)
            fail("barrier before an older store");
        end
        fl[0].barrier_seen = 1'b1;
      end
    end

    // Write-acknowledgement ownership
    if (write_ack && !write_ack_taken) fail("SC write acknowledgement not taken");
    if (write_ack_taken && !write_ack) fail("write acknowledgement taken without one");

    // Line held for acknowledgements while the SC WRITE waits
    if (l2_req_valid && l2_req.op == L2_WRITE && !(ack_hold && ack_hold_line == l2_req.line)) begin
      fail("probe acknowledgements not held during the SC WRITE");
    end

    // Invalidation of an AMO line
    if (inval_valid && inval_ready) begin
      if (fl.size() == 0 || fl[0].p.op != MEM_AMO || !fl[0].go_sent) fail("stray invalidation");
      else begin
        if (inval.line != fl[0].p.pa[PA_W-1:6]) fail("invalidation of another line");
        if (int'(inval.alias_bits) != fl[0].invals) fail("invalidation alias out of order");
        if (line_open_prev && fl[0].invals == 0) fail("AMO went ahead with an MSHR open");
        if (!older_stores_acked(fl[0].sq)) fail("AMO invalidation before older stores acked");
        fl[0].invals++;
      end
      inval_busy = 1'b1;
      inval_done_at = cycle + $urandom_range(1, 4);
    end
    if (fl.size() > 0 && fl[0].p.op == MEM_AMO && fl[0].invals > 0 && !fl[0].rsp_seen &&
        !(read_block_valid && read_block_line == fl[0].p.pa[PA_W-1:6])) begin
      fail("READ of the AMO line not blocked");
    end
    if (amo_rsp_valid && fl.size() > 0) fl[0].rsp_seen = 1'b1;
    line_open_prev = mshr_line_open;

    // L2 requests
    if (l2_req_valid && l2_req_ready) begin
      if (fl.size() == 0 || !fl[0].go_sent) fail("L2 request without a started head");
      else if (l2_req.op == L2_WRITE) begin
        prog_t p = fl[0].p;
        bit [7:0] mask = (p.size == SIZE_D) ? 8'hff : (8'h0f << p.pa[2:0]);
        bit [63:0] lane = p.data << {p.pa[2:0], 3'b000};
        if (p.op != MEM_SC) fail("WRITE from a µop that is not an SC");
        if (!older_stores_acked(fl[0].sq)) fail("SC WRITE before older stores acked");
        if (l2_req.line != p.pa[PA_W-1:6]) fail("SC WRITE line");
        for (int b = 0; b < LINE_BYTES; b++) begin
          bit want = (b / 8 == int'(p.pa[5:3])) && mask[b%8];
          if (l2_req.mask[b] != want) fail($sformatf("SC WRITE mask byte %0d", b));
          if (want && l2_req.data[b] != lane[(b%8)*8+:8]) fail("SC WRITE data");
        end
        mem_write(p.pa, mask, p.data << {p.pa[2:0], 3'b000});
        fl[0].write_sent = 1'b1;
        write_ack_at.push_back(cycle + $urandom_range(2, 20));
      end else if (l2_req.op == L2_AMO) begin
        prog_t p = fl[0].p;
        bit [63:0] old;
        bit [63:0] operand;
        if (p.op != MEM_AMO) fail("AMO request from another µop");
        if (fl[0].invals != AliasCount) fail("AMO sent before every alias was invalidated");
        if (!older_stores_acked(fl[0].sq)) fail("AMO before older stores acked");
        if (l2_req.line != p.pa[PA_W-1:6] || l2_req.amo_offset != p.pa[5:0] ||
            l2_req.amo_op != p.amo_op || l2_req.amo_size != p.size || l2_req.aq != p.aq ||
            l2_req.rl != p.rl) begin
          fail("AMO request fields");
        end
        operand = (p.size == SIZE_W) ? {32'b0, p.data[31:0]} : p.data;
        if (l2_req.amo_operand != operand) fail("AMO operand");
        old = mem_read(p.pa) >> {p.pa[2:0], 3'b000};
        amo_rsp_error = ($urandom_range(19) == 0);
        amo_old = old;
        amo_pa = p.pa;
        amo_size = p.size;
        if (!amo_rsp_error) begin
          bit [63:0] result = amo_apply(p.amo_op, p.size, old, operand);
          mem_write(p.pa, (p.size == SIZE_D) ? 8'hff : (8'h0f << p.pa[2:0]),
                    result << {p.pa[2:0], 3'b000});
        end
        amo_rsp_pending = 1'b1;
        amo_rsp_at = cycle + $urandom_range(3, 25);
        fl[0].amo_sent = 1'b1;
        n_amo++;
      end else fail("READ from the atomics unit");
    end

    // SC decision
    if (sc_done_valid) begin
      if (fl.size() == 0 || fl[0].p.op != MEM_SC || sc_done_sq_id != fl[0].sq) begin
        fail("stray SC outcome");
      end else begin
        fl[0].sc_result = sc_done_success;
        fl[0].done_seen = 1'b1;
        if (!older_stores_acked(fl[0].sq)) fail("SC decided before older stores acked");
      end
    end
    if (snoop_valid) begin
      if (fl.size() == 0 || fl[0].p.op != MEM_SC || !fl[0].sc_result ||
          snoop_line != fl[0].p.pa[PA_W-1:6]) begin
        fail("LQ search without an SC WRITE");
      end
    end

    // Completion, ignoring a µop that the flush of this cycle removes
    if (complete_valid && complete_ready) begin
      int i = find_rob(complete.rob_id);
      if (i < 0) fail($sformatf("completion of ROB id %0d not in flight", complete.rob_id));
      else if (i < flush_from) check_completion(i);
    end

    // Reservation disqualifiers
    if (probe_ack) begin
      probe_log_cycle.push_back(cycle);
      probe_log_line.push_back(probe_ack_line);
    end
    for (int b = 0; b < Slices; b++) begin
      if (fill_seen[b]) begin
        fill_log_cycle.push_back(cycle);
        fill_log_where.push_back({SLICE_W'(b), fill_set[b]});
      end
    end

    // Apply the flush driven in this cycle
    if (flush_valid) begin
      do_flush(flush_rob, flush_restart);
      last_progress = cycle;
    end

    // Redispatch accepted: flush from the named µop in the next cycle
    next_flush = 1'b0;
    if (redispatch_valid && redispatch_ready && !flush_valid && fl.size() > 0) begin
      n_redispatch++;
      program_q[fl[0].prog].tlb_miss = 1'b0;
      plan_flush(0, fl[0].prog);
    end

    retire_and_go();
  endtask

  // Check one completion against the model
  task automatic check_completion(int i);
    flight_t f = fl[i];
    prog_t p = f.p;
    bit expect_exc = misaligned(p) || p.fault;
    if (f.completed) fail("second completion");
    fl[i].completed = 1'b1;
    last_progress   = cycle;
    if (f.wrong) fail("completion of a wrong-path µop");
    if (complete.exception) begin
      logic [CAUSE_W-1:0] cause;
      n_exceptions++;
      if (misaligned(p)) cause = (p.op == MEM_LR) ? CauseLoadMisaligned : CauseStoreMisaligned;
      else if (p.op == MEM_LR) cause = CauseLoadPage;
      else cause = CauseStorePage;
      if (p.op == MEM_AMO && f.amo_sent && !expect_exc) begin
        if (!amo_rsp_error || complete.cause != CauseStoreAccess || complete.tval != p.va) begin
          fail("AMO error completion");
        end
      end else begin
        if (!expect_exc) fail($sformatf("unexpected exception cause %0d", complete.cause));
        if (complete.cause != cause)
          fail($sformatf("cause %0d, expected %0d", complete.cause, cause));
        if (misaligned(p) && complete.tval != p.va) fail("misaligned tval");
      end
      return;
    end
    if (expect_exc) fail($sformatf("%s completed without its exception", p.op.name()));
    if (!f.go_sent) fail($sformatf("%s completed before go", p.op.name()));
    n_complete[p.op]++;
    unique case (p.op)
      MEM_FENCE, MEM_FENCE_TSO: begin
        if (complete.value != 0) fail("fence value");
        if (!f.barrier_seen) fail("fence completed without its barrier");
        if (write_then_read(p) && !older_stores_acked(f.sq)) begin
          fail("FENCE w,r completed before older stores were acknowledged");
        end
      end
      MEM_LR: begin
        if (p.rl && !f.barrier_seen) fail("LR.rl without barrier");
        if (p.rl && !older_stores_acked(f.sq)) fail("LR.rl before older stores acked");
        if (complete.value != sext(f.ok_data, p.size)) fail("LR value");
        if (probed_between(p.pa[PA_W-1:6], f.ok_cycle, f.go_cycle)) begin
          fail("LR completed although its line was probed after the read");
        end
        resv_valid = 1'b1;
        resv_line = p.pa[PA_W-1:6];
        resv_bank = p.va[7:6];
        resv_set = p.va[13:8];
        resv_go = f.go_cycle;
        resv_done = cycle;
      end
      MEM_SC: begin
        bit success = complete.value == 0;
        bit held = resv_valid && resv_line == p.pa[PA_W-1:6];
        bit may_succeed = held && !killed_between(
            resv_line, resv_bank, resv_set, resv_done, f.go_cycle
        );
        bit must_succeed = held && !killed_between(resv_line, resv_bank, resv_set, resv_go, cycle);
        if (complete.value > 1) fail("SC value");
        if (!f.done_seen || f.sc_result != success) fail("SC outcome and value disagree");
        if (success != f.write_sent) fail("SC WRITE and result disagree");
        if (success && !may_succeed) fail("SC succeeded without a reservation");
        if (!success && must_succeed) fail("SC failed with an unbroken reservation");
        if (p.rl && !f.barrier_seen) fail("SC.rl without barrier");
        if (success) n_sc_success++;
        else n_sc_fail++;
        resv_valid = 1'b0;
      end
      MEM_AMO: begin
        if (!f.barrier_seen) fail("AMO without barrier");
        if (!f.amo_sent) fail("AMO completed before its request");
        if (complete.value != sext(amo_old, p.size)) begin
          fail($sformatf("AMO value %h, expected %h", complete.value, sext(amo_old, p.size)));
        end
      end
      default: fail("completion of a load or store");
    endcase
  endtask

  // Retire finished µops at the head, trap on exceptions and give go
  task automatic retire_and_go();
    next_go = 1'b0;
    if (next_flush) return;
    for (int n = 0; n < 3 && fl.size() > 0; n++) begin
      flight_t f = fl[0];
      // The core meets its own wrong path and flushes it
      if (f.wrong) begin
        int restart = next_prog;
        if (group_count > 0 && !group[0].wrong) restart = group[0].prog;
        foreach (fl[i]) if (!fl[i].wrong && fl[i].prog < restart) restart = fl[i].prog;
        plan_flush(0, restart);
        return;
      end
      // Trap: flush the µop and everything after it, resume after it
      if (f.completed && (misaligned(
              f.p
          ) || f.p.fault || (f.p.op == MEM_AMO && f.amo_sent && amo_rsp_error))) begin
        plan_flush(0, f.prog + 1);
        return;
      end
      if (f.p.op == MEM_LOAD) begin
        void'(fl.pop_front());
        last_progress = cycle;
        continue;
      end
      if (f.p.op == MEM_STORE || (f.p.op == MEM_SC && f.completed)) begin
        foreach (stores[i]) begin
          if (stores[i].sq == f.sq) begin
            stores[i].committed = 1'b1;
            stores[i].leave_at  = cycle + $urandom_range(0, 6);
          end
        end
        void'(fl.pop_front());
        last_progress = cycle;
        continue;
      end
      if (f.completed) begin
        void'(fl.pop_front());
        last_progress = cycle;
        continue;
      end
      // Give go once, after a random wait
      if (!f.go_sent && !redispatch_valid) begin
        if (fl[0].go_at == 0) begin
          fl[0].go_at = cycle + $urandom_range(1, 8);
        end else if (cycle >= f.go_at) begin
          next_go = 1'b1;
          next_go_rob = f.rob;
          fl[0].go_sent = 1'b1;
          fl[0].go_cycle = cycle + 1;
          // go passes over kept fences, which leave the queue one a cycle
          if (stale_rob.size() > 0) stale_quiet = stale_rob.size() + 4;
          stale_rob.delete();
        end
      end
      return;
    end
  endtask

  // Drive the inputs of the next cycle
  task automatic drive_inputs();
    int slice;

    go = next_go;
    go_rob_id = next_go_rob;
    flush_valid = next_flush;
    flush = next_flush_ids;

    // Dispatch group, held until accepted, and dropped by a flush
    if (next_flush) begin
      group_count = 0;
      next_prog   = flush_restart;
    end
    if (group_count == 0 && !next_flush && ($urandom_range(2) != 0) && fl.size() < 24) begin
      build_group();
    end
    dispatch_valid = (group_count > 0) && !next_flush;
    dispatch = '0;
    for (int k = 0; k < group_count; k++) begin
      dispatch.slot[k].valid = 1'b1;
      dispatch.slot[k].op = group[k].p.op;
      dispatch.slot[k].size = group[k].p.size;
      dispatch.slot[k].aq = group[k].p.aq;
      dispatch.slot[k].rl = group[k].p.rl;
      dispatch.slot[k].amo_op = group[k].p.amo_op;
      dispatch.slot[k].fence_pred = group[k].p.pred;
      dispatch.slot[k].fence_succ = group[k].p.succ;
      dispatch.slot[k].rob_id = group[k].rob;
      dispatch_lq_id[k] = group[k].lq;
      dispatch_sq_id[k] = group[k].sq;
    end

    // Issue identifiers, of µops in flight or at random
    for (int b = 0; b < Slices; b++) begin
      issue_store[b] = 1'($urandom_range(1));
      issue_lq_id[b] = lq_id_t'($urandom);
      issue_sq_id[b] = sq_id_t'($urandom);
      if (fl.size() > 0 && $urandom_range(3) != 0) begin
        automatic int pick = $urandom_range(fl.size() - 1);
        issue_lq_id[b] = fl[pick].lq;
        issue_sq_id[b] = fl[pick].sq;
      end
    end

    // Slice results: E4 of last cycle's LR, then new E3 results
    e4 = '0;
    load_ok = '0;
    for (int b = 0; b < Slices; b++) begin
      if (e3[b].valid && e3[b].uop.kind == UOP_LOAD && e3[b].tlb.hit && !flush_valid) begin
        foreach (fl[i]) begin
          if (fl[i].p.op == MEM_LR && fl[i].lq == e3[b].uop.lq_id && !e3[b].uop.part) begin
            e4[b].valid = 1'b1;
            e4[b].uop   = e3[b].uop;
            e4[b].data  = {$urandom, $urandom};
            load_ok[b]  = ($urandom_range(3) != 0);
            if (load_ok[b]) begin
              fl[i].ok_cycle = cycle + 1;
              fl[i].ok_data  = e4[b].data;
              fl[i].unit_due = 1'b1;
              fl[i].unit_at  = cycle + $urandom_range(1, 6);
            end else begin
              fl[i].retry_issue = 1'b1;
              fl[i].issue_at = cycle + $urandom_range(2, 10);
            end
          end
        end
      end
    end
    e3 = '0;
    slice = 0;
    foreach (fl[i]) begin
      flight_t f = fl[i];
      if (slice >= Slices) break;
      if (!(f.p.op inside {MEM_LR, MEM_SC, MEM_AMO})) continue;
      if ((f.issued && !f.retry_issue) || cycle < f.issue_at || next_flush) continue;
      for (int part = 0; part < (f.p.split ? 2 : 1) && slice < Slices; part++) begin
        e3[slice].valid = 1'b1;
        e3[slice].uop.kind = (f.p.op == MEM_LR) ? UOP_LOAD : UOP_STORE;
        e3[slice].uop.size = f.p.size;
        e3[slice].uop.lq_id = f.lq;
        e3[slice].uop.sq_id = f.sq;
        e3[slice].uop.va = part ? {f.p.va[63:3] + 61'd1, 3'b000} : f.p.va;
        e3[slice].uop.split = f.p.split;
        e3[slice].uop.part = 1'(part);
        e3[slice].uop.data = f.p.data << {f.p.pa[2:0], 3'b000};
        e3[slice].uop.mask = ((f.p.size == SIZE_D) ? 8'hff : 8'h0f) << f.p.pa[2:0];
        e3[slice].tlb.pa = part ? {f.p.pa[PA_W-1:3] + 53'd1, 3'b000} : f.p.pa;
        if (f.p.fault && !misaligned(f.p)) begin
          e3[slice].tlb.fault = (f.p.op == MEM_AMO);
          e3[slice].tlb.cause = CauseStorePage;
          e3[slice].tlb.hit   = (f.p.op != MEM_AMO);
        end else if (f.p.tlb_miss && !f.retry_issue) begin
          e3[slice].tlb.miss = 1'b1;
          e3[slice].tlb.walk_id = walk_id_t'($urandom_range(3));
          walk_at.push_back(cycle + $urandom_range(2, 12));
          walk_ids.push_back(e3[slice].tlb.walk_id);
        end else begin
          e3[slice].tlb.hit = 1'b1;
        end
        slice++;
      end
      fl[i].issued = 1'b1;
      fl[i].retry_issue = 1'b0;
      if (f.p.op == MEM_SC || (f.p.op == MEM_LR && (f.p.fault || misaligned(f.p)))) begin
        if (e3[slice-1].tlb.miss) begin
          fl[i].retry_issue = 1'b1;
          fl[i].issue_at = cycle + $urandom_range(4, 14);
        end else begin
          fl[i].unit_due = 1'b1;
          fl[i].unit_at  = cycle + 3;
        end
      end else if (f.p.op == MEM_LR && e3[slice-1].tlb.miss) begin
        fl[i].retry_issue = 1'b1;
        fl[i].issue_at = cycle + $urandom_range(4, 14);
      end
    end

    // Completions of LR by the LQ and of SC by STB2
    load_complete  = '0;
    store_complete = '0;
    for (int i = 0, k = 0; i < fl.size() && k < Slices; i++) begin
      if (fl[i].unit_due && !fl[i].unit_sent && cycle >= fl[i].unit_at && !next_flush) begin
        csl_complete_slot_t c = '0;
        c.valid  = 1'b1;
        c.rob_id = fl[i].rob;
        if (fl[i].p.fault && !misaligned(fl[i].p)) begin
          c.exception = 1'b1;
          c.cause = (fl[i].p.op == MEM_LR) ? CauseLoadPage : CauseStorePage;
          c.tval = fl[i].p.va;
        end
        if (fl[i].p.op == MEM_LR) load_complete[k] = c;
        else store_complete[k] = c;
        fl[i].unit_sent = 1'b1;
        k++;
      end
    end

    // Walks end
    walk_done_valid = 1'b0;
    if (walk_at.size() > 0 && cycle >= walk_at[0]) begin
      walk_done_valid = 1'b1;
      walk_done_id = walk_ids[0];
      void'(walk_at.pop_front());
      void'(walk_ids.pop_front());
    end

    // STB2 and drain model
    foreach (stores[i]) begin
      if (stores[i].committed && !stores[i].left && cycle >= stores[i].leave_at &&
          (i == 0 || stores[i-1].left)) begin
        stores[i].left   = 1'b1;
        stores[i].acked  = stores[i].sc;
        stores[i].ack_at = cycle + $urandom_range(1, 30);
      end
      if (stores[i].left && !stores[i].acked && cycle >= stores[i].ack_at) stores[i].acked = 1'b1;
    end
    while (stores.size() > 0 && stores[0].acked) void'(stores.pop_front());
    visible_sq_id = stb2_tail;
    foreach (stores[i]) begin
      if (!stores[i].left) begin
        visible_sq_id = stores[i].sq;
        break;
      end
    end
    drain_acked = 1'b1;
    foreach (stores[i]) if (stores[i].left && !stores[i].acked) drain_acked = 1'b0;

    // SC write acknowledgements
    write_ack = 1'b0;
    if (write_ack_at.size() > 0 && cycle >= write_ack_at[0]) begin
      write_ack = 1'b1;
      void'(write_ack_at.pop_front());
    end

    // AMO response
    amo_rsp_valid = 1'b0;
    amo_rsp = '0;
    if (amo_rsp_pending && cycle >= amo_rsp_at) begin
      amo_rsp_valid = 1'b1;
      amo_rsp.op = L2_AMO_RESP;
      amo_rsp.error = amo_rsp_error;
      amo_rsp_pending = 1'b0;
      for (int b = 0; b < ((amo_size == SIZE_D) ? 8 : 4); b++) begin
        amo_rsp.data[int'(amo_pa[5:0])+b] = amo_old[b*8+:8];
      end
    end

    // MSHR model for AMO lines
    mshr_line_open = 1'b0;
    foreach (lines[i]) begin
      line_t l = lines[i];
      if (!line_open.exists(l)) line_open[l] = 1'b0;
      if (line_open[l] && cycle >= line_close_at[l]) line_open[l] = 1'b0;
      if (!line_open[l] && $urandom_range(
              29
          ) == 0 && !(read_block_valid && read_block_line == l)) begin
        line_open[l] = 1'b1;
        line_close_at[l] = cycle + $urandom_range(2, 20);
      end
    end
    if (line_open.exists(mshr_query_line)) mshr_line_open = line_open[mshr_query_line];

    // Invalidation port
    inval_done = 1'b0;
    if (inval_busy && cycle >= inval_done_at) begin
      inval_done = 1'b1;
      inval_busy = 1'b0;
    end
    inval_ready = !inval_busy && ($urandom_range(3) != 0);

    // Probe acknowledgements, held for the line of a successful SC
    probe_ack   = 1'b0;
    if ($urandom_range(24) == 0) begin
      line_t l = lines[$urandom_range(LineCount-1)];
      if (!(ack_hold && ack_hold_line == l)) begin
        probe_ack = 1'b1;
        probe_ack_line = l;
      end
    end

    // Fills into sets
    fill_seen = '0;
    for (int b = 0; b < Slices; b++) begin
      if ($urandom_range(99) == 0) begin
        fill_seen[b] = 1'b1;
        fill_set[b]  = SET_W'($urandom_range(63));
      end
    end

    barrier_ready = ($urandom_range(2) != 0);
    l2_req_ready = ($urandom_range(2) != 0);
    redispatch_ready = ($urandom_range(1) != 0);
    complete_ready = ($urandom_range(4) != 0);
  endtask

endmodule
