// Atomics unit testbench

`timescale 1ns / 1ps

module tb_csl_amo;
  import csl_pkg::*;
  import tb_amo_model_pkg::*;

  localparam csl_cfg_t Cfg = CslCfgDefault;
  localparam int Slices = SLICES;
  localparam int Records = 8;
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
    int        walk_fault;
    bit        walk_now;
    bit        fault;
    bit        probe_after;
    int        wrong_fences;
    bit        skip_robs;
    bit        hold_stb2;
    bit        release_stb2;
    int        hold_queue;
  } prog_t;

  // µop in flight, in program order
  typedef struct {
    int      prog;
    bit      wrong;
    prog_t   p;
    rob_id_t rob;
    lq_id_t  lq;
    sq_id_t  sq;
    amo_id_t amo;
    longint  issue_at;
    bit      issued;
    bit      e4_due;
    bit      unit_due;
    longint  unit_at;
    bit      unit_sent;
    bit      retry_issue;
    bit      go_sent;
    longint  go_cycle;
    longint  go_at;
    bit      completed;
    bit      exception;
    bit      amo_sent;
    bit      write_sent;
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
  amo_id_t [DISPATCH_WIDTH-1:0] dispatch_amo_id;
  logic dispatch_ready;
  csl_e3_t [Slices-1:0] e3;
  csl_e4_t [Slices-1:0] e4;
  logic [Slices-1:0] load_ok;
  logic walk_done_valid;
  walk_id_t walk_done_id;
  logic walk_done_fault;
  logic walk_done_access;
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
  csl_bank_map_e bank_map;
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
      .dispatch_amo_id_o     (dispatch_amo_id),
      .dispatch_ready_o      (dispatch_ready),
      .e3_i                  (e3),
      .e4_i                  (e4),
      .load_ok_i             (load_ok),
      .walk_done_valid_i     (walk_done_valid),
      .walk_done_id_i        (walk_done_id),
      .walk_done_fault_i     (walk_done_fault),
      .walk_done_access_i    (walk_done_access),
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
      .bank_map_i            (bank_map)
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
  int walk_faults[$];
  bit forced_probe;
  line_t forced_probe_line;

  // Flush decided in one cycle and driven in the next
  rob_id_t flush_rob;
  int flush_restart;
  sq_id_t stb2_tail;

  // Directed wrong-path fences, STB2 held full, and bank map switches
  int wrong_fences_left;
  bit skip_robs;
  bit robs_skipped;
  bit stb2_held;
  int stb2_last_prog;
  longint stb2_release_at;
  longint map_switch_at;
  int n_map_switches;

  // Directed fence at the tail of a full LQ (1) or STB2 (2), flushed from the queue's head
  int queue_held;
  int queue_last_prog;
  longint queue_flush_at;
  int n_tail_flushes[3];

  // Reference model
  amo_model model;

  // Counters
  int n_flushes;
  int n_amo;

  // Inconsistent testbench state
  function automatic void fail(string what);
    $fatal(1, "amo: cycle %0d: testbench error: %s", cycle, what);
  endfunction

  function automatic string queue_name(int queue);
    return (queue == 1) ? "LQ" : "STB2";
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
    p.walk_fault = 0;
    p.walk_now = 1'b0;
    p.fault = 1'b0;
    p.probe_after = 1'b0;
    p.wrong_fences = 0;
    p.skip_robs = 1'b0;
    p.hold_stb2 = 1'b0;
    p.release_stb2 = 1'b0;
    p.hold_queue = 0;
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
    f.amo = '0;
    f.issue_at = 0;
    f.issued = 1'b0;
    f.e4_due = 1'b0;
    f.unit_due = 1'b0;
    f.unit_at = 0;
    f.unit_sent = 1'b0;
    f.retry_issue = 1'b0;
    f.go_sent = 1'b0;
    f.go_cycle = -1;
    f.go_at = 0;
    f.completed = 1'b0;
    f.exception = 1'b0;
    f.amo_sent = 1'b0;
    f.write_sent = 1'b0;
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
    if (p.op == MEM_AMO && p.tlb_miss && $urandom_range(3) == 0) begin
      p.walk_fault = $urandom_range(1, 2);
    end
    return p;
  endfunction

  // Place a wrong-path group of directed fences, which all take the same identifiers
  function automatic void build_wrong_fences();
    int count = (wrong_fences_left < DISPATCH_WIDTH) ? wrong_fences_left : DISPATCH_WIDTH;
    for (int k = 0; k < count; k++) begin
      flight_t f = blank_flight();
      f.wrong = 1'b1;
      f.prog = -1;
      f.p.op = ($urandom_range(3) == 0) ? MEM_FENCE_TSO : MEM_FENCE;
      f.p.pred = 4'($urandom_range(15));
      f.p.succ = 4'($urandom_range(15));
      f.rob = next_rob;
      next_rob = rob_id_t'(next_rob + 1);
      f.lq = next_lq;
      f.sq = next_sq;
      f.go_cycle = -1;
      group[k] = f;
    end
    group_count = count;
    wrong_fences_left -= count;
  endfunction

  // Build the next dispatch group, wrong-path blocks included
  function automatic void build_group();
    int want = $urandom_range(1, DISPATCH_WIDTH);
    bit directed = stb2_held || robs_skipped || (queue_held != 0);
    bit wrong = ($urandom_range(11) == 0) && (phase == 0) && !directed;
    group_count = 0;

    // Start the directed wrong-path fences once nothing else is in flight
    if (next_prog < program_q.size() && program_q[next_prog].wrong_fences > 0) begin
      if (fl.size() != 0) return;
      wrong_fences_left = program_q[next_prog].wrong_fences;
      skip_robs = program_q[next_prog].skip_robs;
      program_q[next_prog].wrong_fences = 0;
      $display("amo: cycle %0d: %0d wrong-path fences ahead of %s", cycle, wrong_fences_left,
               program_q[next_prog].op.name());
    end
    if (wrong_fences_left > 0) begin
      build_wrong_fences();
      return;
    end

    // Hold STB2 from empty until the µop behind the directed stores has had its go a while
    if (next_prog < program_q.size() && program_q[next_prog].hold_stb2) begin
      if (fl.size() != 0 || stores.size() != 0) return;
      program_q[next_prog].hold_stb2 = 1'b0;
      stb2_held = 1'b1;
      stb2_release_at = -1;
      stb2_last_prog = next_prog;
      while (!program_q[stb2_last_prog].release_stb2) stb2_last_prog++;
      $display("amo: cycle %0d: STB2 held while it fills ahead of %s", cycle,
               program_q[stb2_last_prog].op.name());
    end

    // Fill the LQ or STB2 from empty and hold every entry until the fence behind them is in
    if (next_prog < program_q.size() && program_q[next_prog].hold_queue != 0) begin
      if (fl.size() != 0 || stores.size() != 0) return;
      queue_held = program_q[next_prog].hold_queue;
      program_q[next_prog].hold_queue = 0;
      queue_last_prog = next_prog +
          ((queue_held == 1) ? int'(Cfg.lq_entries) : int'(Cfg.stb2_entries));
      queue_flush_at = -1;
      wrong = 1'b0;
      $display("amo: cycle %0d: %s held full ahead of %s", cycle, queue_name(queue_held),
               program_q[queue_last_prog].op.name());
    end

    for (int k = 0; k < want; k++) begin
      flight_t f;
      if (!wrong && next_prog >= program_q.size()) break;
      if (!wrong && stb2_held && next_prog > stb2_last_prog) break;
      if (!wrong && (queue_held != 0) && next_prog > queue_last_prog) break;
      if (!wrong && k > 0 && (program_q[next_prog].wrong_fences > 0 ||
                              program_q[next_prog].hold_stb2 ||
                              (program_q[next_prog].hold_queue != 0))) begin
        break;
      end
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
    while (fl.size() > keep) void'(fl.pop_back());
    while (stores.size() > 0 && !stores[$].committed && !sq_older(
        stores[$].sq, sq
    )) begin
      void'(stores.pop_back());
    end
    next_lq   = lq;
    next_sq   = sq;
    stb2_tail = sq;
    next_rob  = rob;
    // Leave the ROB ids of a directed block to µops outside the LSU, so that no µop dispatched
    // after the flush reuses them
    if (skip_robs) begin
      next_rob = rob_id_t'(rob + 8);
      skip_robs = 1'b0;
      robs_skipped = 1'b1;
    end
    next_prog   = restart;
    group_count = 0;
    n_flushes++;
  endfunction

  // Decide a flush from the µop at index i, driven in the next cycle
  function automatic void plan_flush(int i, int restart);
    next_flush = 1'b1;
    next_flush_ids.lq_id = fl[i].lq;
    next_flush_ids.sq_id = fl[i].sq;
    next_flush_ids.amo_id = fl[i].amo;
    flush_rob = fl[i].rob;
    flush_restart = restart;
  endfunction

  function automatic amo_ports_t sample ();
    amo_ports_t p;
    p.rst_n = rst_n;
    p.dispatch_valid = dispatch_valid;
    p.dispatch = dispatch;
    p.dispatch_lq_id = dispatch_lq_id;
    p.dispatch_sq_id = dispatch_sq_id;
    p.dispatch_amo_id = dispatch_amo_id;
    p.dispatch_ready = dispatch_ready;
    p.e3 = e3;
    p.e4 = e4;
    p.load_ok = load_ok;
    p.walk_done_valid = walk_done_valid;
    p.walk_done_id = walk_done_id;
    p.walk_done_fault = walk_done_fault;
    p.walk_done_access = walk_done_access;
    p.load_complete = load_complete;
    p.load_complete_taken = load_complete_taken;
    p.store_complete = store_complete;
    p.store_complete_taken = store_complete_taken;
    p.e3_amo = e3_amo;
    p.issue_store = issue_store;
    p.issue_lq_id = issue_lq_id;
    p.issue_sq_id = issue_sq_id;
    p.issue_atomic = issue_atomic;
    p.go = go;
    p.go_rob_id = go_rob_id;
    p.flush_valid = flush_valid;
    p.flush = flush;
    p.visible_sq_id = visible_sq_id;
    p.drain_acked = drain_acked;
    p.write_ack = write_ack;
    p.write_ack_taken = write_ack_taken;
    p.barrier_valid = barrier_valid;
    p.barrier_ready = barrier_ready;
    p.mshr_query_line = mshr_query_line;
    p.mshr_line_open = mshr_line_open;
    p.read_block_valid = read_block_valid;
    p.read_block_line = read_block_line;
    p.probe_ack = probe_ack;
    p.probe_ack_line = probe_ack_line;
    p.ack_hold = ack_hold;
    p.ack_hold_line = ack_hold_line;
    p.fill_seen = fill_seen;
    p.fill_set = fill_set;
    p.bank_map = bank_map;
    p.inval_valid = inval_valid;
    p.inval_ready = inval_ready;
    p.inval = inval;
    p.inval_done = inval_done;
    p.snoop_valid = snoop_valid;
    p.snoop_line = snoop_line;
    p.order_hold_valid = order_hold_valid;
    p.order_hold_lq_id = order_hold_lq_id;
    p.l2_req_valid = l2_req_valid;
    p.l2_req_ready = l2_req_ready;
    p.l2_req = l2_req;
    p.amo_rsp_valid = amo_rsp_valid;
    p.amo_rsp = amo_rsp;
    p.sc_done_valid = sc_done_valid;
    p.sc_done_sq_id = sc_done_sq_id;
    p.sc_done_success = sc_done_success;
    p.redispatch_valid = redispatch_valid;
    p.redispatch_ready = redispatch_ready;
    p.redispatch = redispatch;
    p.complete_valid = complete_valid;
    p.complete_ready = complete_ready;
    p.complete = complete;
    return p;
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
    model = new("amo", Cfg);
    forced_probe = 1'b0;
    bank_map = MAP_FULL;
    map_switch_at = $urandom_range(100, 400);
    queue_held = 0;
    next_lq = '0;
    next_sq = '0;
    next_rob = '0;
    stb2_tail = '0;
    flush_rob = '0;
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
      // A store, then an AMO with aq and rl that waits for its acknowledgement
      p = blank_prog();
      p.op = MEM_STORE;
      program_q.push_back(p);
      p.op = MEM_AMO;
      p.size = SIZE_W;
      p.amo_op = AMO_MAX;
      p.aq = 1'b1;
      p.rl = 1'b1;
      p.pa = {lines[3], 6'h24};
      p.va = {8'h00, p.pa};
      p.data = 64'h0000_0000_8000_0001;
      program_q.push_back(p);
      // LR.aq and SC.rl of one doubleword
      p = blank_prog();
      p.op = MEM_LR;
      p.size = SIZE_D;
      p.aq = 1'b1;
      p.pa = {lines[0], 6'h20};
      p.va = {8'h00, p.pa};
      program_q.push_back(p);
      p.op   = MEM_SC;
      p.aq   = 1'b0;
      p.rl   = 1'b1;
      p.data = 64'h0123_4567_89ab_cdef;
      program_q.push_back(p);
      // FENCE.TSO and FENCE w,w need no acknowledgement
      p = blank_prog();
      p.op = MEM_FENCE_TSO;
      program_q.push_back(p);
      p.op   = MEM_FENCE;
      p.pred = 4'b0001;
      p.succ = 4'b0001;
      program_q.push_back(p);
      // A probe of the line between LR and SC makes the SC fail
      p = blank_prog();
      p.op = MEM_LR;
      p.size = SIZE_W;
      p.pa = {lines[2], 6'h30};
      p.va = {8'h00, p.pa};
      p.probe_after = 1'b1;
      program_q.push_back(p);
      p.op = MEM_SC;
      p.probe_after = 1'b0;
      p.data = 64'h0000_0000_5555_aaaa;
      program_q.push_back(p);
      // Misaligned AMO and LR
      p = blank_prog();
      p.op = MEM_AMO;
      p.size = SIZE_D;
      p.pa = {lines[1], 6'h14};
      p.va = {8'h00, p.pa};
      program_q.push_back(p);
      p.op   = MEM_LR;
      p.size = SIZE_W;
      p.pa   = {lines[2], 6'h0a};
      p.va   = {8'h00, p.pa};
      program_q.push_back(p);
      // AMOs whose walks end with a page fault, with an access fault in the cycle of the miss,
      // and without a fault in that cycle
      p = blank_prog();
      p.op = MEM_AMO;
      p.size = SIZE_D;
      p.amo_op = AMO_ADD;
      p.pa = {lines[2], 6'h38};
      p.va = {8'h00, p.pa};
      p.data = 64'd7;
      p.tlb_miss = 1'b1;
      p.walk_fault = 1;
      program_q.push_back(p);
      p.size = SIZE_W;
      p.pa = {lines[3], 6'h0c};
      p.va = {8'h00, p.pa};
      p.walk_fault = 2;
      p.walk_now = 1'b1;
      program_q.push_back(p);
      p.walk_fault = 0;
      program_q.push_back(p);
      // A FENCE w,w behind five flushed wrong-path fences, whose ROB ids the core gives to
      // other µops first, and a FENCE.TSO that reuses the ROB id of the first of eight flushed
      // fences, which filled the records
      p = blank_prog();
      p.op = MEM_FENCE;
      p.pred = 4'b0001;
      p.succ = 4'b0001;
      p.wrong_fences = 5;
      p.skip_robs = 1'b1;
      program_q.push_back(p);
      p = blank_prog();
      p.op = MEM_FENCE_TSO;
      p.wrong_fences = 8;
      program_q.push_back(p);
      // Eight flushed fences that filled the records and whose ROB ids the core gives to other
      // µops, ahead of a FENCE that needs a record
      p = blank_prog();
      p.op = MEM_FENCE;
      p.pred = 4'b0011;
      p.succ = 4'b0011;
      p.wrong_fences = 8;
      p.skip_robs = 1'b1;
      program_q.push_back(p);
      // An AMO and a FENCE rw,rw, each dispatched into a full STB2 of stores that have not left
      for (int fill = 0; fill < 2; fill++) begin
        for (int store = 0; store < Cfg.stb2_entries; store++) begin
          p = blank_prog();
          p.op = MEM_STORE;
          p.hold_stb2 = (store == 0);
          program_q.push_back(p);
        end
        p = blank_prog();
        if (fill == 0) begin
          p.op = MEM_AMO;
          p.size = SIZE_D;
          p.amo_op = AMO_ADD;
          p.pa = {lines[3], 6'h18};
          p.va = {8'h00, p.pa};
          p.data = 64'd3;
        end else begin
          p.op   = MEM_FENCE;
          p.pred = 4'b0011;
          p.succ = 4'b0011;
        end
        p.release_stb2 = 1'b1;
        program_q.push_back(p);
      end
      // A FENCE rw,rw at the tail of a full LQ and then of a full STB2, which a flush from the
      // queue's head removes with the queue, after which the program goes on from the head
      for (int queue = 1; queue <= 2; queue++) begin
        int entries;
        entries = (queue == 1) ? int'(Cfg.lq_entries) : int'(Cfg.stb2_entries);
        for (int entry = 0; entry < entries; entry++) begin
          p = blank_prog();
          p.op = (queue == 1) ? MEM_LOAD : MEM_STORE;
          p.hold_queue = (entry == 0) ? queue : 0;
          program_q.push_back(p);
        end
        p = blank_prog();
        p.op = MEM_FENCE;
        p.pred = 4'b0011;
        p.succ = 4'b0011;
        program_q.push_back(p);
      end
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
    robs_skipped = 1'b0;
    e3 = '0;
    e4 = '0;
    load_ok = '0;
    issue_store = '0;
    issue_lq_id = '0;
    issue_sq_id = '0;
    walk_done_valid = 1'b0;
    walk_done_id = '0;
    walk_done_fault = 1'b0;
    walk_done_access = 1'b0;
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
    // Keep an MSHR open on the line of the first AMO for a while
    line_open[lines[1]] = 1'b1;
    line_close_at[lines[1]] = 60;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    next_go = 1'b0;
    next_flush = 1'b0;

    forever begin
      @(negedge clk);
      cycle++;
      model.step(sample (), int'(cycle));
      env_update();
      if (next_prog >= program_q.size() && fl.size() == 0 && group_count == 0) break;
      if (cycle - last_progress > Watchdog) begin
        $display("FAIL cycle %0d: no progress for %0d cycles, %0d in flight, head op %s", cycle,
                 Watchdog, fl.size(), fl.size() ? fl[0].p.op.name() : "none");
        $fatal(1, "atomics testbench watchdog");
      end
      @(posedge clk);
      #1 drive_inputs();
    end

    model.report();
    $display("amo: %0d bank map switches", n_map_switches);
    if (model.errors != 0) $fatal(1, "atomics testbench found %0d mismatches", model.errors);
    if (model.n_sc_success == 0 || model.n_sc_fail == 0 || model.n_sc_probed == 0 ||
        model.n_complete[MEM_AMO] == 0 || model.n_complete[MEM_FENCE] == 0 ||
        model.n_complete[MEM_FENCE_TSO] == 0 || model.n_complete[MEM_LR] == 0 ||
        model.n_tied_fences == 0 || model.n_redispatch == 0 || model.n_misaligned == 0 ||
        model.n_exceptions == 0 || model.n_fence_bounds == 0 || model.n_amo_mshr_waits == 0 ||
        model.n_issue_matches == 0 || model.n_after_fence_flush == 0 ||
        model.n_full_tail[0] == 0 || model.n_full_tail[1] == 0 ||
        model.n_full_stb2[MEM_AMO] == 0 || model.n_full_stb2[MEM_FENCE] == 0 ||
        model.n_fenced_amo == 0 || n_map_switches < 2 || n_tail_flushes[1] == 0 ||
        n_tail_flushes[2] == 0 || model.n_walk_faults[0] == 0 || model.n_walk_faults[1] == 0) begin
      $fatal(1, "atomics testbench missed a case it must reach");
    end
    $display("TEST PASSED");
    $finish;
  end

  // Follow the transfers that the core, STB2, the drain and the L2 react to
  task automatic env_update();
    int flush_from = fl.size();

    if (flush_valid) begin
      flush_from = find_rob(flush_rob);
      if (flush_from < 0) flush_from = fl.size();
    end

    // Dispatch
    if (dispatch_valid && dispatch_ready) begin
      for (int k = 0; k < group_count; k++) begin
        group[k].amo = dispatch_amo_id[k];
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

    // Invalidation port
    if (inval_valid && inval_ready) begin
      inval_busy = 1'b1;
      inval_done_at = cycle + $urandom_range(1, 4);
    end

    // L2 requests, performed as the L2 accepts them
    if (l2_req_valid && l2_req_ready) begin
      if (l2_req.op == L2_WRITE) begin
        for (int b = 0; b < LINE_BYTES; b++) begin
          if (l2_req.mask[b]) begin
            pa_t pa = {l2_req.line, 6'(b)};
            mem_write(pa, 8'(1 << pa[2:0]), 64'(l2_req.data[b]) << {pa[2:0], 3'b000});
          end
        end
        if (fl.size() > 0) fl[0].write_sent = 1'b1;
        write_ack_at.push_back(cycle + $urandom_range(2, 20));
      end else if (l2_req.op == L2_AMO) begin
        pa_t pa = {l2_req.line, l2_req.amo_offset};
        bit [63:0] operand = l2_req.amo_operand;
        bit [63:0] old = mem_read(pa) >> {pa[2:0], 3'b000};
        if (l2_req.amo_size == SIZE_W) operand[63:32] = '0;
        amo_rsp_error = ($urandom_range(19) == 0);
        amo_old = old;
        amo_pa = pa;
        amo_size = l2_req.amo_size;
        if (!amo_rsp_error) begin
          bit [63:0] result = amo_apply(l2_req.amo_op, l2_req.amo_size, old, operand);
          mem_write(pa, (l2_req.amo_size == SIZE_D) ? 8'hff : (8'h0f << pa[2:0]),
                    result << {pa[2:0], 3'b000});
        end
        amo_rsp_pending = 1'b1;
        amo_rsp_at = cycle + $urandom_range(3, 25);
        if (fl.size() > 0) fl[0].amo_sent = 1'b1;
        n_amo++;
      end
    end

    // Completions as the core sees them
    if (complete_valid && complete_ready) begin
      int i = find_rob(complete.rob_id);
      if (i >= 0 && i < flush_from) begin
        fl[i].completed = 1'b1;
        fl[i].exception = complete.exception;
        if (fl[i].p.probe_after) begin
          forced_probe = 1'b1;
          forced_probe_line = fl[i].p.pa[PA_W-1:6];
        end
        last_progress = cycle;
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
      // A walk that faults installs nothing, so the AMO would miss again
      if (program_q[fl[0].prog].walk_fault == 0) program_q[fl[0].prog].tlb_miss = 1'b0;
      plan_flush(0, fl[0].prog);
    end

    retire_and_go();
  endtask

  // Retire finished µops at the head, trap on exceptions and give go
  task automatic retire_and_go();
    next_go = 1'b0;
    if (next_flush) return;

    // Flush from the head of the held queue a few cycles after the fence at its tail is in
    if (queue_held != 0) begin
      if (fl.size() == 0 || fl[$].prog != queue_last_prog) return;
      if (queue_flush_at < 0) begin
        flight_t tail = fl[$];
        if (queue_held == 1 ? (tail.lq != {~fl[0].lq[LQ_ID_W-1], fl[0].lq[LQ_IDX_W-1:0]}) :
                              (tail.sq != {~fl[0].sq[SQ_ID_W-1], fl[0].sq[SQ_IDX_W-1:0]})) begin
          fail("the fence is not at the tail of a full queue");
        end
        queue_flush_at = cycle + $urandom_range(1, 6);
      end else if (cycle >= queue_flush_at) begin
        $display("amo: cycle %0d: flush from the %s head", cycle, queue_name(queue_held));
        n_tail_flushes[queue_held]++;
        plan_flush(0, fl[0].prog);
        skip_robs  = 1'b1;
        queue_held = 0;
      end
      return;
    end
    for (int n = 0; n < 3 && fl.size() > 0; n++) begin
      flight_t f = fl[0];
      // The core meets its own wrong path and flushes it, once all of a directed block is in
      if (f.wrong) begin
        int restart = next_prog;
        if (wrong_fences_left > 0) return;
        if (group_count > 0 && !group[0].wrong) restart = group[0].prog;
        foreach (fl[i]) if (!fl[i].wrong && fl[i].prog < restart) restart = fl[i].prog;
        plan_flush(0, restart);
        return;
      end
      // Trap: flush the µop and everything after it, resume after it
      if (f.completed && (f.exception || misaligned(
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
          if (f.p.release_stb2 && stb2_held && stb2_release_at < 0) stb2_release_at = cycle + 40;
          robs_skipped = 1'b0;
        end
      end
      return;
    end
  endtask

  // Drive the inputs of the next cycle
  task automatic drive_inputs();
    int slice;
    bit room;

    go = next_go;
    go_rob_id = next_go_rob;
    flush_valid = next_flush;
    flush = next_flush_ids;

    // Dispatch group, held until accepted, and dropped by a flush
    if (next_flush) begin
      group_count = 0;
      next_prog   = flush_restart;
    end
    room = (fl.size() < 24) || (queue_held != 0);
    if (group_count == 0 && !next_flush && ($urandom_range(2) != 0) && room) begin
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

    // Issue ports with the identifiers of a µop in flight, or at random
    for (int b = 0; b < Slices; b++) begin
      issue_store[b] = 1'($urandom_range(1));
      issue_lq_id[b] = lq_id_t'($urandom);
      issue_sq_id[b] = sq_id_t'($urandom);
      if (fl.size() > 0 && $urandom_range(3) != 0) begin
        int pick = $urandom_range(fl.size() - 1);
        if (!fl[pick].completed) begin
          issue_lq_id[b] = fl[pick].lq;
          issue_sq_id[b] = fl[pick].sq;
          issue_store[b] = (fl[pick].p.op inside {MEM_SC, MEM_AMO, MEM_STORE}) ^
              ($urandom_range(7) == 0);
        end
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
          if (f.p.walk_now) begin
            walk_at.push_front(cycle);
            walk_ids.push_front(e3[slice].tlb.walk_id);
            walk_faults.push_front(f.p.walk_fault);
          end else begin
            walk_at.push_back(cycle + $urandom_range(2, 12));
            walk_ids.push_back(e3[slice].tlb.walk_id);
            walk_faults.push_back(f.p.walk_fault);
          end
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
      end else if ((fl[i].p.op == MEM_LOAD || fl[i].p.op == MEM_STORE) && !next_flush &&
                   $urandom_range(
              9
          ) == 0) begin
        // Plain loads and stores complete on the same ports and must not be claimed
        csl_complete_slot_t c = '0;
        c.valid  = 1'b1;
        c.rob_id = fl[i].rob;
        if (fl[i].p.op == MEM_LOAD) load_complete[k] = c;
        else store_complete[k] = c;
        k++;
      end
    end

    // Walks end
    walk_done_valid  = 1'b0;
    walk_done_fault  = 1'b0;
    walk_done_access = 1'b0;
    if (walk_at.size() > 0 && cycle >= walk_at[0]) begin
      walk_done_valid  = 1'b1;
      walk_done_id     = walk_ids[0];
      walk_done_fault  = (walk_faults[0] == 1);
      walk_done_access = (walk_faults[0] == 2);
      void'(walk_at.pop_front());
      void'(walk_ids.pop_front());
      void'(walk_faults.pop_front());
    end

    // STB2 and drain model
    if (stb2_held && stb2_release_at >= 0 && cycle >= stb2_release_at) stb2_held = 1'b0;
    foreach (stores[i]) begin
      if (stores[i].committed && !stores[i].left && cycle >= stores[i].leave_at && !stb2_held &&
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
    if (forced_probe && !(ack_hold && ack_hold_line == forced_probe_line)) begin
      probe_ack = 1'b1;
      probe_ack_line = forced_probe_line;
      forced_probe = 1'b0;
    end else if ($urandom_range(24) == 0) begin
      line_t l = lines[$urandom_range(LineCount-1)];
      if (!(ack_hold && ack_hold_line == l)) begin
        probe_ack = 1'b1;
        probe_ack_line = l;
      end
    end

    // Switch the bank map now and then, never while an AMO invalidates its line
    if (cycle >= map_switch_at && !read_block_valid) begin
      bank_map = (bank_map == MAP_FULL) ? MAP_FENCED : MAP_FULL;
      map_switch_at = cycle + $urandom_range(150, 600);
      n_map_switches++;
    end

    // Fills into the banks of the map, half of them into a set that holds one of the program's
    // lines. The fenced map of variant B fills the lower bank of each pair only.
    fill_seen = '0;
    for (int b = 0; b < Slices; b++) begin
      bit in_map = (bank_map == MAP_FULL) || ((Cfg.variant == VARIANT_B) ? (b % 2 == 0) : (b < 2));
      if (in_map && $urandom_range(99) == 0) begin
        fill_seen[b] = 1'b1;
        fill_set[b]  = SET_W'($urandom_range(63));
        if ($urandom_range(1)) begin
          fill_set[b] = set_of_line(lines[$urandom_range(LineCount-1)], ALIAS_W'($urandom),
                                    map_banks(Cfg, bank_map));
        end
      end
    end

    barrier_ready = ($urandom_range(2) != 0);
    l2_req_ready = ($urandom_range(2) != 0);
    redispatch_ready = ($urandom_range(1) != 0);
    complete_ready = ($urandom_range(4) != 0);
  endtask

endmodule
